# ============================================================================
# sta.tcl : OpenSTA timing of one netlist at the slow corner
# ============================================================================
# Environment: SYN_TOP, SYN_OUT (netlist), SYN_LIBS
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_OUT)
link_design $::env(SYN_TOP)
read_sdc syn/dt_rx.sdc

# Recovery and removal wait for the buffered reset tree after placement
set sta_recovery_removal_checks_enabled 0

set report [file rootname $::env(SYN_OUT)].timing
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 > $report
report_checks -path_delay min -group_path_count 3 -digits 1 >> $report
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -max -digits 1
