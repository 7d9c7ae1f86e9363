// Reorder ring banks

module mrs_reorder_ring #(
    parameter int unsigned NumBanks = 2,
    parameter int unsigned RowWidth = 12
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             sched_ring_load_write,
    input  logic                             write_ring_valid,
    input  logic [             RowWidth-1:0] write_ring_row       [NumBanks],
    input  logic [mrs_pkg::EccWordWidth-1:0] write_ring_code      [NumBanks],
    input  logic                             read_ring_valid,
    input  logic [             RowWidth-1:0] read_ring_row,
    output logic [mrs_pkg::EccWordWidth-1:0] ring_read_code       [NumBanks]
);

  import mrs_pkg::EccWordWidth;

  localparam int unsigned NumHalves = 2;
  localparam int unsigned HalfDepth = 1 << (RowWidth - 1);
  localparam int unsigned HalfRowWidth = RowWidth - 1;

  logic cmd_en_q;
  logic cmd_we_q;
  logic [RowWidth-1:0] cmd_row_q[NumBanks];
  logic [EccWordWidth-1:0] cmd_code_q[NumBanks];

  // Load one command per bank, writes and reads take alternate cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_en_q <= 1'b0;
      cmd_we_q <= 1'b0;
    end else begin
      cmd_en_q <= sched_ring_load_write ? write_ring_valid : read_ring_valid;
      cmd_we_q <= sched_ring_load_write;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [EccWordWidth-1:0] half_code[NumHalves];
    logic read_half_q;

    // Register the address and data
    always_ff @(posedge clk) begin
      if (sched_ring_load_write && write_ring_valid) begin
        cmd_row_q[bank]  <= write_ring_row[bank];
        cmd_code_q[bank] <= write_ring_code[bank];
      end else if (!sched_ring_load_write && read_ring_valid) begin
        cmd_row_q[bank] <= read_ring_row;
      end
    end

    // Place each bank half in one macro, the row msb selects the half
    for (genvar half = 0; half < NumHalves; half++) begin : g_half
      mrs_ram_sp #(
          .Depth(HalfDepth),
          .Width(EccWordWidth)
      ) u_ram (
          .clk  (clk),
          .en   (cmd_en_q && (cmd_row_q[bank][RowWidth-1] == 1'(half))),
          .we   (cmd_we_q),
          .addr (cmd_row_q[bank][HalfRowWidth-1:0]),
          .wdata(cmd_code_q[bank]),
          .rdata(half_code[half])
      );
    end

    // Remember which half was read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_half_q <= 1'b0;
      end else if (cmd_en_q && !cmd_we_q) begin
        read_half_q <= cmd_row_q[bank][RowWidth-1];
      end
    end

    assign ring_read_code[bank] = half_code[read_half_q];
  end

endmodule
