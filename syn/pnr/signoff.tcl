# =============================================================================
# signoff.tcl : per-corner slack and routing summary after the final report
# =============================================================================
# Sourced by the flow as POST_FINAL_REPORT_TCL, with the routed design and its
# extracted parasitics loaded. Writes $REPORTS_DIR/kd_signoff.rpt.

set kd_rpt [open $::env(REPORTS_DIR)/kd_signoff.rpt w]

# Worst slack per corner and check
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack \
                        -group_path_count 1] 0]
    if {$path eq ""} {
      puts $kd_rpt "slack $corner $check none"
    } else {
      set slack [sta::format_time [$path slack] 1]
      set end   [get_full_name [$path pin]]
      puts $kd_rpt "slack $corner $check $slack $end"
    }
  }
}

# Nets with pins on more than one terminal but no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $kd_rpt "unrouted $unrouted"

# Cell count and area, physical-only cells left out
set cells 0
set area 0.0
set macros 0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST CORE_ANTENNACELL}
      || [string match "FILLER*" [$master getName]] || [string match "DECAP*" [$master getName]]
      || [string match "TAPCELL*" [$master getName]]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts $kd_rpt "cells $cells"
puts $kd_rpt "macros $macros"
puts $kd_rpt [format "area %.1f" $area]
close $kd_rpt
