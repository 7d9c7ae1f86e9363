// SECDED encoder and decoder loop

module tb_secded (
    input  logic [31:0] in_data,
    input  logic [38:0] in_flip,
    output logic [38:0] out_code,
    output logic [31:0] out_data,
    output logic        out_single,
    output logic        out_double
);

  logic [38:0] code_flipped;

  mrs_secded_enc u_enc (
      .in_data (in_data),
      .out_code(out_code)
  );

  // Corrupt the chosen bits
  assign code_flipped = out_code ^ in_flip;

  mrs_secded_dec u_dec (
      .in_code   (code_flipped),
      .out_data  (out_data),
      .out_single(out_single),
      .out_double(out_double)
  );

endmodule
