// CFAR checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_cfar_chk #(
    parameter int unsigned MaxTrain = 32,
    parameter int unsigned RankWidth = 7,
    parameter int unsigned OutDepth = 4,
    parameter int unsigned OutLevelWidth = 3
) (
    input logic clk,
    input logic rst_n,
    input logic seq_cfar_start,
    input logic idle,
    input logic scanning,
    input logic doppler_done,
    input logic pass_doppler,
    input logic order_mode,
    input logic [mrs_pkg::MapKeyWidth-1:0] key_last,
    input logic [mrs_pkg::DopplerBinWidth-1:0] bin_last,
    input logic ddm,
    input logic [3:0] start_log_loops,
    input logic start_ddm,
    input logic [mrs_pkg::DdmLogBandsWidth-1:0] start_log_bands,
    input logic cfar_nci_read_valid,
    input logic [mrs_pkg::MapKeyWidth-1:0] cfar_nci_read_k,
    input logic [mrs_pkg::DopplerBinWidth-1:0] cfar_nci_read_d,
    input logic [mrs_pkg::RotationWidth-1:0] nci_cfar_read_rotation,
    input logic cfar_pk_valid,
    input logic cfar_pk_ready,
    input mrs_pkg::cfar_cell_t cfar_pk_cell,
    input logic cfar_seq_done,
    input logic out_push,
    input logic out_in_ready,
    input logic [OutLevelWidth-1:0] out_level,
    input logic flags_write,
    input logic flags_read,
    input logic [$clog2(mrs_pkg::MapCells)-1:0] flags_cells,
    input logic window_shift,
    input logic valid_s0,
    input logic [MaxTrain-1:0] right_mask_s0,
    input logic [MaxTrain-1:0] left_mask_s0,
    input logic [RankWidth-1:0] rank_s0,
    input logic [mrs_pkg::RotationWidth-1:0] rotation_s0,
    input logic occupied_s0,
    input logic launch,
    input logic [3:0] window_guard,
    input logic [RankWidth-1:0] window_rank,
    input logic [5:0] order_train,
    input logic [MaxTrain-1:0][RankWidth-1:0] order_right_rank,
    input logic [MaxTrain-1:0][RankWidth-1:0] order_left_rank,
    input logic [RankWidth-1:0] order_target
);

  // Count the first clock edges
  bit [1:0] edge_count = 2'd0;
  logic checks_off;
  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end
  assign checks_off = edge_count != 2'd2;

  localparam int unsigned AddrWidth = $clog2(mrs_pkg::MapCells);
  localparam int unsigned KeyWidth = mrs_pkg::MapKeyWidth;
  localparam int unsigned BinWidth = mrs_pkg::DopplerBinWidth;
  localparam int unsigned RotationWidth = mrs_pkg::RotationWidth;
  localparam int unsigned MaxGuard = 8;
  localparam int unsigned RightBase = MaxTrain;
  localparam int unsigned MainLength = MaxTrain + 2 * MaxGuard + 2;
  localparam int unsigned Slots = 2 * MaxTrain;

  // Map cell carried beside a window line position
  typedef struct packed {
    logic valid;
    logic [KeyWidth-1:0] k;
    logic [BinWidth-1:0] d;
    logic [RotationWidth-1:0] rotation;
  } cell_id_t;

  logic [mrs_pkg::MapKeyWidth-1:0] expect_k_q;
  logic [mrs_pkg::DopplerBinWidth-1:0] expect_d_q;
  logic [AddrWidth-1:0] map_cells;
  logic order_ranked_q;
  logic [2*MaxTrain:0] order_rank_seen;
  logic [2*MaxTrain:0] order_rank_all;

  cell_id_t read_id_s1;
  cell_id_t read_id_s2;
  cell_id_t enter_id;
  cell_id_t [MainLength-1:0] main_id_q;
  logic [3:0] start_log_doppler;
  cell_id_t [MaxTrain-1:0] left_id_q;
  cell_id_t cut_id;
  cell_id_t [Slots-1:0] train_id;
  logic [Slots-1:0] train_used;
  logic [Slots-1:0][BinWidth-1:0] bin_step;
  int key_step[Slots];
  int offset[Slots];
  logic [Slots-1:0] train_offset_error;
  logic [Slots-1:0] train_guard_error;
  logic train_repeated;
  logic [RankWidth-1:0] train_count;
  logic [RankWidth-1:0] right_count;
  logic [RankWidth-1:0] left_count;
  int right_span;
  int left_span;
  int right_expected;
  int left_expected;
  logic far_valid;
  int far_distance;

  // Check the output handshake
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown(cfar_pk_valid))
  else $error("mrs_cfar_chk: cfar_pk_valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid && !cfar_pk_ready |=> cfar_pk_valid && $stable(
      cfar_pk_cell
  ))
  else $error("mrs_cfar_chk: cell changed before it was taken");

  // Check that the credit keeps the output queue from overflowing
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) out_push |-> out_in_ready)
  else $error("mrs_cfar_chk: output queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      out_level <= OutLevelWidth'(OutDepth))
  else $error("mrs_cfar_chk: output queue level past its depth");

  // Check that a start arrives only when the engine is idle, and that the
  // engine is idle again when it reports done
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) seq_cfar_start |-> idle)
  else $error("mrs_cfar_chk: start while busy");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) cfar_seq_done |-> idle)
  else $error("mrs_cfar_chk: done while busy");

  // Check that map reads stay inside the map of the frame
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) cfar_nci_read_valid |->
      scanning && cfar_nci_read_k <= key_last && cfar_nci_read_d <= bin_last)
  else $error("mrs_cfar_chk: map read outside the map or the scan");

  // Check that the flag memory is either written or read
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(flags_write && flags_read))
  else $error("mrs_cfar_chk: flag write and read in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) flags_write |-> pass_doppler)
  else $error("mrs_cfar_chk: flag write outside the Doppler pass");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) flags_read |-> !pass_doppler)
  else $error("mrs_cfar_chk: flag read outside the range pass");

  // Check that the Doppler pass stored a bit for every cell
  assign map_cells = AddrWidth'((32'(key_last) + 1) * (32'(bin_last) + 1));

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      doppler_done |-> flags_cells == map_cells)
  else $error("mrs_cfar_chk: Doppler pass flag count %0d, map has %0d", flags_cells, map_cells);

  // Check that the window's ranks are a permutation of 1 to 2 x TRAIN from
  // the first start on, outside the start cycle that loads a new TRAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_ranked_q <= 1'b0;
    end else if (launch) begin
      order_ranked_q <= 1'b1;
    end
  end

  always_comb begin
    order_rank_seen = '0;
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      if (slot < 32'(order_train)) begin
        order_rank_seen[order_right_rank[slot]] = 1'b1;
        order_rank_seen[order_left_rank[slot]]  = 1'b1;
      end
    end
    order_rank_all = ((2 * MaxTrain + 1)'(1) << (2 * 32'(order_train) + 1)) - (2 * MaxTrain + 1)'(2);
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      order_ranked_q && !launch |-> order_rank_seen == order_rank_all)
  else $error("mrs_cfar_chk: window ranks are not a permutation of 1 to 2 x TRAIN");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      order_ranked_q && !launch && valid_s0 && rank_s0 != '0 |->
      order_target >= 1 && 32'(order_target) <= 2 * 32'(order_train))
  else $error("mrs_cfar_chk: wanted rank %0d outside the window", order_target);

  // Check the window masks of a cell under test, thermometer codes with the
  // rank inside them. The mask flops are not reset and are loaded only by a
  // window shift, so they hold no meaning without a cell in stage 0.
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 |-> ((right_mask_s0 & (right_mask_s0 + 1'b1)) == '0) && ((left_mask_s0 & (left_mask_s0 + 1'b1)) == '0))
  else $error("mrs_cfar_chk: training mask with a gap");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) valid_s0 |-> RankWidth'($countones(
      {left_mask_s0, right_mask_s0}
  )) >= rank_s0)
  else $error("mrs_cfar_chk: rank past the training cell count");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 |-> occupied_s0 == ({left_mask_s0, right_mask_s0} != '0))
  else $error("mrs_cfar_chk: occupied flag disagrees with the masks");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pass_doppler && window_shift |=> left_mask_s0 == right_mask_s0)
  else $error("mrs_cfar_chk: Doppler window not symmetric");

  // Follow the map cell of every window line position. A value reaches the
  // window two cycles after its read, and a flush shift carries no cell.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_id_s1 <= '0;
      read_id_s2 <= '0;
    end else begin
      read_id_s1 <= '{
          valid: cfar_nci_read_valid,
          k: cfar_nci_read_k,
          d: cfar_nci_read_d,
          rotation: '0
      };
      read_id_s2 <= read_id_s1;
    end
  end

  // Take the rotation that the map returns with the value
  always_comb begin
    enter_id = read_id_s2;
    enter_id.rotation = nci_cfar_read_rotation;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_id_q <= '0;
      left_id_q <= '0;
    end else if (window_shift) begin
      main_id_q <= {main_id_q[MainLength-2:0], enter_id};
      left_id_q <= {left_id_q[MaxTrain-2:0], main_id_q[RightBase+1+2*32'(window_guard)]};
    end
  end

  // Find the cells that the masks select, right slot j one line position on
  // and left slot j in the left line
  always_comb begin
    cut_id = main_id_q[RightBase+1+32'(window_guard)];
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      train_id[slot] = main_id_q[RightBase-slot];
      train_id[MaxTrain+slot] = left_id_q[slot];
      train_used[slot] = right_mask_s0[slot];
      train_used[MaxTrain+slot] = left_mask_s0[slot];
    end
  end

  // Compare every selected cell with the cell under test. A Doppler training
  // cell lies GUARD + 1 + j bins away in its row modulo L, a range training
  // cell as far in its column, and neither is the cell under test or a guard
  // cell.
  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      offset[slot] = 32'(window_guard) + 1 + (slot % MaxTrain);
      if (slot < MaxTrain) begin
        bin_step[slot] = (train_id[slot].d - cut_id.d) & bin_last;
        key_step[slot] = 32'(train_id[slot].k) - 32'(cut_id.k);
      end else begin
        bin_step[slot] = (cut_id.d - train_id[slot].d) & bin_last;
        key_step[slot] = 32'(cut_id.k) - 32'(train_id[slot].k);
      end
      if (pass_doppler) begin
        train_offset_error[slot] = !train_id[slot].valid || train_id[slot].k != cut_id.k ||
            32'(bin_step[slot]) != offset[slot];
        train_guard_error[slot] = 32'(bin_step[slot]) <= 32'(window_guard) ||
            32'(bin_step[slot]) >= 32'(bin_last) + 1 - 32'(window_guard);
      end else begin
        train_offset_error[slot] = !train_id[slot].valid || train_id[slot].d != cut_id.d ||
            key_step[slot] != offset[slot];
        train_guard_error[slot] = (key_step[slot] <= int'(window_guard)) &&
            (key_step[slot] >= -int'(window_guard));
      end
      train_offset_error[slot] &= train_used[slot];
      train_guard_error[slot] &= train_used[slot];
    end
  end

  // Look for a cell selected twice
  always_comb begin
    train_repeated = 1'b0;
    for (int unsigned first = 0; first < Slots; first++) begin
      for (int unsigned second = first + 1; second < Slots; second++) begin
        if (train_used[first] && train_used[second] &&
            train_id[first].k == train_id[second].k && train_id[first].d == train_id[second].d) begin
          train_repeated = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) valid_s0 |-> cut_id.valid)
  else $error("mrs_cfar_chk: cell under test was never read");

  // Check that the cell under test keeps the rotation read with its value
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 |-> rotation_s0 == cut_id.rotation)
  else
    $error(
        "mrs_cfar_chk: cell (%0d, %0d) has rotation %0d, read with %0d",
        cut_id.k,
        cut_id.d,
        rotation_s0,
        cut_id.rotation
    );

  // Check that a TDM map returns rotation 0, and the map size of the frame,
  // Ld = L / M Doppler bins in a DDM frame
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      read_id_s2.valid && !ddm |-> nci_cfar_read_rotation == '0)
  else
    $error(
        "mrs_cfar_chk: TDM map cell (%0d, %0d) read with rotation %0d",
        read_id_s2.k,
        read_id_s2.d,
        nci_cfar_read_rotation
    );

  assign start_log_doppler = start_log_loops - (start_ddm ? 4'(start_log_bands) : 4'd0);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_cfar_start && idle |=> ddm == $past(
      start_ddm
  ) && 32'(bin_last) + 1 == 32'd1 << $past(
      start_log_doppler
  ))
  else $error("mrs_cfar_chk: map of %0d Doppler bins taken for the frame", 32'(bin_last) + 1);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 |-> train_offset_error == '0)
  else
    $error(
        "mrs_cfar_chk: training cell off its offset from (%0d, %0d), slots %h",
        cut_id.k,
        cut_id.d,
        train_offset_error
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 |-> train_guard_error == '0)
  else
    $error(
        "mrs_cfar_chk: training cell on the cell under test (%0d, %0d) or a guard cell, slots %h",
        cut_id.k,
        cut_id.d,
        train_guard_error
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) valid_s0 |-> !train_repeated)
  else $error("mrs_cfar_chk: cell counted twice in the window of (%0d, %0d)", cut_id.k, cut_id.d);

  // Check the Doppler window reach, at most floor((L - 1) / 2) bins with at
  // least one training cell per side
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) pass_doppler && !launch |->
      order_train != '0 && 32'(window_guard) + 32'(order_train) <= 32'(bin_last) / 2)
  else
    $error(
        "mrs_cfar_chk: Doppler window GUARD %0d and %0d training cells past %0d bins",
        window_guard,
        order_train,
        32'(bin_last) / 2
    );

  // Check the training cell counts, every Doppler cell has the whole cut
  // window and a range cell loses the cells past the cube edges
  assign right_count = RankWidth'($countones(right_mask_s0));
  assign left_count  = RankWidth'($countones(left_mask_s0));
  assign train_count = right_count + left_count;
  assign right_span  = 32'(key_last) - 32'(cut_id.k) - 32'(window_guard);
  assign left_span   = 32'(cut_id.k) - 32'(window_guard);

  always_comb begin
    if (pass_doppler) begin
      right_expected = 32'(order_train);
      left_expected  = 32'(order_train);
    end else begin
      right_expected = (right_span <= 0) ? 0 : (right_span < 32'(order_train)) ? right_span :
          32'(order_train);
      left_expected = (left_span <= 0) ? 0 : (left_span < 32'(order_train)) ? left_span :
          32'(order_train);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 |-> 32'(right_count) == right_expected && 32'(left_count) == left_expected)
  else
    $error(
        "mrs_cfar_chk: cell (%0d, %0d) has %0d and %0d training cells, expected %0d and %0d",
        cut_id.k,
        cut_id.d,
        left_count,
        right_count,
        left_expected,
        right_expected
    );

  // Check the rank, RANK clamped to the training cell count
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 |-> rank_s0 == ((train_count < window_rank) ? train_count : window_rank))
  else
    $error("mrs_cfar_chk: rank %0d for RANK %0d and %0d cells", rank_s0, window_rank, train_count);

  // Cover a Doppler window cut to floor((L - 1) / 2) bins
  c_doppler_cut :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 && pass_doppler && 32'(window_guard) + 32'(order_train) == 32'(bin_last) / 2);

  // Check the cell order, d then k, with last on the final cell
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_k_q <= '0;
      expect_d_q <= '0;
    end else if (launch) begin
      expect_k_q <= '0;
      expect_d_q <= '0;
    end else if (cfar_pk_valid && cfar_pk_ready) begin
      if (cfar_pk_cell.k == key_last) begin
        expect_k_q <= '0;
        expect_d_q <= expect_d_q + 1'b1;
      end else begin
        expect_k_q <= expect_k_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid |-> cfar_pk_cell.k == expect_k_q && cfar_pk_cell.d == expect_d_q)
  else
    $error(
        "mrs_cfar_chk: cell (%0d, %0d) out of order, expected (%0d, %0d)",
        cfar_pk_cell.k,
        cfar_pk_cell.d,
        expect_k_q,
        expect_d_q
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid |-> cfar_pk_cell.last == (cfar_pk_cell.k == key_last && cfar_pk_cell.d == bin_last))
  else $error("mrs_cfar_chk: last flag on the wrong cell");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid && !ddm |-> cfar_pk_cell.rotation == '0)
  else
    $error(
        "mrs_cfar_chk: TDM cell (%0d, %0d) with rotation %0d",
        cfar_pk_cell.k,
        cfar_pk_cell.d,
        cfar_pk_cell.rotation
    );

  // Cover a DDM cell of a rotation other than 0 and a DDM detection
  c_ddm_rotation :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid && ddm && cfar_pk_cell.rotation != '0);

  c_ddm_detection :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid && cfar_pk_ready && ddm && cfar_pk_cell.detected);

  // Check that a detection beats its statistic
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid && cfar_pk_cell.detected |-> cfar_pk_cell.value > cfar_pk_cell.statistic)
  else $error("mrs_cfar_chk: detected cell not above its statistic");

  // Check that done follows the last cell and is one pulse
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid && cfar_pk_ready && cfar_pk_cell.last |=> cfar_seq_done)
  else $error("mrs_cfar_chk: no done after the last cell");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) cfar_seq_done |=> !cfar_seq_done)
  else $error("mrs_cfar_chk: done longer than one cycle");

  // Cover a stalled cell, a detection and a Doppler pass handover
  c_cell_held :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid && !cfar_pk_ready ##1 cfar_pk_valid && cfar_pk_ready);

  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_pk_valid && cfar_pk_ready && cfar_pk_cell.detected);

  cover property (@(posedge clk) disable iff (!rst_n || checks_off) doppler_done);

  // Cover range windows cut at either cube edge, in both modes, and the
  // ordered statistic at rank 1 and at the training cell count
  c_average_edge_left :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 && !pass_doppler && !order_mode && left_mask_s0 == '0 && right_mask_s0 != '0);

  c_average_edge_right :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 && !pass_doppler && !order_mode && right_mask_s0 == '0 && left_mask_s0 != '0);

  c_order_edge_left :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 && !pass_doppler && order_mode && left_mask_s0 == '0 && right_mask_s0 != '0);

  c_order_edge_right :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 && !pass_doppler && order_mode && right_mask_s0 == '0 && left_mask_s0 != '0);

  c_order_rank_one :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 && order_mode && rank_s0 == RankWidth'(1));

  c_order_rank_all :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 && order_mode && rank_s0 > RankWidth'(1) && RankWidth'($countones(
      {left_mask_s0, right_mask_s0}
  )) == rank_s0);

  // Find the outer training positions, left and right slot TRAIN - 1, and
  // their distance in the map stream
  always_comb begin
    far_valid = 1'b0;
    far_distance = 0;
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      if (slot + 1 == 32'(order_train)) begin
        far_valid = train_id[slot].valid && train_id[MaxTrain+slot].valid;
        far_distance = (32'(train_id[slot].d) - 32'(train_id[MaxTrain+slot].d)) * (32'(key_last) + 1) +
            32'(train_id[slot].k) - 32'(train_id[MaxTrain+slot].k);
      end
    end
  end

  // Cover an ordered-statistic range window whose outer training positions,
  // both map cells, lie more than 8 range columns apart
  c_order_window_columns :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      valid_s0 && !pass_doppler && order_mode && far_valid && far_distance > 8 * (32'(key_last) + 1));

endmodule
