// Doppler reader pipeline lane

// The lane owns the banks of the bins of its parity. Writes come only in the
// write slot and reads only in the read slot, so a bank never sees both.
module mrs_doppler_reader_lane #(
    parameter int unsigned Pipe = 0,
    parameter int unsigned LaneBanks = 8,
    parameter int unsigned GroupBanks = 4,
    parameter int unsigned BankDepth = 512,
    parameter int unsigned WordWidth = 64,
    parameter int unsigned CoefDepth = 128,
    parameter int unsigned PairWidth = 8,
    parameter int unsigned RowWidth = 8,
    parameter int unsigned BlockCountWidth = 8,
    parameter int unsigned OutputDepth = 12,
    localparam int unsigned BankAddrWidth = $clog2(BankDepth),
    localparam int unsigned CoefAddrWidth = $clog2(CoefDepth),
    localparam int unsigned CoefPairWidth = 2 * mrs_pkg::WindowCoefWidth
) (
    input logic clk,
    input logic rst_n,
    input logic reader_lane_start,
    input logic reader_lane_read_slot,
    input logic reader_lane_abort,
    input logic reader_lane_window_enable,
    input logic [PairWidth-1:0] reader_lane_pair_last,
    input logic [PairWidth-1:0] reader_lane_pair_half,
    input logic [BankAddrWidth-1:0] reader_lane_block_words,
    input logic [RowWidth-1:0] reader_lane_row_last,
    input logic reader_lane_row_half,
    input logic [mrs_pkg::ChannelWidth-1:0] reader_lane_channel_last,
    input logic [mrs_pkg::FrameIdWidth-1:0] reader_lane_frame,
    input logic [mrs_pkg::OutShiftWidth-1:0] reader_lane_out_shift,
    input logic [mrs_pkg::BinCountWidth-1:0] reader_lane_bin_count,
    input logic [BlockCountWidth-1:0] fill_lane_blocks_written,
    input logic [1:0] fill_lane_write_valid,
    input logic [1:0][BankAddrWidth-1:0] fill_lane_write_addr,
    input logic [1:0][GroupBanks-1:0][WordWidth-1:0] fill_lane_write_data,
    input logic reader_lane_coef_write,
    input logic [CoefAddrWidth-1:0] reader_lane_coef_addr,
    input logic [CoefPairWidth-1:0] reader_lane_coef_data,
    output logic dr_seq_valid,
    input logic dr_seq_ready,
    output mrs_pkg::sample_t dr_seq_data,
    output logic dr_seq_first,
    output logic dr_seq_last,
    output mrs_pkg::xform_desc_t dr_seq_desc,
    output logic lane_reader_block_done,
    output logic lane_reader_pass_done,
    output logic lane_reader_idle
);

  import mrs_pkg::AuxWidth;
  import mrs_pkg::BinWidth;
  import mrs_pkg::ChannelWidth;
  import mrs_pkg::FftShiftWidth;
  import mrs_pkg::IndexWidth;
  import mrs_pkg::JobDoppler;
  import mrs_pkg::SampleWidth;
  import mrs_pkg::WindowCoefWidth;
  import mrs_pkg::sample_t;
  import mrs_pkg::sample_word_t;

  localparam int unsigned BankSelectWidth = $clog2(LaneBanks);
  localparam int unsigned CreditWidth = $clog2(OutputDepth + 1);
  localparam int unsigned NumParts = 2;
  localparam int unsigned ElementWidth = WordWidth / 2;
  localparam int unsigned WindowFracBits = mrs_pkg::TwiddleFracBits;
  localparam int unsigned ProductWidth = SampleWidth + WindowCoefWidth + 1;
  localparam int unsigned ScaledWidth = ProductWidth - WindowFracBits;
  localparam int unsigned OutputWidth = $bits(sample_t) + 2;
  localparam logic [WindowCoefWidth-1:0] WindowUnity = WindowCoefWidth'(1 << WindowFracBits);
  localparam logic [CreditWidth-1:0] CreditsPerRead = CreditWidth'(2);
  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};
  localparam logic [BankSelectWidth-1:0] BankSelectLast = BankSelectWidth'(LaneBanks - 1);
  localparam logic [BankSelectWidth-1:0] BankSelectHalf = BankSelectWidth'(LaneBanks / 2 - 1);

  typedef logic signed [ProductWidth-1:0] product_t;

  typedef struct packed {
    logic first;
    logic last;
    sample_t sample;
  } output_t;

  // Read position
  logic [BlockCountWidth-1:0] read_block_q;
  logic [BankSelectWidth-1:0] read_bin_q;
  logic [PairWidth-1:0] read_pair_q;
  logic [BankAddrWidth-1:0] read_base_q;
  logic [ChannelWidth-1:0] read_channel_q;
  logic [RowWidth-1:0] read_row_q;
  logic read_half_q;
  logic [BankSelectWidth-1:0] read_bin_last;
  logic [CreditWidth-1:0] credit_q;
  logic read_go;
  logic read_pair_end;
  logic read_block_end;
  logic [BankAddrWidth-1:0] read_addr;
  logic [CoefAddrWidth-1:0] coef_pair;
  logic coef_swap;

  // Bank and table ports
  logic [LaneBanks-1:0][WordWidth-1:0] bank_rdata;
  logic [CoefPairWidth-1:0] coef_rdata;

  // Word and sample stages
  logic read_s1;
  logic [BankSelectWidth-1:0] bin_s1;
  logic swap_s1;
  logic first_s1;
  logic last_s1;
  logic low_s2;
  logic high_s2;
  logic [WordWidth-1:0] word_s2;
  logic [WindowCoefWidth-1:0] coef_low_s2;
  logic [WindowCoefWidth-1:0] coef_high_s2;
  logic first_s2;
  logic last_s2;
  sample_t sample_s2;
  logic [WindowCoefWidth-1:0] coef_s2;
  logic valid_s3;
  logic first_s3;
  logic last_s3;
  product_t [NumParts-1:0] product_s3;
  logic valid_s4;
  logic first_s4;
  logic last_s4;
  product_t [NumParts-1:0] biased_s4;
  logic valid_s5;
  output_t out_s5;

  // Output queue and transform count
  output_t fifo_out;
  logic fifo_pop;
  // The credit count keeps the queue from filling, the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  logic [$clog2(OutputDepth+1)-1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BankSelectWidth-1:0] out_bin_q;
  logic [ChannelWidth-1:0] out_channel_q;
  logic [RowWidth-1:0] out_row_q;
  logic out_half_q;
  logic [BankSelectWidth-1:0] out_bin_last;
  logic pass_done_q;
  logic out_end;

  // Read one word pair of one bin in every read slot that has room. After an
  // abort no new transform is started, but one already being read is finished
  // because its first sample may already be offered.
  assign read_go = reader_lane_read_slot && (fill_lane_blocks_written != read_block_q) &&
      (credit_q >= CreditsPerRead) && !(reader_lane_abort && read_pair_q == '0);
  assign read_pair_end = (read_pair_q == reader_lane_pair_last);
  assign read_bin_last = read_half_q ? BankSelectHalf : BankSelectLast;
  assign read_block_end = read_pair_end && (read_bin_q == read_bin_last);
  assign read_addr = read_base_q + BankAddrWidth'(read_pair_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_block_q <= '0;
      read_bin_q   <= '0;
      read_pair_q  <= '0;
      read_base_q  <= '0;
    end else if (reader_lane_start) begin
      read_block_q <= '0;
      read_bin_q   <= '0;
      read_pair_q  <= '0;
      read_base_q  <= '0;
    end else if (read_go) begin
      read_pair_q <= read_pair_end ? '0 : read_pair_q + 1'b1;
      if (read_pair_end) begin
        read_bin_q <= read_bin_q + 1'b1;
      end
      if (read_block_end) begin
        read_bin_q   <= '0;
        read_block_q <= read_block_q + 1'b1;
        read_base_q  <= read_base_q + reader_lane_block_words;
      end
    end
  end

  // Follow the channel and row of the block being read, the blocks of the
  // last row are half blocks when K mod 16 is 8
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_channel_q <= '0;
      read_row_q <= '0;
      read_half_q <= 1'b0;
    end else if (reader_lane_start) begin
      read_channel_q <= '0;
      read_row_q <= '0;
      read_half_q <= reader_lane_row_half && (reader_lane_row_last == '0);
    end else if (read_go && read_block_end) begin
      if (read_channel_q == reader_lane_channel_last) begin
        read_channel_q <= '0;
        read_row_q <= read_row_q + 1'b1;
        read_half_q <= reader_lane_row_half && (read_row_q + 1'b1 == reader_lane_row_last);
      end else begin
        read_channel_q <= read_channel_q + 1'b1;
      end
    end
  end

  assign lane_reader_block_done = read_go && read_block_end;

  // Count free output entries, a read takes two and a transfer returns one
  assign fifo_pop = dr_seq_valid && dr_seq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CreditWidth'(OutputDepth);
    end else if (read_go || fifo_pop) begin
      credit_q <= credit_q - (read_go ? CreditsPerRead : '0) + CreditWidth'(fifo_pop);
    end
  end

  // Mirror the pair index in the upper half of the loops
  assign coef_swap = (read_pair_q >= reader_lane_pair_half);
  assign coef_pair = CoefAddrWidth'(coef_swap ? reader_lane_pair_last - read_pair_q : read_pair_q);

  // Bank storage, one word holds an even loop and the loop after it
  for (genvar bank = 0; bank < LaneBanks; bank++) begin : g_bank
    localparam int unsigned Group = bank / GroupBanks;
    localparam int unsigned Member = bank % GroupBanks;
    logic bank_read;
    logic bank_write;

    assign bank_read  = read_go && (read_bin_q == BankSelectWidth'(bank));
    assign bank_write = fill_lane_write_valid[Group];

    mrs_ram_sp #(
        .Depth(BankDepth),
        .Width(WordWidth)
    ) u_bank (
        .clk  (clk),
        .en   (bank_read || bank_write),
        .we   (bank_write),
        .addr (bank_write ? fill_lane_write_addr[Group] : read_addr),
        .wdata(fill_lane_write_data[Group][Member]),
        .rdata(bank_rdata[bank])
    );
  end

  // Window pairs (w[2j], w[2j+1]) in the low and high half
  mrs_ram_sp #(
      .Depth(CoefDepth),
      .Width(CoefPairWidth)
  ) u_coef (
      .clk  (clk),
      .en   (reader_lane_coef_write || read_go),
      .we   (reader_lane_coef_write),
      .addr (reader_lane_coef_write ? reader_lane_coef_addr : coef_pair),
      .wdata(reader_lane_coef_data),
      .rdata(coef_rdata)
  );

  // Track the word being read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      bin_s1   <= read_bin_q;
      swap_s1  <= coef_swap;
      first_s1 <= (read_pair_q == '0);
      last_s1  <= read_pair_end;
    end
  end

  // Hold the word for two cycles, low loop first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_s2  <= 1'b0;
      high_s2 <= 1'b0;
    end else begin
      low_s2  <= read_s1;
      high_s2 <= low_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s1) begin
      word_s2  <= bank_rdata[bin_s1];
      first_s2 <= first_s1;
      last_s2  <= last_s1;
      if (!reader_lane_window_enable) begin
        coef_low_s2  <= WindowUnity;
        coef_high_s2 <= WindowUnity;
      end else if (swap_s1) begin
        coef_low_s2  <= coef_rdata[CoefPairWidth-1:WindowCoefWidth];
        coef_high_s2 <= coef_rdata[WindowCoefWidth-1:0];
      end else begin
        coef_low_s2  <= coef_rdata[WindowCoefWidth-1:0];
        coef_high_s2 <= coef_rdata[CoefPairWidth-1:WindowCoefWidth];
      end
    end
  end

  assign sample_s2 = low_s2 ? sample_t'(word_s2[ElementWidth-1:0]) :
      sample_t'(word_s2[WordWidth-1:ElementWidth]);
  assign coef_s2 = low_s2 ? coef_low_s2 : coef_high_s2;

  // Multiply by the window coefficient
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s3 <= low_s2 || high_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (low_s2 || high_s2) begin
      first_s3 <= low_s2 && first_s2;
      last_s3 <= high_s2 && last_s2;
      product_s3[0] <= product_t'(sample_s2.i) * product_t'({1'b0, coef_s2});
      product_s3[1] <= product_t'(sample_s2.q) * product_t'({1'b0, coef_s2});
    end
  end

  // Round half to even by 17 bits, the quotient's lsb through $unsigned so
  // that slang does not sign-extend it
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      first_s4 <= first_s3;
      last_s4  <= last_s3;
      for (int unsigned part = 0; part < NumParts; part++) begin
        biased_s4[part] <= product_s3[part] + product_t'((1 << (WindowFracBits - 1)) - 1) +
            product_t'($unsigned(product_s3[part][WindowFracBits]));
      end
    end
  end

  // Saturate to 16 bits
  function automatic sample_word_t saturate(logic signed [ScaledWidth-1:0] scaled);
    if (scaled > ScaledWidth'(SampleMax)) begin
      return SampleMax;
    end else if (scaled < ScaledWidth'(SampleMin)) begin
      return SampleMin;
    end
    return scaled[SampleWidth-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      out_s5.first <= first_s4;
      out_s5.last <= last_s4;
      out_s5.sample.i <= saturate(biased_s4[0][ProductWidth-1:WindowFracBits]);
      out_s5.sample.q <= saturate(biased_s4[1][ProductWidth-1:WindowFracBits]);
    end
  end

  // Queue the samples for the pipeline
  mrs_fifo #(
      .Width(OutputWidth),
      .Depth(OutputDepth)
  ) u_output (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s5),
      .in_ready (fifo_in_ready),
      .in_data  (out_s5),
      .out_valid(dr_seq_valid),
      .out_ready(dr_seq_ready),
      .out_data (fifo_out),
      .level    (fifo_level)
  );

  assign dr_seq_data = fifo_out.sample;
  assign dr_seq_first = fifo_out.first;
  assign dr_seq_last = fifo_out.last;

  // Count the transforms taken, bin, then channel, then block
  assign out_end = fifo_pop && fifo_out.last;
  assign out_bin_last = out_half_q ? BankSelectHalf : BankSelectLast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bin_q     <= '0;
      out_channel_q <= '0;
      out_row_q     <= '0;
      out_half_q    <= 1'b0;
      pass_done_q   <= 1'b0;
    end else if (reader_lane_start) begin
      out_bin_q     <= '0;
      out_channel_q <= '0;
      out_row_q     <= '0;
      out_half_q    <= reader_lane_row_half && (reader_lane_row_last == '0);
      pass_done_q   <= 1'b0;
    end else if (out_end) begin
      out_bin_q <= (out_bin_q == out_bin_last) ? '0 : out_bin_q + 1'b1;
      if (out_bin_q == out_bin_last) begin
        if (out_channel_q == reader_lane_channel_last) begin
          out_channel_q <= '0;
          out_row_q <= out_row_q + 1'b1;
          out_half_q <= reader_lane_row_half && (out_row_q + 1'b1 == reader_lane_row_last);
          if (out_row_q == reader_lane_row_last) begin
            pass_done_q <= 1'b1;
          end
        end else begin
          out_channel_q <= out_channel_q + 1'b1;
        end
      end
    end
  end

  assign lane_reader_pass_done = pass_done_q;
  assign lane_reader_idle = (read_pair_q == '0) && !read_s1 && !low_s2 && !high_s2 && !valid_s3 &&
      !valid_s4 && !valid_s5 && !dr_seq_valid;

  // Describe the transform at the head of the queue
  always_comb begin
    dr_seq_desc = '0;
    dr_seq_desc.job = JobDoppler;
    dr_seq_desc.frame = reader_lane_frame;
    dr_seq_desc.channel = out_channel_q;
    dr_seq_desc.index = {out_row_q, out_bin_q, 1'(Pipe)};
    dr_seq_desc.aux = AuxWidth'(0);
    dr_seq_desc.fft_shift = FftShiftWidth'(0);
    dr_seq_desc.out_shift = reader_lane_out_shift;
    dr_seq_desc.bin_start = BinWidth'(0);
    dr_seq_desc.bin_count = reader_lane_bin_count;
  end

endmodule
