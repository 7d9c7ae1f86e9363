// CFAR checker bind

bind mrs_cfar mrs_cfar_chk #(
    .MaxTrain     (MaxTrain),
    .RankWidth    (RankWidth),
    .OutDepth     (OutDepth),
    .OutLevelWidth(OutLevelWidth)
) u_cfar_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_cfar_start     (seq_cfar_start),
    .idle               (state_q == CtrlIdle),
    .scanning           (state_q == CtrlScan),
    .doppler_done       (state_q == CtrlScan && pass_doppler_q && !scan_busy && !flags_busy),
    .pass_doppler       (pass_doppler_q),
    .key_last           (key_last_q),
    .bin_last           (bin_last_q),
    .cfar_nci_read_valid(cfar_nci_read_valid),
    .cfar_nci_read_k    (cfar_nci_read_k),
    .cfar_nci_read_d    (cfar_nci_read_d),
    .cfar_pk_valid      (cfar_pk_valid),
    .cfar_pk_ready      (cfar_pk_ready),
    .cfar_pk_cell       (cfar_pk_cell),
    .cfar_seq_done      (cfar_seq_done),
    .out_push           (push && !pass_doppler_q),
    .out_in_ready       (out_in_ready),
    .out_level          (out_level),
    .flags_write        (u_flags.write_q),
    .flags_read         (flags_read),
    .flags_cells        (u_flags.cell_q),
    .window_shift       (shift_s2),
    .valid_s0           (valid_s0),
    .right_mask_s0      (right_mask_s0),
    .left_mask_s0       (left_mask_s0),
    .rank_s0            (rank_s0),
    .occupied_s0        (meta_s0.occupied),
    .launch             (launch)
);
