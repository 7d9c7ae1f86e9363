// Sample flow checker bind for the FFT

bind mrs_fft mrs_fft_flow_chk #(
    .Latency   (Latency),
    .LogMaxSize(LogMaxSize),
    .FillWidth  (FillWidth),
    .DescEntries(DescEntries)
) u_fft_flow_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ro_fft_advance(ro_fft_advance),
    .seq_fft_tag   (seq_fft_tag),
    .fft_ro_tag    (fft_ro_tag),
    .seq_fft_desc  (seq_fft_desc),
    .fft_ro_desc   (fft_ro_desc),
    .fill_count    (fill_q),
    .desc_push     (desc_push),
    .desc_pop      (desc_pop),
    .desc_out_valid(desc_out_valid),
    .desc_level    (desc_level)
);
