// CFAR Doppler pass flags

module mrs_cfar_flags #(
    localparam int unsigned AddrWidth = $clog2(mrs_pkg::MapCells),
    localparam int unsigned WordWidth = 32,
    localparam int unsigned BitWidth = $clog2(WordWidth),
    localparam int unsigned Words = mrs_pkg::MapCells / WordWidth,
    localparam int unsigned WordAddrWidth = AddrWidth - BitWidth
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     ctrl_flags_start,
    input  logic                     test_flags_valid,
    input  logic                     test_flags_pass,
    input  logic                     scan_flags_read,
    input  logic [WordAddrWidth-1:0] scan_flags_addr,
    input  logic [     BitWidth-1:0] scan_flags_bit_s2,
    output logic                     flags_window_flag_s2,
    output logic                     flags_ctrl_busy
);

  logic [AddrWidth-1:0] cell_q;
  logic [WordWidth-2:0] word_q;
  logic write_q;
  logic [WordAddrWidth-1:0] write_addr_q;
  logic [WordWidth-1:0] write_data_q;
  logic ram_en;
  logic [WordAddrWidth-1:0] ram_addr;
  logic [WordWidth-1:0] ram_rdata;

  // Gather 32 consecutive pass bits, the Doppler pass visits cells in address
  // order k x L + d
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_q  <= '0;
      write_q <= 1'b0;
    end else begin
      if (ctrl_flags_start) begin
        cell_q <= '0;
      end else if (test_flags_valid) begin
        cell_q <= cell_q + 1'b1;
      end
      write_q <= test_flags_valid && (cell_q[BitWidth-1:0] == '1);
    end
  end

  always_ff @(posedge clk) begin
    if (test_flags_valid) begin
      if (cell_q[BitWidth-1:0] == '1) begin
        write_addr_q <= cell_q[AddrWidth-1:BitWidth];
        write_data_q <= {test_flags_pass, word_q};
      end else begin
        word_q[cell_q[BitWidth-1:0]] <= test_flags_pass;
      end
    end
  end

  // Share the port, writes and reads belong to different passes
  assign ram_en   = write_q || scan_flags_read;
  assign ram_addr = write_q ? write_addr_q : scan_flags_addr;

  mrs_ram_sp #(
      .Depth(Words),
      .Width(WordWidth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (write_q),
      .addr (ram_addr),
      .wdata(write_data_q),
      .rdata(ram_rdata)
  );

  assign flags_window_flag_s2 = ram_rdata[scan_flags_bit_s2];
  assign flags_ctrl_busy = write_q;

endmodule
