# ============================================================================
# sta.tcl : buffering and slow-corner timing of one netlist
# ============================================================================
# Environment: SYN_TOP, SYN_OUT (netlist), SYN_LIBS
set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
if {[info exists ::env(SYN_RAM)] && $::env(SYN_RAM) ne ""} {
  read_lef $lef_dir/[file rootname [file tail $::env(SYN_RAM)]].lef
  read_liberty $::env(SYN_RAM)
}
read_verilog $::env(SYN_OUT)
link_design $::env(SYN_TOP)
read_sdc syn/dt_rx.sdc

# Resets are not buffered before placement, so only data pins are timed
# here. The layout timing keeps the clear arcs disabled as well, so the
# reset assertion paths are timed nowhere.
set sta_recovery_removal_checks_enabled 0
set_false_path -from [get_ports -quiet {rst_n dp_rst_n}]

# High-fanout nets are buffered as the flow does, because the netlist from
# Yosys leaves every enable and select unbuffered. Unbuffered jobs skip this
# step, because it did not finish in 30 minutes on modules of over 450,000
# cells. Their unbuffered high-fanout nets then carry their whole load.
if {![info exists ::env(SYN_UNBUFFERED)] || $::env(SYN_UNBUFFERED) eq ""} {
  repair_design -pre_placement
}

set report [file rootname $::env(SYN_OUT)].timing
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 > $report
report_checks -path_delay min -group_path_count 3 -digits 1 >> $report

# Register to register, so that a tree behind the ports is named even when
# the 500 ps input delay sets the worst slack
report_checks -path_delay max -from [all_registers] -to [all_registers] \
  -group_path_count 3 -endpoint_path_count 1 -digits 1 >> $report
report_worst_slack -max -digits 1
report_worst_slack -min -digits 1
report_tns -digits 1
