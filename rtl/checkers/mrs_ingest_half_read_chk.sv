// Chirp-buffer read ownership checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_ingest_half_read_chk (
    input logic                       clk,
    input logic                       rst_n,
    input mrs_pkg::half_state_t [1:0] half_state,
    input logic                       write_valid,
    input logic                       write_half,
    input logic                 [1:0] read_request,
    input logic                 [1:0] read_grant,
    input logic                 [1:0] read_half,
    input logic                 [1:0] access_valid,
    input logic                 [1:0] access_half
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

  import mrs_pkg::HalfReading;

  localparam int unsigned NumPorts = 2;

  logic [NumPorts-1:0] refused_q;

  // Remember the ports that lost a bank conflict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else begin
      refused_q <= read_request & ~read_grant;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    // Check that a read is granted only in the reading state of its half
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        !read_grant[port] || half_state[read_half[port]] == HalfReading)
    else
      $error(
          "mrs_ingest_half_read_chk: port %0d granted half %0d in state %0d",
          port,
          read_half[port],
          half_state[read_half[port]]
      );

    // Check that no bank access of a read meets a write of the same half
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        !(write_valid && access_valid[port] && access_half[port] == write_half))
    else
      $error(
          "mrs_ingest_half_read_chk: half %0d written during a read of port %0d", write_half, port
      );

    // Check that a port refused a bank is granted in the next cycle it asks,
    // counter form
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        !(refused_q[port] && read_request[port] && !read_grant[port]))
    else $error("mrs_ingest_half_read_chk: port %0d refused two cycles in a row", port);

`ifndef FORMAL
    // Check the same bound, sequence form
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        read_request[port] && !read_grant[port] |=> !read_request[port] || read_grant[port])
    else $error("mrs_ingest_half_read_chk: port %0d refused two cycles in a row", port);
`endif
  end

endmodule
