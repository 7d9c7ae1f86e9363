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
  localparam int unsigned CountWidth = $clog2(MaxDetections + 1);
  localparam int unsigned NumChannelSlots = 8;
  localparam int unsigned MaxGathers = NumPipelines * NumChannelSlots * DdmMaxTx;
  localparam int unsigned OutstandingWidth = $clog2(MaxGathers + 1);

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

  // Profile fields of the frame in its angle pass
  typedef struct packed {
    logic [FrameIdWidth-1:0] frame;
    logic [3:0] log_loops;
    logic [3:0] log_folded;
    logic [ChannelWidth-1:0] channels;
    logic [ChannelWidth-1:0] virtual_channels;
    logic [4:0] rx_count;
    logic [BinWidth-1:0] bin_start;
    logic [AxiAddrWidth-BaseAlignBits-1:0] cube_base;
    logic [PhaseStepWidth-1:0] phase_step;
    size_code_t log_azimuth;
    size_code_t log_elevation;
    logic [FftShiftWidth-1:0] azimuth_fft_shift;
    logic [FftShiftWidth-1:0] elevation_fft_shift;
    logic [OutShiftWidth-1:0] azimuth_out_shift;
    logic [OutShiftWidth-1:0] elevation_out_shift;
    logic [1:0] calibration_bank;
    logic [1:0] array_map_bank;
    logic [DdmBandWidth-1:0] band_mask;
    logic [DdmTxWidth-1:0] last_transmitter;
    logic [DdmMaxTx-1:0][DdmBandWidth-1:0] bands;
  } pass_t;

  pass_t pass_q;
  // Only the angle fields of the profile are kept
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t start_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic active_q;
  logic abort_q;
  logic list_ended_q;
  logic [CountWidth-1:0] taken_q;
  logic [CountWidth-1:0] sent_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  // The gathers read the bins and the rotation of the record
  /* verilator lint_off UNUSEDSIGNAL */
  detection_record_t pk_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start_ddm;
  logic [ChannelWidth-1:0] start_virtual_channels;
  logic pass_abort;
  logic pass_halt;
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
  logic record_angle;
  logic record_ours;
  logic take_lane;
  logic take;
  logic drop;
  logic pass_through;
  logic request_ready;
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
  logic [NumPipelines-1:0] lane_take_ready;
  logic [NumPipelines-1:0][ContextWidth-1:0] lane_take_context;
  logic [NumPipelines-1:0] lane_record_valid;
  detection_record_t lane_record[NumPipelines];
  logic [NumPipelines-1:0] lane_idle;
  logic send_lane;
  logic send;
  logic out_load;
  logic gather_sent;
  logic gather_back;
  logic drained;
  logic pass_end;
  logic [NumPipelines-1:0] lane_seq_valid;
  logic [NumPipelines-1:0] lane_seq_ready;
  sample_t lane_seq_data[NumPipelines];
  logic [NumPipelines-1:0] lane_seq_first;
  logic [NumPipelines-1:0] lane_seq_last;
  xform_desc_t lane_seq_desc[NumPipelines];
  logic [NumPipelines-1:0] lane_route_valid;
  sample_t lane_route_sample[NumPipelines];
  xform_tag_t lane_route_tag[NumPipelines];

  // Latch the profile at the start of the pass. A DDM frame gathers R beats
  // per transmitter, places T x R channels and has no phase compensation.
  assign start_desc = seq_frames[seq_ang_frame];
  assign start_ddm = start_desc.ddm.enable;
  assign start_virtual_channels = start_ddm ?
      start_desc.channel_count * ChannelWidth'(start_desc.ddm.tx_count) : start_desc.channel_count;

  always_ff @(posedge clk) begin
    if (seq_ang_start) begin
      pass_q <= '{
          frame: seq_ang_frame,
          log_loops: start_desc.log_loops,
          log_folded: start_desc.log_loops - (start_ddm ? 4'(start_desc.ddm.log_bands) : 4'd0),
          channels: start_desc.channel_count,
          virtual_channels: start_virtual_channels,
          rx_count: start_desc.rx_count,
          bin_start: start_desc.bin_start,
          cube_base: start_desc.doppler_cube_base,
          phase_step: start_ddm ? '0 : start_desc.phase_step,
          log_azimuth: start_desc.azimuth_size,
          log_elevation: start_desc.elevation_size,
          azimuth_fft_shift: fft_shift_total(start_desc.azimuth_size, start_desc.azimuth_schedule),
          elevation_fft_shift:
          fft_shift_total
          (
              start_desc.elevation_size, start_desc.elevation_schedule
          ),
          azimuth_out_shift: start_desc.azimuth_out_shift,
          elevation_out_shift: start_desc.elevation_out_shift,
          calibration_bank: start_desc.calibration_bank,
          array_map_bank: start_desc.array_map_bank,
          band_mask: start_ddm ? DdmBandWidth'((1 << start_desc.ddm.log_bands) - 1) : '0,
          last_transmitter: start_ddm ? start_desc.ddm.tx_count - 1'b1 : '0,
          bands: start_desc.ddm.bands
      };
    end
  end

  // Run the pass from its start to its end
  assign pass_abort = abort_q || (active_q && seq_ang_abort);
  assign pass_halt = !active_q || pass_abort;
  assign drained = !request_busy && !intake_busy && outstanding_q == '0 && (&lane_idle) &&
      tables_ready;
  assign pass_end = active_q && list_ended_q && !ang_cw_valid && tables_ready &&
      (pass_abort ? drained : sent_q == taken_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      abort_q <= 1'b0;
      list_ended_q <= 1'b0;
      ang_seq_done <= 1'b0;
    end else begin
      ang_seq_done <= pass_end;
      if (seq_ang_start) begin
        active_q <= 1'b1;
        abort_q <= 1'b0;
        list_ended_q <= 1'b0;
      end else if (pass_end) begin
        active_q <= 1'b0;
        abort_q  <= 1'b0;
      end else if (active_q) begin
        if (seq_ang_abort) begin
          abort_q <= 1'b1;
        end
        if (pk_seq_done) begin
          list_ended_q <= 1'b1;
        end
      end
    end
  end

  // Build the tables of the pass
  mrs_angle_tables u_tables (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pass_start            (seq_ang_start),
      .pass_calibration_bank (pass_q.calibration_bank),
      .pass_array_map_bank   (pass_q.array_map_bank),
      .pass_log_azimuth      (pass_q.log_azimuth),
      .pass_channels         (pass_q.virtual_channels),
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

  // Sort the records: angle frames wait for their pass, the rest pass through
  assign record_angle = seq_frames[pk_ang_frame].post_enable &&
      seq_frames[pk_ang_frame].angle_enable;
  assign record_ours = active_q && record_angle && pk_ang_frame == pass_q.frame;
  assign take_lane = taken_q[0];
  assign drop = pk_ang_valid && record_ours && pass_abort;
  assign take = pk_ang_valid && record_ours && !pass_abort && tables_ready &&
      lane_take_ready[take_lane] && request_ready;
  assign pass_through = pk_ang_valid && !record_angle && !active_q && out_load;
  assign pk_ang_ready = take || drop || pass_through;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (seq_ang_start) begin
      taken_q <= '0;
    end else if (take) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  // Request the gathers, T per detection in a DDM frame
  assign pk_record = pk_ang_record;

  mrs_angle_request u_request (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pass_frame           (pass_q.frame),
      .pass_log_loops       (pass_q.log_loops),
      .pass_log_folded      (pass_q.log_folded),
      .pass_channels        (pass_q.channels),
      .pass_bin_start       (pass_q.bin_start),
      .pass_cube_base       (pass_q.cube_base),
      .pass_phase_step      (pass_q.phase_step),
      .pass_band_mask       (pass_q.band_mask),
      .pass_last_transmitter(pass_q.last_transmitter),
      .pass_bands           (pass_q.bands),
      .pass_abort           (pass_halt),
      .in_valid             (take),
      .in_ready             (request_ready),
      .in_range             (pk_record.range),
      .in_doppler           (pk_record.doppler),
      .in_rotation          (pk_record.rotation),
      .in_tag               ({take_lane, lane_take_context[take_lane]}),
      .ang_dr_gather_valid  (ang_dr_gather_valid),
      .ang_dr_gather_ready  (ang_dr_gather_ready),
      .ang_dr_gather        (ang_dr_gather),
      .out_delta_write      (delta_write),
      .out_delta_tag        (delta_tag),
      .out_delta            (delta),
      .out_busy             (request_busy)
  );

  // Count the gathers in flight
  assign gather_sent = ang_dr_gather_valid && ang_dr_gather_ready;
  assign gather_back = dr_ang_gather_valid && dr_ang_gather.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (gather_sent != gather_back) begin
      outstanding_q <= gather_sent ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // Rotate and calibrate the gathered channels
  mrs_angle_intake u_intake (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_start         (seq_ang_start),
      .pass_rx_count      (pass_q.rx_count),
      .pass_channels      (pass_q.virtual_channels),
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
    logic take_here;
    logic beat_here;
    logic send_here;
    assign take_here = take && take_lane == lane[0];
    assign beat_here = intake_valid && !pass_halt && intake_tag[GatherTagWidth-1] == lane[0];
    assign send_here = send && send_lane == lane[0];

    mrs_angle_lane #(
        .LogMaxAzimuth(LogMaxAzimuth)
    ) u_lane (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .pass_start              (seq_ang_start),
        .pass_active             (active_q),
        .pass_abort              (pass_halt),
        .pass_frame              (pass_q.frame),
        .pass_log_azimuth        (pass_q.log_azimuth),
        .pass_log_elevation      (pass_q.log_elevation),
        .pass_azimuth_fft_shift  (pass_q.azimuth_fft_shift),
        .pass_elevation_fft_shift(pass_q.elevation_fft_shift),
        .pass_azimuth_out_shift  (pass_q.azimuth_out_shift),
        .pass_elevation_out_shift(pass_q.elevation_out_shift),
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
        .take_valid              (take_here),
        .take_base               (pk_ang_record[BaseWidth-1:0]),
        .take_rotation           (pk_record.rotation),
        .take_index              (IndexWidth'(taken_q)),
        .take_context            (lane_take_context[lane]),
        .beat_valid              (beat_here),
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
        .record_take             (send_here),
        .lane_idle               (lane_idle[lane])
    );
  end

  // Connect the pipeline ports, the outputs are always taken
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
  assign route0_ang_ready = 1'b1;
  assign route1_ang_ready = 1'b1;

  // Send the records in the order they were taken
  assign send_lane = sent_q[0];
  assign out_load = !ang_cw_valid || ang_cw_ready;
  assign send = active_q && !pass_abort && out_load && sent_q != taken_q &&
      lane_record_valid[send_lane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (seq_ang_start) begin
      sent_q <= '0;
    end else if (send) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_cw_valid <= 1'b0;
    end else if (out_load) begin
      ang_cw_valid <= send || pass_through;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      ang_cw_record <= lane_record[send_lane];
      ang_cw_frame  <= pass_q.frame;
    end else if (pass_through) begin
      ang_cw_record <= pk_ang_record;
      ang_cw_frame  <= pk_ang_frame;
    end
  end

endmodule
