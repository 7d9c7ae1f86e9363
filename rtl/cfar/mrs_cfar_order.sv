// CFAR ordered statistic, rank-insertion window

module mrs_cfar_order #(
    localparam int unsigned ValueWidth = mrs_pkg::MapValueWidth,
    parameter  int unsigned MaxTrain   = 32,
    localparam int unsigned MaxGuard   = 8,
    localparam int unsigned MaxOffset  = mrs_pkg::MapValueWidth,
    localparam int unsigned MainLength = MaxTrain + 2 * MaxGuard + 2,
    localparam int unsigned LeftLength = MaxTrain + MaxOffset - 1,
    localparam int unsigned TrainWidth = 6,
    localparam int unsigned GuardWidth = 4,
    localparam int unsigned RankWidth  = 7,
    localparam int unsigned KeyWidth   = mrs_pkg::MapKeyWidth,
    localparam int unsigned Latency    = MaxOffset
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  window_order_start,
    input  logic                                  window_order_doppler,
    input  logic [  KeyWidth-1:0]                 window_order_key_last,
    input  logic [TrainWidth-1:0]                 window_order_train,
    input  logic [GuardWidth-1:0]                 window_order_guard,
    input  logic                                  window_order_advance,
    input  logic [ValueWidth-1:0]                 window_order_value,
    input  logic [MainLength-1:0][ValueWidth-1:0] window_order_main_value,
    input  logic [LeftLength-1:0][ValueWidth-1:0] window_order_left_value,
    input  logic [TrainWidth-1:0]                 window_order_left_count_s0,
    input  logic [ RankWidth-1:0]                 window_order_rank_s0,
    output logic [ValueWidth-1:0]                 order_statistic
);

  localparam int unsigned RightBase = MaxTrain;

  // Size the column tag for the two cells furthest apart, the entering cell
  // and the oldest left cell, at the shortest range column (K = 8). Their
  // tags differ by at most Reach / MinColumn + 1 and must not wrap in a signed
  // difference.
  localparam int unsigned MinColumn = 8;
  localparam int unsigned Reach = MainLength + MaxTrain;
  localparam int unsigned TagWidth = $clog2(Reach / MinColumn + 2) + 1;
  localparam int unsigned IndexWidth = $clog2(MainLength);
  localparam int unsigned SlotWidth = $clog2(MaxTrain);

  // A cell orders by its column tag, then its value, then its age. Cells of
  // other range columns sit below (earlier) or above (later) every cell of
  // the column under test, so the truncated window needs no re-ranking when
  // the column changes. Cells left in the lines at start are void, ordered
  // by age only below every new cell.
  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic void_cell;
    logic [ValueWidth-1:0] value;
  } cell_key_t;

  // Tags of the lines beside the window lines
  logic [MainLength-1:0][TagWidth-1:0] main_tag_q;
  logic [MainLength-1:0] main_void_q;
  logic [MaxTrain-1:0][TagWidth-1:0] left_tag_q;
  logic [MaxTrain-1:0] left_void_q;
  logic [KeyWidth-1:0] entry_key_q;
  logic [TagWidth-1:0] entry_tag_q;

  // Ranks and the comparisons with the next cells to enter
  logic [MaxTrain-1:0][RankWidth-1:0] right_rank_q;
  logic [MaxTrain-1:0][RankWidth-1:0] left_rank_q;
  logic [MaxTrain-1:0] right_below_right_q;
  logic [MaxTrain-1:0] right_below_left_q;
  logic [MaxTrain-1:0] left_below_right_q;
  logic [MaxTrain-1:0] left_below_left_q;
  logic left_below_right_enter_q;

  logic [IndexWidth-1:0] feed_index;
  logic [SlotWidth-1:0] train_last;
  logic [MaxTrain-1:0] right_staying;
  logic [MaxTrain-1:0] left_staying;
  cell_key_t [MainLength:0] line_key;
  cell_key_t [MaxTrain-1:0] right_next_key;
  cell_key_t [MaxTrain-1:0] left_next_key;
  cell_key_t right_enter_key;
  cell_key_t left_enter_key;
  logic [MaxTrain-1:0] right_below_right;
  logic [MaxTrain-1:0] right_below_left;
  logic [MaxTrain-1:0] left_below_right;
  logic [MaxTrain-1:0] left_below_left;
  logic [RankWidth-1:0] right_leave_rank;
  logic [RankWidth-1:0] left_leave_rank;
  logic [MaxTrain-1:0][RankWidth-1:0] right_moved_rank;
  logic [MaxTrain-1:0][RankWidth-1:0] left_moved_rank;
  logic [RankWidth-1:0] right_enter_rank;
  logic [RankWidth-1:0] left_enter_rank;

  logic [RankWidth-1:0] target;
  logic [ValueWidth-1:0] selected;
  logic [Latency-1:0][ValueWidth-1:0] statistic_q;

  // Compare two keys, a tie goes to the older cell when or_equal is set
  function automatic logic key_below(cell_key_t a, cell_key_t b, logic or_equal);
    logic [TagWidth-1:0] tag_step;
    logic [ValueWidth-1:0] a_value;
    logic [ValueWidth-1:0] b_value;
    tag_step = a.tag - b.tag;
    a_value  = a.void_cell ? '0 : a.value;
    b_value  = b.void_cell ? '0 : b.value;
    if (tag_step != '0) begin
      return tag_step[TagWidth-1];
    end
    return or_equal ? (a_value <= b_value) : (a_value < b_value);
  endfunction

  // Window geometry of the pass
  assign feed_index = IndexWidth'(RightBase + 1) + IndexWidth'(2 * window_order_guard);
  assign train_last = SlotWidth'(window_order_train - 1'b1);

  always_comb begin
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      right_staying[slot] = (slot >= 1) && (TrainWidth'(slot) < window_order_train);
      left_staying[slot]  = (TrainWidth'(slot + 1) < window_order_train);
    end
  end

  // Tag the cells as they enter, one column per range column
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_key_q <= '0;
      entry_tag_q <= '0;
    end else if (window_order_start) begin
      entry_key_q <= '0;
      entry_tag_q <= TagWidth'(1);
    end else if (window_order_advance) begin
      if (entry_key_q == window_order_key_last) begin
        entry_key_q <= '0;
        if (!window_order_doppler) begin
          entry_tag_q <= entry_tag_q + 1'b1;
        end
      end else begin
        entry_key_q <= entry_key_q + 1'b1;
      end
    end
  end

  // Shift the tags with the lines, every old cell turns void at start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_tag_q  <= '0;
      main_void_q <= '1;
      left_tag_q  <= '0;
      left_void_q <= '1;
    end else if (window_order_start) begin
      main_tag_q  <= '0;
      main_void_q <= '1;
      left_tag_q  <= '0;
      left_void_q <= '1;
    end else if (window_order_advance) begin
      main_tag_q  <= {main_tag_q[MainLength-2:0], entry_tag_q};
      main_void_q <= {main_void_q[MainLength-2:0], 1'b0};
      left_tag_q  <= {left_tag_q[MaxTrain-2:0], main_tag_q[feed_index]};
      left_void_q <= {left_void_q[MaxTrain-2:0], main_void_q[feed_index]};
    end
  end

  // Gather the keys of the main line, position 0 is the cell entering now
  always_comb begin
    line_key[0] = '{tag: entry_tag_q, void_cell: 1'b0, value: window_order_value};
    for (int unsigned position = 0; position < MainLength; position++) begin
      line_key[position+1] = '{
          tag: main_tag_q[position],
          void_cell: main_void_q[position],
          value: window_order_main_value[position]
      };
    end
  end

  // Find the window after this shift and the cells that enter on the next
  always_comb begin
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      right_next_key[slot] = line_key[RightBase-slot];
    end
    left_next_key[0] = line_key[feed_index+1];
    for (int unsigned slot = 1; slot < MaxTrain; slot++) begin
      left_next_key[slot] = '{
          tag: left_tag_q[slot-1],
          void_cell: left_void_q[slot-1],
          value: window_order_left_value[slot-1]
      };
    end
    right_enter_key = line_key[IndexWidth'(RightBase)-window_order_train];
    left_enter_key  = line_key[feed_index];
  end

  // Compare every cell with the two cells that enter next. The right cell
  // entering is the newest, the left one is newer than every left cell and
  // older than every right cell.
  always_comb begin
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      right_below_right[slot] = key_below(right_next_key[slot], right_enter_key, 1'b1);
      right_below_left[slot]  = key_below(right_next_key[slot], left_enter_key, 1'b0);
      left_below_right[slot]  = key_below(left_next_key[slot], right_enter_key, 1'b1);
      left_below_left[slot]   = key_below(left_next_key[slot], left_enter_key, 1'b1);
    end
  end

  // Register the comparisons, at start every cell is void and ordered by age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      right_below_right_q <= '1;
      right_below_left_q <= '0;
      left_below_right_q <= '1;
      left_below_left_q <= '1;
      left_below_right_enter_q <= 1'b1;
    end else if (window_order_start) begin
      right_below_right_q <= '1;
      right_below_left_q <= '0;
      left_below_right_q <= '1;
      left_below_left_q <= '1;
      left_below_right_enter_q <= 1'b1;
    end else if (window_order_advance) begin
      right_below_right_q <= right_below_right;
      right_below_left_q <= right_below_left;
      left_below_right_q <= left_below_right;
      left_below_left_q <= left_below_left;
      left_below_right_enter_q <= key_below(left_enter_key, right_enter_key, 1'b1);
    end
  end

  // Ranks of the two cells that leave on this shift
  assign right_leave_rank = right_rank_q[0];
  assign left_leave_rank  = left_rank_q[train_last];

  // Move the staying cells by the cells that enter and leave
  always_comb begin
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      right_moved_rank[slot] = right_rank_q[slot] + RankWidth'(!right_below_right_q[slot]) +
          RankWidth'(!right_below_left_q[slot]) -
          RankWidth'(right_leave_rank < right_rank_q[slot]) -
          RankWidth'(left_leave_rank < right_rank_q[slot]);
      left_moved_rank[slot] = left_rank_q[slot] + RankWidth'(!left_below_right_q[slot]) +
          RankWidth'(!left_below_left_q[slot]) -
          RankWidth'(right_leave_rank < left_rank_q[slot]) -
          RankWidth'(left_leave_rank < left_rank_q[slot]);
    end
  end

  // Rank the entering cells by counting the staying cells below them
  always_comb begin
    right_enter_rank = RankWidth'(1) + RankWidth'(left_below_right_enter_q);
    left_enter_rank  = RankWidth'(1) + RankWidth'(!left_below_right_enter_q);
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      right_enter_rank += RankWidth'(right_staying[slot] && right_below_right_q[slot]) +
          RankWidth'(left_staying[slot] && left_below_right_q[slot]);
      left_enter_rank += RankWidth'(right_staying[slot] && right_below_left_q[slot]) +
          RankWidth'(left_staying[slot] && left_below_left_q[slot]);
    end
  end

  // Shift the ranks with the cells, at start by age
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      right_rank_q <= '0;
      left_rank_q  <= '0;
    end else if (window_order_start) begin
      for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
        right_rank_q[slot] <= RankWidth'(window_order_train) + RankWidth'(slot + 1);
        left_rank_q[slot]  <= RankWidth'(window_order_train) - RankWidth'(slot);
      end
    end else if (window_order_advance) begin
      for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
        if (slot == 32'(train_last)) begin
          right_rank_q[slot] <= right_enter_rank;
        end else if (slot + 1 < MaxTrain) begin
          right_rank_q[slot] <= right_moved_rank[slot+1];
        end
      end
      left_rank_q[0] <= left_enter_rank;
      for (int unsigned slot = 1; slot < MaxTrain; slot++) begin
        left_rank_q[slot] <= left_moved_rank[slot-1];
      end
    end
  end

  // Select the cell of the wanted rank, above the cells of earlier columns
  assign target = RankWidth'(window_order_train) - RankWidth'(window_order_left_count_s0) +
      window_order_rank_s0;

  always_comb begin
    selected = '0;
    if (window_order_rank_s0 != '0) begin
      for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
        if (TrainWidth'(slot) < window_order_train && right_rank_q[slot] == target) begin
          selected |= window_order_main_value[RightBase-slot];
        end
        if (TrainWidth'(slot) < window_order_train && left_rank_q[slot] == target) begin
          selected |= window_order_left_value[slot];
        end
      end
    end
  end

  // Delay the statistic to the latency of the cell-averaging path
  always_ff @(posedge clk) begin
    if (window_order_advance) begin
      statistic_q <= {statistic_q[Latency-2:0], selected};
    end
  end

  assign order_statistic = statistic_q[Latency-1];

endmodule
