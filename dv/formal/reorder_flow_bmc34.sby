# Every sample of a transform leaves the reorder once, in its bin and with its
# tag, bounded at 34 cycles from reset

[options]
mode bmc
depth 34

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top mrs_reorder_flow_fv -f rtl/mrs_common.f -f rtl/mrs_reorder.f rtl/checkers/mrs_reorder_flow_chk.sv rtl/checkers/mrs_reorder_flow_bind.sv reorder_flow.sv
prep -top mrs_reorder_flow_fv

[files]
rtl
dv/formal/reorder_harness.svh
dv/formal/reorder_flow.sv
