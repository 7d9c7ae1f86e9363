# Yosys elaboration check of one shipped build

proc require_env {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "elab: $name is not set, run it as make elab-TOP"
    exit 1
  }
  return $::env($name)
}

set top [require_env ELAB_TOP]
set lists [require_env ELAB_LISTS]
set out_dir [require_env ELAB_DIR]
set macros {}
if {[info exists ::env(ELAB_MACROS)]} {
  set macros $::env(ELAB_MACROS)
}
file mkdir $out_dir

# Read the macro models as blackboxes, only their ports are needed
foreach model $macros {
  yosys read_verilog -sv -lib $model
}

# Elaborate the build with SYNTHESIS defined, the netlist that is taped out.
# The large RAM wrappers then hold fakeram macros, read above as blackboxes.
set slang_args [list -D SYNTHESIS --top $top]
foreach list $lists {
  lappend slang_args -f $list
}
yosys read_slang {*}$slang_args
yosys hierarchy -check -top $top
yosys proc

# Count latches straight after proc, before a clean-up can drop one
yosys tee -q -o $out_dir/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
set handle [open $out_dir/latches.txt r]
set latches [lsearch -all -inline -regexp [split [read $handle] "\n"] {\S}]
close $handle
if {[llength $latches] > 0} {
  puts stderr "elab: $top has [llength $latches] latch cells:"
  foreach cell $latches {
    puts stderr "  $cell"
  }
  exit 1
}

# Drop the x arms that proc leaves in nested muxes with the same select
yosys opt_muxtree
yosys opt_clean

# Check drivers and loops. Yosys stops on the first failure, so say first that
# a latch inferred in always_comb is reported as a loop.
puts "elab: $top checking drivers and loops, an always_comb latch shows as a loop"
yosys tee -o $out_dir/check.txt check -assert -nolatches

# Find nets tied straight to a constant x, which is how read_slang leaves a
# variable that nothing assigns. Muxes with an x arm are left alone because
# they come from unique cases and out-of-range selects.
yosys write_verilog -noattr $out_dir/$top.v
set handle [open $out_dir/$top.v r]
set undriven {}
foreach line [split [read $handle] "\n"] {
  if {[regexp {^\s*assign .* = ([^;]*);$} $line -> value]
      && ![regexp {[?()&|^+*~!<>=-]} $value]
      && [regexp {\d+'[bh][0-9a-fA-FxXzZ_]*[xX]} $value]} {
    lappend undriven [string trim $line]
  }
}
close $handle
if {[llength $undriven] > 0} {
  puts stderr "elab: $top has [llength $undriven] netlist lines tied to x (unassigned variables):"
  foreach line [lrange $undriven 0 49] {
    puts stderr "  $line"
  }
  exit 1
}

# Print the summary
yosys tee -q -o $out_dir/stat.txt stat
set handle [open $out_dir/stat.txt r]
set stat_text [read $handle]
close $handle
if {![regexp {(\d+) cells} $stat_text -> cells]} {
  puts stderr "elab: no cell count in the stat report of $top"
  exit 1
}
puts "elab: $top passed: $cells cells, 0 latches, 0 check problems, 0 nets tied to x"
