// Angle complex multiply

module mrs_angle_cmul #(
    parameter int unsigned CoefWidth = 19,
    parameter int unsigned Shift = 17
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  mrs_pkg::sample_t                 in_sample,
    input  logic signed      [CoefWidth-1:0] in_coef_re,
    input  logic signed      [CoefWidth-1:0] in_coef_im,
    output logic                             out_valid,
    output mrs_pkg::sample_t                 out_sample
);

  import mrs_pkg::SampleWidth;
  import mrs_pkg::sample_word_t;

  localparam int unsigned ProductWidth = SampleWidth + CoefWidth;
  localparam int unsigned SumWidth = ProductWidth + 1;
  localparam sample_word_t WordMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam sample_word_t WordMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  logic valid_s1;
  logic valid_s2;
  logic signed [ProductWidth-1:0] re_re_s1;
  logic signed [ProductWidth-1:0] im_im_s1;
  logic signed [ProductWidth-1:0] re_im_s1;
  logic signed [ProductWidth-1:0] im_re_s1;
  logic signed [SumWidth-1:0] real_s2;
  logic signed [SumWidth-1:0] imag_s2;

  if (Shift < 2) begin : g_shift_check
    $error("mrs_angle_cmul: Shift must be at least 2");
  end

  // Round half to even, then clamp to 16 bits
  function automatic sample_word_t round_sat(logic signed [SumWidth-1:0] value);
    logic signed [SumWidth-1:0] floor_value;
    logic signed [SumWidth-1:0] rounded;
    logic half_bit;
    logic sticky_bit;
    logic [SumWidth-SampleWidth:0] top;
    floor_value = value >>> Shift;
    half_bit = value[Shift-1];
    sticky_bit = |value[Shift-2:0];
    rounded = floor_value + SumWidth'(half_bit && (sticky_bit || floor_value[0]));
    top = rounded[SumWidth-1:SampleWidth-1];
    if (top == '0 || top == '1) begin
      return rounded[SampleWidth-1:0];
    end else if (rounded[SumWidth-1]) begin
      return WordMin;
    end
    return WordMax;
  endfunction

  // Track the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      valid_s2  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      valid_s2  <= valid_s1;
      out_valid <= valid_s2;
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    if (in_valid) begin
      re_re_s1 <= in_sample.i * in_coef_re;
      im_im_s1 <= in_sample.q * in_coef_im;
      re_im_s1 <= in_sample.i * in_coef_im;
      im_re_s1 <= in_sample.q * in_coef_re;
    end
  end

  // Add
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      real_s2 <= SumWidth'(re_re_s1) - SumWidth'(im_im_s1);
      imag_s2 <= SumWidth'(re_im_s1) + SumWidth'(im_re_s1);
    end
  end

  // Round and clamp
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      out_sample.i <= round_sat(real_s2);
      out_sample.q <= round_sat(imag_s2);
    end
  end

endmodule
