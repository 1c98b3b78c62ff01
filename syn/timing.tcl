source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset trees are not buffered before placement, so recovery and removal
# are left to the post-layout run. For the same reason the paths that start
# at a reset pin or at the last synchronizer stage, and so run through a
# reset tree of several thousand loads, are timed only after placement.
set sta_recovery_removal_checks_enabled 0
set reset_starts [concat [get_ports -quiet {rst_n l2_rst_n pin_rst_n l2_rst_in_n}] \
  [get_cells -quiet -hierarchical *sync_late*]]
if {[llength $reset_starts] > 0} {
  set_false_path -from $reset_starts
}

set report $::env(REPORTS_DIR)/synth_timing.rpt
report_worst_slack -max > $report
report_tns -max >> $report
report_checks -path_delay max -corner WC -group_path_count 1000 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report

set report $::env(REPORTS_DIR)/synth_timing_reg.rpt
report_checks -path_delay max -corner WC -group_path_count 1000 \
  -endpoint_path_count 1 -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -fields {fanout cap slew} -digits 1 > $report

# port paths against their budgets
set report $::env(REPORTS_DIR)/synth_timing_in.rpt
report_checks -path_delay max -corner WC -group_path_count 1000 \
  -endpoint_path_count 1 -from [all_inputs -no_clocks] -fields {fanout cap slew} \
  -digits 1 > $report

set report $::env(REPORTS_DIR)/synth_timing_out.rpt
report_checks -path_delay max -corner WC -group_path_count 1000 \
  -endpoint_path_count 1 -to [all_outputs] -fields {fanout cap slew} -digits 1 > $report
