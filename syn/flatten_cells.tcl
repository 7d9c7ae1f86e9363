# Netlist flattened into cell functions

yosys -import

# Read every cell as the function of its liberty file
foreach library $::env(GATE_CELL_LIBS) {
  read_liberty -ignore_miss_func $library
}

# Keep the RAM macros as instances of their simulation models
foreach model $::env(GATE_MACRO_MODELS) {
  read_verilog -sv -lib $model
}

# Read the netlist, which must name no other cell
read_verilog $::env(GATE_NETLIST)
hierarchy -check -top $::env(GATE_TOP)

# Drop the source attributes and the scope cells to save memory
setattr -unset src -unset hdlname
flatten -noscopeinfo
opt_clean -purge

# Check that only logic and macros are left
select -assert-none {t:*} {t:$*} %d {t:fakeram7_*} %d
tee -o $::env(GATE_FLAT_NETLIST).stat stat

write_verilog -noattr $::env(GATE_FLAT_NETLIST)
