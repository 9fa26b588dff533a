# =============================================================================
# crossings.tcl : worst path of each clock and asynchronous crossing
# =============================================================================
# Sourced by sta.tcl after the SDC, with the report folder in $out.

# -----------------------------------------------------------------------------
# Crossing list
# -----------------------------------------------------------------------------
# Bounded paths: name, launch clock, receive clock, the clock whose period
# bounds them, start pin pattern. The patterns take both the RTL name and
# the port name that flattening gives a flop (req_word_r becomes
# u_tap.o_req_word).
set kd_bounded {
  request_word   tck clk clk *u_tap.*req_word*
  answer_word    clk tck tck *u_tap_bridge.*ack_rsp*
  bist_status    clk tck clk *u_glb_regs.*bist*
  instance_strap clk tck tck i_instance*
  lock_set       clk tck tck *u_glb_regs.*lock*
}
# Synchronizers: name, launch clock, receive clock, first stage pattern
set kd_syncs {
  request_toggle tck clk *u_req_sync.stage_r*
  answer_toggle  clk tck *u_ack_sync.stage_r*
}
# Asynchronous inputs: name, port, first stage pattern. A top without the
# port has no line. TRST reaches the asynchronous resets of its reset
# synchronizer.
set kd_async {
  d2d_rx   i_d2d_rx *u_rx_sync.stage_r*
  sync_in  i_sync   *u_sync_in.stage_r*
  xtap_tdo i_xtdo   *u_tdo_sync.stage_r*
  trst     i_trst_n *u_tap_rst_sync.*stage_r*
}

proc kd_time {seconds} {
  return [sta::format_time $seconds 1]
}

proc kd_start_name {path_end} {
  return [get_full_name [[[$path_end path] start_path] pin]]
}

set kd_rpt [open $out/crossings.rpt w]
set kd_clocks {}
foreach clock {clk tck} {
  if {[llength [get_clocks -quiet $clock]]} {
    lappend kd_clocks $clock [format %.1f [get_property [get_clocks $clock] period]]
  }
}
puts $kd_rpt "clocks $kd_clocks"

if {[llength $kd_clocks] == 4} {
  # The lock sets the TCK copy through its set pin, so recovery is checked here
  set sta_recovery_removal_checks_enabled 1

  # ---------------------------------------------------------------------------
  # Timed paths between the clocks, sorted into bounded sections
  # ---------------------------------------------------------------------------
  foreach {name from to bound pattern} $kd_bounded {
    set count($name) 0
  }
  foreach {from to} {clk tck tck clk} {
    foreach path_end [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
                        -path_delay max -group_path_count 100000 -endpoint_path_count 1 \
                        -sort_by_slack] {
      set start [kd_start_name $path_end]
      set end   [get_full_name [$path_end pin]]
      set slack [kd_time [$path_end slack]]
      set owner ""
      foreach {name bundle_from bundle_to bound pattern} $kd_bounded {
        if {$bundle_from eq $from && $bundle_to eq $to && [string match $pattern $start]} {
          set owner $name
          set limit [get_property [get_clocks $bound] period]
          break
        }
      }
      if {$owner eq ""} {
        puts $kd_rpt "unlisted $from $to $slack $start $end"
        continue
      }
      # A slack above the section's bound means a looser bound times the path
      if {![$path_end is_path_delay] || $slack > $limit} {
        puts $kd_rpt "unbounded $owner $slack $start $end"
      }
      # Paths come sorted by slack, so the first one kept is the worst
      if {$count($owner) == 0} {
        set worst($owner) "$slack start $start end $end"
      }
      incr count($owner)
    }
  }
  # A section with no path is written as none, which fails the run
  foreach {name from to bound pattern} $kd_bounded {
    if {$count($name) == 0} {
      puts $kd_rpt "bounded $name $from $to none"
    } else {
      puts $kd_rpt "bounded $name $from $to paths $count($name) slack $worst($name)"
    }
  }

  # ---------------------------------------------------------------------------
  # Synchronizers
  # ---------------------------------------------------------------------------
  foreach {name from to pattern} $kd_syncs {
    set cells [get_cells -quiet $pattern]
    if {![llength $cells]} {
      puts $kd_rpt "sync $name $from $to none"
      continue
    }

    # Sources of the first stage that run on the other clock
    foreach reg [all_registers -clock $from -cells] {
      set launch([get_full_name $reg]) 1
    }
    array set found {}
    foreach cell $cells {
      foreach pin [get_pins -of_objects $cell] {
        if {[get_property $pin direction] ne "input" || [get_property $pin is_clock]} {
          continue
        }
        foreach reg [get_fanin -to $pin -flat -only_cells -startpoints_only] {
          if {[info exists launch([get_full_name $reg])]} {
            set found([get_full_name $reg]) 1
          }
        }
      }
    }
    set sources [array size found]
    array unset launch
    array unset found

    # Timed paths into the first stage: none while the false path holds
    set timed [llength [find_timing_paths -from [get_clocks $from] -to $cells \
                          -group_path_count 100 -endpoint_path_count 1]]

    # First stage to second: the time left to resolve
    set path_end [lindex [find_timing_paths -from $cells -path_delay max -sort_by_slack \
                            -group_path_count 1] 0]
    if {$path_end eq ""} {
      puts $kd_rpt "sync $name $from $to first [llength $cells] sources $sources timed $timed resolve none"
    } else {
      puts $kd_rpt [format "sync %s %s %s first %d sources %d timed %d resolve %s start %s end %s" \
                      $name $from $to [llength $cells] $sources $timed \
                      [kd_time [$path_end slack]] [kd_start_name $path_end] \
                      [get_full_name [$path_end pin]]]
    }
  }

  set sta_recovery_removal_checks_enabled 0
}

# -----------------------------------------------------------------------------
# Asynchronous inputs
# -----------------------------------------------------------------------------
# Recovery and removal are checked here, so a reset input with a clocked
# input delay shows timed paths
set sta_recovery_removal_checks_enabled 1
foreach {name port pattern} $kd_async {
  set ports [get_ports -quiet $port]
  if {![llength $ports]} {
    continue
  }
  set cells [get_cells -quiet $pattern]
  if {![llength $cells]} {
    puts $kd_rpt "async $name $port none"
    continue
  }

  # First-stage flops that the port reaches
  foreach reg [get_fanout -from $ports -flat -only_cells -endpoints_only] {
    set reach([get_full_name $reg]) 1
  }
  set first {}
  foreach cell $cells {
    if {[info exists reach([get_full_name $cell])]} {
      lappend first $cell
    }
  }
  array unset reach

  # Timed paths from the port, setup or hold: none while the false path holds
  set timed [llength [find_timing_paths -from $ports -path_delay min_max \
                        -group_path_count 100 -endpoint_path_count 1]]

  if {![llength $first]} {
    puts $kd_rpt "async $name $port first 0 timed $timed resolve none"
    continue
  }
  set path_end [lindex [find_timing_paths -from $first -path_delay max -sort_by_slack \
                          -group_path_count 1] 0]
  if {$path_end eq ""} {
    puts $kd_rpt "async $name $port first [llength $first] timed $timed resolve none"
  } else {
    puts $kd_rpt [format "async %s %s first %d timed %d resolve %s start %s end %s" \
                    $name $port [llength $first] $timed [kd_time [$path_end slack]] \
                    [kd_start_name $path_end] [get_full_name [$path_end pin]]]
  }
}

set sta_recovery_removal_checks_enabled 0

puts $kd_rpt "end"
close $kd_rpt
