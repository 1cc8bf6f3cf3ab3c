source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# CHECKS
# One line a check for the summary, then the worst paths of each corner
set report $::env(REPORTS_DIR)/pnr_check.rpt
set out [open $report w]
puts $out "routed [design_is_routed]"
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set slack [sta::worst_slack -$delay -corner $corner]
    puts $out "slack $corner $check [format %.1f $slack]"
  }
}
close $out

foreach corner {WC BC} {
  report_checks -path_delay max -corner $corner -group_path_count 1 -fields {fanout} -format full >> $report
  report_checks -path_delay min -corner $corner -group_path_count 1 -format full >> $report
}
