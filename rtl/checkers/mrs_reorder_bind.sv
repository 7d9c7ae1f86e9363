// Reorder checker bind

bind mrs_reorder mrs_reorder_chk #(
    .RingPtrWidth(RingPtrWidth),
    .Entries     (Entries)
) u_reorder_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .xform_start    (ro_fft_advance && fft_ro_tag.valid && fft_ro_tag.first),
    .xform_size     (fft_ro_tag.size),
    .xform_job      (fft_ro_desc.job),
    .xform_bin_start(fft_ro_desc.bin_start),
    .xform_bin_count(fft_ro_desc.bin_count),
    .xform_channel  (fft_ro_desc.channel),
    .xform_index    (fft_ro_desc.index),
    .ro_sink_valid  (ro_sink_valid),
    .ro_sink_ready  (ro_sink_ready),
    .ro_sink_sample (ro_sink_sample),
    .ro_sink_tag    (ro_sink_tag),
    .skid_push      (u_write.skid_in_valid),
    .skid_ready     (u_write.skid_in_ready),
    .prep_push      (u_read.p2_valid),
    .prep_ready     (u_read.prep_in_ready),
    .row_push       (u_read.valid_s4),
    .row_ready      (u_read.out_in_ready),
    .desc_push      (u_desc.read_s2),
    .desc_ready     (u_desc.out_in_ready),
    .write_fire     (u_write.write_fire),
    .write_addr_low (u_write.skid_out_pair.addr_low),
    .write_addr_high(u_write.skid_out_pair.addr_high),
    .free_ptr       (read_write_free_ptr),
    .phase          (phase_q),
    .ring_en        (u_ring.cmd_en_q),
    .ring_we        (u_ring.cmd_we_q)
);
