// Checker bind for the FFT

bind mrs_fft mrs_fft_chk #(
    .Latency    (Latency),
    .FifoEntries(DescEntries),
    .LogMaxSize (LogMaxSize)
) u_fft_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ro_fft_advance(ro_fft_advance),
    .seq_fft_tag   (seq_fft_tag),
    .fft_ro_tag    (fft_ro_tag),
    .desc_push     (desc_push),
    .desc_in_ready (desc_in_ready),
    .desc_pop      (desc_pop),
    .desc_out_valid(desc_out_valid),
    .desc_level    (desc_level)
);
