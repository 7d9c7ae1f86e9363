// Chirp-buffer write ownership checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_ingest_half_write_chk (
    input logic                       clk,
    input logic                       rst_n,
    input mrs_pkg::half_state_t [1:0] half_state,
    input logic                       write_valid,
    input logic                       write_half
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

  import mrs_pkg::HalfWriting;

  // Check that a half is written only in its writing state
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !write_valid || half_state[write_half] == HalfWriting)
  else
    $error(
        "mrs_ingest_half_write_chk: write to half %0d in state %0d",
        write_half,
        half_state[write_half]
    );

endmodule
