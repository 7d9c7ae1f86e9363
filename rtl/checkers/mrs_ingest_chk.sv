// Ingest checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_ingest_chk #(
    parameter  int unsigned NumLanes  = mrs_pkg::NumLanes,
    localparam int unsigned PairWidth = $clog2(NumLanes / 2),
    localparam int unsigned LoopWidth = mrs_pkg::LoopWidth,
    localparam int unsigned SlotWidth = mrs_pkg::TxSlotWidth
) (
    input logic                                                              clk,
    input logic                                                              rst_n,
    input mrs_pkg::half_state_t [          1:0]                              half_state,
    input mrs_pkg::size_code_t  [          1:0]                              half_log_size,
    input logic                                                              write_valid,
    input logic                                                              write_half,
    input logic                 [          1:0]                              read_grant,
    input logic                 [          1:0]                              read_half,
    input logic                                                              job_valid,
    input logic                                                              job_ready,
    input mrs_pkg::range_job_t                                               job,
    input logic                 [          1:0]                              request_valid,
    input logic                 [          1:0]                              request_ready,
    input logic                 [          1:0]                              request_half,
    input logic                 [          1:0][mrs_pkg::ChirpSlotWidth-1:0] request_slot,
    input logic                 [          1:0]                              data_valid,
    input logic                 [          1:0]                              data_ready,
    input logic                 [          1:0]                              data_last,
    input mrs_pkg::sample_t     [          1:0]                              data,
    input logic                 [          1:0]                              done_half,
    input logic                 [          1:0]                              prefetch_push,
    input logic                 [          1:0]                              prefetch_space,
    input logic                                                              queue_push,
    input logic                                                              queue_space,
    input logic                                                              event_stored,
    input logic                                                              event_dropped,
    input logic                                                              frame_start,
    input logic                                                              answer_valid,
    input logic                 [mrs_pkg::FrameIdWidth-1:0]                  answer_slot,
    input mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0]                 answer_frames,
    input logic                                                              answer_sample,
    input logic                                                              answer_latch,
    input logic                                                              record_valid,
    input logic                 [LoopWidth-1:0]                              record_loop,
    input logic                 [SlotWidth-1:0]                              record_tx,
    input logic                                                              pass_normal,
    input logic                                                              pass_flush,
    input logic                 [          1:0]                              pass_slot,
    input logic                                                              engine_active,
    input logic                 [PairWidth-1:0]                              engine_pair,
    input logic                 [PairWidth-1:0]                              engine_last,
    input logic                                                              ring_write,
    input logic                 [          1:0]                              write_slot,
    input logic                 [          1:0]                              read_slot,
    input logic                                                              flush_load,
    input logic                 [          1:0]                              flush_left,
    input logic                 [          1:0]                              blanked_count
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

  import mrs_pkg::HalfFree;
  import mrs_pkg::HalfWriting;
  import mrs_pkg::HalfReading;
  import mrs_pkg::LogMaxFftSize;
  import mrs_pkg::MaxTxSlots;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned CountWidth = LogMaxFftSize + 1;

  logic [NumPorts-1:0] progress_q;
  logic [NumPorts-1:0][CountWidth-1:0] count_q;
  logic engine_busy;
  logic stored_seen_q;
  logic [LoopWidth-1:0] stored_loop_q;
  logic [MaxTxSlots-1:0] stored_slots_q;
  logic [MaxTxSlots-1:0] record_bit;
  logic same_loop;
  logic slot_again;
  logic answer_valid_q;
  logic [mrs_pkg::FrameIdWidth-1:0] answer_slot_q;
  logic answer_new;
  logic sampled_valid_q;
  logic [mrs_pkg::FrameIdWidth-1:0] sampled_slot_q;
  mrs_pkg::frame_desc_t sampled_desc_q;

  // Check that a half is written only while writing and read only while reading
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      write_valid |-> half_state[write_half] == HalfWriting)
  else $error("mrs_ingest_chk: write to half %0d in state %0d", write_half, half_state[write_half]);

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        read_grant[port] |-> half_state[read_half[port]] == HalfReading)
    else
      $error(
          "mrs_ingest_chk: port %0d reads half %0d in state %0d",
          port,
          read_half[port],
          half_state[read_half[port]]
      );

    // Check the read request and data handshakes
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        request_valid[port] && !request_ready[port] |=> request_valid[port] &&
        $stable(
        request_half[port]
    ) && $stable(
        request_slot[port]
    ))
    else $error("mrs_ingest_chk: read request %0d changed before it was taken", port);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        data_valid[port] && !data_ready[port] |=> data_valid[port] && $stable(
        data[port]
    ) && $stable(
        data_last[port]
    ))
    else $error("mrs_ingest_chk: data %0d changed before it was taken", port);

    // Track every read from its first sample to its last
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        progress_q[port] <= 1'b0;
        count_q[port] <= '0;
      end else if (data_valid[port] && data_ready[port]) begin
        progress_q[port] <= !data_last[port];
        count_q[port] <= data_last[port] ? '0 : count_q[port] + 1'b1;
      end
    end

    // Check that a started read never starves its consumer
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) progress_q[port] |-> data_valid[port])
    else $error("mrs_ingest_chk: port %0d dropped valid inside a read", port);

    // Check that every read delivers exactly N samples
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        data_valid[port] && data_ready[port] && data_last[port] |->
        count_q[port] + 1'b1 == CountWidth'(1) << half_log_size[done_half[port]])
    else
      $error("mrs_ingest_chk: port %0d read ended after %0d samples", port, count_q[port] + 1'b1);

    // Check that the prefetch FIFO is never pushed when full
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        prefetch_push[port] |-> prefetch_space[port])
    else $error("mrs_ingest_chk: prefetch FIFO %0d overflow", port);

    cover property (@(posedge clk) disable iff (!rst_n || checks_off)
        progress_q[port] && !data_ready[port] ##1 data_ready[port]);
  end

  // Check the job stream
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown(job_valid))
  else $error("mrs_ingest_chk: job valid is unknown");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      job_valid && !job_ready |=> job_valid && $stable(
      job
  ))
  else $error("mrs_ingest_chk: job changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) queue_push |-> queue_space)
  else $error("mrs_ingest_chk: record queue overflow");

  // Check that a chirp has one outcome
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(event_stored && event_dropped))
  else $error("mrs_ingest_chk: chirp both stored and dropped");

  // Follow the TX slots stored in the newest loop of the frame
  assign record_bit = MaxTxSlots'(1) << record_tx;
  assign same_loop  = stored_seen_q && record_loop == stored_loop_q;
  assign slot_again = same_loop && (stored_slots_q & record_bit) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_seen_q  <= 1'b0;
      stored_loop_q  <= '0;
      stored_slots_q <= '0;
    end else if (frame_start) begin
      stored_seen_q  <= 1'b0;
      stored_slots_q <= '0;
    end else if (record_valid) begin
      stored_seen_q  <= 1'b1;
      stored_loop_q  <= record_loop;
      stored_slots_q <= (same_loop ? stored_slots_q : '0) | record_bit;
    end
  end

  // Check that a frame stores its chirps loop by loop, each slot of a loop once
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      record_valid && !frame_start && stored_seen_q |-> record_loop >= stored_loop_q)
  else $error("mrs_ingest_chk: loop %0d stored after loop %0d", record_loop, stored_loop_q);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      record_valid && !frame_start |-> record_bit != '0 && !slot_again)
  else $error("mrs_ingest_chk: TX slot %0d of loop %0d stored twice", record_tx, record_loop);

  // Follow the sequencer's answer to each frame-start
  always_ff @(posedge clk) begin
    answer_valid_q <= answer_valid;
    answer_slot_q  <= answer_slot;
  end

  assign answer_new = answer_valid && (!answer_valid_q || answer_slot != answer_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sampled_valid_q <= 1'b0;
      sampled_slot_q  <= '0;
      sampled_desc_q  <= '0;
    end else if (answer_sample) begin
      sampled_valid_q <= answer_valid;
      sampled_slot_q  <= answer_slot;
      sampled_desc_q  <= answer_frames[answer_slot];
    end
  end

  // Check that a taken frame is answered in the cycle the ingest samples the
  // answer. A slot in range processing is never taken again, so a valid
  // answer in that cycle names a new slot or follows a cycle without one.
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) answer_new |-> answer_sample)
  else $error("mrs_ingest_chk: frame slot %0d answered outside the sample cycle", answer_slot);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      answer_sample && answer_valid |-> answer_new)
  else $error("mrs_ingest_chk: stale answer, slot %0d, in the sample cycle", answer_slot);

  // Check that the descriptor latch sees the answer sampled for its frame-start
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      answer_latch && answer_valid |-> sampled_valid_q && answer_slot == sampled_slot_q &&
      answer_frames[answer_slot] == sampled_desc_q)
  else $error("mrs_ingest_chk: latch of slot %0d differs from the answer sampled before", answer_slot);

  // Check that look-ahead passes never overlap
  assign engine_busy = engine_active && (engine_pair != engine_last);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(pass_normal && pass_flush))
  else $error("mrs_ingest_chk: normal and flush pass start together");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pass_normal || pass_flush |-> !engine_busy)
  else $error("mrs_ingest_chk: pass started while the lane engine was busy");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      flush_load |-> flush_left == '0)
  else $error("mrs_ingest_chk: chirp ended during the flush of the one before");

  // Check that a ring slot is never overwritten while the engine reads it
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      ring_write && (pass_normal || pass_flush) |-> write_slot != pass_slot)
  else $error("mrs_ingest_chk: pass starts on the ring slot being written");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      ring_write && engine_busy && !(pass_normal || pass_flush) |->
      write_slot != read_slot)
  else $error("mrs_ingest_chk: ring slot %0d overwritten during its pass", write_slot);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) blanked_count != 2'd3)
  else $error("mrs_ingest_chk: more than two blanked samples in one cycle");

  // Cover a flush pass right after a normal pass and a full pair of blanked lanes
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) pass_normal ##[1:8] pass_flush);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) blanked_count == 2'd2);

  // Cover both ports on one half and the last job of a half
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      (&read_grant) && read_half[0] == read_half[1]);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) job_valid && job_ready && job.last_of_half);

  // Cover a chirp dropped because neither half can take it
  c_drop_no_free_half :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      event_dropped && !(half_state[0] inside {HalfFree, HalfWriting}) &&
      !(half_state[1] inside {HalfFree, HalfWriting}));

endmodule
