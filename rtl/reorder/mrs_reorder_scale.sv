// Reorder output scaling

module mrs_reorder_scale (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            in_valid,
    input  mrs_pkg::fft_cplx_t                              in_value,
    input  logic               [mrs_pkg::OutShiftWidth-1:0] in_shift,
    output logic                                            out_valid,
    output mrs_pkg::sample_t                                out_sample,
    output logic                                            out_clamp
);

  import mrs_pkg::FftWidth;
  import mrs_pkg::SampleWidth;
  import mrs_pkg::OutShiftWidth;
  import mrs_pkg::fft_word_t;
  import mrs_pkg::sample_word_t;

  localparam int unsigned NumParts = 2;
  localparam int unsigned SumWidth = FftWidth + 1;
  localparam int unsigned MaxShift = (1 << OutShiftWidth) - 1;
  localparam sample_word_t SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam sample_word_t SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  typedef logic signed [SumWidth-1:0] sum_t;

  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic [OutShiftWidth-1:0] shift_s1;
  fft_word_t part_s0[NumParts];
  sum_t biased_s0[NumParts];
  sum_t biased_s1[NumParts];
  sum_t shifted_s1[NumParts];
  sum_t shifted_s2[NumParts];
  logic fits_s2[NumParts];
  sample_word_t clamped_s2[NumParts];
  sample_word_t clamped_s3[NumParts];
  logic [NumParts-1:0] clamp_s2;
  logic clamp_s3;

  assign part_s0[0] = in_value.re;
  assign part_s0[1] = in_value.im;

  // Add the round-half-even bias, the quotient's lsb breaks ties
  for (genvar part = 0; part < NumParts; part++) begin : g_part
    logic [FftWidth-1:0] bias_s0;
    logic quotient_lsb_s0;

    always_comb begin
      bias_s0 = '0;
      quotient_lsb_s0 = 1'b0;
      for (int unsigned shift = 1; shift <= MaxShift; shift++) begin
        if (in_shift == OutShiftWidth'(shift)) begin
          bias_s0 = FftWidth'((1 << (shift - 1)) - 1);
          quotient_lsb_s0 = part_s0[part][shift];
        end
      end
    end
    assign biased_s0[part] = sum_t'(part_s0[part]) + sum_t'(bias_s0) + sum_t'(quotient_lsb_s0);

    // Shift right
    assign shifted_s1[part] = biased_s1[part] >>> shift_s1;

    // Clamp to 16 bits
    assign fits_s2[part] = (shifted_s2[part][SumWidth-1:SampleWidth-1] == '0) ||
        (shifted_s2[part][SumWidth-1:SampleWidth-1] == '1);
    always_comb begin
      if (fits_s2[part]) begin
        clamped_s2[part] = shifted_s2[part][SampleWidth-1:0];
      end else if (shifted_s2[part][SumWidth-1]) begin
        clamped_s2[part] = SampleMin;
      end else begin
        clamped_s2[part] = SampleMax;
      end
    end
    assign clamp_s2[part] = !fits_s2[part];
  end

  // Advance the valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // Register the datapath stages
  always_ff @(posedge clk) begin
    if (in_valid) begin
      biased_s1 <= biased_s0;
      shift_s1  <= in_shift;
    end
    if (valid_s1) begin
      shifted_s2 <= shifted_s1;
    end
    if (valid_s2) begin
      clamped_s3 <= clamped_s2;
      clamp_s3   <= |clamp_s2;
    end
  end

  assign out_valid = valid_s3;
  assign out_sample.i = clamped_s3[0];
  assign out_sample.q = clamped_s3[1];
  assign out_clamp = clamp_s3;

endmodule
