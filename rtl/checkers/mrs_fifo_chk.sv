// FIFO checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_fifo_chk #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic [          Width-1:0] in_data,
    input logic                       out_valid,
    input logic                       out_ready,
    input logic [          Width-1:0] out_data,
    input logic [$clog2(Depth+1)-1:0] level
);

  // Count the first clock edges
  bit [1:0] edge_count = 2'd0;
  logic checks_off;
  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end
  assign checks_off = edge_count != 2'd2;

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LevelWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] PtrLast = PtrWidth'(Depth - 1);
  localparam logic [LevelWidth-1:0] LevelFull = LevelWidth'(Depth);

  logic push;
  logic pop;
  logic [Width-1:0] model_mem[Depth];
  logic [PtrWidth-1:0] model_write_ptr;
  logic [PtrWidth-1:0] model_read_ptr;
  logic [LevelWidth-1:0] model_level;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Keep a reference copy of the contents
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_write_ptr <= '0;
      model_read_ptr <= '0;
      model_level <= '0;
    end else begin
      if (push) begin
        model_write_ptr <= (model_write_ptr == PtrLast) ? '0 : model_write_ptr + 1'b1;
      end
      if (pop) begin
        model_read_ptr <= (model_read_ptr == PtrLast) ? '0 : model_read_ptr + 1'b1;
      end
      if (push != pop) begin
        model_level <= push ? model_level + 1'b1 : model_level - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      model_mem[model_write_ptr] <= in_data;
    end
  end

  // Check the flags and the level
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown({in_ready, out_valid, level}))
  else $error("mrs_fifo_chk: unknown flag or level");

  if ((1 << LevelWidth) != Depth + 1) begin : g_level_range
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) level <= LevelFull)
    else $error("mrs_fifo_chk: level %0d above depth", level);
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) level == model_level)
  else $error("mrs_fifo_chk: level %0d, expected %0d", level, model_level);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) in_ready == (model_level != LevelFull))
  else $error("mrs_fifo_chk: in_ready does not match a level of %0d", model_level);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) out_valid |-> (model_level != '0))
  else $error("mrs_fifo_chk: out_valid while empty");

  // Check that the head waits for out_ready
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) out_valid && !out_ready |=> out_valid)
  else $error("mrs_fifo_chk: out_valid dropped before out_ready");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) out_valid && !out_ready |=> $stable(
      out_data
  ))
  else $error("mrs_fifo_chk: out_data changed before out_ready");

  // Check the order of the data
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) pop |-> out_data == model_mem[model_read_ptr])
  else $error("mrs_fifo_chk: out_data differs from the pushed word");

  // Cover full, and a push and pop in one cycle
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) level == LevelFull);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) push && pop);

endmodule
