// NCI checker bind

bind mrs_nci mrs_nci_chk #(
    .NumPipes(NumPipes)
) u_nci_chk (
    .clk(clk),
    .rst_n(rst_n),
    .route_valid(route_nci_valid),
    .route_ready(route_nci_ready),
    .route_tag(route_nci_tag),
    .seq_frames(seq_frames),
    .seq_nci_frame(seq_nci_frame),
    .cfar_read_valid(cfar_nci_read_valid),
    .cfar_read_k(cfar_nci_read_k),
    .cfar_read_d(cfar_nci_read_d),
    .map_writes(nci_seq_map_writes),
    .map_write_hit(u_map.map_write_hit),
    .map_cfar_hit(u_map.map_cfar_hit),
    .tdm_convert({g_lane[1].u_lane.tdm_convert_s4, g_lane[0].u_lane.tdm_convert_s4}),
    .fold_convert({g_lane[1].u_lane.fold_lane_valid, g_lane[0].u_lane.fold_lane_valid}),
    .fold_rotation({g_lane[1].u_lane.fold_lane_rotation, g_lane[0].u_lane.fold_lane_rotation}),
    .fold_write({g_lane[1].u_lane.u_fold.lane_fold_valid, g_lane[0].u_lane.u_fold.lane_fold_valid}),
    .fold_bin_done({g_lane[1].u_lane.u_fold.bin_done, g_lane[0].u_lane.u_fold.bin_done}),
    .fold_write_slot({g_lane[1].u_lane.u_fold.write_slot_q, g_lane[0].u_lane.u_fold.write_slot_q}),
    .fold_slot_full({g_lane[1].u_lane.u_fold.slot_full_q, g_lane[0].u_lane.u_fold.slot_full_q}),
    .fold_slot({g_lane[1].u_lane.u_fold.fold_slot_q, g_lane[0].u_lane.u_fold.fold_slot_q}),
    .fold_read({g_lane[1].u_lane.u_fold.read_s0, g_lane[0].u_lane.u_fold.read_s0}),
    .fold_start({g_lane[1].u_lane.u_fold.fold_start, g_lane[0].u_lane.u_fold.fold_start}),
    .fold_end({g_lane[1].u_lane.u_fold.fold_end_s0, g_lane[0].u_lane.u_fold.fold_end_s0}),
    .fold_read_addr({g_lane[1].u_lane.u_fold.read_addr_s0, g_lane[0].u_lane.u_fold.read_addr_s0}),
    .fold_log_folded({
      g_lane[1].u_lane.u_fold.fold_info.log_folded, g_lane[0].u_lane.u_fold.fold_info.log_folded
    }),
    .fold_last_band({
      g_lane[1].u_lane.u_fold.fold_info.last_band, g_lane[0].u_lane.u_fold.fold_info.last_band
    }),
    .fold_score_ready({
      g_lane[1].u_lane.u_fold.score_ready_s4, g_lane[0].u_lane.u_fold.score_ready_s4
    }),
    .fold_sums({g_lane[1].u_lane.u_fold.sum_s4, g_lane[0].u_lane.u_fold.sum_s4})
);
