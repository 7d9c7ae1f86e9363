// DDM band fold of one NCI stream

module mrs_nci_fold #(
    localparam int unsigned MapColumnWidth = 2,
    localparam int unsigned MapAddrWidth   = 13,
    localparam int unsigned TotalWidth     = 36,
    localparam int unsigned SumWidth       = 40
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  mrs_pkg::frame_desc_t [  mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input  logic                                                lane_fold_valid,
    input  logic                 [              TotalWidth-1:0] lane_fold_total,
    input  logic                 [mrs_pkg::DopplerBinWidth-1:0] lane_fold_bin,
    input  logic                                                lane_fold_bin_last,
    input  logic                 [            MapAddrWidth-1:0] lane_fold_addr,
    input  logic                 [   mrs_pkg::FrameIdWidth-1:0] lane_fold_frame,
    output logic                                                fold_lane_valid,
    output logic                 [                SumWidth-1:0] fold_lane_sum,
    output logic                 [  mrs_pkg::RotationWidth-1:0] fold_lane_rotation,
    output logic                 [          MapColumnWidth-1:0] fold_lane_column,
    output logic                 [            MapAddrWidth-1:0] fold_lane_addr
);

  import mrs_pkg::*;

  localparam int unsigned NumSlots = 3;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned SlotDepth = 1 << DopplerBinWidth;
  localparam int unsigned FoldedBinWidth = DopplerBinWidth - 1;
  localparam int unsigned LogLoopsWidth = 4;
  localparam int unsigned NumScores = DdmMaxBands;
  localparam int unsigned TotalIndex = NumScores;
  localparam int unsigned NumSums = NumScores + 1;
  localparam int unsigned LowWidth = 20;
  localparam int unsigned HighWidth = SumWidth - LowWidth;
  localparam int unsigned TotalHighWidth = TotalWidth - LowWidth;
  localparam int unsigned NumLevels = 4;
  localparam int unsigned NumPairs = NumScores - 1;
  localparam int unsigned NumNodes = 2 * NumScores - 1;

  typedef logic [SlotWidth-1:0] slot_t;

  // Geometry of a range bin in the totals buffer
  typedef struct packed {
    logic [MapAddrWidth-1:0]  addr;
    logic [LogLoopsWidth-1:0] log_folded;
    logic [RotationWidth-1:0] last_band;
    logic [DdmMaxBands-1:0]   empty;
  } slot_info_t;

  // Map cell of a folded bin
  typedef struct packed {
    logic [MapAddrWidth-1:0]   addr;
    logic [MapColumnWidth-1:0] column;
    logic [RotationWidth-1:0]  last_band;
  } fold_cell_t;

  // Rotation competing for the smallest score
  typedef struct packed {
    logic valid;
    logic [RotationWidth-1:0] rotation;
    logic [SumWidth-1:0] score;
  } candidate_t;

  logic bin_done;
  logic [DdmMaxBands-1:0] bin_occupancy;
  logic [DdmMaxBands-1:0] bin_band_mask;
  slot_info_t bin_info;
  logic [NumSlots-1:0] slot_set;
  logic [NumSlots-1:0] slot_clear;

  logic [NumSlots-1:0] slot_full_q;
  slot_info_t slot_info_q[NumSlots];
  slot_t write_slot_q;
  slot_t fold_slot_q;
  logic fold_busy_q;
  logic [RotationWidth-1:0] band_q;
  logic [FoldedBinWidth-1:0] folded_q;

  slot_info_t fold_info;
  logic fold_start;
  logic read_s0;
  logic band_last_s0;
  logic folded_last_s0;
  logic fold_end_s0;
  logic [DopplerBinWidth-1:0] read_addr_s0;
  logic [NumSums-1:0] add_s0;
  fold_cell_t cell_s0;

  logic read_s1;
  logic first_s1;
  logic last_s1;
  logic [NumSums-1:0] add_s1;
  slot_t slot_s1;
  fold_cell_t cell_s1;
  logic [TotalWidth-1:0] slot_rdata_s1[NumSlots];

  logic valid_s2;
  logic first_s2;
  logic last_s2;
  logic [NumSums-1:0] add_s2;
  fold_cell_t cell_s2;
  logic [TotalWidth-1:0] total_s2;

  logic valid_s3;
  logic first_s3;
  logic last_s3;
  logic [NumSums-1:0] add_s3;
  fold_cell_t cell_s3;
  logic [TotalHighWidth-1:0] total_high_s3;
  logic [NumSums-1:0] carry_s3;
  logic [LowWidth-1:0] sum_low_q[NumSums];
  logic [HighWidth-1:0] sum_high_q[NumSums];
  logic [HighWidth-1:0] sum_high_s3[NumSums];

  logic score_ready_s4;
  fold_cell_t cell_s4;
  logic [NumSums-1:0][SumWidth-1:0] sum_s4;

  candidate_t node[NumNodes];
  logic [2:0] flags_q[NumPairs];
  logic level_pulse[NumLevels+1];
  logic flag_pulse_q[NumLevels];
  logic [SumWidth-1:0] level_total[NumLevels+1];
  fold_cell_t level_cell[NumLevels+1];

  logic diff_valid_s13;
  logic borrow_s13;
  logic [LowWidth-1:0] low_diff_s13;
  logic [HighWidth-1:0] high_diff_s13;
  logic [RotationWidth-1:0] rotation_s13;
  logic [MapColumnWidth-1:0] column_s13;
  logic [MapAddrWidth-1:0] addr_s13;

  function automatic slot_t next_slot(slot_t slot);
    return (slot == slot_t'(NumSlots - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Pair p of the minimum tree compares nodes 2p and 2p + 1 into node 16 + p
  function automatic int unsigned pair_level(int unsigned pair);
    int unsigned level;
    level = 0;
    for (int unsigned step = 1; step < NumLevels; step++) begin
      if (pair >= NumScores - (NumScores >> step)) begin
        level = step;
      end
    end
    return level;
  endfunction

  // Find the empty bands of a finished range bin
  assign bin_done = lane_fold_valid && lane_fold_bin_last;
  assign bin_band_mask = DdmMaxBands'((32'd1 << (32'd1 << seq_frames[lane_fold_frame].ddm.log_bands)) - 32'd1);

  always_comb begin
    bin_occupancy = '0;
    for (int unsigned tx = 0; tx < DdmMaxTx; tx++) begin
      if (DdmTxWidth'(tx) < seq_frames[lane_fold_frame].ddm.tx_count) begin
        bin_occupancy[seq_frames[lane_fold_frame].ddm.bands[tx]] = 1'b1;
      end
    end
  end

  assign bin_info.addr = lane_fold_addr;
  assign bin_info.log_folded = seq_frames[lane_fold_frame].log_loops -
      LogLoopsWidth'(seq_frames[lane_fold_frame].ddm.log_bands);
  assign bin_info.last_band = RotationWidth'(
      (32'd1 << seq_frames[lane_fold_frame].ddm.log_bands) - 32'd1);
  assign bin_info.empty = ~bin_occupancy & bin_band_mask;

  // Hand a finished bin to the engine and take the next slot
  assign slot_set = bin_done ? (NumSlots'(1) << write_slot_q) : '0;
  assign slot_clear = fold_end_s0 ? (NumSlots'(1) << fold_slot_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q  <= '0;
      write_slot_q <= '0;
    end else begin
      slot_full_q <= (slot_full_q & ~slot_clear) | slot_set;
      if (bin_done) begin
        write_slot_q <= next_slot(write_slot_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bin_done) begin
      slot_info_q[write_slot_q] <= bin_info;
    end
  end

  // Read the full slot in transposed order, M bands of each folded bin
  assign fold_info = slot_info_q[fold_slot_q];
  assign fold_start = !fold_busy_q && slot_full_q[fold_slot_q];
  assign read_s0 = fold_start || fold_busy_q;
  assign band_last_s0 = (band_q == fold_info.last_band);
  assign folded_last_s0 = (DopplerBinWidth'(folded_q) ==
                           DopplerBinWidth'((32'd1 << fold_info.log_folded) - 32'd1));
  assign fold_end_s0 = read_s0 && band_last_s0 && folded_last_s0;
  assign read_addr_s0 = (DopplerBinWidth'(band_q) << fold_info.log_folded) |
      DopplerBinWidth'(folded_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_busy_q <= 1'b0;
      fold_slot_q <= '0;
      band_q <= '0;
      folded_q <= '0;
    end else if (read_s0) begin
      fold_busy_q <= !fold_end_s0;
      band_q <= band_last_s0 ? '0 : band_q + 1'b1;
      if (band_last_s0) begin
        folded_q <= folded_last_s0 ? '0 : folded_q + 1'b1;
      end
      if (fold_end_s0) begin
        fold_slot_q <= next_slot(fold_slot_q);
      end
    end
  end

  // Mark the rotations whose empty bands hold this band
  always_comb begin
    for (int unsigned rotation = 0; rotation < NumScores; rotation++) begin
      add_s0[rotation] = (RotationWidth'(rotation) <= fold_info.last_band) &&
          fold_info.empty[(band_q - RotationWidth'(rotation)) & fold_info.last_band];
    end
    add_s0[TotalIndex] = 1'b1;
  end

  assign cell_s0.addr = fold_info.addr | MapAddrWidth'(folded_q >> MapColumnWidth);
  assign cell_s0.column = folded_q[MapColumnWidth-1:0];
  assign cell_s0.last_band = fold_info.last_band;

  // Totals buffer, one single-port RAM per range bin. The writer and the
  // engine never own the same slot.
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    logic write_here;
    logic read_here;

    assign write_here = lane_fold_valid && (write_slot_q == slot_t'(slot));
    assign read_here  = read_s0 && (fold_slot_q == slot_t'(slot));

    mrs_ram_sp #(
        .Depth(SlotDepth),
        .Width(TotalWidth)
    ) u_totals (
        .clk  (clk),
        .en   (write_here || read_here),
        .we   (write_here),
        .addr (write_here ? lane_fold_bin : read_addr_s0),
        .wdata(lane_fold_total),
        .rdata(slot_rdata_s1[slot])
    );
  end

  // Wait for the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
    end else begin
      read_s1 <= read_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s0) begin
      first_s1 <= (band_q == '0);
      last_s1  <= band_last_s0;
      add_s1   <= add_s0;
      slot_s1  <= fold_slot_q;
      cell_s1  <= cell_s0;
    end
  end

  // Register the total
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s1) begin
      first_s2 <= first_s1;
      last_s2  <= last_s1;
      add_s2   <= add_s1;
      cell_s2  <= cell_s1;
      total_s2 <= slot_rdata_s1[slot_s1];
    end
  end

  // Accumulate the scores and the total, low half first and the high half
  // with its carry a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      first_s3 <= first_s2;
      last_s3 <= last_s2;
      add_s3 <= add_s2;
      cell_s3 <= cell_s2;
      total_high_s3 <= total_s2[TotalWidth-1:LowWidth];
    end
  end

  for (genvar sum = 0; sum < NumSums; sum++) begin : g_sum
    logic [ LowWidth-1:0] low_base_s2;
    logic [ LowWidth-1:0] low_term_s2;
    logic [HighWidth-1:0] high_base_s3;
    logic [HighWidth-1:0] high_term_s3;

    assign low_base_s2 = first_s2 ? '0 : sum_low_q[sum];
    assign low_term_s2 = add_s2[sum] ? total_s2[LowWidth-1:0] : '0;

    always_ff @(posedge clk) begin
      if (valid_s2) begin
        {carry_s3[sum], sum_low_q[sum]} <= {1'b0, low_base_s2} + {1'b0, low_term_s2};
      end
    end

    assign high_base_s3 = first_s3 ? '0 : sum_high_q[sum];
    assign high_term_s3 = add_s3[sum] ? HighWidth'(total_high_s3) : '0;
    assign sum_high_s3[sum] = high_base_s3 + high_term_s3 + HighWidth'(carry_s3[sum]);

    always_ff @(posedge clk) begin
      if (valid_s3) begin
        sum_high_q[sum] <= sum_high_s3[sum];
      end
    end

    // Hold the finished sums for the minimum, M cycles at least
    always_ff @(posedge clk) begin
      if (valid_s3 && last_s3) begin
        sum_s4[sum] <= {sum_high_s3[sum], sum_low_q[sum]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_ready_s4 <= 1'b0;
    end else begin
      score_ready_s4 <= valid_s3 && last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && last_s3) begin
      cell_s4 <= cell_s3;
    end
  end

  // Take the smallest score, the lower rotation on a tie. Each level compares
  // the halves in one cycle and selects in the next. Its inputs change at
  // most every second cycle, because a folded bin has M >= 2 bands.
  for (genvar rotation = 0; rotation < NumScores; rotation++) begin : g_leaf
    if (rotation == 0) begin : g_first
      assign node[rotation].valid = 1'b1;
    end else begin : g_other
      assign node[rotation].valid = (RotationWidth'(rotation) <= cell_s4.last_band);
    end
    assign node[rotation].rotation = RotationWidth'(rotation);
    assign node[rotation].score = sum_s4[rotation];
  end

  assign level_pulse[0] = score_ready_s4;
  assign level_total[0] = sum_s4[TotalIndex];
  assign level_cell[0]  = cell_s4;

  for (genvar level = 0; level < NumLevels; level++) begin : g_level
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flag_pulse_q[level]  <= 1'b0;
        level_pulse[level+1] <= 1'b0;
      end else begin
        flag_pulse_q[level]  <= level_pulse[level];
        level_pulse[level+1] <= flag_pulse_q[level];
      end
    end

    always_ff @(posedge clk) begin
      if (flag_pulse_q[level]) begin
        level_total[level+1] <= level_total[level];
        level_cell[level+1]  <= level_cell[level];
      end
    end
  end

  for (genvar pair = 0; pair < NumPairs; pair++) begin : g_pair
    localparam int unsigned Level = pair_level(pair);
    candidate_t lower;
    candidate_t upper;
    logic take_upper;

    assign lower = node[2*pair];
    assign upper = node[2*pair+1];

    always_ff @(posedge clk) begin
      if (level_pulse[Level]) begin
        flags_q[pair] <= {
          upper.score[SumWidth-1:LowWidth] < lower.score[SumWidth-1:LowWidth],
          upper.score[SumWidth-1:LowWidth] == lower.score[SumWidth-1:LowWidth],
          upper.score[LowWidth-1:0] < lower.score[LowWidth-1:0]
        };
      end
    end

    assign take_upper = upper.valid && (flags_q[pair][2] || (flags_q[pair][1] && flags_q[pair][0]));

    always_ff @(posedge clk) begin
      if (flag_pulse_q[Level]) begin
        node[NumScores+pair] <= take_upper ? upper : lower;
      end
    end
  end

  // Subtract the smallest score from the total in two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid_s13 <= 1'b0;
    end else begin
      diff_valid_s13 <= level_pulse[NumLevels];
    end
  end

  always_ff @(posedge clk) begin
    if (level_pulse[NumLevels]) begin
      {borrow_s13, low_diff_s13} <= {1'b0, level_total[NumLevels][LowWidth-1:0]} -
          {1'b0, node[NumNodes-1].score[LowWidth-1:0]};
      high_diff_s13 <= level_total[NumLevels][SumWidth-1:LowWidth] - node[NumNodes-1].score[SumWidth-1:LowWidth];
      rotation_s13 <= node[NumNodes-1].rotation;
      column_s13 <= level_cell[NumLevels].column;
      addr_s13 <= level_cell[NumLevels].addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_lane_valid <= 1'b0;
    end else begin
      fold_lane_valid <= diff_valid_s13;
    end
  end

  always_ff @(posedge clk) begin
    if (diff_valid_s13) begin
      fold_lane_sum <= {high_diff_s13 - HighWidth'(borrow_s13), low_diff_s13};
      fold_lane_rotation <= rotation_s13;
      fold_lane_column <= column_s13;
      fold_lane_addr <= addr_s13;
    end
  end

endmodule
