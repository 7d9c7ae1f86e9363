// RAM FIFO with a flop output stage

// The RAM has one port and a write takes it ahead of a read, so the FIFO
// sustains one push and one pop every two cycles. Faster pushes starve the
// output until they pause, but never break the handshakes.
module mrs_fifo_ram #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  logic [          Width-1:0] in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output logic [          Width-1:0] out_data,
    output logic [$clog2(Depth+1)-1:0] level
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam logic [AddrWidth-1:0] AddrLast = AddrWidth'(Depth - 1);
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(Depth);
  localparam int unsigned StageDepth = 2;
  localparam int unsigned StageLevelWidth = $clog2(StageDepth + 1);

  logic push;
  logic pop;
  logic [LevelWidth-1:0] level_q;
  logic full_q;
  logic [AddrWidth-1:0] write_addr_q;
  logic [AddrWidth-1:0] read_addr_q;
  logic [LevelWidth-1:0] ram_count_q;
  logic ram_empty_q;
  logic ram_write;
  logic ram_read;
  logic [Width-1:0] ram_rdata;
  logic read_pending_s1;
  logic [StageLevelWidth-1:0] stage_level;
  logic stage_has_room;
  logic stage_bypass;
  logic stage_push;
  logic [Width-1:0] stage_data;
  // The credit count keeps the stage from overflowing, so its ready is unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic stage_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  if (Depth < 4) begin : g_depth_check
    $error("mrs_fifo_ram: Depth must be at least 4");
  end

  assign push = in_valid && !full_q;
  assign pop  = out_valid && out_ready;

  // Count every entry, in the RAM, in flight or in the stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      full_q  <= 1'b0;
    end else if (push != pop) begin
      if (push) begin
        level_q <= level_q + 1'b1;
        full_q  <= (level_q == LevelFull - 1'b1);
      end else begin
        level_q <= level_q - 1'b1;
        full_q  <= 1'b0;
      end
    end
  end

  // Pick the RAM access, a push goes first
  assign stage_has_room = (stage_level + StageLevelWidth'(read_pending_s1)) <
      StageLevelWidth'(StageDepth);
  assign stage_bypass = push && ram_empty_q && !read_pending_s1 && stage_has_room;
  assign ram_write = push && !stage_bypass;
  assign ram_read = !ram_write && !ram_empty_q && stage_has_room;

  mrs_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk  (clk),
      .en   (ram_write || ram_read),
      .we   (ram_write),
      .addr (ram_write ? write_addr_q : read_addr_q),
      .wdata(in_data),
      .rdata(ram_rdata)
  );

  // Advance the RAM addresses and count the words held in it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      ram_count_q <= '0;
      ram_empty_q <= 1'b1;
      read_pending_s1 <= 1'b0;
    end else begin
      if (ram_write) begin
        write_addr_q <= (write_addr_q == AddrLast) ? '0 : write_addr_q + 1'b1;
      end
      if (ram_read) begin
        read_addr_q <= (read_addr_q == AddrLast) ? '0 : read_addr_q + 1'b1;
      end
      if (ram_write != ram_read) begin
        if (ram_write) begin
          ram_count_q <= ram_count_q + 1'b1;
          ram_empty_q <= 1'b0;
        end else begin
          ram_count_q <= ram_count_q - 1'b1;
          ram_empty_q <= (ram_count_q == LevelWidth'(1));
        end
      end
      read_pending_s1 <= ram_read;
    end
  end

  // Fill the output stage from the RAM or straight from the input
  assign stage_push = stage_bypass || read_pending_s1;
  assign stage_data = read_pending_s1 ? ram_rdata : in_data;

  mrs_fifo #(
      .Width(Width),
      .Depth(StageDepth)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_push),
      .in_ready (stage_in_ready),
      .in_data  (stage_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (stage_level)
  );

  assign in_ready = !full_q;
  assign level = level_q;

endmodule
