# Chirp-buffer halves written only while writing

# Unbounded proof by k-induction over 4 steps, with the helper invariants
# asserted in the harness

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top mrs_ingest_half_writes_fv rtl/pkg/mrs_pkg.sv rtl/common/mrs_fifo.sv rtl/common/mrs_secded_enc.sv rtl/common/mrs_secded_dec.sv ram.sv rtl/ingest/mrs_ingest_front.sv rtl/ingest/mrs_ingest_lanes.sv rtl/ingest/mrs_ingest_blank.sv rtl/ingest/mrs_ingest_buffer.sv rtl/ingest/mrs_ingest_read.sv rtl/ingest/mrs_ingest_jobs.sv rtl/ingest/mrs_ingest_input.sv rtl/ingest/mrs_ingest_events.sv rtl/ingest/mrs_ingest.sv rtl/checkers/mrs_ingest_half_write_chk.sv harness.sv
# Free the RAM read data before any optimisation, read_slang ties unassigned
# variables to x
setundef -undriven -anyseq
prep -top mrs_ingest_half_writes_fv
# Drop the unused data bits of the FIFOs, which the formal flow would keep
flatten
memory_map
opt -full
techmap
opt -fast

[files]
rtl/pkg/mrs_pkg.sv rtl/pkg/mrs_pkg.sv
rtl/common/mrs_fifo.sv rtl/common/mrs_fifo.sv
rtl/common/mrs_secded_enc.sv rtl/common/mrs_secded_enc.sv
rtl/common/mrs_secded_dec.sv rtl/common/mrs_secded_dec.sv
ram.sv dv/formal/ingest_ram_free.sv
rtl/ingest/mrs_ingest_front.sv rtl/ingest/mrs_ingest_front.sv
rtl/ingest/mrs_ingest_lanes.sv rtl/ingest/mrs_ingest_lanes.sv
rtl/ingest/mrs_ingest_blank.sv rtl/ingest/mrs_ingest_blank.sv
rtl/ingest/mrs_ingest_buffer.sv rtl/ingest/mrs_ingest_buffer.sv
rtl/ingest/mrs_ingest_read.sv rtl/ingest/mrs_ingest_read.sv
rtl/ingest/mrs_ingest_jobs.sv rtl/ingest/mrs_ingest_jobs.sv
rtl/ingest/mrs_ingest_input.sv rtl/ingest/mrs_ingest_input.sv
rtl/ingest/mrs_ingest_events.sv rtl/ingest/mrs_ingest_events.sv
rtl/ingest/mrs_ingest.sv rtl/ingest/mrs_ingest.sv
rtl/checkers/mrs_ingest_half_write_chk.sv rtl/checkers/mrs_ingest_half_write_chk.sv
harness.sv dv/formal/ingest_half_writes.sv
