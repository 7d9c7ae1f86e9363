# Every accepted sample leaves the FFT once, with its tag, after the latency,
# and every valid first sample pushes and pops one descriptor

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top mrs_fft_flow_fv -f rtl/mrs_common.f -f rtl/mrs_fft.f rtl/checkers/mrs_fft_flow_chk.sv rtl/checkers/mrs_fft_flow_bind.sv fft_flow.sv
prep -top mrs_fft_flow_fv

# The descriptor properties and their helpers are proved by fft_flow_desc
chformal -assert -remove c:*a_flow_desc_* c:*a_flow_slot_desc c:*a_flow_first_own c:*a_flow_track_age

[files]
rtl
dv/formal/fft_flow.sv
