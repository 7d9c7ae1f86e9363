`verilator_config

// Testbench signals that cocotb reads and drives
public_flat_rw -module "mrs_top_tb" -var "*"
