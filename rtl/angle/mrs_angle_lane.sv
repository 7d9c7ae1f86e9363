// Angle detections of one pipeline

module mrs_angle_lane
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxAzimuth = mrs_pkg::LogMaxAzimuthSize,
    localparam int unsigned NumContexts = 32,
    localparam int unsigned ContextWidth = $clog2(NumContexts),
    localparam int unsigned SeqWidth = ContextWidth + 1,
    localparam int unsigned NumRows = 1 << ElevationRowWidth,
    localparam int unsigned GridAddrWidth = ReorderAddrWidth - 1,
    localparam int unsigned BaseWidth = 64
) (
    input logic clk,
    input logic rst_n,
    input logic pass_start,
    input logic pass_active,
    input logic pass_abort,
    input logic [FrameIdWidth-1:0] pass_frame,
    input size_code_t pass_log_azimuth,
    input size_code_t pass_log_elevation,
    input logic [FftShiftWidth-1:0] pass_azimuth_fft_shift,
    input logic [FftShiftWidth-1:0] pass_elevation_fft_shift,
    input logic [OutShiftWidth-1:0] pass_azimuth_out_shift,
    input logic [OutShiftWidth-1:0] pass_elevation_out_shift,
    input logic [NumRows-1:0] rows_populated,
    input logic [ElevationRowWidth:0] rows_count,
    input logic [ElevationRowWidth-1:0] rows_first,
    input logic [ElevationRowWidth-1:0] rows_last,
    input logic [NumRows-1:0][ElevationRowWidth-1:0] rows_rank,
    input logic [NumRows-1:0][ElevationRowWidth-1:0] rows_number,
    input logic grid_write,
    input logic [GridAddrWidth-1:0] grid_addr,
    input logic [ChannelWidth:0] grid_data,
    output logic take_ready,
    input logic take_valid,
    input logic [BaseWidth-1:0] take_base,
    input logic [RotationWidth-1:0] take_rotation,
    input logic [IndexWidth-1:0] take_index,
    output logic [ContextWidth-1:0] take_context,
    input logic beat_valid,
    input logic [ContextWidth-1:0] beat_context,
    input logic [ChannelWidth-1:0] beat_channel,
    input sample_t beat_sample,
    input logic beat_error,
    input logic beat_last,
    output logic ang_seq_valid,
    input logic ang_seq_ready,
    output sample_t ang_seq_data,
    output logic ang_seq_first,
    output logic ang_seq_last,
    output xform_desc_t ang_seq_desc,
    input logic route_ang_valid,
    input sample_t route_ang_sample,
    input xform_tag_t route_ang_tag,
    output logic record_valid,
    output detection_record_t record_data,
    input logic record_take,
    output logic lane_idle
);

  localparam int unsigned NumSlots = 8;
  localparam int unsigned PoolBankDepth = ReorderEntries / 2;

  logic [SeqWidth-1:0] intake_seq_q;
  logic [SeqWidth-1:0] out_seq_q;
  logic [SeqWidth-1:0] fetch_seq;
  logic [ContextWidth-1:0] out_context;
  logic [BaseWidth-1:0] base_q[NumContexts];
  logic [NumContexts-1:0][RotationWidth-1:0] rotation_q;
  logic [NumContexts-1:0][IndexWidth-1:0] index_q;
  logic [NumContexts-1:0] error_q;
  logic [NumContexts-1:0] gathered_q;
  logic [NumContexts-1:0] picked_q;
  logic [NumContexts-1:0] done_q;
  logic [NumContexts-1:0][AzimuthPosWidth-1:0] first_bin_q;
  logic [NumContexts-1:0][AzimuthPosWidth-1:0] second_bin_q;
  logic [NumContexts-1:0] first_valid_q;
  logic [NumContexts-1:0] second_valid_q;
  logic [ElevationRowWidth-1:0] first_elevation_q[NumContexts];
  logic [ElevationRowWidth-1:0] second_elevation_q[NumContexts];
  logic [PeakPowerWidth-1:0] first_power_q[NumContexts];
  logic [PeakPowerWidth-1:0] second_power_q[NumContexts];
  logic [NumContexts-1:0][ReorderAddrWidth-1:0] context_pool_base;
  logic empty_valid;
  logic [ContextWidth-1:0] empty_context;
  logic unpicked_valid;
  logic [ContextWidth-1:0] unpicked_context;
  logic pick_valid;
  logic [ContextWidth-1:0] pick_context;
  logic [AzimuthPosWidth-1:0] pick_first_bin;
  logic [AzimuthPosWidth-1:0] pick_second_bin;
  logic pick_first_valid;
  logic pick_second_valid;
  logic elevation_valid;
  logic [ContextWidth-1:0] elevation_context;
  logic elevation_second;
  logic [ElevationRowWidth-1:0] elevation_bin;
  logic [PeakPowerWidth-1:0] elevation_power;
  logic elevation_closes;
  logic pool_write;
  logic [ReorderAddrWidth-1:0] pool_write_addr;
  sample_t pool_write_data;
  logic pool_read;
  logic [ReorderAddrWidth-1:0] pool_read_addr;
  logic pool_read_grant;
  logic pool_read_bank_s1;
  sample_t pool_bank_rdata[2];
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ReorderAddrWidth:0] pool_reserved;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue_idle;
  logic [SeqWidth-1:0] in_flight;
  logic [SeqWidth-1:0] in_slots;

  // Take a detection when a context and a channel slot are free
  assign in_flight = intake_seq_q - out_seq_q;
  assign in_slots = intake_seq_q - fetch_seq;
  assign take_ready = in_flight < SeqWidth'(NumContexts) && in_slots < SeqWidth'(NumSlots);
  assign take_context = intake_seq_q[ContextWidth-1:0];
  assign out_context = out_seq_q[ContextWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_seq_q <= '0;
      out_seq_q <= '0;
    end else if (pass_start) begin
      intake_seq_q <= '0;
      out_seq_q <= '0;
    end else begin
      if (take_valid) begin
        intake_seq_q <= intake_seq_q + 1'b1;
      end
      if (record_take) begin
        out_seq_q <= out_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_valid) begin
      base_q[take_context] <= take_base;
      rotation_q[take_context] <= take_rotation;
      index_q[take_context] <= take_index;
    end
  end

  // Track each context through its steps
  assign elevation_closes = elevation_valid &&
      (elevation_second || !second_valid_q[elevation_context]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
      gathered_q <= '0;
      picked_q <= '0;
      done_q <= '0;
      first_valid_q <= '0;
      second_valid_q <= '0;
    end else if (pass_start) begin
      error_q <= '0;
      gathered_q <= '0;
      picked_q <= '0;
      done_q <= '0;
      first_valid_q <= '0;
      second_valid_q <= '0;
    end else begin
      for (int unsigned id = 0; id < NumContexts; id++) begin
        if (take_valid && take_context == ContextWidth'(id)) begin
          error_q[id] <= 1'b0;
          gathered_q[id] <= 1'b0;
          picked_q[id] <= 1'b0;
          done_q[id] <= 1'b0;
          first_valid_q[id] <= 1'b0;
          second_valid_q[id] <= 1'b0;
        end else begin
          if (beat_valid && beat_error && beat_context == ContextWidth'(id)) begin
            error_q[id] <= 1'b1;
          end
          if (beat_valid && beat_last && beat_context == ContextWidth'(id)) begin
            gathered_q[id] <= 1'b1;
          end
          if (pick_valid && pick_context == ContextWidth'(id)) begin
            picked_q[id] <= 1'b1;
            first_valid_q[id] <= pick_first_valid;
            second_valid_q[id] <= pick_second_valid;
          end else if (empty_valid && empty_context == ContextWidth'(id)) begin
            picked_q[id] <= 1'b1;
          end
          if ((elevation_closes && elevation_context == ContextWidth'(id)) ||
              (unpicked_valid && unpicked_context == ContextWidth'(id))) begin
            done_q[id] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      first_bin_q[pick_context]  <= pick_first_bin;
      second_bin_q[pick_context] <= pick_second_bin;
    end
    if (elevation_valid && !elevation_second) begin
      first_elevation_q[elevation_context] <= elevation_bin;
      first_power_q[elevation_context] <= elevation_power;
    end
    if (elevation_valid && elevation_second) begin
      second_elevation_q[elevation_context] <= elevation_bin;
      second_power_q[elevation_context] <= elevation_power;
    end
  end

  // Issue the transforms
  mrs_angle_issue u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pass_start              (pass_start),
      .pass_abort              (pass_abort),
      .pass_frame              (pass_frame),
      .pass_log_azimuth        (pass_log_azimuth),
      .pass_log_elevation      (pass_log_elevation),
      .pass_azimuth_fft_shift  (pass_azimuth_fft_shift),
      .pass_elevation_fft_shift(pass_elevation_fft_shift),
      .pass_azimuth_out_shift  (pass_azimuth_out_shift),
      .pass_elevation_out_shift(pass_elevation_out_shift),
      .rows_populated          (rows_populated),
      .rows_count              (rows_count),
      .rows_number             (rows_number),
      .grid_write              (grid_write),
      .grid_addr               (grid_addr),
      .grid_data               (grid_data),
      .channel_write           (beat_valid),
      .channel_context         (beat_context),
      .channel_number          (beat_channel),
      .channel_sample          (beat_sample),
      .intake_seq              (intake_seq_q),
      .context_gathered        (gathered_q),
      .context_picked          (picked_q),
      .context_index           (index_q),
      .context_first_bin       (first_bin_q),
      .context_second_bin      (second_bin_q),
      .context_first_valid     (first_valid_q),
      .context_second_valid    (second_valid_q),
      .fetch_seq               (fetch_seq),
      .context_pool_base       (context_pool_base),
      .empty_valid             (empty_valid),
      .empty_context           (empty_context),
      .unpicked_valid          (unpicked_valid),
      .unpicked_context        (unpicked_context),
      .pool_read               (pool_read),
      .pool_read_addr          (pool_read_addr),
      .pool_read_grant         (pool_read_grant),
      .pool_rdata              (pool_bank_rdata[pool_read_bank_s1]),
      .ang_seq_valid           (ang_seq_valid),
      .ang_seq_ready           (ang_seq_ready),
      .ang_seq_data            (ang_seq_data),
      .ang_seq_first           (ang_seq_first),
      .ang_seq_last            (ang_seq_last),
      .ang_seq_desc            (ang_seq_desc),
      .pool_reserved           (pool_reserved),
      .issue_idle              (issue_idle)
  );

  // Take the outputs
  mrs_angle_spectra #(
      .LogMaxAzimuth(LogMaxAzimuth)
  ) u_spectra (
      .clk              (clk),
      .rst_n            (rst_n),
      .pass_start       (pass_start),
      .pass_active      (pass_active),
      .pass_abort       (pass_abort),
      .pass_frame       (pass_frame),
      .pass_log_azimuth (pass_log_azimuth),
      .rows_first       (rows_first),
      .rows_last        (rows_last),
      .rows_rank        (rows_rank),
      .context_pool_base(context_pool_base),
      .route_ang_valid  (route_ang_valid),
      .route_ang_sample (route_ang_sample),
      .route_ang_tag    (route_ang_tag),
      .pool_write       (pool_write),
      .pool_write_addr  (pool_write_addr),
      .pool_write_data  (pool_write_data),
      .pick_valid       (pick_valid),
      .pick_context     (pick_context),
      .pick_first_bin   (pick_first_bin),
      .pick_second_bin  (pick_second_bin),
      .pick_first_valid (pick_first_valid),
      .pick_second_valid(pick_second_valid),
      .elevation_valid  (elevation_valid),
      .elevation_context(elevation_context),
      .elevation_second (elevation_second),
      .elevation_bin    (elevation_bin),
      .elevation_power  (elevation_power)
  );

  // Spectra pool in two banks by address parity, the write goes first
  assign pool_read_grant = pool_read && !(pool_write && pool_write_addr[0] == pool_read_addr[0]);

  for (genvar bank = 0; bank < 2; bank++) begin : g_pool
    logic write_here;
    logic read_here;
    assign write_here = pool_write && pool_write_addr[0] == bank[0];
    assign read_here  = pool_read_grant && pool_read_addr[0] == bank[0];
    mrs_ram_sp #(
        .Depth(PoolBankDepth),
        .Width($bits(sample_t))
    ) u_pool (
        .clk(clk),
        .en(write_here || read_here),
        .we(write_here),
        .addr (write_here ? pool_write_addr[ReorderAddrWidth-1:1] :
            pool_read_addr[ReorderAddrWidth-1:1]),
        .wdata(pool_write_data),
        .rdata(pool_bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (pool_read_grant) begin
      pool_read_bank_s1 <= pool_read_addr[0];
    end
  end

  // Offer the oldest detection once it is complete
  assign record_valid = in_flight != '0 && done_q[out_context];

  always_comb begin
    record_data = '0;
    {record_data.statistic, record_data.value, record_data.doppler, record_data.range} =
        base_q[out_context];
    record_data.rotation = rotation_q[out_context];
    record_data.read_error = error_q[out_context];
    record_data.first_valid = first_valid_q[out_context];
    record_data.second_valid = second_valid_q[out_context];
    if (first_valid_q[out_context]) begin
      record_data.first.azimuth = 16'(first_bin_q[out_context]);
      record_data.first.elevation = 16'(first_elevation_q[out_context]);
      record_data.first.power = first_power_q[out_context];
    end
    if (second_valid_q[out_context]) begin
      record_data.second.azimuth = 16'(second_bin_q[out_context]);
      record_data.second.elevation = 16'(second_elevation_q[out_context]);
      record_data.second.power = second_power_q[out_context];
    end
  end

  assign lane_idle = issue_idle;

endmodule
