// NCI checker bind

bind mrs_nci mrs_nci_chk #(
    .NumPipes(NumPipes)
) u_nci_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .route_valid    (route_nci_valid),
    .route_ready    (route_nci_ready),
    .route_tag      (route_nci_tag),
    .seq_frames     (seq_frames),
    .seq_nci_frame  (seq_nci_frame),
    .cfar_read_valid(cfar_nci_read_valid),
    .cfar_read_k    (cfar_nci_read_k),
    .cfar_read_d    (cfar_nci_read_d),
    .map_writes     (nci_seq_map_writes),
    .map_write_hit  (u_map.map_write_hit),
    .map_cfar_hit   (u_map.map_cfar_hit)
);
