// Reorder sample flow proof harness

module mrs_reorder_flow_fv
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxSize = 3,
    parameter int unsigned Entries    = 16
) (
    input logic              clk,
    input logic              rst_n,
    input fft_cplx_t         fft_ro_data,
    input fft_tag_t          fft_ro_tag,
    input xform_desc_t       fft_ro_desc,
    input logic              ro_sink_ready,
    input logic        [1:0] host_ro_inject
);

  localparam fft_cplx_t Marker = '{im: '0, re: {1'b0, {(FftWidth - 1) {1'b1}}}};

`include "reorder_harness.svh"

  logic followed_start;
  logic followed_take;
  logic followed_match;

  // Mark only the followed sample and name only the followed transform. The
  // reorder steers samples by their tags alone, so other values add nothing.
  assign followed_start = u_reorder.u_reorder_flow_chk.track_start;
  assign followed_take = u_reorder.u_reorder_flow_chk.track_take;
  assign followed_match = u_reorder.u_reorder_flow_chk.track_match;

  always_comb begin
    if (rst_n && in_take) begin
      assume (fft_ro_data == (followed_take ? Marker : '0));
    end
    if (rst_n && in_take && fft_ro_tag.first && !followed_start) begin
      assume (fft_ro_desc.frame == '0 && fft_ro_desc.channel == '0 && fft_ro_desc.index == '0 &&
              fft_ro_desc.aux == '0);
    end
  end

  // Check that no other output carries the mark or unwritten data
  a_only_followed_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ro_sink_valid && ro_sink_ready && !followed_match && ro_sink_sample != '0));

endmodule
