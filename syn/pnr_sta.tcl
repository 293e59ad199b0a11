# ============================================================================
# pnr_sta.tcl : post-route slacks of a routed module per corner
# ============================================================================
# Run by the flow's run target, so that the flow's libraries and corners apply
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/pnr_corners.rpt w]
foreach corner {WC BC} {
  foreach check {max min} {
    set worst [sta::worst_slack -scene $corner -$check]
    set total [sta::total_negative_slack -scene $corner -$check]
    puts $report [format "%s %s worst %.1f tns %.1f" $corner $check $worst $total]
  }
}

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"
close $report

# Worst path of each check at its corner, for the reader
report_checks -path_delay max -scenes WC -fields {fanout} -digits 1 \
  > $::env(REPORTS_DIR)/pnr_setup_wc.rpt
report_checks -path_delay min -scenes BC -digits 1 \
  > $::env(REPORTS_DIR)/pnr_hold_bc.rpt
