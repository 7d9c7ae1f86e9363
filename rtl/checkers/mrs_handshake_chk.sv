// Valid-ready handshake checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_handshake_chk #(
    parameter int unsigned Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] payload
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

  // Check that valid is known out of reset
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown(valid))
  else $error("mrs_handshake_chk: valid is unknown");

  // Check that a waiting transfer holds valid and payload
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) valid && !ready |=> valid)
  else $error("mrs_handshake_chk: valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) valid && !ready |=> $stable(payload))
  else $error("mrs_handshake_chk: payload changed before ready");

  // Cover a stalled transfer
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) valid && !ready ##1 valid && ready);

endmodule
