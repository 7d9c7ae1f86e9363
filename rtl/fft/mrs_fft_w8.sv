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
  import mrs_pkg::fft_word_t;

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
  localparam int unsigned RoundedWidth = SumWidth - TwiddleFracBits;
  localparam logic signed [SumWidth-1:0] RoundHalf = SumWidth'(1) <<< (TwiddleFracBits - 1);
  localparam fft_word_t WordMax = {1'b0, {(FftWidth - 1) {1'b1}}};
  localparam fft_word_t WordMin = {1'b1, {(FftWidth - 1) {1'b0}}};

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

  fft_word_t real_word_s2;
  fft_word_t imag_word_s2;
  logic real_clamped_s2;
  logic imag_clamped_s2;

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
  function automatic logic [FftWidth:0] round_clamp(logic signed [SumWidth-1:0] sum);
    logic signed [RoundedWidth-1:0] rounded;
    logic [RoundedWidth-FftWidth:0] top;
    logic clamped;
    fft_word_t word;
    rounded = sum[SumWidth-1:TwiddleFracBits];

    // A tie leaves the low bits zero after adding the half, so step back to even
    if (sum[TwiddleFracBits-1:0] == '0) begin
      rounded[0] = 1'b0;
    end

    top = rounded[RoundedWidth-1:FftWidth-1];
    clamped = (top != '0) && (top != '1);
    if (!clamped) begin
      word = rounded[FftWidth-1:0];
    end else if (rounded[RoundedWidth-1]) begin
      word = WordMin;
    end else begin
      word = WordMax;
    end
    return {clamped, word};
  endfunction

  assign {real_clamped_s2, real_word_s2} = round_clamp(real_sum_s2);
  assign {imag_clamped_s2, imag_word_s2} = round_clamp(imag_sum_s2);

  always_ff @(posedge clk) begin
    if (advance) begin
      out_data.re  <= real_word_s2;
      out_data.im  <= imag_word_s2;
      out_overflow <= real_clamped_s2 | imag_clamped_s2;
    end
  end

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
