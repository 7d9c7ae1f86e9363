# Block timing constraints

# Set the clock, 400 MHz in picoseconds
set clk_period 2500
set clock_port [get_ports clk]
create_clock -name clk -period $clk_period $clock_port

# Set the budgets outside the block
set input_delay_max [expr {$clk_period * 0.2}]
set input_delay_min 20
set output_delay_max [expr {$clk_period * 0.2}]
set output_delay_min 0

# Split the reset from the data inputs
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# Apply the data port delays
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Time the reset release
# Reset asserts asynchronously but is released by a synchronizer on clk, so
# the release is held to the same budget as a data input. Its recovery and
# removal checks belong to the placed design, once the reset tree exists.
set_input_delay -max $input_delay_max -clock clk [get_ports rst_n]
set_input_delay -min $input_delay_min -clock clk [get_ports rst_n]

# Model the neighbours
# The reset port is left without a driving cell because its fan-out of
# several hundred flops is buffered as a tree during placement.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
