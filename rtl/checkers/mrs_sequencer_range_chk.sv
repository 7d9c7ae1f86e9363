// Range wait checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_sequencer_range_chk #(
    parameter int unsigned MaxSize = mrs_pkg::MaxFftSize
) (
    input logic clk,
    input logic rst_n,
    input logic ro_fft_advance,
    input logic range_next,
    input logic active_valid,
    input logic active_first,
    input logic data_take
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

  // A range transform ready on a pipeline is taken within the largest
  // transform and the input path, counted in cycles in which that pipeline
  // advances. The input path covers the read request, the chirp-buffer grant
  // and read, the decode stage, the prefetch FIFO and its start level.
  localparam int unsigned InputPathDepth = 16;
  localparam int unsigned RangeWaitBound = MaxSize + InputPathDepth;
  localparam int unsigned RangeWaitWidth = $clog2(RangeWaitBound + 2);

  logic range_first;
  logic range_take;
  logic range_ready;
  logic [RangeWaitWidth-1:0] range_wait_q;

  // Find the ready transform and the cycle it is taken. A range transform is
  // ready while the engine holds it and no earlier range transform of the
  // engine waits for its first sample. It is taken when its first sample
  // leaves the chirp-buffer read port.
  assign range_first = active_valid && active_first;
  assign range_take  = data_take && range_first;
  assign range_ready = range_next || range_first;

  // Count the advancing cycles of the wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_wait_q <= '0;
    end else if (!range_ready || range_take) begin
      range_wait_q <= '0;
    end else if (ro_fft_advance && range_wait_q <= RangeWaitWidth'(RangeWaitBound)) begin
      range_wait_q <= range_wait_q + 1'b1;
    end
  end

  // Check the range wait bound, counter form
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      range_wait_q <= RangeWaitWidth'(RangeWaitBound))
  else $error("mrs_sequencer_range_chk: range wait counter of %m passed %0d", RangeWaitBound);

`ifndef FORMAL
  // Yosys reads only one-expression properties, so the sequence form of the
  // same bound and the wait statistics are left to simulation
  logic range_ready_q;
  logic range_take_q;
  logic range_wait_start;
  bit [RangeWaitWidth-1:0] range_wait_longest = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_ready_q <= 1'b0;
      range_take_q  <= 1'b0;
    end else begin
      range_ready_q <= range_ready;
      range_take_q  <= range_take;
    end
  end

  assign range_wait_start = range_ready && (!range_ready_q || range_take_q);

  // Check the range wait bound, sequence form
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      range_wait_start |->
      not ((!range_take) throughout ro_fft_advance [-> RangeWaitBound + 1]))
  else
    $error(
        "mrs_sequencer_range_chk: ready range transform of %m waited more than %0d advancing cycles",
        RangeWaitBound
    );

  // Keep the longest wait of the whole run, across resets
  always @(posedge clk) begin
    if (rst_n && range_take && range_wait_q > range_wait_longest) begin
      range_wait_longest <= range_wait_q;
    end
  end

  final begin
    $display("mrs_sequencer_range_chk: longest range wait of %m %0d advancing cycles, bound %0d",
             range_wait_longest, RangeWaitBound);
  end
`endif

endmodule
