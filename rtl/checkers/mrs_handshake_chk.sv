// Valid-ready handshake checker

// Concurrent assertions are evaluated once at time 0 from the random
// initial state before any reset in simulation, so every property is
// disabled at time 0

module mrs_handshake_chk #(
    parameter int unsigned Width = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [Width-1:0] payload
);

  // Check that valid is known out of reset
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) !$isunknown(valid))
  else $error("mrs_handshake_chk: valid is unknown");

  // Check that a waiting transfer holds valid and payload
  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid && !ready |=> valid)
  else $error("mrs_handshake_chk: valid dropped before ready");

  assert property (@(posedge clk) disable iff (!rst_n || $time == 0) valid && !ready |=> $stable(payload))
  else $error("mrs_handshake_chk: payload changed before ready");

  // Cover a stalled transfer
  cover property (@(posedge clk) disable iff (!rst_n || $time == 0) valid && !ready ##1 valid && ready);

endmodule
