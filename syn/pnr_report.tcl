# Layout figures of one block

set block $::env(DESIGN_NAME)
set results_dir $::env(RESULTS_DIR)
set report_dir $::env(REPORTS_DIR)
set log_dir $::env(LOG_DIR)
set corners {WC BC}

# Read both corners, the routed design and its constraints
puts "pnr: reading the routed $block"
source $::env(PLATFORM_TCL)
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results_dir/5_route.odb
read_sdc $results_dir/5_route.sdc
source $::env(SET_RC_TCL)
set_propagated_clock [all_clocks]

# Name the port-delay reference pin and its cell
set sdc_handle [open $results_dir/5_route.sdc r]
set sdc_text [read $sdc_handle]
close $sdc_handle
set reference_names [lsort -unique [regexp -all -inline {\-reference_pin \[get_pins \{[^\}]+\}\]} $sdc_text]]
if {[llength $reference_names] == 1} {
  regexp {\{([^\}]+)\}} [lindex $reference_names 0] -> reference_name
  set reference_cell [get_cells -of_objects [get_pins $reference_name]]
  set reference_master [[sta::sta_to_db_inst $reference_cell] getMaster]
  set reference_kind [expr {[$reference_master isBlock] ? "macro" : "standard cell"}]
  puts "pnr: port delay reference $reference_name, [$reference_master getName], $reference_kind"
} elseif {[llength $reference_names] == 0 && [llength [all_clocks]] == 1
          && [llength [get_property [lindex [all_clocks] 0] sources]] == 0} {
  puts "pnr: port delay reference virtual clock [get_name [lindex [all_clocks] 0]]"
} else {
  puts "pnr: port delay reference pins found [llength $reference_names]"
}

# Count the flops and latches, which a block on a virtual clock must not have
puts "pnr: sequential cells [llength [all_registers]]"

# Check reset recovery and removal, which post-synthesis timing leaves out
# because the reset net has its buffer tree only from placement on
sta::set_recovery_removal_checks_enabled 1

# Count routed and unrouted signal nets
set block_db [ord::get_db_block]
set routed_count 0
set unrouted_count 0
set unrouted_names {}
foreach net [$block_db getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terminal_count [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminal_count < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted_count
    lappend unrouted_names [$net getName]
  } else {
    incr routed_count
  }
}
puts "pnr: routed nets $routed_count"
puts "pnr: unrouted nets $unrouted_count"
foreach name [lrange $unrouted_names 0 9] {
  puts "pnr:   unrouted $name"
}

# Cross-check with the router's own test
if {[design_is_routed]} {
  puts "pnr: router reports the design routed"
} else {
  puts "pnr: router reports unrouted nets"
}

# Count the violations left by the detailed router
set drc_file $report_dir/5_route_drc.rpt
if {[file exists $drc_file]} {
  set drc_handle [open $drc_file r]
  set drc_count [llength [regexp -all -inline -line {^\s*violation type:} [read $drc_handle]]]
  close $drc_handle
  puts "pnr: DRC violations $drc_count"
} else {
  puts "pnr: DRC report $drc_file is missing"
}

# Read the router's metric as a second count
set metric_file $log_dir/5_2_route.json
if {[file exists $metric_file]} {
  set metric_handle [open $metric_file r]
  set metric_text [read $metric_handle]
  close $metric_handle
  if {[regexp {"detailedroute__route__drc_errors":\s*([0-9]+)} $metric_text -> metric_count]} {
    puts "pnr: router DRC metric $metric_count"
  } else {
    puts "pnr: router DRC metric is missing from $metric_file"
  }
} else {
  puts "pnr: router metrics $metric_file are missing"
}

# Extract the routed parasitics
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $results_dir/pnr_route.spef
read_spef $results_dir/pnr_route.spef

# Check that every endpoint is constrained
check_setup -verbose > $report_dir/pnr_check_setup.rpt
set check_handle [open $report_dir/pnr_check_setup.rpt r]
set check_lines [lsearch -all -inline -not -regexp [split [read $check_handle] "\n"] {^\s*$}]
close $check_handle
puts "pnr: check_setup lines [llength $check_lines]"
foreach line [lrange $check_lines 0 9] {
  puts "pnr:   $line"
}

# Time setup and hold at each corner
foreach corner $corners {
  foreach {check min_max} {setup max hold min} {
    set path_ends [find_timing_paths -path_delay $min_max -corner $corner \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $path_ends] == 0} {
      puts "pnr: $corner $check has no constrained path"
      continue
    }
    set path_end [lindex $path_ends 0]
    puts [format "pnr: %s %s slack %.1f ps, %s -> %s" $corner $check \
      [get_property $path_end slack] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
    report_checks -path_delay $min_max -corner $corner -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 \
      > $report_dir/pnr_${corner}_${check}.rpt
  }
}

# Report the design rule checks of the drivers
report_check_types -max_slew -max_capacitance -max_fanout -violators -digits 1 \
  > $report_dir/pnr_drv.rpt

# Count cells and macros, physical-only cells apart
set dbu [$block_db getDbUnitsPerMicron]
set cell_count 0
set macro_count 0
set physical_count 0
set cell_area 0.0
set macro_area 0.0
foreach instance [$block_db getInsts] {
  set master [$instance getMaster]
  set master_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $master_area}]
  } elseif {[$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST}
    || [regexp {^(DECAP|FILLER|TAPCELL)} [$master getName]]} {
    incr physical_count
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $master_area}]
  }
}
puts "pnr: cells $cell_count, macros $macro_count, physical-only cells $physical_count"
puts [format "pnr: area %.1f um2 in cells, %.1f um2 in macros" $cell_area $macro_area]
set core [$block_db getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts [format "pnr: utilization %.1f %% of a %.1f um2 core" \
  [expr {100.0 * ($cell_area + $macro_area) / $core_area}] $core_area]
set die [$block_db getDieArea]
puts [format "pnr: die %.2f x %.2f um" [expr {double([$die dx]) / $dbu}] \
  [expr {double([$die dy]) / $dbu}]]
