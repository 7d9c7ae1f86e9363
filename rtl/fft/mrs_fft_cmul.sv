// FFT twiddle multiplier

module mrs_fft_cmul #(
    parameter int unsigned LogResolution = 12,
    parameter int unsigned SideWidth = 1
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   advance,
    input  mrs_pkg::fft_cplx_t                     in_data,
    input  logic               [LogResolution-1:0] in_exponent,
    input  logic               [    SideWidth-1:0] in_side,
    output mrs_pkg::fft_cplx_t                     out_data,
    output logic                                   out_overflow,
    output logic               [    SideWidth-1:0] out_side
);

  import mrs_pkg::FftWidth;
  import mrs_pkg::TwiddleMagWidth;
  import mrs_pkg::TwiddleFracBits;

  localparam int unsigned QuadrantWidth = 2;
  localparam int unsigned OffsetWidth = LogResolution - QuadrantWidth;
  localparam int unsigned IndexWidth = LogResolution - 1;
  localparam logic [IndexWidth-1:0] QuarterIndex = IndexWidth'(1) << OffsetWidth;
  localparam int unsigned OperandWidth = FftWidth + 1;
  localparam int unsigned LowMagWidth = TwiddleMagWidth / 2;
  localparam int unsigned HighMagWidth = TwiddleMagWidth - LowMagWidth;
  localparam int unsigned PartialWidth = OperandWidth + HighMagWidth + 1;
  localparam int unsigned SumWidth = OperandWidth + TwiddleMagWidth + 1;
  localparam logic signed [SumWidth-1:0] RoundHalf = SumWidth'(1) <<< (TwiddleFracBits - 1);

  // Products of one operand with the low and high halves of a magnitude
  typedef struct packed {
    logic signed [PartialWidth-1:0] high;
    logic signed [PartialWidth-1:0] low;
  } split_product_t;

  logic [QuadrantWidth-1:0] exponent_quadrant_s0;
  logic [OffsetWidth-1:0] exponent_offset_s0;
  logic [IndexWidth-1:0] near_index_s0;
  logic [IndexWidth-1:0] far_index_s0;
  logic [IndexWidth-1:0] real_index_s0;
  logic [IndexWidth-1:0] imag_index_s0;
  logic real_negative_s0;
  logic imag_negative_s0;
  logic signed [OperandWidth-1:0] data_re_s0;
  logic signed [OperandWidth-1:0] data_im_s0;
  logic signed [OperandWidth-1:0] re_by_real_s0;
  logic signed [OperandWidth-1:0] im_by_imag_s0;
  logic signed [OperandWidth-1:0] re_by_imag_s0;
  logic signed [OperandWidth-1:0] im_by_real_s0;

  logic [TwiddleMagWidth-1:0] real_mag_s1;
  logic [TwiddleMagWidth-1:0] imag_mag_s1;
  logic signed [OperandWidth-1:0] re_by_real_s1;
  logic signed [OperandWidth-1:0] im_by_imag_s1;
  logic signed [OperandWidth-1:0] re_by_imag_s1;
  logic signed [OperandWidth-1:0] im_by_real_s1;
  logic [SideWidth-1:0] side_s1;

  split_product_t re_by_real_s2;
  split_product_t im_by_imag_s2;
  split_product_t re_by_imag_s2;
  split_product_t im_by_real_s2;
  logic [SideWidth-1:0] side_s2;

  logic signed [SumWidth-1:0] real_sum_s3;
  logic signed [SumWidth-1:0] imag_sum_s3;
  logic [SideWidth-1:0] side_s3;

  if (LogResolution < 4 || LogResolution > 12) begin : g_resolution_check
    $error("mrs_fft_cmul: no twiddle ROM for LogResolution %0d", LogResolution);
  end

  // Fold the exponent onto the quarter wave
  assign exponent_quadrant_s0 = in_exponent[LogResolution-1-:QuadrantWidth];
  assign exponent_offset_s0 = in_exponent[OffsetWidth-1:0];
  assign near_index_s0 = IndexWidth'(exponent_offset_s0);
  assign far_index_s0 = QuarterIndex - near_index_s0;
  assign real_index_s0 = exponent_quadrant_s0[0] ? far_index_s0 : near_index_s0;
  assign imag_index_s0 = exponent_quadrant_s0[0] ? near_index_s0 : far_index_s0;
  assign real_negative_s0 = ^exponent_quadrant_s0;
  assign imag_negative_s0 = ~exponent_quadrant_s0[1];

  // Fold the twiddle signs into the data operands
  assign data_re_s0 = OperandWidth'(in_data.re);
  assign data_im_s0 = OperandWidth'(in_data.im);
  assign re_by_real_s0 = real_negative_s0 ? -data_re_s0 : data_re_s0;
  assign im_by_imag_s0 = imag_negative_s0 ? data_im_s0 : -data_im_s0;
  assign re_by_imag_s0 = imag_negative_s0 ? -data_re_s0 : data_re_s0;
  assign im_by_real_s0 = real_negative_s0 ? -data_im_s0 : data_im_s0;

  // Look up the twiddle magnitudes
  if (LogResolution == 12) begin : g_rom_4096
    mrs_fft_twiddle_rom_4096 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_4096 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end else if (LogResolution == 11) begin : g_rom_2048
    mrs_fft_twiddle_rom_2048 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_2048 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end else if (LogResolution == 10) begin : g_rom_1024
    mrs_fft_twiddle_rom_1024 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_1024 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end else if (LogResolution == 9) begin : g_rom_512
    mrs_fft_twiddle_rom_512 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_512 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end else if (LogResolution == 8) begin : g_rom_256
    mrs_fft_twiddle_rom_256 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_256 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end else if (LogResolution == 7) begin : g_rom_128
    mrs_fft_twiddle_rom_128 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_128 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end else if (LogResolution == 6) begin : g_rom_64
    mrs_fft_twiddle_rom_64 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_64 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end else if (LogResolution == 5) begin : g_rom_32
    mrs_fft_twiddle_rom_32 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_32 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end else begin : g_rom_16
    mrs_fft_twiddle_rom_16 u_real_rom (
        .clk(clk),
        .advance(advance),
        .in_index(real_index_s0),
        .out_magnitude(real_mag_s1)
    );
    mrs_fft_twiddle_rom_16 u_imag_rom (
        .clk(clk),
        .advance(advance),
        .in_index(imag_index_s0),
        .out_magnitude(imag_mag_s1)
    );
  end

  // Register the signed operands beside the lookup
  always_ff @(posedge clk) begin
    if (advance) begin
      re_by_real_s1 <= re_by_real_s0;
      im_by_imag_s1 <= im_by_imag_s0;
      re_by_imag_s1 <= re_by_imag_s0;
      im_by_real_s1 <= im_by_real_s0;
    end
  end

  // Form the half-width partial products
  function automatic split_product_t split_multiply(logic signed [OperandWidth-1:0] operand,
                                                    logic [TwiddleMagWidth-1:0] magnitude);
    split_product_t product;
    product.low = PartialWidth'(operand * $signed({1'b0, magnitude[LowMagWidth-1:0]}));
    product.high =
        PartialWidth'(operand * $signed({1'b0, magnitude[TwiddleMagWidth-1:LowMagWidth]}));
    return product;
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      re_by_real_s2 <= split_multiply(re_by_real_s1, real_mag_s1);
      im_by_imag_s2 <= split_multiply(im_by_imag_s1, imag_mag_s1);
      re_by_imag_s2 <= split_multiply(re_by_imag_s1, imag_mag_s1);
      im_by_real_s2 <= split_multiply(im_by_real_s1, real_mag_s1);
    end
  end

  // Sum the partial products with the rounding half
  function automatic logic signed [SumWidth-1:0] product_sum(split_product_t first,
                                                             split_product_t second);
    return SumWidth'(first.low) + (SumWidth'(first.high) <<< LowMagWidth) + SumWidth'(second.low) +
        (SumWidth'(second.high) <<< LowMagWidth) + RoundHalf;
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      real_sum_s3 <= product_sum(re_by_real_s2, im_by_imag_s2);
      imag_sum_s3 <= product_sum(re_by_imag_s2, im_by_real_s2);
    end
  end

  // Finish the rounding and clamp to 24 bits
  mrs_fft_product_round #(
      .SumWidth(SumWidth)
  ) u_round (
      .clk         (clk),
      .advance     (advance),
      .in_real_sum (real_sum_s3),
      .in_imag_sum (imag_sum_s3),
      .out_data    (out_data),
      .out_overflow(out_overflow)
  );

  // Delay the side band with the data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_s1  <= '0;
      side_s2  <= '0;
      side_s3  <= '0;
      out_side <= '0;
    end else if (advance) begin
      side_s1  <= in_side;
      side_s2  <= side_s1;
      side_s3  <= side_s2;
      out_side <= side_s3;
    end
  end

endmodule
