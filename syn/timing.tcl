# Post-synthesis timing of one block

set block $::env(DESIGN_NAME)
set report_dir $::env(REPORTS_DIR)
set path_count 10

# Read both corners, the macros and the synthesized netlist
puts "timing: reading $block at the WC and BC corners"
source $::env(PLATFORM_TCL)
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
read_db $::env(RESULTS_DIR)/1_synth.odb
read_sdc $::env(SDC_FILE)

# Time data pins only. The reset net has no buffer tree before placement, so
# its recovery and removal checks are left to the placed design.
sta::set_recovery_removal_checks_enabled 0

# Check that every path is constrained
check_setup -verbose > $report_dir/timing_check_setup.rpt
set check_handle [open $report_dir/timing_check_setup.rpt r]
set check_lines [lsearch -all -inline -not -regexp [split [read $check_handle] "\n"] {^\s*$}]
close $check_handle
puts "timing: check_setup reported [llength $check_lines] lines"
foreach line [lrange $check_lines 0 9] {
  puts "timing:   $line"
}

# Write the full reports
report_checks -path_delay max -corner WC -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/timing_setup.rpt
report_checks -path_delay min -corner BC -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report_dir/timing_hold.rpt
report_tns -digits 1 > $report_dir/timing_summary.rpt
report_wns -digits 1 >> $report_dir/timing_summary.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators -digits 1 \
  > $report_dir/timing_drv.rpt

# Summarize the worst paths of every group
set total_negative_slack [sta::total_negative_slack_cmd max]
set path_ends [find_timing_paths -path_delay max -corner WC -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $path_ends] == 0} {
  puts "timing: $block has no constrained path"
  exit 1
}
set worst_slack [get_property [lindex $path_ends 0] slack]
puts [format "timing: %s WNS %.1f ps, TNS %.1f ps, worst slack %.1f ps" $block \
  [expr {min($worst_slack, 0.0)}] $total_negative_slack $worst_slack]
set rank 0
foreach path_end [lrange $path_ends 0 [expr {$path_count - 1}]] {
  incr rank
  set points [get_property $path_end points]
  set delay [expr {[get_property [lindex $points end] arrival] -
    [get_property [lindex $points 0] arrival]}]

  # Count the cells along the path by type
  set cell_types {}
  foreach point [lrange $points 1 end] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "output"} {
      set type [get_property [get_cells -of_objects $pin] ref_name]
      regsub {_ASAP7_75t_[A-Z]+$} $type {} type
      dict incr cell_types $type
    }
  }
  puts [format "timing: %2d slack %7.1f ps, delay %6.1f ps, %s -> %s" $rank \
    [get_property $path_end slack] $delay \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
  set cell_count 0
  dict for {type count} $cell_types {
    incr cell_count $count
  }
  puts "timing:    $cell_count cells: $cell_types"
}

# Report hold at the fast corner with ideal clocks. It is not judged here,
# because a flop that drives a fakeram input directly meets the macro's 50 ps
# hold time only with the buffers that the layout's hold repair inserts, and
# make pnr judges hold on the routed design.
set hold_ends [find_timing_paths -path_delay min -corner BC -group_path_count 1 \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $hold_ends] == 0} {
  puts "timing: $block has no constrained hold path"
  exit 1
}
set hold_slack [get_property [lindex $hold_ends 0] slack]
puts [format "timing: %s BC hold worst slack %.1f ps before hold repair, %s -> %s" $block $hold_slack \
  [get_full_name [get_property [lindex $hold_ends 0] startpoint]] \
  [get_full_name [get_property [lindex $hold_ends 0] endpoint]]]

# Give the verdict
set failures {}
if {$worst_slack < 0.0} {
  lappend failures [format "WC setup WNS %.1f ps" $worst_slack]
}
if {[llength $check_lines] > 0} {
  lappend failures "[llength $check_lines] check_setup lines"
}
if {[llength $failures] > 0} {
  puts "timing: $block FAIL, [join $failures {, }]"
} else {
  puts "timing: $block WC setup met"
}
