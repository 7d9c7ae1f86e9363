// Angle unit checker bind

bind mrs_angle mrs_angle_chk u_angle_chk (
    .clk(clk),
    .rst_n(rst_n),
    .seq_ang_start(seq_ang_start),
    .ang_seq_done(ang_seq_done),
    .pk_ang_valid(pk_ang_valid),
    .pk_ang_ready(pk_ang_ready),
    .pk_ang_record(pk_ang_record),
    .pk_ang_frame(pk_ang_frame),
    .ang_cw_valid(ang_cw_valid),
    .ang_cw_ready(ang_cw_ready),
    .ang_cw_record(ang_cw_record),
    .ang_cw_frame(ang_cw_frame),
    .ang_dr_gather_valid(ang_dr_gather_valid),
    .ang_dr_gather_ready(ang_dr_gather_ready),
    .ang_dr_gather(ang_dr_gather),
    .dr_ang_gather_valid(dr_ang_gather_valid),
    .dr_ang_gather(dr_ang_gather),
    .ang_seq_valid({ang_seq1_valid, ang_seq0_valid}),
    .ang_seq_ready({ang_seq1_ready, ang_seq0_ready}),
    .ang_seq0_payload({ang_seq0_first, ang_seq0_last, ang_seq0_data, ang_seq0_desc}),
    .ang_seq1_payload({ang_seq1_first, ang_seq1_last, ang_seq1_data, ang_seq1_desc}),
    .ang_seq_azimuth({
      ang_seq1_desc.job == mrs_pkg::JobAzimuth, ang_seq0_desc.job == mrs_pkg::JobAzimuth
    }),
    .route_ang_ready({route1_ang_ready, route0_ang_ready}),
    .pass_active(pass_active),
    .record_take(u_records.take),
    .record_send(u_records.send),
    .record_through(u_records.pass_through),
    .pool_reserved({g_lane[1].u_lane.u_issue.reserved_q, g_lane[0].u_lane.u_issue.reserved_q}),
    .pool_region(g_lane[0].u_lane.u_issue.region_size),
    .azimuth_start({
      g_lane[1].u_lane.u_issue.azimuth_start && !g_lane[1].u_lane.u_issue.azimuth_empty,
      g_lane[0].u_lane.u_issue.azimuth_start && !g_lane[0].u_lane.u_issue.azimuth_empty
    }),
    .channel_collision({
      g_lane[1].u_lane.u_issue.fetch_valid_f1 && g_lane[1].u_lane.u_issue.channel_write &&
          g_lane[1].u_lane.u_issue.channel_context[2:0] ==
          g_lane[1].u_lane.u_issue.fetch_info_f1.context_id[2:0],
      g_lane[0].u_lane.u_issue.fetch_valid_f1 && g_lane[0].u_lane.u_issue.channel_write &&
          g_lane[0].u_lane.u_issue.channel_context[2:0] ==
          g_lane[0].u_lane.u_issue.fetch_info_f1.context_id[2:0]
    }),
    .line_collision({
      g_lane[1].u_lane.u_spectra.line_read && g_lane[1].u_lane.u_spectra.line_valid_s5 &&
          g_lane[1].u_lane.u_spectra.info_s3.bin[1:0] ==
          g_lane[1].u_lane.u_spectra.line_info_s5.bin[1:0],
      g_lane[0].u_lane.u_spectra.line_read && g_lane[0].u_lane.u_spectra.line_valid_s5 &&
          g_lane[0].u_lane.u_spectra.info_s3.bin[1:0] ==
          g_lane[0].u_lane.u_spectra.line_info_s5.bin[1:0]
    }),
    .pool_collision({
      g_lane[1].u_lane.pool_read_grant && g_lane[1].u_lane.pool_write &&
          g_lane[1].u_lane.pool_read_addr[0] == g_lane[1].u_lane.pool_write_addr[0],
      g_lane[0].u_lane.pool_read_grant && g_lane[0].u_lane.pool_write &&
          g_lane[0].u_lane.pool_read_addr[0] == g_lane[0].u_lane.pool_write_addr[0]
    }),
    .gathers_outstanding(u_pass.outstanding_q),
    .pass_ddm(pass_band_mask != '0),
    .pass_rx_count(pass_rx_count),
    .pass_last_transmitter(pass_last_transmitter),
    .gather_transmitter(u_request.gather_transmitter_q),
    .request_push(u_request.in_valid),
    .request_ready(u_request.in_ready)
);
