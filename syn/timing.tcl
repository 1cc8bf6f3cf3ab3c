source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# BUFFERING
# Synthesis leaves port nets and nets to macro pins unbuffered, and a 256-load
# net reads as several nanoseconds. Buffer the ports and repair slew and
# capacitance as global placement will, which changes no logic.
buffer_ports
repair_design -pre_placement

# REPORTS
set report $::env(REPORTS_DIR)/synth_timing.rpt
report_checks -path_delay max -group_path_count 1 -fields {fanout} -format full > $report
report_checks -path_delay min -group_path_count 1 -format end >> $report
report_worst_slack -max >> $report
report_worst_slack -min >> $report
