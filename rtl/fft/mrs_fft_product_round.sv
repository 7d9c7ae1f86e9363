// FFT product rounding stage

module mrs_fft_product_round #(
    parameter int unsigned SumWidth = 44
) (
    input  logic                              clk,
    input  logic                              advance,
    input  logic signed        [SumWidth-1:0] in_real_sum,
    input  logic signed        [SumWidth-1:0] in_imag_sum,
    output mrs_pkg::fft_cplx_t                out_data,
    output logic                              out_overflow
);

  import mrs_pkg::FftWidth;
  import mrs_pkg::TwiddleFracBits;
  import mrs_pkg::fft_word_t;

  localparam int unsigned RoundedWidth = SumWidth - TwiddleFracBits;
  localparam fft_word_t WordMax = {1'b0, {(FftWidth - 1) {1'b1}}};
  localparam fft_word_t WordMin = {1'b1, {(FftWidth - 1) {1'b0}}};

  fft_word_t real_word;
  fft_word_t imag_word;
  logic real_clamped;
  logic imag_clamped;

  if (RoundedWidth <= FftWidth) begin : g_width_check
    $error("mrs_fft_product_round: SumWidth leaves no integer bits to clamp");
  end

  // Finish the rounding and clamp to 24 bits, the sum already holds the half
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

  assign {real_clamped, real_word} = round_clamp(in_real_sum);
  assign {imag_clamped, imag_word} = round_clamp(in_imag_sum);

  always_ff @(posedge clk) begin
    if (advance) begin
      out_data.re  <= real_word;
      out_data.im  <= imag_word;
      out_overflow <= real_clamped | imag_clamped;
    end
  end

endmodule
