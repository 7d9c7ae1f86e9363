# Block timing constraints

# Set the clock, 400 MHz in picoseconds
set clk_period 2500
set clock_port [get_ports -quiet clk]
if {[llength $clock_port] > 0} {
  create_clock -name clk -period $clk_period $clock_port
} else {
  # Time a block without a clock port, which is combinational, against a
  # virtual clock of the same period. Refuse one that holds a register,
  # because its port delays would then have no flop for their reference.
  if {[llength [all_registers]] > 0} {
    error "constraint.sdc: the block has registers but no clk port"
  }
  create_clock -name clk -period $clk_period
}

# Set the budgets outside the block
# Every unit boundary runs flop to flop on this clock, so the neighbour gets a
# fifth of the period (500 ps) for its clock-to-output or setup and the wire.
# The minimum input delay of 20 ps is below the fastest clock-to-output of an
# ASAP7 flop at the fast corner (34 ps), which leaves the rest for clock skew.
# The minimum output delay is 0 because the receiving flop's hold time at the
# fast corner is within a few picoseconds of zero.
set input_delay_max [expr {$clk_period * 0.2}]
set input_delay_min 20
set output_delay_max [expr {$clk_period * 0.2}]
set output_delay_min 0

# Split the reset from the data inputs
# The reset synchronizer's rst_n_in stays a data input, because it drives
# only the two synchronizer flops and needs no buffer tree.
set data_inputs {}
set reset_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  } else {
    lappend reset_inputs $port
  }
}

# Take the port delays from a leaf of the clock tree
# The neighbour's flops sit on the same balanced tree as this block's, so its
# launch and capture edges arrive with this block's insertion delay, not at
# the clock port. The delays are therefore measured from the clock pin of one
# standard-cell flop (ASAP7 DFF cells), the first by name. RAM macros are left
# out because their clock pins sit behind their own insertion delay. Before
# CTS that pin sees the ideal clock, and from CTS on it carries the propagated
# insertion delay at each corner. A block on the virtual clock has no flop
# and no tree, so its delays are taken from the clock edge itself.
set reference_args {}
if {[llength $clock_port] > 0} {
  set register_clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set register_cell [get_cells -of_objects $pin]
    if {[string match "DFF*" [get_property $register_cell ref_name]]} {
      lappend register_clock_pins [get_full_name $pin]
    }
  }
  set reference_pin [get_pins [lindex [lsort $register_clock_pins] 0]]
  set reference_args [list -reference_pin $reference_pin]
}

# Apply the data port delays
set_input_delay -max $input_delay_max -clock clk {*}$reference_args $data_inputs
set_input_delay -min $input_delay_min -clock clk {*}$reference_args $data_inputs
set_output_delay -max $output_delay_max -clock clk {*}$reference_args [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$reference_args [all_outputs]

# Time the reset release
# Reset asserts asynchronously but is released by a synchronizer on clk, so
# the release is held to the same budget as a data input. Its recovery and
# removal checks belong to the placed design, once the reset tree exists.
if {[llength $reset_inputs] > 0} {
  set_input_delay -max $input_delay_max -clock clk {*}$reference_args $reset_inputs
  set_input_delay -min $input_delay_min -clock clk {*}$reference_args $reset_inputs
}

# Model the neighbours
# The reset port is left without a driving cell because its fan-out of
# several hundred flops is buffered as a tree during placement.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
