# =============================================================================
# kd_pnr.sdc : layout constraints, i_clk 384 MHz and TCK 48 MHz
# =============================================================================

set clk_period 2604
set tck_period 20833

# External budget per port. Maximum delays are a fraction of the period.
# The minimum output delay is the hold time of the receiving flop and the
# clock skew to it, which do not scale with the period, so it is a fixed
# -40 ps on both clocks.
set in_max_frac  0.20
set in_min_frac  0.05
set out_max_frac 0.20
set out_min_ps   -40

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set has_clk [expr {[llength [get_ports -quiet i_clk]] > 0}]
set has_tck [expr {[llength [get_ports -quiet i_tck]] > 0}]

if {$has_clk} {
  create_clock -name clk -period $clk_period [get_ports i_clk]
}
if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports i_tck]
}

# -----------------------------------------------------------------------------
# Crossings between i_clk and TCK
# -----------------------------------------------------------------------------
# Only a top with both clocks has crossings. OpenSTA has no -datapath_only,
# so a maximum delay with -ignore_clock_latency and a zero minimum delay
# check the path alone, without clock skew.
proc kd_sync_first_stage {pattern} {
  set cells [get_cells -quiet $pattern]
  if {![llength $cells]} {
    error "kd_pnr.sdc: no synchronizer first stage matches $pattern"
  }
  return $cells
}

proc kd_crossing_cells {pattern} {
  set cells [get_cells -quiet $pattern]
  if {![llength $cells]} {
    error "kd_pnr.sdc: no crossing flop matches $pattern"
  }
  return $cells
}

if {$has_clk && $has_tck} {
  # Every other path between the clocks (the instance strap, the lock set)
  # settles within one receiving period
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks tck] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $tck_period -from [get_clocks clk] -to [get_clocks tck]
  # Hold between unrelated clocks is a property of the path, not of the edges
  set_min_delay -ignore_clock_latency 0 -from [get_clocks tck] -to [get_clocks clk]
  set_min_delay -ignore_clock_latency 0 -from [get_clocks clk] -to [get_clocks tck]

  # REGACC request word. It is loaded half a TCK period before its toggle
  # flips, and the bridge loads it two i_clk edges after its first stage
  # samples the toggle, so one i_clk period is enough.
  set_max_delay -ignore_clock_latency $clk_period -from [kd_crossing_cells {*u_tap.*req_word*}] \
    -to [get_clocks clk]
  # REGACC answer word. It is loaded with its toggle, and the host view loads
  # it one TCK edge after the toggle leaves the synchronizer, so one TCK
  # period is enough.
  set_max_delay -ignore_clock_latency $tck_period \
    -from [kd_crossing_cells {*u_tap_bridge.*ack_rsp*}] -to [get_clocks tck]

  # Toggle synchronizer first stages may go metastable and resolve in the
  # stage after
  set_false_path -from [get_clocks tck] -to [kd_sync_first_stage {*u_req_sync.stage_r*}]
  set_false_path -from [get_clocks clk] -to [kd_sync_first_stage {*u_ack_sync.stage_r*}]

  # BIST_STATUS first stages. A done bit is shown only when its pair reads
  # the same at two TCK edges, which holds only if the bits of one i_clk
  # edge reach the first stages within one i_clk period of each other, far
  # less than the TCK period. Metastability still resolves in the stage after.
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks clk] \
    -to [kd_sync_first_stage {*u_bist_sync.stage_r*}]
}

# -----------------------------------------------------------------------------
# Port classes
# -----------------------------------------------------------------------------
# With both clocks present the JTAG and boundary pins belong to TCK. The
# processor's external TAP master pins (o_xt*, i_xtdo) run on i_clk. TRST
# belongs to no clock (see the asynchronous inputs below).
set tap_re {^(i_tms|i_tdi|i_bsr_tdo|o_tdo|o_tdo_en|o_bsr_.*)$}

proc kd_port_clock {name} {
  global has_clk has_tck tap_re
  if {!$has_clk} {
    return tck
  }
  if {$has_tck && [regexp $tap_re $name]} {
    return tck
  }
  return clk
}

# In the kd_tap unit the BIST_STATUS inputs come from i_clk flops of another
# unit, so they get no TCK input delay. Their bound is set below.
set unit_bist [expr {!$has_clk && [llength [get_ports -quiet i_bist_status*]] > 0}]

set ports_in(clk)  {}
set ports_in(tck)  {}
set ports_out(clk) {}
set ports_out(tck) {}
foreach port [all_inputs] {
  set name [get_name $port]
  if {$name eq "i_clk" || $name eq "i_tck" || $name eq "i_trst_n"} {
    continue
  }
  if {$unit_bist && [string match i_bist_status* $name]} {
    continue
  }
  lappend ports_in([kd_port_clock $name]) $port
}
foreach port [all_outputs] {
  lappend ports_out([kd_port_clock [get_name $port]]) $port
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Resets other than TRST get delays like any data pin so that their nets are
# timed once the clock tree is built.
foreach clock {clk tck} period [list $clk_period $tck_period] {
  if {[llength $ports_in($clock)]} {
    set_input_delay  -max [expr {$in_max_frac * $period}] -clock $clock $ports_in($clock)
    set_input_delay  -min [expr {$in_min_frac * $period}] -clock $clock $ports_in($clock)
  }
  if {[llength $ports_out($clock)]} {
    set_output_delay -max [expr {$out_max_frac * $period}] -clock $clock $ports_out($clock)
    set_output_delay -min $out_min_ps -clock $clock $ports_out($clock)
  }
}

# BIST_STATUS in the kd_tap unit. The first stages must see the bits of one
# i_clk edge within one i_clk period of each other (see the crossings above).
# Half of that period is given to the path inside the unit and half to the
# output flops of kd_glb_regs and the route between the units.
if {$unit_bist} {
  set_max_delay -ignore_clock_latency [expr {$clk_period / 2.0}] \
    -from [get_ports i_bist_status*] -to [kd_sync_first_stage {*u_bist_sync.stage_r*}]
}

# -----------------------------------------------------------------------------
# Asynchronous inputs
# -----------------------------------------------------------------------------
# TRST comes from the board with no clock of ours and has no input delay. It
# asserts the TCK resets asynchronously, and its release is synchronized by
# a reset synchronizer, so no path from it is timed.
if {[llength [get_ports -quiet i_trst_n]]} {
  set_false_path -from [get_ports i_trst_n]
}

# The die-to-die receive lanes come from the other die with no clock of ours
# and enter two-flop synchronizers, whose first stage may go metastable and
# resolves in the stage after. Timed as i_clk inputs, every lane took a chain
# of hold buffers beside its pin.
if {[llength [get_ports -quiet i_d2d_rx*]]} {
  set_false_path -from [get_ports i_d2d_rx*] -to [kd_sync_first_stage {*u_rx_sync.stage_r*}]
}

# The sync inputs come from outside the quadrant with no clock of ours and
# enter a two-flop synchronizer in the processor, like the lanes above.
if {[llength [get_ports -quiet i_sync]]} {
  set_false_path -from [get_ports i_sync] -to [kd_sync_first_stage {*u_sync_in.stage_r*}]
}
# The external TAP master's TDO comes back from the board with no fixed phase
# to i_clk and enters a two-flop synchronizer. Its round trip is budgeted by
# the master's programmable sample cycle, not by an i_clk input delay.
if {[llength [get_ports -quiet i_xtdo]]} {
  set_false_path -from [get_ports i_xtdo] -to [kd_sync_first_stage {*u_tdo_sync.stage_r*}]
}
