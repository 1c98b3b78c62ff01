source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Recovery and removal on the reset trees count as setup and hold checks.
set sta_recovery_removal_checks_enabled 1
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(REPORTS_DIR)/pnr_check.rpt w]

# cells, macros and area
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report [format "area %.1f" $area]

# routing
puts $report "routed [design_is_routed -verbose]"

# worst slack per corner, in ps
foreach corner {WC BC} {
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene [sta::find_scene $corner] $min_max]
    puts $report [format "%s_%s %.1f" $check $corner [expr {$slack * 1e12}]]
  }
}
close $report

set paths $::env(REPORTS_DIR)/pnr_paths.rpt
report_checks -path_delay max -corner WC -group_path_count 5 -fields {fanout cap slew} > $paths
report_checks -path_delay min -corner BC -group_path_count 5 -fields {fanout cap slew} >> $paths
