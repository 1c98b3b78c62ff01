# the flow repairs hold with recovery and removal checks off, which leaves
# the removal checks of the reset pins unrepaired, so they are turned on
# before the repairs after clock-tree synthesis and global routing.
set ::sta_recovery_removal_checks_enabled 1
