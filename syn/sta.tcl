# =============================================================================
# sta.tcl : slow-corner timing of one synthesized netlist
# =============================================================================
# Environment: KD_TOP, KD_NETLIST, KD_SDC, KD_LIBS (standard cells first, so
# reports are in picoseconds), KD_OUT (report folder).

foreach lib $::env(KD_LIBS) {
  read_liberty $lib
}
read_verilog $::env(KD_NETLIST)
link_design $::env(KD_TOP)
read_sdc $::env(KD_SDC)
# Reset nets are unbuffered before placement: time data pins only
set sta_recovery_removal_checks_enabled 0

set out $::env(KD_OUT)

# Ten worst endpoints, one path each, across all path groups
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout} -digits 1 > $out/paths.rpt
# Ten worst register-to-register endpoints: the ones pipelining can fix
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 10 -endpoint_path_count 1 -sort_by_slack -fields {fanout} -digits 1 \
  > $out/reg2reg.rpt
report_worst_slack -max -digits 1 > $out/wns.rpt
report_tns -digits 1 > $out/tns.rpt
check_setup -verbose > $out/check_setup.rpt
source [file join [file dirname [info script]] crossings.tcl]
exit
