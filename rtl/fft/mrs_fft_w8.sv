// FFT eighth-turn rotator

module mrs_fft_w8 #(
    parameter int unsigned SideWidth = 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               advance,
    input  mrs_pkg::fft_cplx_t                 in_data,
    input  logic               [          1:0] in_exponent,
    input  logic               [SideWidth-1:0] in_side,
    output mrs_pkg::fft_cplx_t                 out_data,
    output logic                               out_overflow,
    output logic               [SideWidth-1:0] out_side
);

  import mrs_pkg::FftWidth;
  import mrs_pkg::TwiddleMagWidth;
  import mrs_pkg::TwiddleFracBits;

  typedef enum logic [1:0] {
    TurnNone = 2'd0,
    TurnEighth = 2'd1,
    TurnQuarter = 2'd2,
    TurnThreeEighths = 2'd3
  } turn_t;

  // T[512] of the twiddle table, the cosine of an eighth turn
  localparam logic [TwiddleMagWidth-1:0] EighthCosine = 18'd92682;

  localparam int unsigned OperandWidth = FftWidth + 2;
  localparam int unsigned SumWidth = OperandWidth + TwiddleMagWidth;
  localparam logic signed [SumWidth-1:0] RoundHalf = SumWidth'(1) <<< (TwiddleFracBits - 1);

  logic signed [OperandWidth-1:0] data_re_s0;
  logic signed [OperandWidth-1:0] data_im_s0;
  logic signed [OperandWidth-1:0] real_operand_s0;
  logic signed [OperandWidth-1:0] imag_operand_s0;

  logic signed [OperandWidth-1:0] real_operand_s1;
  logic signed [OperandWidth-1:0] imag_operand_s1;
  logic rotate_s1;
  logic [SideWidth-1:0] side_s1;

  logic signed [SumWidth-1:0] real_sum_s2;
  logic signed [SumWidth-1:0] imag_sum_s2;
  logic [SideWidth-1:0] side_s2;

  // Pick the operands of each turn
  assign data_re_s0 = OperandWidth'(in_data.re);
  assign data_im_s0 = OperandWidth'(in_data.im);

  always_comb begin
    case (turn_t'(in_exponent))
      TurnNone: begin
        real_operand_s0 = data_re_s0;
        imag_operand_s0 = data_im_s0;
      end
      TurnEighth: begin
        real_operand_s0 = data_re_s0 + data_im_s0;
        imag_operand_s0 = data_im_s0 - data_re_s0;
      end
      TurnQuarter: begin
        real_operand_s0 = data_im_s0;
        imag_operand_s0 = -data_re_s0;
      end
      default: begin
        real_operand_s0 = data_im_s0 - data_re_s0;
        imag_operand_s0 = -data_re_s0 - data_im_s0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      real_operand_s1 <= real_operand_s0;
      imag_operand_s1 <= imag_operand_s0;
      rotate_s1 <= in_exponent[0];
    end
  end

  // Scale by the eighth-turn cosine or by one, with the rounding half
  function automatic logic signed [SumWidth-1:0] scale(logic signed [OperandWidth-1:0] operand,
                                                       logic rotate);
    logic signed [SumWidth-1:0] product;
    if (rotate) begin
      product = '0;
      for (int unsigned bit_index = 0; bit_index < TwiddleMagWidth; bit_index++) begin
        if (EighthCosine[bit_index]) begin
          product = product + (SumWidth'(operand) <<< bit_index);
        end
      end
    end else begin
      product = SumWidth'(operand) <<< TwiddleFracBits;
    end
    return product + RoundHalf;
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      real_sum_s2 <= scale(real_operand_s1, rotate_s1);
      imag_sum_s2 <= scale(imag_operand_s1, rotate_s1);
    end
  end

  // Finish the rounding and clamp to 24 bits
  mrs_fft_product_round #(
      .SumWidth(SumWidth)
  ) u_round (
      .clk         (clk),
      .advance     (advance),
      .in_real_sum (real_sum_s2),
      .in_imag_sum (imag_sum_s2),
      .out_data    (out_data),
      .out_overflow(out_overflow)
  );

  // Delay the side band with the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s1  <= '0;
      side_s2  <= '0;
      out_side <= '0;
    end else if (advance) begin
      side_s1  <= in_side;
      side_s2  <= side_s1;
      out_side <= side_s2;
    end
  end

endmodule
