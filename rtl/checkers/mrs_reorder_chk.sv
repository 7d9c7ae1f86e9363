// Reorder checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_reorder_chk #(
    parameter int unsigned RingPtrWidth = 14,
    parameter int unsigned Entries = mrs_pkg::ReorderEntries
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             xform_start,
    input mrs_pkg::size_code_t                              xform_size,
    input mrs_pkg::job_t                                    xform_job,
    input logic                [     mrs_pkg::BinWidth-1:0] xform_bin_start,
    input logic                [mrs_pkg::BinCountWidth-1:0] xform_bin_count,
    input logic                [ mrs_pkg::ChannelWidth-1:0] xform_channel,
    input logic                [   mrs_pkg::IndexWidth-1:0] xform_index,
    input logic                                             ro_sink_valid,
    input logic                                             ro_sink_ready,
    input mrs_pkg::sample_t                                 ro_sink_sample,
    input mrs_pkg::xform_tag_t                              ro_sink_tag,
    input logic                                             skid_push,
    input logic                                             skid_ready,
    input logic                                             prep_push,
    input logic                                             prep_ready,
    input logic                                             row_push,
    input logic                                             row_ready,
    input logic                                             desc_push,
    input logic                                             desc_ready,
    input logic                                             write_fire,
    input logic                [          RingPtrWidth-1:0] write_addr_low,
    input logic                [          RingPtrWidth-1:0] write_addr_high,
    input logic                [          RingPtrWidth-1:0] free_ptr,
    input logic                                             phase,
    input logic                                             ring_en,
    input logic                                             ring_we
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

  import mrs_pkg::JobRange;

  localparam logic [RingPtrWidth-1:0] RingSpan = RingPtrWidth'(Entries);

  typedef struct {
    int unsigned count;
    logic [mrs_pkg::ChannelWidth-1:0] channel;
    logic [mrs_pkg::IndexWidth-1:0] index;
  } expect_t;

  expect_t expected[$];
  int unsigned sent;
  int unsigned window_count;
  logic [RingPtrWidth-1:0] write_distance_low;
  logic [RingPtrWidth-1:0] write_distance_high;

  // Check the output handshake
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown(ro_sink_valid))
  else $error("mrs_reorder_chk: ro_sink_valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) ro_sink_valid && !ro_sink_ready |=>
      ro_sink_valid && $stable(
      ro_sink_sample
  ) && $stable(
      ro_sink_tag
  ))
  else $error("mrs_reorder_chk: output changed before it was accepted");

  // Check that no queue is pushed while full
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) skid_push |-> skid_ready)
  else $error("mrs_reorder_chk: skid overflow");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) prep_push |-> prep_ready)
  else $error("mrs_reorder_chk: region queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) row_push |-> row_ready)
  else $error("mrs_reorder_chk: output queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) desc_push |-> desc_ready)
  else $error("mrs_reorder_chk: descriptor queue overflow");

  // Check that every write lands on a read entry
  assign write_distance_low  = write_addr_low - free_ptr;
  assign write_distance_high = write_addr_high - free_ptr;

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) write_fire |->
      (write_distance_low < RingSpan) && (write_distance_high < RingSpan))
  else $error("mrs_reorder_chk: write to an unread entry");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) (free_ptr - $past(free_ptr)) < RingSpan)
  else $error("mrs_reorder_chk: free pointer moved back");

  // Check that writes and reads keep to their own slots
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) ring_en && ring_we |-> phase)
  else $error("mrs_reorder_chk: ring write in a read slot");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) ring_en && !ring_we |-> !phase)
  else $error("mrs_reorder_chk: ring read in a write slot");

  // Count the bins of a range window, bins past the transform are dropped
  always_comb begin
    if (int'(xform_bin_start) >= (1 << xform_size)) begin
      window_count = 0;
    end else if (int'(xform_bin_start) + int'(xform_bin_count) > (1 << xform_size)) begin
      window_count = (1 << xform_size) - int'(xform_bin_start);
    end else begin
      window_count = int'(xform_bin_count);
    end
  end

  // Record each transform as it enters and match the output in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
      sent <= 0;
    end else begin
      if (ro_sink_valid && ro_sink_ready) begin
        while (expected.size() != 0 && expected[0].count == 0) begin
          void'(expected.pop_front());
        end
        assert (expected.size() != 0)
        else $error("mrs_reorder_chk: output with no transform");
        if (expected.size() != 0) begin
          assert (ro_sink_tag.channel == expected[0].channel &&
                  ro_sink_tag.index == expected[0].index)
          else $error("mrs_reorder_chk: output out of transform order");
          assert (ro_sink_tag.first == (sent == 0))
          else $error("mrs_reorder_chk: first flag on sample %0d", sent);
          assert (ro_sink_tag.last == (sent + 1 == expected[0].count))
          else $error("mrs_reorder_chk: last flag on sample %0d of %0d", sent, expected[0].count);
          if (sent + 1 == expected[0].count) begin
            void'(expected.pop_front());
            sent <= 0;
          end else begin
            sent <= sent + 1;
          end
        end
      end
      if (xform_start) begin
        expected.push_back('{count: (xform_job == JobRange) ? window_count : (1 << xform_size),
                           channel: xform_channel, index: xform_index});
      end
    end
  end

  // Cover range windows across the halves and at both ends, and marked output
  c_window_across_halves :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      xform_start && xform_job == JobRange && int'(xform_bin_start) < (1 << (xform_size - 1)) &&
      int'(xform_bin_start) + int'(xform_bin_count) > (1 << (xform_size - 1)));

  c_window_at_first_bin :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      xform_start && xform_job == JobRange && xform_bin_start == '0 && window_count < (1 << xform_size));

  c_window_at_last_bin :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      xform_start && xform_job == JobRange && xform_bin_start != '0 &&
      int'(xform_bin_start) + int'(xform_bin_count) >= (1 << xform_size));

  c_output_held :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) ro_sink_valid && !ro_sink_ready);

  c_ecc_marked :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      ro_sink_valid && ro_sink_ready && ro_sink_tag.ecc_error);

endmodule
