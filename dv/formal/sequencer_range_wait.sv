// Range wait proof harness

module mrs_sequencer_range_wait_fv (
    input logic                                                 clk,
    input logic                                                 jobs_input_valid,
    input mrs_pkg::xform_desc_t                                 jobs_input_desc,
    input mrs_pkg::size_code_t                                  jobs_input_size,
    input mrs_pkg::fft_schedule_t                               jobs_input_schedule,
    input logic                                                 jobs_input_half,
    input logic                   [mrs_pkg::ChirpSlotWidth-1:0] jobs_input_slot,
    input logic                   [ mrs_pkg::NumFrameSlots-1:0] frames_input_aborted,
    input mrs_pkg::frame_desc_t   [ mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input logic                                                 ro_fft_advance,
    input mrs_pkg::size_code_t    [                        1:0] jobs_read_log_size,
    input logic                   [                        1:0] post_valid,
    input mrs_pkg::sample_t       [                        1:0] post_data,
    input logic                   [                        1:0] post_first,
    input logic                   [                        1:0] post_last,
    input mrs_pkg::xform_desc_t   [                        1:0] post_desc,
    input logic                                                 other_read_valid,
    input logic                                                 other_read_half,
    input logic                   [mrs_pkg::ChirpSlotWidth-1:0] other_read_slot,
    input logic                                                 other_data_ready
);

  import mrs_pkg::*;

  // Small largest transform, also set in the checker bind below
  localparam int unsigned MaxSize = 32;
  localparam int unsigned LogMaxSize = $clog2(MaxSize);
  localparam int unsigned MinLogSize = 3;
  localparam int unsigned CountWidth = LogMaxSize + 1;
  localparam int unsigned NumStreams = 2;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned TagWidth = 2;

  // Hold reset for the first cycle only
  bit   boot_q = 1'b0;
  logic rst_n;
  always @(posedge clk) begin
    boot_q <= 1'b1;
  end
  assign rst_n = boot_q;

  logic [NumStreams-1:0] post_ready;
  logic read_valid;
  logic read_half;
  logic [ChirpSlotWidth-1:0] read_slot;
  logic read_ready;
  logic data_valid;
  sample_t data;
  logic data_last;
  logic data_ready;
  logic [NumPorts-1:0] buffer_request;
  logic [NumPorts-1:0] buffer_half;
  logic [NumPorts-1:0] buffer_grant;
  logic [NumPorts-1:0] buffer_valid;
  logic [NumPorts-1:0][TagWidth-1:0] buffer_read_tag;

  // Keep the chirp size of both halves within the small largest transform
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic size_legal;

    assign size_legal = jobs_read_log_size[half] >= size_code_t'(MinLogSize) &&
        jobs_read_log_size[half] <= size_code_t'(LogMaxSize);

    always_comb begin
      assume (size_legal);
    end
  end

  // Track every post-processing transform of both streams
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    logic taken;
    logic busy_q;
    logic [CountWidth-1:0] count_q;
    logic gapless;
    logic bounded;

    assign taken = post_valid[stream] && post_ready[stream];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q  <= 1'b0;
        count_q <= '0;
      end else if (taken) begin
        busy_q  <= !post_last[stream];
        count_q <= post_last[stream] ? '0 : count_q + 1'b1;
      end
    end

    // Keep a started transform gapless and within the largest size
    assign gapless = !rst_n || !busy_q || post_valid[stream];
    assign bounded = !post_valid[stream] || count_q != CountWidth'(MaxSize - 1) ||
        post_last[stream];

    always_comb begin
      assume (gapless);
      assume (bounded);
    end
  end

  // Describe a taken job in the next cycle, as the job queue does
  logic input_ready;
  logic describe_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      describe_q <= 1'b0;
    end else begin
      describe_q <= jobs_input_valid && input_ready;
    end
  end

  mrs_sequencer_input u_input (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .jobs_input_valid          (jobs_input_valid),
      .input_jobs_ready          (input_ready),
      .jobs_input_describe       (describe_q),
      .input_jobs_idle           (),
      .jobs_input_desc           (jobs_input_desc),
      .jobs_input_size           (jobs_input_size),
      .jobs_input_schedule       (jobs_input_schedule),
      .jobs_input_half           (jobs_input_half),
      .jobs_input_slot           (jobs_input_slot),
      .frames_input_aborted      (frames_input_aborted),
      .seq_frames                (seq_frames),
      .dr_seq_valid              (post_valid[0]),
      .dr_seq_ready              (post_ready[0]),
      .dr_seq_data               (post_data[0]),
      .dr_seq_first              (post_first[0]),
      .dr_seq_last               (post_last[0]),
      .dr_seq_desc               (post_desc[0]),
      .ang_seq_valid             (post_valid[1]),
      .ang_seq_ready             (post_ready[1]),
      .ang_seq_data              (post_data[1]),
      .ang_seq_first             (post_first[1]),
      .ang_seq_last              (post_last[1]),
      .ang_seq_desc              (post_desc[1]),
      .seq_ing_read_valid        (read_valid),
      .seq_ing_read_half         (read_half),
      .seq_ing_read_slot         (read_slot),
      .ing_seq_read_ready        (read_ready),
      .ing_seq_data_valid        (data_valid),
      .ing_seq_data              (data),
      .ing_seq_data_last         (data_last),
      .seq_ing_data_ready        (data_ready),
      .ro_fft_advance            (ro_fft_advance),
      .seq_fft_data              (),
      .seq_fft_tag               (),
      .seq_fft_desc              (),
      .input_frames_discard      (),
      .input_frames_discard_frame(),
      .input_frames_issue        (),
      .input_frames_issue_frame  (),
      .input_host_busy           ()
  );

  // Give the engine port 0 of the chirp buffer and port 1 free requests, each
  // of a real read port. The arbitration treats both ports alike apart from
  // the reset value of its priority, and both values are reachable.
  logic [NumPorts-1:0] port_read_ready;
  logic [NumPorts-1:0] port_data_valid;
  sample_t [NumPorts-1:0] port_data;
  logic [NumPorts-1:0] port_data_last;

  assign read_ready = port_read_ready[0];
  assign data_valid = port_data_valid[0];
  assign data = port_data[0];
  assign data_last = port_data_last[0];

  mrs_ingest_read_ports_fv u_ports (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_valid    (1'b0),
      .write_half     (1'b0),
      .read_log_size  (jobs_read_log_size),
      .read_valid     ({other_read_valid, read_valid}),
      .read_half      ({other_read_half, read_half}),
      .read_slot      ({other_read_slot, read_slot}),
      .read_ready     (port_read_ready),
      .data_valid     (port_data_valid),
      .data           (port_data),
      .data_last      (port_data_last),
      .data_ready     ({other_data_ready, data_ready}),
      .done           (),
      .done_half      (),
      .buffer_request (buffer_request),
      .buffer_half    (buffer_half),
      .buffer_grant   (buffer_grant),
      .buffer_valid   (buffer_valid),
      .buffer_read_tag(buffer_read_tag)
  );

  // Helper invariant for the induction on the banks
  localparam int unsigned PairQueueDepth = 8;

  logic [NumPorts-1:0] refused_q;
  logic bank_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else begin
      refused_q <= buffer_request & ~buffer_grant;
    end
  end

  assign bank_legal = (refused_q & buffer_request & ~buffer_grant) == '0;

  always_comb begin
    if (rst_n) begin
      assert (bank_legal);
    end
  end

  // Helper invariants of the engine's own read port. The port holds the
  // slots of the engine's active range transform and of its requested next
  // one, whose sizes are kept here. The pairs of the port are listed in
  // order, those in the prefetch FIFO, then those between grant and FIFO,
  // then those not yet granted, each with the cycles it may still take to
  // reach the FIFO.
  localparam int unsigned SlotPairs = MaxSize / 2;
  localparam int unsigned MinPairs = (1 << MinLogSize) / 2;
  localparam int unsigned PoppedWidth = $clog2(SlotPairs) + 1;
  localparam int unsigned NumElements = PairQueueDepth + 4 + SlotPairs;
  localparam int unsigned PositionWidth = 6;
  localparam int unsigned ArrivalWidth = 7;
  localparam int unsigned RangeWaitBound = MaxSize + 16;
  localparam logic [ArrivalWidth-1:0] ArrivalNone = '1;

  logic [PoppedWidth-1:0] popped_q;
  logic fetch_busy;
  logic [10:0] fetch_pair;
  logic phase;
  logic [3:0] level;
  logic [2:0] read_ptr;
  logic [PairQueueDepth-1:0] fifo_valid;
  logic [PairQueueDepth-1:0] fifo_last;
  logic [3:0] stage_valid;
  logic [3:0] stage_last;
  logic [PositionWidth-1:0] ungranted;
  logic [PositionWidth-1:0] present;
  logic [NumElements-1:0] element_valid;
  logic [NumElements-1:0][ArrivalWidth-1:0] element_arrival;
  logic [NumElements-1:0] element_granted;
  logic blocked;
  logic [NumPorts-1:0] fifo_pop;

  assign fetch_busy = u_ports.g_port[0].u_read.fetch_busy_q;
  assign fetch_pair = u_ports.g_port[0].u_read.fetch_pair_q;
  assign phase = u_ports.g_port[0].u_read.phase_q;
  assign level = u_ports.g_port[0].u_read.u_fifo.level_q;
  assign read_ptr = u_ports.g_port[0].u_read.u_fifo.read_ptr;
  assign fifo_valid = u_ports.g_port[0].u_read.u_fifo.u_fifo_inv.entry_valid;
  assign fifo_last = u_ports.g_port[0].u_read.u_fifo.u_fifo_inv.entry_next;
  assign fifo_pop[0] = u_ports.g_port[0].u_read.fifo_pop;

  // Keep the size of every slot in the port and count the pairs taken from
  // the oldest
  logic [1:0] slots_q;
  logic [1:0][PoppedWidth-1:0] slot_pairs_q;
  logic slot_done;
  logic slot_taken;
  logic [PoppedWidth-1:0] taken_pairs;
  logic [PoppedWidth-1:0] head_pairs;
  logic [PoppedWidth-1:0] second_pairs;
  logic [PoppedWidth-1:0] fetch_pairs;

  assign slot_done   = fifo_pop[0] && u_ports.g_port[0].u_read.fifo_head.last;
  assign slot_taken  = u_ports.g_port[0].u_read.request_accept;
  assign taken_pairs = PoppedWidth'(1) << (u_ports.g_port[0].u_read.request_log_size - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= '0;
      slots_q <= '0;
      slot_pairs_q <= '0;
    end else begin
      if (slot_done) begin
        popped_q <= '0;
      end else if (fifo_pop[0]) begin
        popped_q <= popped_q + 1'b1;
      end
      slots_q <= slots_q - 2'(slot_done) + 2'(slot_taken);
      if (slot_done) begin
        slot_pairs_q[0] <= slot_pairs_q[1];
      end
      if (slot_taken) begin
        slot_pairs_q[slots_q-2'(slot_done)] <= taken_pairs;
      end
    end
  end

  assign head_pairs = slot_pairs_q[0] - popped_q;
  assign second_pairs = slots_q == 2'd2 ? slot_pairs_q[1] : '0;
  assign fetch_pairs = slots_q == 2'd2 ? slot_pairs_q[1] : slot_pairs_q[0];

  // List the pairs between grant and FIFO, oldest first
  assign stage_valid = {
    u_ports.u_buffer.grant_r1[0],
    u_ports.u_buffer.grant_r2[0],
    buffer_valid[0],
    u_ports.g_port[0].u_read.decode_valid_s4
  };
  assign stage_last = {
    u_ports.u_buffer.tag_r1[0][0],
    u_ports.u_buffer.tag_r2[0][0],
    buffer_read_tag[0][0],
    u_ports.g_port[0].u_read.decode_pair_s4.last
  };
  assign ungranted = fetch_busy ?
      PositionWidth'(u_ports.g_port[0].u_read.fetch_pair_last_q - fetch_pair) + 1'b1 : '0;

  always_comb begin
    logic [PositionWidth-1:0] index;
    element_valid = '0;
    element_granted = '0;
    element_arrival = '1;
    index = '0;
    for (int unsigned entry = 0; entry < PairQueueDepth; entry++) begin
      if (4'(entry) < level) begin
        element_valid[entry]   = 1'b1;
        element_granted[entry] = 1'b1;
        element_arrival[entry] = '0;
      end
    end
    index = PositionWidth'(level);
    for (int unsigned stage = 0; stage < 4; stage++) begin
      if (stage_valid[stage]) begin
        element_valid[index] = 1'b1;
        element_granted[index] = 1'b1;
        element_arrival[index] = ArrivalWidth'(stage + 1);
        index = index + 1'b1;
      end
    end
    present = index;

    // A pair not yet granted reaches the FIFO within 6 cycles, 5 after a
    // refused cycle, and each later one within 2 more, because a port is
    // never refused two cycles in a row
    for (int unsigned pair = 0; pair < SlotPairs; pair++) begin
      if (PositionWidth'(pair) < ungranted && index < PositionWidth'(NumElements)) begin
        element_valid[index] = 1'b1;
        element_arrival[index] = ArrivalWidth'(6 + 2 * pair) - ArrivalWidth'(refused_q[0]);
        index = index + 1'b1;
      end
    end
  end

  // Check the slot structure: pair positions, last tags and fetch count
  logic [PairQueueDepth-1:0] fifo_tagged;
  logic [3:0] stage_tagged;
  logic fetch_aligned;
  logic slots_counted;
  logic [PositionWidth-1:0] slot_count;
  logic [1:0] slot_size_legal;
  logic active_range;
  logic next_requested;
  logic consuming;

  for (genvar place = 0; place < PairQueueDepth; place++) begin : g_fifo_tag
    logic [2:0] age;

    assign age = 3'(place) - read_ptr;
    assign fifo_tagged[place] = !fifo_valid[place] ||
        fifo_last[place] == (PositionWidth'(age) + 1'b1 == PositionWidth'(head_pairs) ||
                             PositionWidth'(age) + 1'b1 ==
                             PositionWidth'(head_pairs) + PositionWidth'(second_pairs));
  end

  always_comb begin
    logic [PositionWidth-1:0] index;
    index = PositionWidth'(level);
    for (int unsigned stage = 0; stage < 4; stage++) begin
      stage_tagged[stage] = !stage_valid[stage] ||
          stage_last[stage] == (index + 1'b1 == PositionWidth'(head_pairs) ||
                                index + 1'b1 ==
                                PositionWidth'(head_pairs) + PositionWidth'(second_pairs));
      index = index + PositionWidth'(stage_valid[stage]);
    end
  end

  assign active_range = u_input.active_valid_q && u_input.active_source_q == 2'd0;
  assign next_requested = u_input.next_valid_q && u_input.next_requested_q;
  assign consuming = active_range && !u_input.active_first_q;
  assign fetch_aligned = present + ungranted == (slots_q == '0 ? '0 :
      PositionWidth'(head_pairs) + PositionWidth'(second_pairs)) &&
      (!fetch_busy || (slots_q != '0 && u_ports.g_port[0].u_read.fetch_pair_last_q ==
                       11'(fetch_pairs) - 1'b1)) &&
      (slots_q != 2'd2 || !fetch_busy || present >= PositionWidth'(head_pairs)) &&
      (slots_q == '0 ? popped_q == '0 : popped_q < slot_pairs_q[0]);
  assign slot_count = PositionWidth'(slots_q);
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_size
    assign slot_size_legal[slot] = slot_pairs_q[slot] >= PoppedWidth'(MinPairs) &&
        slot_pairs_q[slot] <= PoppedWidth'(SlotPairs) &&
        (slot_pairs_q[slot] & (slot_pairs_q[slot] - 1'b1)) == '0;
  end
  assign slots_counted = slot_count == PositionWidth'(active_range) + PositionWidth'(next_requested) &&
      (slots_q == '0 || slot_size_legal[0]) && (slots_q != 2'd2 || slot_size_legal[1]);

  // Check the pair timing. Each pair of the head slot reaches the FIFO by
  // the time the consumer needs it at full rate, counted from the first pair.
  // The slot behind it meets the same rule from its own first pair, or from
  // the end of the head slot if that is later, except a pair held back by a
  // full FIFO, which is needed only once the head slot has been read. A slot
  // whose first sample has been taken never finds the FIFO empty.
  logic [NumElements-1:0] arrival_legal;
  logic [PositionWidth-1:0] second_first;
  logic [ArrivalWidth-1:0] second_start;
  logic head_ready;

  assign blocked = fetch_busy && u_ports.g_port[0].u_read.flight_q + level >= 4'(PairQueueDepth);
  assign second_first = PositionWidth'(head_pairs);

  always_comb begin
    second_start = ArrivalWidth'(2) * ArrivalWidth'(second_first) - ArrivalWidth'(phase);
    if (element_arrival[second_first] > second_start) begin
      second_start = element_arrival[second_first];
    end
  end

  assign arrival_legal[0] = 1'b1;
  for (genvar entry = 1; entry < NumElements; entry++) begin : g_arrival
    assign arrival_legal[entry] = !element_valid[entry] ||
        (!element_granted[entry] && blocked) || (PositionWidth'(entry) < second_first ?
         element_arrival[entry] + ArrivalWidth'(phase) <=
         element_arrival[0] + ArrivalWidth'(2 * entry) :
         PositionWidth'(entry) == second_first ||
         element_arrival[entry] <= second_start +
         ArrivalWidth'(2) * ArrivalWidth'(PositionWidth'(entry) - second_first));
  end

  assign head_ready = !consuming || level != '0;

  // Bound the wait by the work ahead of the ready transform
  logic [ArrivalWidth-1:0] head_arrival;
  logic [ArrivalWidth-1:0] next_arrival;
  logic [ArrivalWidth-1:0] active_left;
  logic [ArrivalWidth-1:0] next_start;
  logic [ArrivalWidth-1:0] range_wait;
  logic wait_behind;
  logic wait_alone;
  logic wait_first;

  assign range_wait   = ArrivalWidth'(u_input.u_range_chk.range_wait_q);
  assign head_arrival = element_valid[0] ? element_arrival[0] : ArrivalNone;

  always_comb begin
    logic [PositionWidth-1:0] first;
    first = active_range ? PositionWidth'(head_pairs) : '0;
    if (u_input.next_requested_q) begin
      next_arrival = element_valid[first] ? element_arrival[first] : ArrivalNone;
      if (element_valid[first] && !element_granted[first] && blocked) begin
        next_arrival = active_left;
      end
    end else if (fetch_busy) begin
      next_arrival = blocked ? active_left : ArrivalWidth'(2) * ArrivalWidth'(ungranted) + ArrivalWidth'(7) -
          ArrivalWidth'(refused_q[0]);
    end else begin
      next_arrival = ArrivalWidth'(7);
    end
    // Promote no earlier than the cycle the descriptor is in, and take the
    // first sample no earlier than the cycle after
    next_start = ArrivalWidth'(1) + ArrivalWidth'(!u_input.next_described_q);
    if (next_arrival > next_start) begin
      next_start = next_arrival;
    end
  end

  always_comb begin
    if (active_range) begin
      active_left = ArrivalWidth'(2) * ArrivalWidth'(head_pairs) - ArrivalWidth'(phase);
    end else if (u_input.active_source_q == 2'd1) begin
      active_left = ArrivalWidth'(MaxSize) - ArrivalWidth'(g_stream[0].count_q);
    end else begin
      active_left = ArrivalWidth'(MaxSize) - ArrivalWidth'(g_stream[1].count_q);
    end
  end

  assign wait_behind = !(u_input.next_valid_q && u_input.active_valid_q &&
                         !u_input.active_first_q) ||
      range_wait + ((active_left + 1'b1 > next_start) ? active_left + 1'b1 : next_start) <=
      ArrivalWidth'(RangeWaitBound);
  assign wait_alone = !(u_input.next_valid_q && !u_input.active_valid_q) ||
      range_wait + next_start <= ArrivalWidth'(RangeWaitBound);
  assign wait_first = !(u_input.active_valid_q && u_input.active_first_q) ||
      range_wait + head_arrival <= ArrivalWidth'(RangeWaitBound);

  // Check the engine against its port and the post-processing streams
  logic engine_legal;
  logic [NumStreams-1:0] stream_legal;
  logic first_untaken;
  logic idle_port;

  assign engine_legal = u_input.active_source_q != 2'd3 &&
      (!u_input.active_first_q || u_input.active_source_q == 2'd0) &&
      (!u_input.next_requested_q || u_input.next_valid_q) &&
      (!u_input.next_described_q || u_input.next_valid_q) &&
      (!describe_q || (u_input.next_valid_q && !u_input.next_described_q)) &&
      (!u_input.next_valid_q || u_input.next_described_q || describe_q);
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream_legal
    assign stream_legal[stream] = g_stream[stream].busy_q == (u_input.active_valid_q &&
        u_input.active_source_q == 2'(stream + 1)) &&
        (g_stream[stream].busy_q ? g_stream[stream].count_q != '0 &&
         g_stream[stream].count_q < CountWidth'(MaxSize) : g_stream[stream].count_q == '0);
  end
  assign first_untaken = !(active_range && u_input.active_first_q) || (popped_q == '0 && !phase);
  assign idle_port = active_range || (popped_q == '0 && !phase);

  always_comb begin
    if (rst_n) begin
      assert (&fifo_tagged);
      assert (&stage_tagged);
      assert (fetch_aligned);
      assert (slots_counted);
      assert (&arrival_legal);
      assert (head_ready);
      assert (engine_legal);
      assert (&stream_legal);
      assert (first_untaken);
      assert (idle_port);
      assert (wait_behind);
      assert (wait_alone);
      assert (wait_first);
      assert (range_wait <= ArrivalWidth'(RangeWaitBound));
    end
  end

  // Cover a wait of a whole largest transform, for a cover run of this file
  logic long_wait;

  assign long_wait = u_input.u_range_chk.range_wait_q >= MaxSize;

  always_comb begin
    cover (long_wait);
  end

endmodule

// Check the range wait of the engine, at the harness size
bind mrs_sequencer_input mrs_sequencer_range_chk #(
    .MaxSize(32)
) u_range_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ro_fft_advance(ro_fft_advance),
    .range_next    (next_valid_q),
    .active_valid  (active_valid_q),
    .active_first  (active_first_q),
    .data_take     (data_take)
);
