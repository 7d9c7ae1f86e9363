// Angle unit

module mrs_angle
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxAzimuth = mrs_pkg::LogMaxAzimuthSize
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  frame_desc_t  [NumFrameSlots-1:0] seq_frames,
    input  logic                             seq_ang_start,
    input  logic         [ FrameIdWidth-1:0] seq_ang_frame,
    input  logic                             seq_ang_abort,
    output logic                             ang_seq_done,
    input  logic                             pk_ang_valid,
    output logic                             pk_ang_ready,
    input  logic         [  RecordWidth-1:0] pk_ang_record,
    input  logic         [ FrameIdWidth-1:0] pk_ang_frame,
    input  logic                             pk_seq_done,
    output logic                             ang_cw_valid,
    input  logic                             ang_cw_ready,
    output logic         [  RecordWidth-1:0] ang_cw_record,
    output logic         [ FrameIdWidth-1:0] ang_cw_frame,
    output logic                             ang_dr_gather_valid,
    input  logic                             ang_dr_gather_ready,
    output gather_req_t                      ang_dr_gather,
    input  logic                             dr_ang_gather_valid,
    input  gather_beat_t                     dr_ang_gather,
    output logic                             ang_seq0_valid,
    input  logic                             ang_seq0_ready,
    output sample_t                          ang_seq0_data,
    output logic                             ang_seq0_first,
    output logic                             ang_seq0_last,
    output xform_desc_t                      ang_seq0_desc,
    output logic                             ang_seq1_valid,
    input  logic                             ang_seq1_ready,
    output sample_t                          ang_seq1_data,
    output logic                             ang_seq1_first,
    output logic                             ang_seq1_last,
    output xform_desc_t                      ang_seq1_desc,
    input  logic                             route0_ang_valid,
    output logic                             route0_ang_ready,
    input  sample_t                          route0_ang_sample,
    input  xform_tag_t                       route0_ang_tag,
    input  logic                             route1_ang_valid,
    output logic                             route1_ang_ready,
    input  sample_t                          route1_ang_sample,
    input  xform_tag_t                       route1_ang_tag,
    output logic                             ang_host_table_valid,
    output logic                             ang_host_table_map,
    output logic         [              1:0] ang_host_table_bank,
    output logic         [ ChannelWidth-1:0] ang_host_table_channel,
    input  logic         [ ApbDataWidth-1:0] host_ang_calibration,
    input  logic         [ ApbDataWidth-1:0] host_ang_array_map
);

  localparam int unsigned NumPipelines = 2;
  localparam int unsigned NumContexts = 32;
  localparam int unsigned ContextWidth = $clog2(NumContexts);
  localparam int unsigned NumRows = 1 << ElevationRowWidth;
  localparam int unsigned GridAddrWidth = ReorderAddrWidth - 1;
  localparam int unsigned BaseWidth = 64;

  // The power line takes four banks of at least two bins
  localparam bit AzimuthValid = LogMaxAzimuth >= LogMinFftSize &&
      LogMaxAzimuth <= mrs_pkg::LogMaxAzimuthSize;

  if (!AzimuthValid) begin : g_azimuth_check
    $error(
        "mrs_angle: LogMaxAzimuth %0d is not from %0d to %0d",
        LogMaxAzimuth,
        LogMinFftSize,
        mrs_pkg::LogMaxAzimuthSize
    );
  end

  logic pass_active;
  logic pass_abort;
  logic pass_halt;
  logic [FrameIdWidth-1:0] pass_frame;
  logic [3:0] pass_log_loops;
  logic [3:0] pass_log_folded;
  logic [ChannelWidth-1:0] pass_channels;
  logic [ChannelWidth-1:0] pass_virtual_channels;
  logic [4:0] pass_rx_count;
  logic [BinWidth-1:0] pass_bin_start;
  logic [AxiAddrWidth-BaseAlignBits-1:0] pass_cube_base;
  logic [PhaseStepWidth-1:0] pass_phase_step;
  size_code_t pass_log_azimuth;
  size_code_t pass_log_elevation;
  logic [FftShiftWidth-1:0] pass_azimuth_fft_shift;
  logic [FftShiftWidth-1:0] pass_elevation_fft_shift;
  logic [OutShiftWidth-1:0] pass_azimuth_out_shift;
  logic [OutShiftWidth-1:0] pass_elevation_out_shift;
  logic [1:0] pass_calibration_bank;
  logic [1:0] pass_array_map_bank;
  logic [DdmBandWidth-1:0] pass_band_mask;
  logic [DdmTxWidth-1:0] pass_last_transmitter;
  logic [DdmMaxTx-1:0][DdmBandWidth-1:0] pass_bands;
  logic [NumFrameSlots-1:0] frame_post_enable;
  logic [NumFrameSlots-1:0] frame_angle_enable;
  logic records_sent;
  // The gathers read the bins and the rotation of the record
  /* verilator lint_off UNUSEDSIGNAL */
  detection_record_t pk_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tables_ready;
  logic calibration_write;
  logic [ChannelWidth-1:0] calibration_channel;
  sample_t calibration_value;
  logic grid_write;
  logic [GridAddrWidth-1:0] grid_addr;
  logic [ChannelWidth:0] grid_data;
  logic [NumRows-1:0] rows_populated;
  logic [ElevationRowWidth:0] rows_count;
  logic [ElevationRowWidth-1:0] rows_first;
  logic [ElevationRowWidth-1:0] rows_last;
  logic [NumRows-1:0][ElevationRowWidth-1:0] rows_rank;
  logic [NumRows-1:0][ElevationRowWidth-1:0] rows_number;
  logic request_valid;
  logic request_ready;
  logic [GatherTagWidth-1:0] request_tag;
  logic request_busy;
  logic delta_write;
  logic [GatherTagWidth-1:0] delta_tag;
  logic [PhaseStepWidth-1:0] delta;
  logic intake_valid;
  logic [GatherTagWidth-1:0] intake_tag;
  logic [ChannelWidth-1:0] intake_channel;
  sample_t intake_sample;
  logic intake_error;
  logic intake_last;
  logic intake_busy;
  logic [IndexWidth-1:0] take_index;
  logic [NumPipelines-1:0] lane_take_valid;
  logic [NumPipelines-1:0] lane_take_ready;
  logic [NumPipelines-1:0][ContextWidth-1:0] lane_take_context;
  logic [NumPipelines-1:0] lane_beat_valid;
  logic [NumPipelines-1:0] lane_record_valid;
  detection_record_t [NumPipelines-1:0] lane_record;
  logic [NumPipelines-1:0] lane_record_take;
  logic [NumPipelines-1:0] lane_idle;
  logic [NumPipelines-1:0] lane_seq_valid;
  logic [NumPipelines-1:0] lane_seq_ready;
  sample_t lane_seq_data[NumPipelines];
  logic [NumPipelines-1:0] lane_seq_first;
  logic [NumPipelines-1:0] lane_seq_last;
  xform_desc_t lane_seq_desc[NumPipelines];
  logic [NumPipelines-1:0] lane_route_valid;
  logic [NumPipelines-1:0] lane_route_ready;
  sample_t lane_route_sample[NumPipelines];
  xform_tag_t lane_route_tag[NumPipelines];

  // Run the pass and latch its profile
  mrs_angle_pass u_pass (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_frames              (seq_frames),
      .seq_ang_start           (seq_ang_start),
      .seq_ang_frame           (seq_ang_frame),
      .seq_ang_abort           (seq_ang_abort),
      .ang_seq_done            (ang_seq_done),
      .pk_seq_done             (pk_seq_done),
      .pass_active             (pass_active),
      .pass_abort              (pass_abort),
      .pass_halt               (pass_halt),
      .pass_frame              (pass_frame),
      .pass_log_loops          (pass_log_loops),
      .pass_log_folded         (pass_log_folded),
      .pass_channels           (pass_channels),
      .pass_virtual_channels   (pass_virtual_channels),
      .pass_rx_count           (pass_rx_count),
      .pass_bin_start          (pass_bin_start),
      .pass_cube_base          (pass_cube_base),
      .pass_phase_step         (pass_phase_step),
      .pass_log_azimuth        (pass_log_azimuth),
      .pass_log_elevation      (pass_log_elevation),
      .pass_azimuth_fft_shift  (pass_azimuth_fft_shift),
      .pass_elevation_fft_shift(pass_elevation_fft_shift),
      .pass_azimuth_out_shift  (pass_azimuth_out_shift),
      .pass_elevation_out_shift(pass_elevation_out_shift),
      .pass_calibration_bank   (pass_calibration_bank),
      .pass_array_map_bank     (pass_array_map_bank),
      .pass_band_mask          (pass_band_mask),
      .pass_last_transmitter   (pass_last_transmitter),
      .pass_bands              (pass_bands),
      .records_sent            (records_sent),
      .ang_cw_valid            (ang_cw_valid),
      .tables_ready            (tables_ready),
      .request_busy            (request_busy),
      .intake_busy             (intake_busy),
      .lane_idle               (lane_idle),
      .ang_dr_gather_valid     (ang_dr_gather_valid),
      .ang_dr_gather_ready     (ang_dr_gather_ready),
      .dr_ang_gather_valid     (dr_ang_gather_valid),
      .dr_ang_gather_last      (dr_ang_gather.last)
  );

  // Build the tables of the pass
  mrs_angle_tables u_tables (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pass_start            (seq_ang_start),
      .pass_calibration_bank (pass_calibration_bank),
      .pass_array_map_bank   (pass_array_map_bank),
      .pass_log_azimuth      (pass_log_azimuth),
      .pass_channels         (pass_virtual_channels),
      .ang_host_table_valid  (ang_host_table_valid),
      .ang_host_table_map    (ang_host_table_map),
      .ang_host_table_bank   (ang_host_table_bank),
      .ang_host_table_channel(ang_host_table_channel),
      .host_ang_calibration  (host_ang_calibration),
      .host_ang_array_map    (host_ang_array_map),
      .calibration_write     (calibration_write),
      .calibration_channel   (calibration_channel),
      .calibration_value     (calibration_value),
      .grid_write            (grid_write),
      .grid_addr             (grid_addr),
      .grid_data             (grid_data),
      .rows_populated        (rows_populated),
      .rows_count            (rows_count),
      .rows_first            (rows_first),
      .rows_last             (rows_last),
      .rows_rank             (rows_rank),
      .rows_number           (rows_number),
      .tables_ready          (tables_ready)
  );

  // Split the angle flags of the frame slots
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_slot
    assign frame_post_enable[slot]  = seq_frames[slot].post_enable;
    assign frame_angle_enable[slot] = seq_frames[slot].angle_enable;
  end

  // Take, hand out and send the records
  mrs_angle_records u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_ang_start     (seq_ang_start),
      .frame_post_enable (frame_post_enable),
      .frame_angle_enable(frame_angle_enable),
      .pass_active       (pass_active),
      .pass_abort        (pass_abort),
      .pass_halt         (pass_halt),
      .pass_frame        (pass_frame),
      .tables_ready      (tables_ready),
      .pk_ang_valid      (pk_ang_valid),
      .pk_ang_ready      (pk_ang_ready),
      .pk_ang_record     (pk_ang_record),
      .pk_ang_frame      (pk_ang_frame),
      .request_valid     (request_valid),
      .request_ready     (request_ready),
      .request_tag       (request_tag),
      .lane_take_ready   (lane_take_ready),
      .lane_take_context (lane_take_context),
      .lane_take_valid   (lane_take_valid),
      .take_index        (take_index),
      .intake_valid      (intake_valid),
      .intake_lane       (intake_tag[GatherTagWidth-1]),
      .lane_beat_valid   (lane_beat_valid),
      .lane_record_valid (lane_record_valid),
      .lane_record       (lane_record),
      .lane_record_take  (lane_record_take),
      .route_ready       (lane_route_ready),
      .ang_cw_valid      (ang_cw_valid),
      .ang_cw_ready      (ang_cw_ready),
      .ang_cw_record     (ang_cw_record),
      .ang_cw_frame      (ang_cw_frame),
      .records_sent      (records_sent)
  );

  // Request the gathers, T per detection in a DDM frame
  assign pk_record = pk_ang_record;

  mrs_angle_request u_request (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pass_frame           (pass_frame),
      .pass_log_loops       (pass_log_loops),
      .pass_log_folded      (pass_log_folded),
      .pass_channels        (pass_channels),
      .pass_bin_start       (pass_bin_start),
      .pass_cube_base       (pass_cube_base),
      .pass_phase_step      (pass_phase_step),
      .pass_band_mask       (pass_band_mask),
      .pass_last_transmitter(pass_last_transmitter),
      .pass_bands           (pass_bands),
      .pass_abort           (pass_halt),
      .in_valid             (request_valid),
      .in_ready             (request_ready),
      .in_range             (pk_record.range),
      .in_doppler           (pk_record.doppler),
      .in_rotation          (pk_record.rotation),
      .in_tag               (request_tag),
      .ang_dr_gather_valid  (ang_dr_gather_valid),
      .ang_dr_gather_ready  (ang_dr_gather_ready),
      .ang_dr_gather        (ang_dr_gather),
      .out_delta_write      (delta_write),
      .out_delta_tag        (delta_tag),
      .out_delta            (delta),
      .out_busy             (request_busy)
  );

  // Rotate and calibrate the gathered channels
  mrs_angle_intake u_intake (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_start         (seq_ang_start),
      .pass_rx_count      (pass_rx_count),
      .pass_channels      (pass_virtual_channels),
      .delta_write        (delta_write),
      .delta_tag          (delta_tag),
      .delta              (delta),
      .table_write        (calibration_write),
      .table_channel      (calibration_channel),
      .table_calibration  (calibration_value),
      .dr_ang_gather_valid(dr_ang_gather_valid),
      .dr_ang_gather      (dr_ang_gather),
      .out_valid          (intake_valid),
      .out_tag            (intake_tag),
      .out_channel        (intake_channel),
      .out_sample         (intake_sample),
      .out_error          (intake_error),
      .out_last           (intake_last),
      .out_busy           (intake_busy)
  );

  // Run detection i on pipeline i mod 2
  for (genvar lane = 0; lane < NumPipelines; lane++) begin : g_lane
    mrs_angle_lane #(
        .LogMaxAzimuth(LogMaxAzimuth)
    ) u_lane (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .pass_start              (seq_ang_start),
        .pass_active             (pass_active),
        .pass_abort              (pass_halt),
        .pass_frame              (pass_frame),
        .pass_log_azimuth        (pass_log_azimuth),
        .pass_log_elevation      (pass_log_elevation),
        .pass_azimuth_fft_shift  (pass_azimuth_fft_shift),
        .pass_elevation_fft_shift(pass_elevation_fft_shift),
        .pass_azimuth_out_shift  (pass_azimuth_out_shift),
        .pass_elevation_out_shift(pass_elevation_out_shift),
        .rows_populated          (rows_populated),
        .rows_count              (rows_count),
        .rows_first              (rows_first),
        .rows_last               (rows_last),
        .rows_rank               (rows_rank),
        .rows_number             (rows_number),
        .grid_write              (grid_write),
        .grid_addr               (grid_addr),
        .grid_data               (grid_data),
        .take_ready              (lane_take_ready[lane]),
        .take_valid              (lane_take_valid[lane]),
        .take_base               (pk_ang_record[BaseWidth-1:0]),
        .take_rotation           (pk_record.rotation),
        .take_index              (take_index),
        .take_context            (lane_take_context[lane]),
        .beat_valid              (lane_beat_valid[lane]),
        .beat_context            (intake_tag[ContextWidth-1:0]),
        .beat_channel            (intake_channel),
        .beat_sample             (intake_sample),
        .beat_error              (intake_error),
        .beat_last               (intake_last),
        .ang_seq_valid           (lane_seq_valid[lane]),
        .ang_seq_ready           (lane_seq_ready[lane]),
        .ang_seq_data            (lane_seq_data[lane]),
        .ang_seq_first           (lane_seq_first[lane]),
        .ang_seq_last            (lane_seq_last[lane]),
        .ang_seq_desc            (lane_seq_desc[lane]),
        .route_ang_valid         (lane_route_valid[lane]),
        .route_ang_sample        (lane_route_sample[lane]),
        .route_ang_tag           (lane_route_tag[lane]),
        .record_valid            (lane_record_valid[lane]),
        .record_data             (lane_record[lane]),
        .record_take             (lane_record_take[lane]),
        .lane_idle               (lane_idle[lane])
    );
  end

  // Connect the pipeline ports
  assign lane_seq_ready = {ang_seq1_ready, ang_seq0_ready};
  assign ang_seq0_valid = lane_seq_valid[0];
  assign ang_seq0_data = lane_seq_data[0];
  assign ang_seq0_first = lane_seq_first[0];
  assign ang_seq0_last = lane_seq_last[0];
  assign ang_seq0_desc = lane_seq_desc[0];
  assign ang_seq1_valid = lane_seq_valid[1];
  assign ang_seq1_data = lane_seq_data[1];
  assign ang_seq1_first = lane_seq_first[1];
  assign ang_seq1_last = lane_seq_last[1];
  assign ang_seq1_desc = lane_seq_desc[1];
  assign lane_route_valid = {route1_ang_valid, route0_ang_valid};
  assign lane_route_sample[0] = route0_ang_sample;
  assign lane_route_sample[1] = route1_ang_sample;
  assign lane_route_tag[0] = route0_ang_tag;
  assign lane_route_tag[1] = route1_ang_tag;
  assign route0_ang_ready = lane_route_ready[0];
  assign route1_ang_ready = lane_route_ready[1];

endmodule
