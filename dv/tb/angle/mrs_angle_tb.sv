// Angle unit testbench harness

module mrs_angle_tb
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxAzimuth = LogMaxAzimuthSize
) (
    input logic clk,
    input logic rst_n,

    // Profile, one set for every slot except the enables
    input logic [NumFrameSlots-1:0] frame_post_enable,
    input logic [NumFrameSlots-1:0] frame_angle_enable,
    input logic [NumFrameSlots-1:0] frame_ddm_enable,
    input logic [3:0] prof_log_loops,
    input logic [4:0] prof_rx_count,
    input logic [TxSlotWidth-1:0] prof_tx_slots,
    input logic [ChannelWidth-1:0] prof_channels,
    input logic [BinWidth-1:0] prof_bin_start,
    input logic [BinCountWidth-1:0] prof_bin_count,
    input logic [AxiAddrWidth-BaseAlignBits-1:0] prof_cube_base,
    input logic [PhaseStepWidth-1:0] prof_phase_step,
    input logic [SizeCodeWidth-1:0] prof_log_azimuth,
    input logic [SizeCodeWidth-1:0] prof_log_elevation,
    input logic [2*NumStages-1:0] prof_azimuth_schedule,
    input logic [2*NumStages-1:0] prof_elevation_schedule,
    input logic [OutShiftWidth-1:0] prof_azimuth_out_shift,
    input logic [OutShiftWidth-1:0] prof_elevation_out_shift,
    input logic [1:0] prof_calibration_bank,
    input logic [1:0] prof_array_map_bank,
    input logic [DdmLogBandsWidth-1:0] prof_ddm_log_bands,
    input logic [DdmTxWidth-1:0] prof_ddm_tx_count,
    input logic [DdmMaxTx*DdmBandWidth-1:0] prof_ddm_bands,

    // Pass control
    input logic seq_ang_start,
    input logic [FrameIdWidth-1:0] seq_ang_frame,
    input logic seq_ang_abort,
    output logic ang_seq_done,

    // Records in and out
    input logic pk_ang_valid,
    output logic pk_ang_ready,
    input logic [RecordWidth-1:0] pk_ang_record,
    input logic [FrameIdWidth-1:0] pk_ang_frame,
    input logic pk_seq_done,
    output logic ang_cw_valid,
    input logic ang_cw_ready,
    output logic [RecordWidth-1:0] ang_cw_record,
    output logic [FrameIdWidth-1:0] ang_cw_frame,

    // Gathers
    output logic gather_valid,
    input logic gather_ready,
    output logic [AxiAddrWidth-1:0] gather_addr,
    output logic [ChannelWidth-1:0] gather_beats,
    output logic [2:0] gather_lane,
    output logic [FrameIdWidth-1:0] gather_frame,
    output logic [GatherTagWidth-1:0] gather_tag,
    input logic beat_valid,
    input sample_word_t beat_i,
    input sample_word_t beat_q,
    input logic beat_error,
    input logic beat_last,
    input logic [GatherTagWidth-1:0] beat_tag,

    // Transform inputs of pipeline 0 and 1
    output logic [1:0] seq_valid,
    input logic [1:0] seq_ready,
    output sample_word_t seq0_i,
    output sample_word_t seq0_q,
    output sample_word_t seq1_i,
    output sample_word_t seq1_q,
    output logic [1:0] seq_first,
    output logic [1:0] seq_last,
    output logic [$bits(xform_desc_t)-1:0] seq0_desc,
    output logic [$bits(xform_desc_t)-1:0] seq1_desc,

    // Transform outputs of pipeline 0 and 1
    input logic [1:0] route_valid,
    output logic [1:0] route_ready,
    input sample_word_t route0_i,
    input sample_word_t route0_q,
    input sample_word_t route1_i,
    input sample_word_t route1_q,
    input logic [$bits(xform_tag_t)-1:0] route0_tag,
    input logic [$bits(xform_tag_t)-1:0] route1_tag,

    // Table reads
    output logic table_valid,
    output logic table_map,
    output logic [1:0] table_bank,
    output logic [ChannelWidth-1:0] table_channel,
    input logic [ApbDataWidth-1:0] table_calibration,
    input logic [ApbDataWidth-1:0] table_array_map,

    output logic [31:0] cycle_count,
    output logic [31:0] log_max_azimuth
);

  frame_desc_t [NumFrameSlots-1:0] seq_frames;
  gather_req_t gather;
  gather_beat_t beat;
  sample_t seq0_data;
  sample_t seq1_data;
  xform_desc_t seq0_desc_s;
  xform_desc_t seq1_desc_s;

  // Fill every slot from the one profile, the DDM mode is set per slot
  always_comb begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      seq_frames[slot] = '0;
      seq_frames[slot].post_enable = frame_post_enable[slot];
      seq_frames[slot].angle_enable = frame_angle_enable[slot];
      seq_frames[slot].log_loops = prof_log_loops;
      seq_frames[slot].rx_count = prof_rx_count;
      seq_frames[slot].tx_slots = prof_tx_slots;
      seq_frames[slot].channel_count = prof_channels;
      seq_frames[slot].bin_start = prof_bin_start;
      seq_frames[slot].bin_count = prof_bin_count;
      seq_frames[slot].doppler_cube_base = prof_cube_base;
      seq_frames[slot].phase_step = prof_phase_step;
      seq_frames[slot].azimuth_size = prof_log_azimuth;
      seq_frames[slot].elevation_size = prof_log_elevation;
      seq_frames[slot].azimuth_schedule = prof_azimuth_schedule;
      seq_frames[slot].elevation_schedule = prof_elevation_schedule;
      seq_frames[slot].azimuth_out_shift = prof_azimuth_out_shift;
      seq_frames[slot].elevation_out_shift = prof_elevation_out_shift;
      seq_frames[slot].calibration_bank = prof_calibration_bank;
      seq_frames[slot].array_map_bank = prof_array_map_bank;
      seq_frames[slot].ddm = '{
          enable: frame_ddm_enable[slot],
          log_bands: prof_ddm_log_bands,
          tx_count: prof_ddm_tx_count,
          bands: prof_ddm_bands
      };
    end
  end

  assign beat = '{
          data: '{i: beat_i, q: beat_q},
          error: beat_error,
          last: beat_last,
          tag: beat_tag
      };

  assign log_max_azimuth = LogMaxAzimuth;

  mrs_angle #(
      .LogMaxAzimuth(LogMaxAzimuth)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_frames            (seq_frames),
      .seq_ang_start         (seq_ang_start),
      .seq_ang_frame         (seq_ang_frame),
      .seq_ang_abort         (seq_ang_abort),
      .ang_seq_done          (ang_seq_done),
      .pk_ang_valid          (pk_ang_valid),
      .pk_ang_ready          (pk_ang_ready),
      .pk_ang_record         (pk_ang_record),
      .pk_ang_frame          (pk_ang_frame),
      .pk_seq_done           (pk_seq_done),
      .ang_cw_valid          (ang_cw_valid),
      .ang_cw_ready          (ang_cw_ready),
      .ang_cw_record         (ang_cw_record),
      .ang_cw_frame          (ang_cw_frame),
      .ang_dr_gather_valid   (gather_valid),
      .ang_dr_gather_ready   (gather_ready),
      .ang_dr_gather         (gather),
      .dr_ang_gather_valid   (beat_valid),
      .dr_ang_gather         (beat),
      .ang_seq0_valid        (seq_valid[0]),
      .ang_seq0_ready        (seq_ready[0]),
      .ang_seq0_data         (seq0_data),
      .ang_seq0_first        (seq_first[0]),
      .ang_seq0_last         (seq_last[0]),
      .ang_seq0_desc         (seq0_desc_s),
      .ang_seq1_valid        (seq_valid[1]),
      .ang_seq1_ready        (seq_ready[1]),
      .ang_seq1_data         (seq1_data),
      .ang_seq1_first        (seq_first[1]),
      .ang_seq1_last         (seq_last[1]),
      .ang_seq1_desc         (seq1_desc_s),
      .route0_ang_valid      (route_valid[0]),
      .route0_ang_ready      (route_ready[0]),
      .route0_ang_sample     ('{i: route0_i, q: route0_q}),
      .route0_ang_tag        (route0_tag),
      .route1_ang_valid      (route_valid[1]),
      .route1_ang_ready      (route_ready[1]),
      .route1_ang_sample     ('{i: route1_i, q: route1_q}),
      .route1_ang_tag        (route1_tag),
      .ang_host_table_valid  (table_valid),
      .ang_host_table_map    (table_map),
      .ang_host_table_bank   (table_bank),
      .ang_host_table_channel(table_channel),
      .host_ang_calibration  (table_calibration),
      .host_ang_array_map    (table_array_map)
  );

  assign gather_addr = gather.addr;
  assign gather_beats = gather.beats;
  assign gather_lane = gather.lane;
  assign gather_frame = gather.frame;
  assign gather_tag = gather.tag;
  assign seq0_i = seq0_data.i;
  assign seq0_q = seq0_data.q;
  assign seq1_i = seq1_data.i;
  assign seq1_q = seq1_data.q;
  assign seq0_desc = seq0_desc_s;
  assign seq1_desc = seq1_desc_s;

  // Count cycles for the throughput figure
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 32'd1;
    end
  end

endmodule
