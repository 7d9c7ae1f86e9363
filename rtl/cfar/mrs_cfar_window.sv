// CFAR window delay lines

module mrs_cfar_window #(
    localparam int unsigned ValueWidth = mrs_pkg::MapValueWidth,
    parameter  int unsigned MaxTrain = 32,
    localparam int unsigned MaxGuard = 8,
    localparam int unsigned MaxOffset = mrs_pkg::MapValueWidth,
    localparam int unsigned MainLength = MaxTrain + 2 * MaxGuard + 2,
    localparam int unsigned LeftLength = MaxTrain + MaxOffset - 1,
    localparam int unsigned TrainWidth = 6,
    localparam int unsigned GuardWidth = 4,
    localparam int unsigned RankWidth = 7,
    localparam int unsigned KeyWidth = mrs_pkg::MapKeyWidth,
    localparam int unsigned RotationWidth = mrs_pkg::RotationWidth,
    localparam int unsigned ReciprocalWidth = 17
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       scan_window_start,
    input  logic                                       scan_window_doppler,
    input  logic [       KeyWidth-1:0]                 scan_window_key_last,
    input  logic [     TrainWidth-1:0]                 scan_window_train,
    input  logic [     GuardWidth-1:0]                 scan_window_guard,
    input  logic [      RankWidth-1:0]                 scan_window_rank,
    input  logic                                       scan_window_shift,
    input  logic [     ValueWidth-1:0]                 scan_window_value,
    input  logic [  RotationWidth-1:0]                 scan_window_rotation,
    input  logic                                       scan_window_cut,
    input  logic                                       scan_window_flag,
    output logic [     MainLength-1:0][ValueWidth-1:0] window_main_value,
    output logic [     LeftLength-1:0][ValueWidth-1:0] window_left_value,
    output logic                                       window_valid_s0,
    output logic [     ValueWidth-1:0]                 window_value_s0,
    output logic [  RotationWidth-1:0]                 window_rotation_s0,
    output logic                                       window_flag_s0,
    output logic                                       window_occupied_s0,
    output logic [       MaxTrain-1:0]                 window_right_mask_s0,
    output logic [       MaxTrain-1:0]                 window_left_mask_s0,
    output logic [      RankWidth-1:0]                 window_rank_s0,
    output logic [     TrainWidth-1:0]                 window_left_count_s0,
    output logic [ReciprocalWidth-1:0]                 window_reciprocal_s0
);

  localparam int unsigned RightBase = MaxTrain;
  localparam int unsigned SpanWidth = KeyWidth + 2;
  localparam int unsigned TagLength = RightBase + MaxGuard + 1;
  localparam int unsigned IndexWidth = $clog2(MainLength);

  logic [MainLength-1:0][ValueWidth-1:0] main_value_q;
  logic [TagLength-1:0][RotationWidth-1:0] main_rotation_q;
  logic [TagLength-1:0] main_cut_q;
  logic [TagLength-1:0] main_flag_q;
  logic [IndexWidth-1:0] enter_index;
  logic [IndexWidth-1:0] cut_index;
  logic [IndexWidth-1:0] feed_index;
  logic [LeftLength-1:0][ValueWidth-1:0] left_value_q;
  logic [KeyWidth-1:0] tap_key_q;
  logic signed [SpanWidth-1:0] tap_left_span_q;
  logic signed [SpanWidth-1:0] tap_right_span_q;
  logic tap_enter;
  logic tap_wrap;
  logic [TrainWidth-1:0] left_count;
  logic [TrainWidth-1:0] right_count;
  logic [RankWidth-1:0] cell_count;
  logic signed [SpanWidth-1:0] guard_span;
  logic signed [SpanWidth-1:0] train_span;

  // Tap the cell under test at RightBase + GUARD and feed the left line from
  // past the far guard
  assign enter_index = IndexWidth'(RightBase - 1) + IndexWidth'(scan_window_guard);
  assign cut_index   = IndexWidth'(RightBase) + IndexWidth'(scan_window_guard);
  assign feed_index  = IndexWidth'(RightBase + 1) + IndexWidth'(2 * scan_window_guard);

  // Shift the lines, the rotation only as far as the cell under test
  always_ff @(posedge clk) begin
    if (scan_window_shift) begin
      main_value_q <= {main_value_q[MainLength-2:0], scan_window_value};
      main_rotation_q <= {main_rotation_q[TagLength-2:0], scan_window_rotation};
      left_value_q <= {left_value_q[LeftLength-2:0], main_value_q[feed_index]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_cut_q  <= '0;
      main_flag_q <= '0;
    end else if (scan_window_shift) begin
      main_cut_q  <= {main_cut_q[TagLength-2:0], scan_window_cut};
      main_flag_q <= {main_flag_q[TagLength-2:0], scan_window_flag};
    end
  end

  assign window_main_value = main_value_q;
  assign window_left_value = left_value_q;

  // Track the key of the cell that moves under test and its training spans,
  // the cell k' = k + j is used when 0 <= k' < K
  assign guard_span = SpanWidth'(scan_window_guard);
  assign train_span = SpanWidth'(scan_window_train);
  assign tap_enter = scan_window_shift && main_cut_q[enter_index];
  assign tap_wrap = (tap_key_q == scan_window_key_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_key_q <= '0;
      tap_left_span_q <= '0;
      tap_right_span_q <= '0;
    end else if (scan_window_start) begin
      tap_key_q <= scan_window_key_last;
      tap_left_span_q <= '0;
      tap_right_span_q <= '0;
    end else if (tap_enter) begin
      if (tap_wrap) begin
        tap_key_q <= '0;
        tap_left_span_q <= -guard_span;
        tap_right_span_q <= SpanWidth'(scan_window_key_last) - guard_span;
      end else begin
        tap_key_q <= tap_key_q + 1'b1;
        tap_left_span_q <= tap_left_span_q + SpanWidth'(1);
        tap_right_span_q <= tap_right_span_q - SpanWidth'(1);
      end
    end
  end

  // Clamp the spans, the cyclic Doppler window always has all its cells
  always_comb begin
    if (scan_window_doppler || tap_left_span_q >= train_span) begin
      left_count = scan_window_train;
    end else if (tap_left_span_q <= 0) begin
      left_count = '0;
    end else begin
      left_count = TrainWidth'(tap_left_span_q);
    end
    if (scan_window_doppler || tap_right_span_q >= train_span) begin
      right_count = scan_window_train;
    end else if (tap_right_span_q <= 0) begin
      right_count = '0;
    end else begin
      right_count = TrainWidth'(tap_right_span_q);
    end
  end

  assign cell_count = RankWidth'(left_count) + RankWidth'(right_count);

  // Register the cell under test with its training masks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_s0 <= 1'b0;
    end else if (scan_window_shift) begin
      window_valid_s0 <= main_cut_q[cut_index];
    end
  end

  always_ff @(posedge clk) begin
    if (scan_window_shift) begin
      window_value_s0 <= main_value_q[cut_index];
      window_rotation_s0 <= main_rotation_q[cut_index];
      window_flag_s0 <= main_flag_q[cut_index];
      window_occupied_s0 <= (cell_count != '0);
      window_rank_s0 <= (cell_count < scan_window_rank) ? cell_count : scan_window_rank;
      window_left_count_s0 <= left_count;
      for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
        window_right_mask_s0[slot] <= (TrainWidth'(slot) < right_count);
        window_left_mask_s0[slot]  <= (TrainWidth'(slot) < left_count);
      end
    end
  end

  // Look up the reciprocal of the training cell count
  mrs_cfar_reciprocal_rom u_reciprocal (
      .clk           (clk),
      .advance       (scan_window_shift),
      .in_count      (cell_count),
      .out_reciprocal(window_reciprocal_s0)
  );

endmodule
