// NCI lane of one pipeline

module mrs_nci_lane #(
    localparam int unsigned MapColumnWidth = 2,
    localparam int unsigned MapAddrWidth   = 13
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              route_nci_valid,
    output logic                                              route_nci_ready,
    input  mrs_pkg::sample_t                                  route_nci_sample,
    // Only the position, channel and frame of a sample are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrs_pkg::xform_tag_t                               route_nci_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0] seq_frames,
    output logic                                              lane_map_write_valid,
    output logic                 [        MapColumnWidth-1:0] lane_map_write_column,
    output logic                 [          MapAddrWidth-1:0] lane_map_write_addr,
    output logic                 [mrs_pkg::MapValueWidth-1:0] lane_map_write_value,
    output logic                 [mrs_pkg::RotationWidth-1:0] lane_map_write_rotation
);

  import mrs_pkg::*;

  localparam int unsigned PowerWidth = 2 * SampleWidth;

  // Enough for MaxChannels powers of full scale
  localparam int unsigned AccWidth = 39;

  // A DDM frame has at most 16 channels, and its fold adds M <= 16 totals
  localparam int unsigned TotalWidth = 36;
  localparam int unsigned SumWidth = 40;

  localparam int unsigned BlockBinWidth = 3;
  localparam int unsigned AccAddrWidth = BlockBinWidth + DopplerBinWidth;
  localparam int unsigned AccDepth = 1 << AccAddrWidth;
  localparam int unsigned MapRowWidth = MapKeyWidth - 1;
  localparam int unsigned LogLoopsWidth = 4;
  localparam int unsigned ExponentWidth = 6;
  localparam int unsigned MantissaWidth = 8;
  localparam int unsigned FractionWidth = 8;
  localparam int unsigned ExponentPad = MapValueWidth - ExponentWidth - FractionWidth;

  logic accept_s0;

  logic valid_s1;
  sample_t sample_s1;
  logic [BlockBinWidth-1:0] block_bin_s1;
  logic [MapRowWidth-1:0] map_row_s1;
  logic [DopplerBinWidth-1:0] doppler_s1;
  logic [ChannelWidth-1:0] channel_s1;
  logic [ChannelWidth-1:0] channel_count_s1;
  logic [LogLoopsWidth-1:0] log_loops_s1;
  logic [DdmLogBandsWidth-1:0] log_bands_s1;
  logic ddm_s1;
  logic [FrameIdWidth-1:0] frame_s1;
  logic [LogLoopsWidth-1:0] row_shift_s1;
  logic bin_last_s1;
  logic first_s1;
  logic last_s1;
  logic [PowerWidth-1:0] square_i_s1;
  logic [PowerWidth-1:0] square_q_s1;
  logic [MapAddrWidth-1:0] map_addr_s1;

  logic valid_s2;
  logic first_s2;
  logic last_s2;
  logic ddm_s2;
  logic bin_last_s2;
  logic [FrameIdWidth-1:0] frame_s2;
  logic [PowerWidth-1:0] square_i_s2;
  logic [PowerWidth-1:0] square_q_s2;
  logic [AccAddrWidth-1:0] acc_addr_s2;
  logic [MapColumnWidth-1:0] map_column_s2;
  logic [MapAddrWidth-1:0] map_addr_s2;
  logic [AccWidth-1:0] acc_rdata_s2;

  logic valid_s3;
  logic last_s3;
  logic ddm_s3;
  logic bin_last_s3;
  logic [FrameIdWidth-1:0] frame_s3;
  logic [PowerWidth-1:0] power_s3;
  logic [AccWidth-1:0] acc_prior_s3;
  logic [AccAddrWidth-1:0] acc_addr_s3;
  logic [MapColumnWidth-1:0] map_column_s3;
  logic [MapAddrWidth-1:0] map_addr_s3;

  logic valid_s4;
  logic last_s4;
  logic ddm_s4;
  logic bin_last_s4;
  logic [FrameIdWidth-1:0] frame_s4;
  logic [AccWidth-1:0] acc_s4;
  logic [AccAddrWidth-1:0] acc_addr_s4;
  logic [MapColumnWidth-1:0] map_column_s4;
  logic [MapAddrWidth-1:0] map_addr_s4;
  logic lane_fold_valid;
  logic fold_lane_valid;
  logic [SumWidth-1:0] fold_lane_sum;
  logic [RotationWidth-1:0] fold_lane_rotation;
  logic [MapColumnWidth-1:0] fold_lane_column;
  logic [MapAddrWidth-1:0] fold_lane_addr;
  logic tdm_convert_s4;
  logic convert_s4;
  logic [SumWidth-1:0] sum_s4;
  logic [ExponentWidth-1:0] exponent_s4;

  logic convert_s5;
  logic [SumWidth-1:0] sum_s5;
  logic [ExponentWidth-1:0] exponent_s5;
  logic zero_s5;
  logic [MapColumnWidth-1:0] map_column_s5;
  logic [MapAddrWidth-1:0] map_addr_s5;
  logic [RotationWidth-1:0] rotation_s5;
  logic [SumWidth+MantissaWidth-1:0] sum_padded_s5;

  logic convert_s6;
  logic [MantissaWidth-1:0] mantissa_s6;
  logic [ExponentWidth-1:0] exponent_s6;
  logic zero_s6;
  logic [MapColumnWidth-1:0] map_column_s6;
  logic [MapAddrWidth-1:0] map_addr_s6;
  logic [RotationWidth-1:0] rotation_s6;

  logic convert_s7;
  logic [FractionWidth-1:0] fraction_s7;
  logic [ExponentWidth-1:0] exponent_s7;
  logic zero_s7;
  logic [MapColumnWidth-1:0] map_column_s7;
  logic [MapAddrWidth-1:0] map_addr_s7;
  logic [RotationWidth-1:0] rotation_s7;

  // Take one sample per cycle once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_nci_ready <= 1'b0;
    end else begin
      route_nci_ready <= 1'b1;
    end
  end

  assign accept_s0 = route_nci_valid && route_nci_ready;

  // Capture the sample and its frame geometry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= accept_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_s0) begin
      sample_s1 <= route_nci_sample;
      block_bin_s1 <= route_nci_tag.index[BlockBinWidth:1];
      map_row_s1 <= route_nci_tag.index[MapKeyWidth-1:1];
      doppler_s1 <= route_nci_tag.bin[DopplerBinWidth-1:0];
      channel_s1 <= route_nci_tag.channel;
      channel_count_s1 <= seq_frames[route_nci_tag.frame].channel_count;
      log_loops_s1 <= seq_frames[route_nci_tag.frame].log_loops;
      log_bands_s1 <= seq_frames[route_nci_tag.frame].ddm.log_bands;
      ddm_s1 <= seq_frames[route_nci_tag.frame].ddm.enable;
      frame_s1 <= route_nci_tag.frame;
    end
  end

  // Square I and Q, find the channel position and the map address
  assign square_i_s1 = $signed(sample_s1.i) * $signed(sample_s1.i);
  assign square_q_s1 = $signed(sample_s1.q) * $signed(sample_s1.q);
  assign first_s1 = (channel_s1 == '0);
  assign last_s1 = (channel_s1 == channel_count_s1 - 1'b1);
  assign bin_last_s1 = (doppler_s1 == DopplerBinWidth'((32'd1 << log_loops_s1) - 32'd1));

  // A DDM frame maps L / M folded bins per range bin, its fold adds the bin
  assign row_shift_s1 = log_loops_s1 - (ddm_s1 ? LogLoopsWidth'(log_bands_s1) : '0) -
      LogLoopsWidth'(MapColumnWidth);
  assign map_addr_s1 = (MapAddrWidth'(map_row_s1) << row_shift_s1) |
      (ddm_s1 ? '0 : MapAddrWidth'(doppler_s1 >> MapColumnWidth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      first_s2 <= first_s1;
      last_s2 <= last_s1;
      ddm_s2 <= ddm_s1;
      bin_last_s2 <= bin_last_s1;
      frame_s2 <= frame_s1;
      square_i_s2 <= square_i_s1;
      square_q_s2 <= square_q_s1;
      acc_addr_s2 <= {block_bin_s1, doppler_s1};
      map_column_s2 <= doppler_s1[MapColumnWidth-1:0];
      map_addr_s2 <= map_addr_s1;
    end
  end

  // Accumulator, read at s1 and written back at s4. Channel 0 skips the read
  // and the last channel skips the write-back. The entry address steps with d
  // and the lag is odd, so the RAM's even and odd halves seldom meet and a
  // parked write retires in the next cycle.
  mrs_ram_1r1w #(
      .Depth(AccDepth),
      .Width(AccWidth)
  ) u_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (valid_s4 && !last_s4),
      .waddr(acc_addr_s4),
      .wdata(acc_s4),
      .re   (valid_s1 && !first_s1),
      .raddr({block_bin_s1, doppler_s1}),
      .rdata(acc_rdata_s2)
  );

  // Add the squares and select the earlier sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      last_s3 <= last_s2;
      ddm_s3 <= ddm_s2;
      bin_last_s3 <= bin_last_s2;
      frame_s3 <= frame_s2;
      power_s3 <= square_i_s2 + square_q_s2;
      acc_prior_s3 <= first_s2 ? '0 : acc_rdata_s2;
      acc_addr_s3 <= acc_addr_s2;
      map_column_s3 <= map_column_s2;
      map_addr_s3 <= map_addr_s2;
    end
  end

  // Accumulate the power
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      last_s4 <= last_s3;
      ddm_s4 <= ddm_s3;
      bin_last_s4 <= bin_last_s3;
      frame_s4 <= frame_s3;
      acc_s4 <= acc_prior_s3 + AccWidth'(power_s3);
      acc_addr_s4 <= acc_addr_s3;
      map_column_s4 <= map_column_s3;
      map_addr_s4 <= map_addr_s3;
    end
  end

  // Fold the totals of a DDM frame's range bin
  assign lane_fold_valid = valid_s4 && last_s4 && ddm_s4;

  mrs_nci_fold u_fold (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_frames        (seq_frames),
      .lane_fold_valid   (lane_fold_valid),
      .lane_fold_total   (acc_s4[TotalWidth-1:0]),
      .lane_fold_bin     (acc_addr_s4[DopplerBinWidth-1:0]),
      .lane_fold_bin_last(bin_last_s4),
      .lane_fold_addr    (map_addr_s4),
      .lane_fold_frame   (frame_s4),
      .fold_lane_valid   (fold_lane_valid),
      .fold_lane_sum     (fold_lane_sum),
      .fold_lane_rotation(fold_lane_rotation),
      .fold_lane_column  (fold_lane_column),
      .fold_lane_addr    (fold_lane_addr)
  );

  // Convert a TDM frame's last-channel sum or a folded sum. Only one frame is
  // in the Doppler pass at a time, so the two never meet.
  assign tdm_convert_s4 = valid_s4 && last_s4 && !ddm_s4;
  assign convert_s4 = tdm_convert_s4 || fold_lane_valid;
  assign sum_s4 = fold_lane_valid ? fold_lane_sum : SumWidth'(acc_s4);

  // Find the leading one
  always_comb begin
    exponent_s4 = '0;
    for (int unsigned bit_index = 0; bit_index < SumWidth; bit_index++) begin
      if (sum_s4[bit_index]) begin
        exponent_s4 = ExponentWidth'(bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_s5 <= 1'b0;
    end else begin
      convert_s5 <= convert_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (convert_s4) begin
      sum_s5 <= sum_s4;
      exponent_s5 <= exponent_s4;
      zero_s5 <= (sum_s4 == '0);
      map_column_s5 <= fold_lane_valid ? fold_lane_column : map_column_s4;
      map_addr_s5 <= fold_lane_valid ? fold_lane_addr : map_addr_s4;
      rotation_s5 <= fold_lane_valid ? fold_lane_rotation : '0;
    end
  end

  // Take the 8 bits below the leading one
  assign sum_padded_s5 = {sum_s5, MantissaWidth'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_s6 <= 1'b0;
    end else begin
      convert_s6 <= convert_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (convert_s5) begin
      mantissa_s6 <= sum_padded_s5[exponent_s5+:MantissaWidth];
      exponent_s6 <= exponent_s5;
      zero_s6 <= zero_s5;
      map_column_s6 <= map_column_s5;
      map_addr_s6 <= map_addr_s5;
      rotation_s6 <= rotation_s5;
    end
  end

  // Look up the log2 fraction
  mrs_nci_log2_rom u_log2_rom (
      .clk         (clk),
      .enable      (convert_s6),
      .in_mantissa (mantissa_s6),
      .out_fraction(fraction_s7)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_s7 <= 1'b0;
    end else begin
      convert_s7 <= convert_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (convert_s6) begin
      exponent_s7 <= exponent_s6;
      zero_s7 <= zero_s6;
      map_column_s7 <= map_column_s6;
      map_addr_s7 <= map_addr_s6;
      rotation_s7 <= rotation_s6;
    end
  end

  // Write the map cell
  assign lane_map_write_valid = convert_s7;
  assign lane_map_write_column = map_column_s7;
  assign lane_map_write_addr = map_addr_s7;
  assign lane_map_write_value = zero_s7 ? '0 : {ExponentPad'(0), exponent_s7, fraction_s7};
  assign lane_map_write_rotation = rotation_s7;

endmodule
