// Sample flow checker bind for the reorder

// Count as many open transforms as the region store holds, because a
// 4,096-point range region can hold hundreds of short regions behind it
bind mrs_reorder mrs_reorder_flow_chk #(
    .LogMaxSize(LogMaxSize),
    .OpenWidth ($clog2(RegionDepth + 2) > 8 ? $clog2(RegionDepth + 2) : 8)
) u_reorder_flow_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ro_fft_advance(ro_fft_advance),
    .fft_ro_tag    (fft_ro_tag),
    .fft_ro_desc   (fft_ro_desc),
    .ro_sink_tag   (ro_sink_tag),
    .scaled_valid  (u_write.scaled_valid_s3),
    .scaled_sample (u_write.scaled_s3),
    .ro_sink_valid (ro_sink_valid),
    .ro_sink_ready (ro_sink_ready),
    .ro_sink_sample(ro_sink_sample),
    .host_ro_inject(host_ro_inject)
);
