// FFT arithmetic checker binds

bind mrs_fft_cmul mrs_fft_cmul_chk #(
    .Latency  (mrs_pkg::CmulLatency),
    .SideWidth(SideWidth)
) u_cmul_chk (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .in_data(in_data),
    .in_identity(in_exponent == '0),
    .in_side(in_side),
    .out_data(out_data),
    .out_overflow(out_overflow),
    .out_side(out_side)
);

bind mrs_fft_w8 mrs_fft_cmul_chk #(
    .Latency  (mrs_pkg::W8Latency),
    .SideWidth(SideWidth)
) u_w8_chk (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .in_data(in_data),
    .in_identity(in_exponent == '0),
    .in_side(in_side),
    .out_data(out_data),
    .out_overflow(out_overflow),
    .out_side(out_side)
);
