// FFT twiddle exponent of each sample

// Sizes from PairSize up take the twiddles of an R2^2 pair, and size
// Radix2Size takes radix-2 twiddles. Every other sample gets exponent 0, which
// the multiplier passes exactly.
module mrs_fft_exponent
  import mrs_pkg::*;
#(
    parameter int unsigned LogResolution = 5,
    parameter int unsigned PairSize = 5,
    parameter int unsigned Radix2Size = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          advance,
    input  fft_cplx_t                     in_data,
    input  fft_tag_t                      in_tag,
    output fft_cplx_t                     out_data,
    output fft_tag_t                      out_tag,
    output logic      [LogResolution-1:0] out_exponent
);

  localparam int unsigned QuarterWidth = LogResolution - 2;
  localparam size_code_t PairCode = SizeCodeWidth'(PairSize);
  localparam size_code_t Radix2Code = SizeCodeWidth'(Radix2Size);

  logic [LogResolution-1:0] position_q;
  logic [LogResolution-1:0] in_position;
  logic [1:0] in_quarter;
  logic [QuarterWidth-1:0] in_offset;
  logic [LogResolution-1:0] pair_exponent;
  logic [LogResolution-1:0] radix2_exponent;
  logic [LogResolution-1:0] in_exponent;
  fft_cplx_t out_data_s1;
  fft_tag_t out_tag_s1;
  logic [LogResolution-1:0] out_exponent_s1;

  // Count stream positions from the first sample
  assign in_position = in_tag.first ? '0 : position_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (advance && in_tag.valid) begin
      position_q <= in_position + 1'b1;
    end
  end

  // Pick 0, 2t, t or 3t by the quarter of the block
  assign in_quarter = in_position[LogResolution-1-:2];
  assign in_offset  = in_position[QuarterWidth-1:0];
  always_comb begin
    unique case (in_quarter)
      2'd0: pair_exponent = '0;
      2'd1: pair_exponent = LogResolution'({in_offset, 1'b0});
      2'd2: pair_exponent = LogResolution'(in_offset);
      2'd3: pair_exponent = LogResolution'(in_offset) + LogResolution'({in_offset, 1'b0});
    endcase
  end

  // Rotate the second half of a radix-2 block
  if (Radix2Size >= LogMinFftSize) begin : g_radix2
    localparam int unsigned Scale = LogResolution - Radix2Size;
    assign radix2_exponent = in_position[Radix2Size-1] ?
        LogResolution'(in_position[Radix2Size-2:0]) << Scale : '0;
  end else begin : g_no_radix2
    assign radix2_exponent = '0;
  end

  always_comb begin
    if (in_tag.size >= PairCode) begin
      in_exponent = pair_exponent;
    end else if (in_tag.size == Radix2Code) begin
      in_exponent = radix2_exponent;
    end else begin
      in_exponent = '0;
    end
  end

  // Register the sample with its exponent
  always_ff @(posedge clk) begin
    if (advance) begin
      out_data_s1 <= in_data;
      out_tag_s1 <= in_tag;
      out_exponent_s1 <= in_exponent;
    end
  end

  assign out_data = out_data_s1;
  assign out_tag = out_tag_s1;
  assign out_exponent = out_exponent_s1;

endmodule
