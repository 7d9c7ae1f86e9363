# Time reset recovery and removal in the layout stages that repair timing
# The flow leaves these checks off, so its hold repair never sees the removal
# check of a flop whose reset pin the rst_n tree reaches early, and the report
# step, which turns them on, finds it short at the fast corner. Each stage
# that sources this file repairs the reset paths with the data paths.
sta::set_recovery_removal_checks_enabled 1
