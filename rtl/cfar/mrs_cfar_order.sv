// CFAR ordered statistic

module mrs_cfar_order #(
    localparam int unsigned ValueWidth = mrs_pkg::MapValueWidth,
    localparam int unsigned MaxTrain   = 32,
    localparam int unsigned MaxGuard   = 8,
    localparam int unsigned MaxOffset  = mrs_pkg::MapValueWidth,
    localparam int unsigned MainLength = MaxTrain + 2 * MaxGuard + 2,
    localparam int unsigned LeftLength = MaxTrain + MaxOffset - 1,
    localparam int unsigned RankWidth  = 7
) (
    input  logic                                  clk,
    input  logic                                  window_order_advance,
    input  logic [MainLength-1:0][ValueWidth-1:0] window_order_main_value,
    input  logic [LeftLength-1:0][ValueWidth-1:0] window_order_left_value,
    input  logic [  MaxTrain-1:0]                 window_order_right_mask_s0,
    input  logic [  MaxTrain-1:0]                 window_order_left_mask_s0,
    input  logic [ RankWidth-1:0]                 window_order_rank_s0,
    output logic [ValueWidth-1:0]                 order_statistic
);

  localparam int unsigned RightBase = MaxTrain;
  localparam int unsigned Slots = 2 * MaxTrain;

  logic [Slots-1:0] candidate_q[ValueWidth+1];
  logic [RankWidth-1:0] rank_q[ValueWidth+1];
  logic [ValueWidth-1:0] result_q[ValueWidth+1];

  assign candidate_q[0] = {window_order_left_mask_s0, window_order_right_mask_s0};
  assign rank_q[0] = window_order_rank_s0;
  assign result_q[0] = '0;

  // Select one bit per stage from the most significant down. Stage s sees the
  // window one line position further on than stage s - 1 because the lines
  // shift on every advance.
  for (genvar stage = 1; stage <= ValueWidth; stage++) begin : g_stage
    localparam int unsigned Bit = ValueWidth - stage;
    logic [Slots-1:0] bit_ones;
    logic [Slots-1:0] zero_candidates;
    logic [RankWidth-1:0] zero_count;
    logic take_zero;

    // Gather the bit of every slot
    for (genvar slot = 0; slot < MaxTrain; slot++) begin : g_slot
      assign bit_ones[slot] = window_order_main_value[RightBase-1-slot+stage][Bit];
      assign bit_ones[MaxTrain+slot] = window_order_left_value[slot+stage-1][Bit];
    end

    // Count the candidates with a zero in this bit
    assign zero_candidates = candidate_q[stage-1] & ~bit_ones;

    mrs_cfar_popcount #(
        .Width(Slots)
    ) u_count (
        .in_bits  (zero_candidates),
        .out_count(zero_count)
    );

    // Keep the half that holds the wanted rank
    assign take_zero = (rank_q[stage-1] <= zero_count);

    always_ff @(posedge clk) begin
      if (window_order_advance) begin
        if (take_zero) begin
          candidate_q[stage] <= zero_candidates;
          rank_q[stage] <= rank_q[stage-1];
          result_q[stage] <= result_q[stage-1];
        end else begin
          candidate_q[stage] <= candidate_q[stage-1] & bit_ones;
          rank_q[stage] <= rank_q[stage-1] - zero_count;
          result_q[stage] <= result_q[stage-1] | (ValueWidth'(1) << Bit);
        end
      end
    end
  end

  assign order_statistic = result_q[ValueWidth];

endmodule
