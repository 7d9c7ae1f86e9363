// Sample flow checker bind for the FFT

bind mrs_fft mrs_fft_flow_chk #(
    .Latency    (Latency),
    .LogMaxSize (LogMaxSize),
    .FillWidth  (FillWidth),
    .DescEntries(DescEntries)
) u_fft_flow_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ro_fft_advance      (ro_fft_advance),
    .seq_fft_tag         (seq_fft_tag),
    .fft_ro_tag          (fft_ro_tag),
    .seq_fft_desc        (seq_fft_desc),
    .fft_ro_desc         (fft_ro_desc),
    .fill_count          (fill_q),
    .desc_push           (desc_push),
    .desc_pop            (desc_pop),
    .desc_out_valid      (desc_out_valid),
    .desc_level          (desc_level),
    .desc_ram_count      (u_desc_fifo.ram_count_q),
    .desc_ram_empty      (u_desc_fifo.ram_empty_q),
    .desc_full           (u_desc_fifo.full_q),
    .desc_write_addr     (u_desc_fifo.write_addr_q),
    .desc_read_addr      (u_desc_fifo.read_addr_q),
    .desc_read_pending   (u_desc_fifo.read_pending_s1),
    .desc_stage_level    (u_desc_fifo.stage_level),
    .desc_stage_empty    (u_desc_fifo.u_stage.empty_q),
    .desc_stage_full     (u_desc_fifo.u_stage.full_q),
    .desc_stage_write_ptr(u_desc_fifo.u_stage.write_ptr),
    .desc_stage_read_ptr (u_desc_fifo.u_stage.read_ptr),
    .desc_stage_mem      (u_desc_fifo.u_stage.mem),
    .desc_ram_mem        (u_desc_fifo.u_ram.g_flop.mem),
    .desc_ram_rdata      (u_desc_fifo.ram_rdata),
    .desc_in_s0          (in_desc_s0),
    .desc_out_q          (out_desc_q)
);
