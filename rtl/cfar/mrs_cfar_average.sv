// CFAR cell-averaging statistic

module mrs_cfar_average #(
    localparam int unsigned ValueWidth = mrs_pkg::MapValueWidth,
    parameter  int unsigned MaxTrain = 32,
    localparam int unsigned MaxGuard = 8,
    localparam int unsigned MaxOffset = mrs_pkg::MapValueWidth,
    localparam int unsigned MainLength = MaxTrain + 2 * MaxGuard + 2,
    localparam int unsigned LeftLength = MaxTrain + MaxOffset - 1,
    localparam int unsigned ReciprocalWidth = 17,
    localparam int unsigned Latency = MaxOffset
) (
    input  logic                                       clk,
    input  logic                                       window_average_advance,
    input  logic [     MainLength-1:0][ValueWidth-1:0] window_average_main_value,
    input  logic [     LeftLength-1:0][ValueWidth-1:0] window_average_left_value,
    input  logic [       MaxTrain-1:0]                 window_average_right_mask_s0,
    input  logic [       MaxTrain-1:0]                 window_average_left_mask_s0,
    input  logic [ReciprocalWidth-1:0]                 window_average_reciprocal_s0,
    output logic [     ValueWidth-1:0]                 average_statistic
);

  localparam int unsigned RightBase = MaxTrain;
  localparam int unsigned Slots = 2 * MaxTrain;
  localparam int unsigned SumWidth = ValueWidth + $clog2(Slots);
  localparam int unsigned ProductWidth = SumWidth + ReciprocalWidth;
  localparam int unsigned FractionBits = 16;
  localparam int unsigned Width1 = ValueWidth + 1;
  localparam int unsigned Width2 = ValueWidth + 3;
  localparam int unsigned Width3 = ValueWidth + 5;
  localparam int unsigned Count1 = Slots / 2;
  localparam int unsigned Count2 = Slots / 8;
  localparam int unsigned Count3 = Slots / 32;
  localparam int unsigned SumStage = 4;
  localparam int unsigned SaturateStage = 6;
  localparam int unsigned DelayStages = Latency - SaturateStage;

  logic [Slots-1:0][ValueWidth-1:0] masked_s1;
  logic [Count1-1:0][Width1-1:0] sum_s1;
  logic [Count2-1:0][Width2-1:0] sum_s2;
  logic [Count3-1:0][Width3-1:0] sum_s3;
  logic [SumWidth-1:0] sum_last_s3;
  logic [SumWidth-1:0] sum_s4;
  logic [SumStage-1:0][ReciprocalWidth-1:0] reciprocal_q;
  // The fraction of the product is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ProductWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ProductWidth-FractionBits-1:0] quotient_s5;
  logic [DelayStages:0][ValueWidth-1:0] statistic_q;

  // Mask the training cells one line position on, right slot j is j - 1 and
  // left slot j is MaxTrain + j - 1
  always_comb begin
    for (int unsigned slot = 0; slot < MaxTrain; slot++) begin
      masked_s1[slot] = window_average_right_mask_s0[slot] ?
          window_average_main_value[RightBase-1-slot+1] : '0;
      masked_s1[MaxTrain+slot] = window_average_left_mask_s0[slot] ?
          window_average_left_value[slot] : '0;
    end
  end

  // Add the last two group sums, or pass the only one of a 16-cell window
  if (Count3 == 2) begin : g_last_pair
    assign sum_last_s3 = SumWidth'(sum_s3[0]) + SumWidth'(sum_s3[1]);
  end else if (Count3 == 1) begin : g_last_single
    assign sum_last_s3 = SumWidth'(sum_s3[0]);
  end else begin : g_bad_window
    $error("mrs_cfar_average supports 16 or 32 training cells per side");
  end

  // Add pairs
  always_ff @(posedge clk) begin
    if (window_average_advance) begin
      for (int unsigned pair = 0; pair < Count1; pair++) begin
        sum_s1[pair] <= Width1'(masked_s1[2*pair]) + Width1'(masked_s1[2*pair+1]);
      end
    end
  end

  // Add two tree levels per stage
  always_ff @(posedge clk) begin
    if (window_average_advance) begin
      for (int unsigned group = 0; group < Count2; group++) begin
        sum_s2[group] <= (Width2'(sum_s1[4*group]) + Width2'(sum_s1[4*group+1])) +
            (Width2'(sum_s1[4*group+2]) + Width2'(sum_s1[4*group+3]));
      end
      for (int unsigned group = 0; group < Count3; group++) begin
        sum_s3[group] <= (Width3'(sum_s2[4*group]) + Width3'(sum_s2[4*group+1])) +
            (Width3'(sum_s2[4*group+2]) + Width3'(sum_s2[4*group+3]));
      end
      sum_s4 <= sum_last_s3;
    end
  end

  // Carry the reciprocal beside the sum
  always_ff @(posedge clk) begin
    if (window_average_advance) begin
      reciprocal_q <= {reciprocal_q[SumStage-2:0], window_average_reciprocal_s0};
    end
  end

  // Multiply by the reciprocal
  assign product = ProductWidth'(sum_s4) * ProductWidth'(reciprocal_q[SumStage-1]);

  always_ff @(posedge clk) begin
    if (window_average_advance) begin
      quotient_s5 <= product[ProductWidth-1:FractionBits];
    end
  end

  // Saturate, a rounded-up reciprocal can pass 65535

  always_ff @(posedge clk) begin
    if (window_average_advance) begin
      if (quotient_s5[ProductWidth-FractionBits-1:ValueWidth] != '0) begin
        statistic_q[0] <= '1;
      end else begin
        statistic_q[0] <= quotient_s5[ValueWidth-1:0];
      end
    end
  end

  // Delay to the latency of the ordered statistic
  always_ff @(posedge clk) begin
    if (window_average_advance) begin
      statistic_q[DelayStages:1] <= statistic_q[DelayStages-1:0];
    end
  end

  assign average_statistic = statistic_q[DelayStages];

endmodule
