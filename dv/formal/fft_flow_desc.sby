# Every output descriptor belongs to the transform of its first sample

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top mrs_fft_flow_fv -f rtl/mrs_common.f -f rtl/mrs_fft.f rtl/checkers/mrs_fft_flow_chk.sv rtl/checkers/mrs_fft_flow_bind.sv fft_flow.sv
prep -top mrs_fft_flow_fv

# Cut the sample pipeline at its last stage, fft_flow proves where first
# samples leave it and the assumptions below keep to that
flatten
cutpoint w:u_fft.final_tag
opt_clean

# Take the push, pop and spacing properties that fft_flow proves as given and
# leave its slot properties to it
chformal -assert2assume c:*a_flow_first_in c:*a_flow_first_out c:*a_flow_first_apart
chformal -assert -remove c:*a_flow_slot_tag c:*a_flow_fill_ahead

[files]
rtl
dv/formal/fft_flow.sv
