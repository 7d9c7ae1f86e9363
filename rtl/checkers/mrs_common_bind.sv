// Checker binds for the common modules

bind mrs_fifo mrs_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);

bind mrs_fifo_ram mrs_fifo_chk #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .level    (level)
);

bind mrs_ram_1r1w mrs_ram_1r1w_chk #(
    .Depth(Depth)
) u_ram_1r1w_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .we           (we),
    .waddr        (waddr),
    .re           (re),
    .raddr        (raddr),
    .write_blocked(write_blocked),
    .park_valid   (park_valid_q),
    .park_retire  (park_retire)
);
