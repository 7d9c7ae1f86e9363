// Flop FIFO

module mrs_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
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

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] PtrLast = PtrWidth'(Depth - 1);
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(Depth);

  logic [Width-1:0] mem[Depth];
  logic [PtrWidth-1:0] write_ptr;
  logic [PtrWidth-1:0] read_ptr;
  logic [LevelWidth-1:0] level_q;
  logic full_q;
  logic empty_q;
  logic push;
  logic pop;

  if (Depth < 1) begin : g_depth_check
    $error("mrs_fifo: Depth must be at least 1");
  end

  assign push = in_valid && !full_q;
  assign pop  = out_ready && !empty_q;

  // Store on push
  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr] <= in_data;
    end
  end

  // Advance the pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == PtrLast) ? '0 : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == PtrLast) ? '0 : read_ptr + 1'b1;
      end
    end
  end

  // Count entries and keep the flags in flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
    end else if (push != pop) begin
      if (push) begin
        level_q <= level_q + 1'b1;
        full_q  <= (level_q == LevelFull - 1'b1);
        empty_q <= 1'b0;
      end else begin
        level_q <= level_q - 1'b1;
        full_q  <= 1'b0;
        empty_q <= (level_q == LevelWidth'(1));
      end
    end
  end

  assign in_ready = !full_q;
  assign out_valid = !empty_q;
  assign out_data = mem[read_ptr];
  assign level = level_q;

endmodule
