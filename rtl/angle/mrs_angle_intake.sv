// Angle gather intake

module mrs_angle_intake
  import mrs_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pass_start,
    input  logic         [               4:0] pass_rx_count,
    input  logic         [  ChannelWidth-1:0] pass_channels,
    input  logic                              delta_write,
    input  logic         [GatherTagWidth-1:0] delta_tag,
    input  logic         [PhaseStepWidth-1:0] delta,
    input  logic                              table_write,
    input  logic         [  ChannelWidth-1:0] table_channel,
    input  sample_t                           table_calibration,
    input  logic                              dr_ang_gather_valid,
    input  gather_beat_t                      dr_ang_gather,
    output logic                              out_valid,
    output logic         [GatherTagWidth-1:0] out_tag,
    output logic         [  ChannelWidth-1:0] out_channel,
    output sample_t                           out_sample,
    output logic                              out_error,
    output logic                              out_last,
    output logic                              out_busy
);

  localparam int unsigned NumSlots = 16;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned TwiddleIndexWidth = 11;
  localparam int unsigned ExponentWidth = 12;
  localparam int unsigned QuarterWidth = 10;
  localparam int unsigned PhaseRoundBit = 11;
  localparam int unsigned CoefWidth = TwiddleMagWidth + 1;
  localparam int unsigned CalibrationWidth = 2 * SampleWidth;
  localparam int unsigned TwiddleDelay = 3;
  localparam logic [TwiddleIndexWidth-1:0] Quarter = TwiddleIndexWidth'(1 << QuarterWidth);

  // Beat fields that travel beside the arithmetic
  typedef struct packed {
    logic [GatherTagWidth-1:0] tag;
    logic [ChannelWidth-1:0] channel;
    logic error;
    logic last;
  } beat_info_t;

  logic [PhaseStepWidth-1:0] delta_q[NumSlots];
  logic [SlotWidth-1:0] beat_slot;
  logic [ChannelWidth-1:0] channel_q;
  logic [4:0] rx_q;
  logic [PhaseStepWidth-1:0] phase_q;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  beat_info_t info_s1;
  beat_info_t info_s2;
  beat_info_t info_s3;
  beat_info_t info_s4;
  sample_t sample_s1;
  sample_t sample_s2;
  sample_t sample_s3;
  sample_t sample_s4;
  logic [PhaseStepWidth-1:0] phase_s1;
  logic [ExponentWidth-1:0] exponent_s2;
  logic [1:0] quadrant_s3;
  logic [TwiddleMagWidth-1:0] near_s3;
  logic [TwiddleMagWidth-1:0] far_s3;
  logic [CalibrationWidth-1:0] calibration_rdata;
  sample_t calibration_s4;
  logic signed [CoefWidth-1:0] twiddle_re_s4;
  logic signed [CoefWidth-1:0] twiddle_im_s4;
  logic signed [CoefWidth-1:0] cosine;
  logic signed [CoefWidth-1:0] sine;
  // The exponent is the top of the rounded phase
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PhaseStepWidth-1:0] phase_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rotated_valid;
  sample_t rotated_sample;
  beat_info_t info_rotate[TwiddleDelay];
  sample_t calibration_rotate[TwiddleDelay];
  beat_info_t info_scale[TwiddleDelay];
  logic calibration_read;
  logic [2*TwiddleDelay-1:0] beats_q;
  logic [ChannelWidth-1:0] calibration_addr;
  logic detection_last;

  // Keep the phase step of every gather slot
  assign beat_slot = {dr_ang_gather.tag[GatherTagWidth-1], dr_ang_gather.tag[SlotWidth-2:0]};

  always_ff @(posedge clk) begin
    if (delta_write) begin
      delta_q[{delta_tag[GatherTagWidth-1], delta_tag[SlotWidth-2:0]}] <= delta;
    end
  end

  // Count channels, RX lanes and TX slots as the beats arrive. A DDM
  // detection comes as T gathers of R beats, so the channel count runs on
  // over its gathers and the detection ends with the beat of channel V - 1.
  assign detection_last = dr_ang_gather.last && channel_q == pass_channels - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_q <= '0;
      rx_q <= '0;
      phase_q <= '0;
    end else if (pass_start) begin
      channel_q <= '0;
      rx_q <= '0;
      phase_q <= '0;
    end else if (dr_ang_gather_valid) begin
      if (detection_last) begin
        channel_q <= '0;
        rx_q <= '0;
        phase_q <= '0;
      end else begin
        channel_q <= channel_q + 1'b1;
        if (rx_q == pass_rx_count - 5'd1) begin
          rx_q <= '0;
          phase_q <= phase_q + delta_q[beat_slot];
        end else begin
          rx_q <= rx_q + 5'd1;
        end
      end
    end
  end

  // Take the beat, a failed beat counts as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= dr_ang_gather_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (dr_ang_gather_valid) begin
      info_s1 <= '{
          tag: dr_ang_gather.tag,
          channel: channel_q,
          error: dr_ang_gather.error,
          last: detection_last
      };
      sample_s1 <= dr_ang_gather.error ? '0 : dr_ang_gather.data;
      phase_s1 <= phase_q;
    end
  end

  // Round the phase to the twiddle exponent
  assign phase_rounded = phase_s1 + PhaseStepWidth'(1 << PhaseRoundBit);

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      info_s2 <= info_s1;
      sample_s2 <= sample_s1;
      exponent_s2 <= phase_rounded[PhaseStepWidth-1-:ExponentWidth];
    end
  end

  // Look up both quarter-wave entries and the calibration
  mrs_fft_twiddle_rom_4096 u_near_rom (
      .clk          (clk),
      .advance      (valid_s2),
      .in_index     (TwiddleIndexWidth'(exponent_s2[QuarterWidth-1:0])),
      .out_magnitude(near_s3)
  );

  mrs_fft_twiddle_rom_4096 u_far_rom (
      .clk          (clk),
      .advance      (valid_s2),
      .in_index     (Quarter - TwiddleIndexWidth'(exponent_s2[QuarterWidth-1:0])),
      .out_magnitude(far_s3)
  );

  assign calibration_read = valid_s2 && !table_write;
  assign calibration_addr = table_write ? table_channel : info_s2.channel;

  mrs_ram_sp #(
      .Depth(MaxChannels),
      .Width(CalibrationWidth)
  ) u_calibration (
      .clk  (clk),
      .en   (table_write || calibration_read),
      .we   (table_write),
      .addr (calibration_addr),
      .wdata(table_calibration),
      .rdata(calibration_rdata)
  );

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      info_s3 <= info_s2;
      sample_s3 <= sample_s2;
      quadrant_s3 <= exponent_s2[ExponentWidth-1-:2];
    end
  end

  // Fold the quadrant, the twiddle is (c, -s)
  always_comb begin
    case (quadrant_s3)
      2'd0: begin
        cosine = CoefWidth'(near_s3);
        sine   = CoefWidth'(far_s3);
      end
      2'd1: begin
        cosine = -CoefWidth'(far_s3);
        sine   = CoefWidth'(near_s3);
      end
      2'd2: begin
        cosine = -CoefWidth'(near_s3);
        sine   = -CoefWidth'(far_s3);
      end
      default: begin
        cosine = CoefWidth'(far_s3);
        sine   = -CoefWidth'(near_s3);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      info_s4 <= info_s3;
      sample_s4 <= sample_s3;
      calibration_s4 <= calibration_rdata;
      twiddle_re_s4 <= cosine;
      twiddle_im_s4 <= -sine;
    end
  end

  // Rotate by the Doppler phase
  mrs_angle_cmul #(
      .CoefWidth(CoefWidth),
      .Shift    (TwiddleFracBits)
  ) u_rotate (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_s4),
      .in_sample (sample_s4),
      .in_coef_re(twiddle_re_s4),
      .in_coef_im(twiddle_im_s4),
      .out_valid (rotated_valid),
      .out_sample(rotated_sample)
  );

  // Delay the fields and the calibration beside the multipliers
  always_ff @(posedge clk) begin
    if (valid_s4) begin
      info_rotate[0] <= info_s4;
      calibration_rotate[0] <= calibration_s4;
    end
    if (beats_q[TwiddleDelay-1]) begin
      info_scale[0] <= info_rotate[TwiddleDelay-1];
    end
    for (int unsigned stage = 1; stage < TwiddleDelay; stage++) begin
      if (beats_q[stage-1]) begin
        info_rotate[stage] <= info_rotate[stage-1];
        calibration_rotate[stage] <= calibration_rotate[stage-1];
      end
      if (beats_q[TwiddleDelay+stage-1]) begin
        info_scale[stage] <= info_scale[stage-1];
      end
    end
  end

  // Apply the calibration
  mrs_angle_cmul #(
      .CoefWidth(SampleWidth),
      .Shift    (CalibrationFracBits)
  ) u_calibrate (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (rotated_valid),
      .in_sample (rotated_sample),
      .in_coef_re(calibration_rotate[TwiddleDelay-1].i),
      .in_coef_im(calibration_rotate[TwiddleDelay-1].q),
      .out_valid (out_valid),
      .out_sample(out_sample)
  );

  assign out_tag = info_scale[TwiddleDelay-1].tag;
  assign out_channel = info_scale[TwiddleDelay-1].channel;
  assign out_error = info_scale[TwiddleDelay-1].error;
  assign out_last = info_scale[TwiddleDelay-1].last;

  // Report beats still in the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q <= '0;
    end else begin
      beats_q <= {beats_q[2*TwiddleDelay-2:0], valid_s4};
    end
  end

  assign out_busy = valid_s1 || valid_s2 || valid_s3 || valid_s4 || (beats_q != '0);

endmodule
