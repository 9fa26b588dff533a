# =============================================================================
# kd.sdc : 384 MHz core clock, TCK, data-pin delays
# =============================================================================
# Before placement reset inputs are not timed, because they are unbuffered
# until then. Reset outputs (o_func_rst_n, o_xtrst_n) are flop outputs and are.

set clk_period 2604
set tck_period 20833
# Budget outside the block: a fifth of the period each way
set io_frac    0.2

create_clock -name clk -period $clk_period [get_ports i_clk]

set has_tck [expr {[llength [get_ports -quiet i_tck]] > 0}]
if {$has_tck} {
  create_clock -name tck -period $tck_period [get_ports i_tck]
}

# Port classes by name
set rst_re {(rst_n|por_n)$}
# The processor's external TAP pins (o_xt*, i_xtdo) run on i_clk
set tap_re {^(i_tms|i_tdi|i_bsr_tdo|o_tdo|o_tdo_en|o_bsr_.*)$}

set clk_in  {}
set tck_in  {}
foreach p [all_inputs] {
  set n [get_name $p]
  if {$n eq "i_clk" || $n eq "i_tck" || [regexp $rst_re $n]} {
    continue
  }
  if {$has_tck && [regexp $tap_re $n]} {
    lappend tck_in $p
  } else {
    lappend clk_in $p
  }
}
set clk_out {}
set tck_out {}
foreach p [all_outputs] {
  set n [get_name $p]
  if {$has_tck && [regexp $tap_re $n]} {
    lappend tck_out $p
  } else {
    lappend clk_out $p
  }
}

set_input_delay  [expr {$io_frac * $clk_period}] -clock clk $clk_in
set_output_delay [expr {$io_frac * $clk_period}] -clock clk $clk_out
if {$has_tck} {
  set_input_delay  [expr {$io_frac * $tck_period}] -clock tck $tck_in
  set_output_delay [expr {$io_frac * $tck_period}] -clock tck $tck_out
}

# -----------------------------------------------------------------------------
# Crossings between i_clk and TCK
# -----------------------------------------------------------------------------
# OpenSTA has no -datapath_only. A maximum delay with -ignore_clock_latency
# and a zero minimum delay check the path alone, without clock skew.
proc kd_sync_first_stage {pattern} {
  set cells [get_cells -quiet $pattern]
  if {![llength $cells]} {
    error "kd.sdc: no synchronizer first stage matches $pattern"
  }
  return $cells
}

proc kd_crossing_cells {pattern} {
  set cells [get_cells -quiet $pattern]
  if {![llength $cells]} {
    error "kd.sdc: no crossing flop matches $pattern"
  }
  return $cells
}

if {$has_tck} {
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
# Asynchronous inputs
# -----------------------------------------------------------------------------
# TRST comes from the board with no clock of ours. It asserts the TCK resets
# asynchronously, and its release is synchronized by a reset synchronizer,
# so no path from it is timed.
if {[llength [get_ports -quiet i_trst_n]]} {
  set_false_path -from [get_ports i_trst_n]
}

# The die-to-die receive lanes come from the other die with no clock of ours
# and enter two-flop synchronizers, whose first stage may go metastable and
# resolves in the stage after.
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
