source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# before placement a reset net is unbuffered (the core reset of a top has
# 6,481 loads), so the paths through a reset net of more than 32 loads are
# left out here: recovery, removal and the few data reads of a reset. The unit
# layouts of make pnr time them from the reset budgets of syn/budgets.tcl.
# Smaller reset nets, as in spw_rst_sync alone, are timed here.
set sta_recovery_removal_checks_enabled 1
set reset_nets {}
foreach net [get_nets -quiet -of_objects [all_registers -async_pins]] {
  if {[llength [get_pins -quiet -of_objects $net]] > 32} {
    lappend reset_nets $net
  }
}
if {[llength $reset_nets] > 0} {
  set_false_path -through $reset_nets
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
