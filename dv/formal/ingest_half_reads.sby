# Chirp-buffer halves read only while reading and never written during a read

# Unbounded proof by k-induction over one step, with the helper invariants
# asserted in the harness

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top mrs_ingest_half_reads_fv rtl/pkg/mrs_pkg.sv rtl/common/mrs_fifo.sv rtl/common/mrs_secded_dec.sv ram.sv rtl/ingest/mrs_ingest_buffer.sv rtl/ingest/mrs_ingest_read.sv rtl/ingest/mrs_ingest_jobs.sv rtl/sequencer/mrs_sequencer_jobs.sv rtl/sequencer/mrs_sequencer_input.sv rtl/checkers/mrs_ingest_half_read_chk.sv fifo_inv.sv read_ports.sv harness.sv
# Free the RAM read data before any optimisation, read_slang ties unassigned
# variables to x
setundef -undriven -anyseq
prep -top mrs_ingest_half_reads_fv
# Drop the unused data bits of the FIFOs, which the formal flow would keep
flatten
memory_map
opt -full
techmap
opt -fast

[files]
rtl/pkg/mrs_pkg.sv rtl/pkg/mrs_pkg.sv
rtl/common/mrs_fifo.sv rtl/common/mrs_fifo.sv
rtl/common/mrs_secded_dec.sv rtl/common/mrs_secded_dec.sv
ram.sv dv/formal/ingest_ram_free.sv
rtl/ingest/mrs_ingest_buffer.sv rtl/ingest/mrs_ingest_buffer.sv
rtl/ingest/mrs_ingest_read.sv rtl/ingest/mrs_ingest_read.sv
rtl/ingest/mrs_ingest_jobs.sv rtl/ingest/mrs_ingest_jobs.sv
rtl/sequencer/mrs_sequencer_jobs.sv rtl/sequencer/mrs_sequencer_jobs.sv
rtl/sequencer/mrs_sequencer_input.sv rtl/sequencer/mrs_sequencer_input.sv
rtl/checkers/mrs_ingest_half_read_chk.sv rtl/checkers/mrs_ingest_half_read_chk.sv
fifo_inv.sv dv/formal/ingest_fifo_inv.sv
read_ports.sv dv/formal/ingest_read_ports.sv
harness.sv dv/formal/ingest_half_reads.sv
