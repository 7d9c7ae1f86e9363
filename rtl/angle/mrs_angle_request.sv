// Angle gather requests

module mrs_angle_request
  import mrs_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic        [              FrameIdWidth-1:0]                   pass_frame,
    input  logic        [                           3:0]                   pass_log_loops,
    input  logic        [                           3:0]                   pass_log_folded,
    input  logic        [              ChannelWidth-1:0]                   pass_channels,
    input  logic        [                  BinWidth-1:0]                   pass_bin_start,
    input  logic        [AxiAddrWidth-BaseAlignBits-1:0]                   pass_cube_base,
    input  logic        [            PhaseStepWidth-1:0]                   pass_phase_step,
    input  logic        [              DdmBandWidth-1:0]                   pass_band_mask,
    input  logic        [                DdmTxWidth-1:0]                   pass_last_transmitter,
    input  logic        [                  DdmMaxTx-1:0][DdmBandWidth-1:0] pass_bands,
    input  logic                                                           pass_abort,
    input  logic                                                           in_valid,
    output logic                                                           in_ready,
    // The record fields are wider than the bins they hold
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [                          15:0]                   in_range,
    input  logic        [                          15:0]                   in_doppler,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [             RotationWidth-1:0]                   in_rotation,
    input  logic        [            GatherTagWidth-1:0]                   in_tag,
    output logic                                                           ang_dr_gather_valid,
    input  logic                                                           ang_dr_gather_ready,
    output gather_req_t                                                    ang_dr_gather,
    output logic                                                           out_delta_write,
    output logic        [            GatherTagWidth-1:0]                   out_delta_tag,
    output logic        [            PhaseStepWidth-1:0]                   out_delta,
    output logic                                                           out_busy
);

  // A DDM frame allows K x L up to 16 x 65,536, so the row takes 17 bits
  localparam int unsigned RowWidth = 17;
  localparam int unsigned ProductWidth = RowWidth + ChannelWidth;
  localparam int unsigned BeatShift = 5;
  localparam int unsigned LowWidth = 32;
  localparam int unsigned BaseWidth = AxiAddrWidth - BaseAlignBits;
  localparam int unsigned BaseLowWidth = LowWidth - BaseAlignBits;
  localparam int unsigned SignedBinWidth = DopplerBinWidth + 1;
  localparam int unsigned LogBeatLanes = 3;

  // Request in flight through the address stages
  typedef struct packed {
    logic [GatherTagWidth-1:0] tag;
    logic [2:0] lane;
    logic [DdmTxWidth-1:0] transmitter;
  } request_info_t;

  logic advance;
  logic take;
  logic more_s1;
  logic step;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  request_info_t info_s1;
  request_info_t info_s2;
  request_info_t info_s3;
  logic [RowWidth-1:0] row_s1;
  logic [RowWidth-1:0] row_base_s1;
  logic [RotationWidth-1:0] rotation_s1;
  logic signed [SignedBinWidth-1:0] doppler_signed_s1;
  logic [ProductWidth-1:0] product_s2;
  logic [PhaseStepWidth-1:0] delta_s2;
  logic [PhaseStepWidth-1:0] delta_s3;
  logic [LowWidth-1:0] addr_low_s3;
  logic addr_carry_s3;
  logic [BinWidth-1:0] kept_bin;
  logic [DopplerBinWidth-1:0] loops;
  logic [DopplerBinWidth-1:0] doppler;
  logic [DopplerBinWidth-1:0] folded_mask;
  logic [DopplerBinWidth-1:0] folded;
  logic [RowWidth-1:0] row_base;
  logic [DdmBandWidth-1:0] take_band;
  logic [DdmTxWidth-1:0] next_transmitter;
  logic [DdmBandWidth-1:0] next_band;
  logic [DdmBandWidth-1:0] step_band;
  logic [LowWidth:0] low_sum;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DdmTxWidth-1:0] gather_transmitter_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold every stage while the request waits, and hold the input while a
  // DDM detection still has transmitters to request
  assign advance = !ang_dr_gather_valid || ang_dr_gather_ready;
  assign more_s1 = valid_s1 && info_s1.transmitter != pass_last_transmitter;
  assign step = advance && more_s1;
  assign in_ready = advance && !more_s1;

  // Take every push, because the angle unit pushes a detection only while
  // in_ready is high (its checker asserts this)
  assign take = in_valid;

  // Find the cube row of the folded bin, the band sets the upper row bits
  assign kept_bin = in_range[BinWidth-1:0] - pass_bin_start;
  assign doppler = in_doppler[DopplerBinWidth-1:0];
  assign loops = DopplerBinWidth'(1) << pass_log_loops;
  assign folded_mask = (DopplerBinWidth'(1) << pass_log_folded) - 1'b1;
  assign folded = doppler & folded_mask;
  assign row_base = (RowWidth'(kept_bin) << (pass_log_loops - 4'd3)) |
      RowWidth'(folded >> LogBeatLanes);
  assign take_band = (in_rotation + pass_bands[0]) & pass_band_mask;

  // Band of the next transmitter
  assign next_transmitter = info_s1.transmitter + 1'b1;
  assign next_band = (next_transmitter < DdmTxWidth'(DdmMaxTx)) ? pass_bands[next_transmitter] : '0;
  assign step_band = (rotation_s1 + next_band) & pass_band_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= more_s1 || in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      info_s1 <= '{tag: in_tag, lane: doppler[2:0], transmitter: '0};
      row_base_s1 <= row_base;
      row_s1 <= row_base | (RowWidth'(take_band) << (pass_log_folded - 4'd3));
      rotation_s1 <= in_rotation;
      if (doppler < (loops >> 1)) begin
        doppler_signed_s1 <= SignedBinWidth'(doppler);
      end else begin
        doppler_signed_s1 <= SignedBinWidth'(doppler) - SignedBinWidth'(loops);
      end
    end else if (step) begin
      info_s1.transmitter <= next_transmitter;
      row_s1 <= row_base_s1 | (RowWidth'(step_band) << (pass_log_folded - 4'd3));
    end
  end

  // Multiply by the beats of a gather and by the phase step
  always_ff @(posedge clk) begin
    if (advance && valid_s1) begin
      info_s2 <= info_s1;
      product_s2 <= row_s1 * pass_channels;
      delta_s2 <= PhaseStepWidth'($signed({1'b0, pass_phase_step}) * doppler_signed_s1);
    end
  end

  // Add the low address word
  assign low_sum = {1'b0, pass_cube_base[BaseLowWidth-1:0], {BaseAlignBits{1'b0}}} +
      (LowWidth + 1)'({product_s2, {BeatShift{1'b0}}});

  always_ff @(posedge clk) begin
    if (advance && valid_s2) begin
      info_s3 <= info_s2;
      delta_s3 <= delta_s2;
      addr_low_s3 <= low_sum[LowWidth-1:0];
      addr_carry_s3 <= low_sum[LowWidth];
    end
  end

  // Add the carry into the high word and offer the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_dr_gather_valid <= 1'b0;
    end else if (advance) begin
      ang_dr_gather_valid <= valid_s3 && !pass_abort;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s3) begin
      ang_dr_gather.addr <= {
        pass_cube_base[BaseWidth-1:BaseLowWidth] + (AxiAddrWidth - LowWidth)'(addr_carry_s3),
        addr_low_s3
      };
      ang_dr_gather.beats <= pass_channels;
      ang_dr_gather.lane <= info_s3.lane;
      ang_dr_gather.frame <= pass_frame;
      ang_dr_gather.tag <= info_s3.tag;
      gather_transmitter_q <= info_s3.transmitter;
    end
  end

  // Keep the phase step of the gather before its first beat can arrive
  assign out_delta_write = advance && valid_s3;
  assign out_delta_tag = info_s3.tag;
  assign out_delta = delta_s3;

  assign out_busy = valid_s1 || valid_s2 || valid_s3 || ang_dr_gather_valid;

endmodule
