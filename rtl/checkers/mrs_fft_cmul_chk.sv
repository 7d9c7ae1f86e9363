// Twiddle multiplier checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_fft_cmul_chk #(
    parameter int unsigned Latency   = mrs_pkg::CmulLatency,
    parameter int unsigned SideWidth = 1
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               advance,
    input mrs_pkg::fft_cplx_t                 in_data,
    input logic                               in_identity,
    input logic               [SideWidth-1:0] in_side,
    input mrs_pkg::fft_cplx_t                 out_data,
    input logic                               out_overflow,
    input logic               [SideWidth-1:0] out_side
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

  import mrs_pkg::FftWidth;
  import mrs_pkg::fft_cplx_t;
  import mrs_pkg::fft_word_t;

  localparam int unsigned FillWidth = $clog2(Latency + 1);
  localparam fft_word_t WordMax = {1'b0, {(FftWidth - 1) {1'b1}}};
  localparam fft_word_t WordMin = {1'b1, {(FftWidth - 1) {1'b0}}};

  fft_cplx_t shadow_data[Latency];
  logic shadow_identity[Latency];
  logic [SideWidth-1:0] shadow_side[Latency];
  logic [FillWidth-1:0] fill_count;
  logic pipeline_full;
  logic re_at_rail;
  logic im_at_rail;
  logic [$bits(fft_cplx_t)+SideWidth:0] out_all;

  // Track the inputs through a copy of the pipeline
  always_ff @(posedge clk) begin
    if (advance) begin
      shadow_data[0] <= in_data;
      shadow_identity[0] <= in_identity;
      shadow_side[0] <= in_side;
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        shadow_data[stage] <= shadow_data[stage-1];
        shadow_identity[stage] <= shadow_identity[stage-1];
        shadow_side[stage] <= shadow_side[stage-1];
      end
    end
  end

  // Count advances until the pipeline holds real inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_count <= '0;
    end else if (advance && !pipeline_full) begin
      fill_count <= fill_count + FillWidth'(1);
    end
  end

  assign pipeline_full = fill_count == FillWidth'(Latency);
  assign re_at_rail = (out_data.re == WordMax) || (out_data.re == WordMin);
  assign im_at_rail = (out_data.im == WordMax) || (out_data.im == WordMin);
  assign out_all = {out_data, out_overflow, out_side};

  // Check that the side band leaves with its own sample
  a_side_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) pipeline_full |-> out_side == shadow_side[Latency-1]);

  // Check that W^0 returns the sample unchanged
  a_identity_exact :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pipeline_full && shadow_identity[Latency-1] |-> out_data == shadow_data[Latency-1] && !out_overflow);

  // Check that an overflow leaves a part on a rail
  a_overflow_at_rail :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) pipeline_full && out_overflow |-> re_at_rail || im_at_rail);

  // Check that nothing moves in a stalled cycle
  a_hold_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) pipeline_full && !advance |=> !pipeline_full || $stable(out_all));

  // Cover an overflow, a W^0 sample and a stall
  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) pipeline_full && out_overflow);

  c_identity :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) pipeline_full && shadow_identity[Latency-1]);

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) pipeline_full && !advance);

endmodule
