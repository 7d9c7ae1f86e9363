// SECDED (39,32) encoder

module mrs_secded_enc (
    input  logic [31:0] in_data,
    output logic [38:0] out_code
);

  import mrs_pkg::EccDataWidth;
  import mrs_pkg::EccCheckWidth;

  // Hsiao matrix, 32 distinct weight-3 columns with 13 or 14 ones per row
  localparam logic [EccDataWidth-1:0] ParityMask[EccCheckWidth] = '{
      32'h00001fff,
      32'h007fe00f,
      32'h1f81e0f0,
      32'h638e2711,
      32'hacb25922,
      32'hd5548a44,
      32'hfa691488
  };

  logic [EccCheckWidth-1:0] check_bits;

  // Compute the check bits
  always_comb begin
    for (int unsigned row = 0; row < EccCheckWidth; row++) begin
      check_bits[row] = ^(in_data & ParityMask[row]);
    end
  end

  assign out_code = {check_bits, in_data};

endmodule
