# One followed sample of any transform leaves the reorder once, at its bin's
# place in the window, with its tag and value

# Unbounded proof by k-induction over 6 steps, with the helper invariants
# asserted in the harness

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top mrs_reorder_sample_fv -f rtl/mrs_common.f -f rtl/mrs_reorder.f rtl/checkers/mrs_reorder_flow_chk.sv rtl/checkers/mrs_reorder_flow_bind.sv reorder_fifo_view.sv reorder_sample.sv
# Free the checker's picks before any optimisation, read_slang leaves them
# undriven and opt would tie them to 0
setundef -undriven -anyseq
prep -top mrs_reorder_sample_fv
# Drop the unused data bits of the queues, which the formal flow would keep
flatten
memory_map
opt -full
techmap
opt -fast

[files]
rtl
dv/formal/reorder_fifo_view.sv
dv/formal/reorder_harness.svh
dv/formal/reorder_sample.sv
