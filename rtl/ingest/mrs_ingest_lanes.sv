// Ingest lane datapath

module mrs_ingest_lanes #(
    parameter int unsigned NumLanes = mrs_pkg::NumLanes
) (
    input logic clk,
    input logic rst_n,
    input mrs_pkg::sample_word_t [NumLanes-1:0] fe_i_s1,
    input mrs_pkg::sample_word_t [NumLanes-1:0] fe_q_s1,
    input logic front_lanes_sample_valid,
    input logic front_lanes_sample_first,
    input logic front_lanes_sample_last,
    input logic front_lanes_write_start,
    input mrs_pkg::size_code_t front_lanes_log_size,
    input logic [NumLanes-1:0] front_lanes_lane_mask,
    input logic front_lanes_dc_enable,
    output logic [NumLanes-1:0][1:0][mrs_pkg::SampleWidth:0] lanes_blank_diff,
    input logic blank_lanes_start,
    input logic blank_lanes_flush,
    input logic blank_lanes_half,
    input logic [mrs_pkg::ChirpSlotWidth-1:0] blank_lanes_slot,
    input logic [mrs_pkg::LogMaxFftSize-1:0] blank_lanes_index,
    input mrs_pkg::size_code_t blank_lanes_log_size,
    input logic [4:0] blank_lanes_lane_count,
    input logic [mrs_pkg::FrameIdWidth-1:0] blank_lanes_frame,
    input logic blank_lanes_window_enable,
    input logic [NumLanes-1:0][1:0][mrs_pkg::SampleWidth:0] blank_lanes_value,
    input logic [NumLanes-1:0][2:0] blank_lanes_level,
    input logic [mrs_pkg::WindowCoefWidth-1:0] host_ing_window_coef,
    output logic [1:0] lanes_blanked_count,
    output logic lanes_blanked_restart,
    output logic lanes_blanked_commit,
    output logic [mrs_pkg::FrameIdWidth-1:0] lanes_blanked_frame,
    output logic lanes_buffer_write,
    output logic lanes_buffer_half,
    output logic lanes_buffer_second,
    output logic [2:0] lanes_buffer_bank,
    output logic [1:0][10:0] lanes_buffer_row,
    output logic [1:0][mrs_pkg::EccWordWidth-1:0] lanes_buffer_code
);

  import mrs_pkg::SampleWidth;
  import mrs_pkg::ChirpSlotWidth;
  import mrs_pkg::LogMaxFftSize;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::WindowCoefWidth;
  import mrs_pkg::EccWordWidth;
  import mrs_pkg::size_code_t;
  import mrs_pkg::sample_word_t;

  localparam int unsigned NumParts = 2;
  localparam int unsigned PairLanes = 2;
  localparam int unsigned RankWidth = $clog2(NumLanes);
  localparam int unsigned PairWidth = $clog2(NumLanes / PairLanes);
  localparam int unsigned LaneCountWidth = 5;
  localparam int unsigned IndexWidth = LogMaxFftSize;
  localparam int unsigned RowWidth = 11;
  localparam int unsigned BankWidth = 3;
  localparam int unsigned SumWidth = SampleWidth + LogMaxFftSize;
  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned BiasedWidth = DiffWidth + 1;
  localparam int unsigned LevelWidth = 3;
  localparam int unsigned ProductWidth = DiffWidth + WindowCoefWidth + 1;
  localparam int unsigned WindowFracBits = 17;
  localparam int unsigned ScaledWidth = ProductWidth - WindowFracBits;
  localparam int unsigned MinLogSize = 3;
  localparam int unsigned CoefWait = 3;
  localparam logic [WindowCoefWidth-1:0] WindowUnity = WindowCoefWidth'(1 << WindowFracBits);
  localparam sample_word_t SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam sample_word_t SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  // Blanking levels, as in the look-ahead
  localparam logic [LevelWidth-1:0] LevelPass = 3'd0;
  localparam logic [LevelWidth-1:0] LevelBurst = 3'd4;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [BiasedWidth-1:0] biased_t;
  typedef logic signed [ProductWidth-1:0] product_t;

  // Address fields that travel beside a lane pair
  typedef struct packed {
    logic second;
    logic half;
    logic [BankWidth-1:0] bank;
    logic [PairLanes-1:0][RowWidth-1:0] row;
  } place_t;

  sample_word_t raw[NumLanes][NumParts];
  sum_t sum_q[NumLanes][NumParts];
  logic mean_update_s1;
  logic mean_update_s2;
  size_code_t mean_shift_s1;
  size_code_t mean_shift_s2;
  sum_t mean_biased_s2[NumLanes][NumParts];
  sample_word_t mean_q[NumLanes][NumParts];
  diff_t diff_q[NumLanes][NumParts];
  logic diff_written_q;

  // Rank tables
  logic [NumLanes-1:0] rank_mask_q;
  logic [NumLanes-1:0][RankWidth-1:0] rank_of_lane_q;
  logic [NumLanes-1:0][RankWidth-1:0] lane_of_rank_q;
  logic [NumLanes-1:0][RankWidth-1:0] flush_table_q;

  // Pair engine
  logic engine_active_q;
  logic [PairWidth-1:0] engine_pair_q;
  logic [PairWidth-1:0] engine_pair_last_q;
  logic [LaneCountWidth-1:0] engine_count_q;
  logic engine_half_q;
  logic [ChirpSlotWidth-1:0] engine_slot_q;
  logic [IndexWidth-1:0] engine_index_q;
  size_code_t engine_log_size_q;
  logic [FrameIdWidth-1:0] engine_frame_q;
  logic [NumLanes-1:0][RankWidth-1:0] engine_table_q;
  logic engine_window_enable_q;
  logic engine_chirp_first_q;
  logic engine_chirp_final_q;
  logic [CoefWait-1:0] coef_wait_q;
  logic [WindowCoefWidth-1:0] coef_s3;
  logic [WindowCoefWidth-1:0] coef_q;
  logic [RankWidth-1:0] rank_first;
  logic [RankWidth-1:0] rank_second;

  // Pair pipeline
  logic valid_p1;
  logic second_p1;
  logic half_p1;
  logic [ChirpSlotWidth-1:0] slot_p1;
  logic [IndexWidth-1:0] index_p1;
  size_code_t log_size_p1;
  logic [FrameIdWidth-1:0] frame_p1;
  logic restart_p1;
  logic commit_p1;
  diff_t diff_p1[PairLanes][NumParts];
  logic [LevelWidth-1:0] level_p1[PairLanes];
  logic valid_p2;
  place_t place_p2;
  logic [FrameIdWidth-1:0] frame_p2;
  logic restart_p2;
  logic commit_p2;
  biased_t biased_p2[PairLanes][NumParts];
  logic [LevelWidth-1:0] level_p2[PairLanes];
  logic [PairLanes-1:0] nonzero_p2;
  logic valid_p3;
  place_t place_p3;
  logic [FrameIdWidth-1:0] frame_p3;
  logic restart_p3;
  logic commit_p3;
  diff_t blanked_p3[PairLanes][NumParts];
  logic [PairLanes-1:0] changed_p3;
  logic valid_p4;
  place_t place_p4;
  product_t product_p4[PairLanes][NumParts];
  logic valid_p5;
  place_t place_p5;
  product_t biased_p5[PairLanes][NumParts];
  logic valid_p6;
  place_t place_p6;
  sample_word_t out_p6[PairLanes][NumParts];
  logic valid_p7;
  place_t place_p7;
  logic [PairLanes-1:0][EccWordWidth-1:0] code_p7;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_raw
    assign raw[lane][0] = fe_i_s1[lane];
    assign raw[lane][1] = fe_q_s1[lane];
  end

  // Sum every chirp of every lane
  always_ff @(posedge clk) begin
    if (front_lanes_sample_valid) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          if (front_lanes_sample_first) begin
            sum_q[lane][part] <= sum_t'(raw[lane][part]);
          end else begin
            sum_q[lane][part] <= sum_q[lane][part] + sum_t'(raw[lane][part]);
          end
        end
      end
    end
  end

  // Round the finished sums to the new means
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_update_s1 <= 1'b0;
      mean_update_s2 <= 1'b0;
    end else begin
      mean_update_s1 <= front_lanes_sample_last;
      mean_update_s2 <= mean_update_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (front_lanes_sample_last) begin
      mean_shift_s1 <= front_lanes_log_size;
    end
    if (mean_update_s1) begin
      mean_shift_s2 <= mean_shift_s1;
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_mean
    for (genvar part = 0; part < NumParts; part++) begin : g_part
      sum_t bias_s1;

      // Add the round-half-even bias, the quotient's lsb breaks ties. The lsb is
      // taken through $unsigned, because slang types a bit-select of a signed
      // typedef as signed and the netlist then adds -1 for a set bit.
      always_comb begin
        bias_s1 = '0;
        for (int unsigned shift = 1; shift <= LogMaxFftSize; shift++) begin
          if (mean_shift_s1 == size_code_t'(shift)) begin
            bias_s1 = sum_t'((1 << (shift - 1)) - 1) + sum_t'($unsigned(sum_q[lane][part][shift]));
          end
        end
      end

      always_ff @(posedge clk) begin
        if (mean_update_s1) begin
          mean_biased_s2[lane][part] <= sum_q[lane][part] + bias_s1;
        end
      end

      // Shift into the mean, zero after reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mean_q[lane][part] <= '0;
        end else if (mean_update_s2) begin
          mean_q[lane][part] <= sample_word_t'(mean_biased_s2[lane][part] >>> mean_shift_s2);
        end
      end

      // Remove the mean from the sample being written
      always_ff @(posedge clk) begin
        if (front_lanes_write_start) begin
          if (front_lanes_dc_enable) begin
            diff_q[lane][part] <= diff_t'(raw[lane][part]) - diff_t'(mean_q[lane][part]);
          end else begin
            diff_q[lane][part] <= diff_t'(raw[lane][part]);
          end
        end
      end
    end
  end

  // Mark the first sample written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_written_q <= 1'b0;
    end else if (front_lanes_write_start) begin
      diff_written_q <= 1'b1;
    end
  end

  // Hand the samples to the look-ahead, 0 until the first is written. The
  // gate keeps the port known after reset without a reset on every sample
  // flop, and the look-ahead reads the port only after a write.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_diff
    for (genvar part = 0; part < NumParts; part++) begin : g_part
      assign lanes_blank_diff[lane][part] = diff_written_q ? diff_q[lane][part] : '0;
    end
  end

  // Build the rank tables from the lane mask
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_mask_q <= '0;
      rank_of_lane_q <= '0;
      lane_of_rank_q <= '0;
    end else begin
      rank_mask_q <= front_lanes_lane_mask;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        logic [RankWidth-1:0] rank;
        rank = '0;
        for (int unsigned lower = 0; lower < lane; lower++) begin
          rank = rank + RankWidth'(front_lanes_lane_mask[lower]);
        end
        rank_of_lane_q[lane] <= rank;
      end
      for (int unsigned rank = 0; rank < NumLanes; rank++) begin
        logic [RankWidth-1:0] lane_found;
        lane_found = '0;
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          if (rank_mask_q[lane] && rank_of_lane_q[lane] == RankWidth'(rank)) begin
            lane_found = lane_found | RankWidth'(lane);
          end
        end
        lane_of_rank_q[rank] <= lane_found;
      end
    end
  end

  // Keep the lane order of a chirp for its flush passes
  always_ff @(posedge clk) begin
    if (front_lanes_write_start && front_lanes_sample_last) begin
      flush_table_q <= lane_of_rank_q;
    end
  end

  // Start the pair engine on every pass of the look-ahead
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_active_q <= 1'b0;
      engine_pair_q   <= '0;
    end else if (blank_lanes_start) begin
      engine_active_q <= 1'b1;
      engine_pair_q   <= '0;
    end else if (engine_active_q) begin
      engine_pair_q <= engine_pair_q + 1'b1;
      if (engine_pair_q == engine_pair_last_q) begin
        engine_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (blank_lanes_start) begin
      engine_pair_last_q <= PairWidth'((blank_lanes_lane_count - 1'b1) >> 1);
      engine_count_q <= blank_lanes_lane_count;
      engine_half_q <= blank_lanes_half;
      engine_slot_q <= blank_lanes_slot;
      engine_index_q <= blank_lanes_index;
      engine_log_size_q <= blank_lanes_log_size;
      engine_frame_q <= blank_lanes_frame;
      engine_table_q <= blank_lanes_flush ? flush_table_q : lane_of_rank_q;
      engine_window_enable_q <= blank_lanes_window_enable;
      engine_chirp_first_q <= !blank_lanes_flush && (blank_lanes_index == '0);
      engine_chirp_final_q <= blank_lanes_flush &&
          (blank_lanes_index == IndexWidth'((1 << blank_lanes_log_size) - 1));
    end
  end

  // Take the coefficient two cycles after its request and hold it one more,
  // the last pair of a pass multiplies three cycles after the next request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_wait_q <= '0;
    end else begin
      coef_wait_q <= {coef_wait_q[CoefWait-2:0], blank_lanes_start};
    end
  end

  always_ff @(posedge clk) begin
    if (coef_wait_q[1]) begin
      coef_s3 <= engine_window_enable_q ? host_ing_window_coef : WindowUnity;
    end
    if (coef_wait_q[2]) begin
      coef_q <= coef_s3;
    end
  end

  // Select the two lanes of this pair by rank
  assign rank_first  = {engine_pair_q, 1'b0};
  assign rank_second = {engine_pair_q, 1'b1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
    end else begin
      valid_p1 <= engine_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_active_q) begin
      second_p1 <= (LaneCountWidth'(rank_second) < engine_count_q);
      half_p1 <= engine_half_q;
      slot_p1 <= engine_slot_q + ChirpSlotWidth'(rank_first);
      index_p1 <= engine_index_q;
      log_size_p1 <= engine_log_size_q;
      frame_p1 <= engine_frame_q;
      restart_p1 <= engine_chirp_first_q && (engine_pair_q == '0);
      commit_p1 <= engine_chirp_final_q && (engine_pair_q == engine_pair_last_q);
      level_p1[0] <= blank_lanes_level[engine_table_q[rank_first]];
      level_p1[1] <= blank_lanes_level[engine_table_q[rank_second]];
      for (int unsigned part = 0; part < NumParts; part++) begin
        diff_p1[0][part] <= blank_lanes_value[engine_table_q[rank_first]][part];
        diff_p1[1][part] <= blank_lanes_value[engine_table_q[rank_second]][part];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
      valid_p5 <= 1'b0;
      valid_p6 <= 1'b0;
      valid_p7 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
      valid_p5 <= valid_p4;
      valid_p6 <= valid_p5;
      valid_p7 <= valid_p6;
    end
  end

  // Place both lanes in the chirp buffer
  always_ff @(posedge clk) begin
    if (valid_p1) begin
      logic [RowWidth-1:0] row_base;
      logic [RowWidth-1:0] row_step;
      row_base = RowWidth'(index_p1 >> MinLogSize);
      row_step = RowWidth'(1) << (log_size_p1 - size_code_t'(MinLogSize));
      place_p2.second <= second_p1;
      place_p2.half <= half_p1;
      place_p2.bank <= BankWidth'(index_p1) + BankWidth'(slot_p1);
      place_p2.row[0] <= (slot_p1 << (log_size_p1 - size_code_t'(MinLogSize))) | row_base;
      place_p2.row[1] <= ((slot_p1 << (log_size_p1 - size_code_t'(MinLogSize))) +
          row_step) | row_base;
      frame_p2 <= frame_p1;
      restart_p2 <= restart_p1;
      commit_p2 <= commit_p1;
      level_p2 <= level_p1;
    end
  end

  // Add the round-half-even bias of the ramp shift, the lsb through $unsigned
  always_ff @(posedge clk) begin
    if (valid_p1) begin
      for (int unsigned lane = 0; lane < PairLanes; lane++) begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          biased_t bias;
          bias = '0;
          for (int unsigned shift = 1; shift < LevelBurst; shift++) begin
            if (level_p1[lane] == LevelWidth'(shift)) begin
              bias = biased_t'((1 << (shift - 1)) - 1) +
                  biased_t'($unsigned(diff_p1[lane][part][shift]));
            end
          end
          biased_p2[lane][part] <= biased_t'(diff_p1[lane][part]) + bias;
        end
        nonzero_p2[lane] <= (diff_p1[lane][0] != '0) || (diff_p1[lane][1] != '0);
      end
    end
  end

  // Shift the ramp samples and zero the burst, a shift changes every value
  // but 0, so a lane changes when it is on a ramp and not all zero
  always_ff @(posedge clk) begin
    if (valid_p2) begin
      place_p3   <= place_p2;
      frame_p3   <= frame_p2;
      restart_p3 <= restart_p2;
      commit_p3  <= commit_p2;
      for (int unsigned lane = 0; lane < PairLanes; lane++) begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          if (level_p2[lane] == LevelBurst) begin
            blanked_p3[lane][part] <= '0;
          end else begin
            blanked_p3[lane][part] <= diff_t'(biased_p2[lane][part] >>> level_p2[lane]);
          end
        end
        changed_p3[lane] <= (level_p2[lane] != LevelPass) && nonzero_p2[lane];
      end
    end
  end

  // Count the changed lanes of the pair, and mark the first pair of a chirp
  // and the last pair of its final flush pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_blanked_count   <= '0;
      lanes_blanked_restart <= 1'b0;
      lanes_blanked_commit  <= 1'b0;
      lanes_blanked_frame   <= '0;
    end else begin
      lanes_blanked_count   <= '0;
      lanes_blanked_restart <= 1'b0;
      lanes_blanked_commit  <= 1'b0;
      if (valid_p3) begin
        lanes_blanked_count   <= 2'(changed_p3[0]) + 2'(changed_p3[1] && place_p3.second);
        lanes_blanked_restart <= restart_p3;
        lanes_blanked_commit  <= commit_p3;
        lanes_blanked_frame   <= frame_p3;
      end
    end
  end

  // Multiply by the window coefficient
  always_ff @(posedge clk) begin
    if (valid_p3) begin
      place_p4 <= place_p3;
      for (int unsigned lane = 0; lane < PairLanes; lane++) begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          product_p4[lane][part] <= product_t'(blanked_p3[lane][part]) * product_t'({1'b0, coef_q});
        end
      end
    end
  end

  // Round half to even by 17 bits, the quotient's lsb through $unsigned so
  // that slang does not sign-extend it
  always_ff @(posedge clk) begin
    if (valid_p4) begin
      place_p5 <= place_p4;
      for (int unsigned lane = 0; lane < PairLanes; lane++) begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          biased_p5[lane][part] <= product_p4[lane][part] +
              product_t'((1 << (WindowFracBits - 1)) - 1) +
              product_t'($unsigned(product_p4[lane][part][WindowFracBits]));
        end
      end
    end
  end

  // Saturate to 16 bits
  always_ff @(posedge clk) begin
    if (valid_p5) begin
      place_p6 <= place_p5;
      for (int unsigned lane = 0; lane < PairLanes; lane++) begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          logic signed [ScaledWidth-1:0] scaled;
          scaled = biased_p5[lane][part][ProductWidth-1:WindowFracBits];
          if (scaled > ScaledWidth'(SampleMax)) begin
            out_p6[lane][part] <= SampleMax;
          end else if (scaled < ScaledWidth'(SampleMin)) begin
            out_p6[lane][part] <= SampleMin;
          end else begin
            out_p6[lane][part] <= scaled[SampleWidth-1:0];
          end
        end
      end
    end
  end

  // Encode both words
  for (genvar lane = 0; lane < PairLanes; lane++) begin : g_encode
    logic [EccWordWidth-1:0] code_p6;

    mrs_secded_enc u_encode (
        .in_data ({out_p6[lane][1], out_p6[lane][0]}),
        .out_code(code_p6)
    );

    always_ff @(posedge clk) begin
      if (valid_p6) begin
        code_p7[lane] <= code_p6;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p6) begin
      place_p7 <= place_p6;
    end
  end

  assign lanes_buffer_write = valid_p7;
  assign lanes_buffer_half = place_p7.half;
  assign lanes_buffer_second = place_p7.second;
  assign lanes_buffer_bank = place_p7.bank;
  assign lanes_buffer_row = place_p7.row;
  assign lanes_buffer_code = code_p7;

endmodule
