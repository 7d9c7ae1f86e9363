// Two-port RAM checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_ram_1r1w_chk #(
    parameter int unsigned Depth = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     we,
    input logic [$clog2(Depth)-1:0] waddr,
    input logic                     re,
    input logic [$clog2(Depth)-1:0] raddr,
    input logic                     write_blocked,
    input logic                     park_valid,
    input logic                     park_retire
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

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam logic [AddrWidth-1:0] AddrLast = AddrWidth'(Depth - 1);

  // Check the enables and addresses
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown({we, re}))
  else $error("mrs_ram_1r1w_chk: unknown enable");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) we |-> !$isunknown(waddr))
  else $error("mrs_ram_1r1w_chk: unknown write address");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) re |-> !$isunknown(raddr))
  else $error("mrs_ram_1r1w_chk: unknown read address");

  // Check the range when the depth leaves addresses unused
  if ((1 << AddrWidth) != Depth) begin : g_range
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) we |-> waddr <= AddrLast)
    else $error("mrs_ram_1r1w_chk: write address %0d out of range", waddr);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) re |-> raddr <= AddrLast)
    else $error("mrs_ram_1r1w_chk: read address %0d out of range", raddr);
  end

  // Check that a blocked write always finds the parking register free
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) write_blocked |-> !park_valid || park_retire)
  else $error("mrs_ram_1r1w_chk: write parked while the register is full");

  // Cover a parked write
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) write_blocked);

endmodule
