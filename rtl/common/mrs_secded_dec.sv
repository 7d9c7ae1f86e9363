// SECDED (39,32) decoder

module mrs_secded_dec (
    input  logic [38:0] in_code,
    output logic [31:0] out_data,
    output logic        out_single,
    output logic        out_double
);

  import mrs_pkg::EccDataWidth;
  import mrs_pkg::EccCheckWidth;

  // Same matrix as mrs_secded_enc
  localparam logic [EccDataWidth-1:0] ParityMask[EccCheckWidth] = '{
      32'h00001fff,
      32'h007fe00f,
      32'h1f81e0f0,
      32'h638e2711,
      32'hacb25922,
      32'hd5548a44,
      32'hfa691488
  };

  logic [EccDataWidth-1:0] code_data;
  logic [EccCheckWidth-1:0] code_check;
  logic [EccCheckWidth-1:0] syndrome;
  logic [EccDataWidth-1:0] data_flip;
  logic [EccCheckWidth-1:0] check_hit;
  logic syndrome_zero;

  assign code_data  = in_code[EccDataWidth-1:0];
  assign code_check = in_code[EccDataWidth+:EccCheckWidth];

  // Compute the syndrome
  always_comb begin
    for (int unsigned row = 0; row < EccCheckWidth; row++) begin
      syndrome[row] = (^(code_data & ParityMask[row])) ^ code_check[row];
    end
  end

  // Match the syndrome against every data column
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < EccDataWidth; bit_index++) begin
      logic [EccCheckWidth-1:0] column;
      for (int unsigned row = 0; row < EccCheckWidth; row++) begin
        column[row] = ParityMask[row][bit_index];
      end
      data_flip[bit_index] = (syndrome == column);
    end
  end

  // Match the syndrome against the check-bit columns
  always_comb begin
    for (int unsigned row = 0; row < EccCheckWidth; row++) begin
      check_hit[row] = (syndrome == EccCheckWidth'(1 << row));
    end
  end

  // Correct one bit, flag anything else that is nonzero as uncorrectable
  assign syndrome_zero = (syndrome == '0);
  assign out_data = code_data ^ data_flip;
  assign out_single = (|data_flip) || (|check_hit);
  assign out_double = !syndrome_zero && !out_single;

endmodule
