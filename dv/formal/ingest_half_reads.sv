// Chirp-buffer read ownership proof harness

module mrs_ingest_half_reads_fv (
    input logic                                               clk,
    input logic                                               acquire,
    input logic                                               acquire_half,
    input logic                 [  mrs_pkg::FrameIdWidth-1:0] acquire_frame,
    input mrs_pkg::size_code_t                                acquire_log_size,
    input logic                 [                        4:0] acquire_lane_count,
    input logic                                               record,
    input logic                                               record_half,
    input logic                 [mrs_pkg::ChirpSlotWidth-1:0] record_slot,
    input logic                 [   mrs_pkg::TxSlotWidth-1:0] record_tx,
    input logic                 [     mrs_pkg::LoopWidth-1:0] record_loop,
    input logic                                               close,
    input logic                                               close_half,
    input logic                                               write_valid,
    input logic                                               write_half,
    input mrs_pkg::frame_desc_t [ mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input logic                 [ mrs_pkg::NumFrameSlots-1:0] frames_input_aborted,
    input logic                 [                        1:0] ro_fft_advance,
    input logic                 [                        1:0] dr_valid,
    input mrs_pkg::sample_t     [                        1:0] dr_data,
    input logic                 [                        1:0] dr_first,
    input logic                 [                        1:0] dr_last,
    input mrs_pkg::xform_desc_t [                        1:0] dr_desc,
    input logic                 [                        1:0] ang_valid,
    input mrs_pkg::sample_t     [                        1:0] ang_data,
    input logic                 [                        1:0] ang_first,
    input logic                 [                        1:0] ang_last,
    input mrs_pkg::xform_desc_t [                        1:0] ang_desc
);

  import mrs_pkg::*;

  // Profile limits of the interface chapter, at most G x R x N samples a half
  localparam int unsigned MinLogSize = 3;
  localparam int unsigned MaxLanes = NumLanes;
  localparam int unsigned MaxRecords = ChirpHalfSamples >> MinLogSize;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumPipelines = 2;
  localparam int unsigned CountWidth = 12;
  localparam int unsigned TagWidth = 2;

  // Hold reset for the first cycle only
  bit   boot_q = 1'b0;
  logic rst_n;
  always @(posedge clk) begin
    boot_q <= 1'b1;
  end
  assign rst_n = boot_q;

  half_state_t [NumHalves-1:0] half_state;
  logic [NumHalves-1:0] open_q;
  logic [NumHalves-1:0][CountWidth-1:0] records_q;
  logic [NumHalves-1:0][FrameIdWidth-1:0] read_frame;
  size_code_t [NumHalves-1:0] read_log_size;
  logic [NumPipelines-1:0] done;
  logic [NumPipelines-1:0] done_half;
  logic job_valid;
  range_job_t job;
  logic job_ready;
  logic [NumPipelines-1:0] input_valid;
  logic [NumPipelines-1:0] input_ready;
  logic [NumPipelines-1:0] input_idle;
  logic [NumPipelines-1:0] input_describe;
  xform_desc_t input_desc;
  size_code_t input_size;
  fft_schedule_t input_schedule;
  logic input_half;
  logic [ChirpSlotWidth-1:0] input_slot;
  logic [NumPipelines-1:0] read_valid;
  logic [NumPipelines-1:0] read_half;
  logic [NumPipelines-1:0][ChirpSlotWidth-1:0] read_slot;
  logic [NumPipelines-1:0] read_ready;
  logic [NumPipelines-1:0] data_valid;
  sample_t [NumPipelines-1:0] data;
  logic [NumPipelines-1:0] data_last;
  logic [NumPipelines-1:0] data_ready;
  logic [NumPipelines-1:0] buffer_request;
  logic [NumPipelines-1:0] buffer_half;
  logic [NumPipelines-1:0] buffer_grant;
  logic [NumPipelines-1:0] buffer_valid;
  logic [NumPipelines-1:0][TagWidth-1:0] buffer_read_tag;

  // Follow the group the front end holds in each half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      records_q <= '0;
    end else begin
      for (int unsigned half = 0; half < NumHalves; half++) begin
        if (acquire && acquire_half == 1'(half)) begin
          open_q[half] <= 1'b1;
          records_q[half] <= '0;
        end else if (close && close_half == 1'(half)) begin
          open_q[half] <= 1'b0;
        end else if (record && record_half == 1'(half)) begin
          records_q[half] <= records_q[half] + 1'b1;
        end
      end
    end
  end

  // Acquire a free half, record chirps and close it as the front end does. A
  // close counts the record of its own cycle. Writes go only to a half in its
  // writing state, which the unbounded write ownership proof shows for the
  // whole ingest.
  logic [CountWidth-1:0] close_count;
  logic acquire_legal;
  logic record_legal;
  logic close_legal;
  logic write_legal;

  assign acquire_legal = !acquire || (half_state[acquire_half] == HalfFree &&
      acquire_frame < FrameIdWidth'(NumFrameSlots) &&
      !open_q[acquire_half] && acquire_log_size >= size_code_t'(MinLogSize) &&
      acquire_log_size <= size_code_t'(LogMaxFftSize) && acquire_lane_count != '0 &&
      acquire_lane_count <= 5'(MaxLanes));
  assign record_legal = !record || (open_q[record_half] &&
      !(acquire && acquire_half == record_half) && records_q[record_half] < CountWidth'(MaxRecords));
  assign close_legal = !close || (open_q[close_half] && !(acquire && acquire_half == close_half));
  assign close_count = records_q[close_half] + CountWidth'(record && record_half == close_half);
  assign write_legal = !write_valid || half_state[write_half] == HalfWriting;

  always_comb begin
    assume (acquire_legal);
    assume (record_legal);
    assume (close_legal);
    assume (write_legal);
  end

  mrs_ingest_jobs u_halves (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .front_jobs_acquire           (acquire),
      .front_jobs_acquire_half      (acquire_half),
      .front_jobs_acquire_frame     (acquire_frame),
      .front_jobs_acquire_log_size  (acquire_log_size),
      .front_jobs_acquire_lane_count(acquire_lane_count),
      .front_jobs_record            (record),
      .front_jobs_record_half       (record_half),
      .front_jobs_record_index      (ChirpSlotWidth'(records_q[record_half])),
      .front_jobs_record_slot       (record_slot),
      .front_jobs_record_tx         (record_tx),
      .front_jobs_record_loop       (record_loop),
      .front_jobs_close             (close),
      .front_jobs_close_half        (close_half),
      .front_jobs_close_count       (close_count),
      .jobs_front_state             (half_state),
      .jobs_read_frame              (read_frame),
      .jobs_read_log_size           (read_log_size),
      .read_jobs_done               (done),
      .read_jobs_done_half          (done_half),
      .ing_seq_job_valid            (job_valid),
      .ing_seq_job                  (job),
      .seq_ing_job_ready            (job_ready)
  );

  mrs_ingest_read_ports_fv u_ports (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_valid    (write_valid),
      .write_half     (write_half),
      .read_log_size  (read_log_size),
      .read_valid     (read_valid),
      .read_half      (read_half),
      .read_slot      (read_slot),
      .read_ready     (read_ready),
      .data_valid     (data_valid),
      .data           (data),
      .data_last      (data_last),
      .data_ready     (data_ready),
      .done           (done),
      .done_half      (done_half),
      .buffer_request (buffer_request),
      .buffer_half    (buffer_half),
      .buffer_grant   (buffer_grant),
      .buffer_valid   (buffer_valid),
      .buffer_read_tag(buffer_read_tag)
  );

  mrs_sequencer_jobs u_jobs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_seq_job_valid   (job_valid),
      .ing_seq_job         (job),
      .seq_ing_job_ready   (job_ready),
      .seq_frames          (seq_frames),
      .jobs_input0_valid   (input_valid[0]),
      .input0_jobs_ready   (input_ready[0]),
      .input0_jobs_idle    (input_idle[0]),
      .jobs_input0_describe(input_describe[0]),
      .jobs_input1_valid   (input_valid[1]),
      .input1_jobs_ready   (input_ready[1]),
      .input1_jobs_idle    (input_idle[1]),
      .jobs_input1_describe(input_describe[1]),
      .jobs_input_desc     (input_desc),
      .jobs_input_size     (input_size),
      .jobs_input_schedule (input_schedule),
      .jobs_input_half     (input_half),
      .jobs_input_slot     (input_slot)
  );

  // Run both engines with free Doppler and angle streams
  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_pipe
    mrs_sequencer_input u_input (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .jobs_input_valid          (input_valid[pipe]),
        .input_jobs_ready          (input_ready[pipe]),
        .input_jobs_idle           (input_idle[pipe]),
        .jobs_input_describe       (input_describe[pipe]),
        .jobs_input_desc           (input_desc),
        .jobs_input_size           (input_size),
        .jobs_input_schedule       (input_schedule),
        .jobs_input_half           (input_half),
        .jobs_input_slot           (input_slot),
        .frames_input_aborted      (frames_input_aborted),
        .seq_frames                (seq_frames),
        .dr_seq_valid              (dr_valid[pipe]),
        .dr_seq_ready              (),
        .dr_seq_data               (dr_data[pipe]),
        .dr_seq_first              (dr_first[pipe]),
        .dr_seq_last               (dr_last[pipe]),
        .dr_seq_desc               (dr_desc[pipe]),
        .ang_seq_valid             (ang_valid[pipe]),
        .ang_seq_ready             (),
        .ang_seq_data              (ang_data[pipe]),
        .ang_seq_first             (ang_first[pipe]),
        .ang_seq_last              (ang_last[pipe]),
        .ang_seq_desc              (ang_desc[pipe]),
        .seq_ing_read_valid        (read_valid[pipe]),
        .seq_ing_read_half         (read_half[pipe]),
        .seq_ing_read_slot         (read_slot[pipe]),
        .ing_seq_read_ready        (read_ready[pipe]),
        .ing_seq_data_valid        (data_valid[pipe]),
        .ing_seq_data              (data[pipe]),
        .ing_seq_data_last         (data_last[pipe]),
        .seq_ing_data_ready        (data_ready[pipe]),
        .ro_fft_advance            (ro_fft_advance[pipe]),
        .seq_fft_data              (),
        .seq_fft_tag               (),
        .seq_fft_desc              (),
        .input_frames_discard      (),
        .input_frames_discard_frame(),
        .input_frames_issue        (),
        .input_frames_issue_frame  (),
        .input_host_busy           ()
    );
  end

  // Helper invariants for the induction. Every range job of a half that is
  // taken and not yet read to its last sample holds exactly one token, in the
  // sequencer queue, in an engine that has not requested its slot, in a read
  // port still fetching, or as the last pair of its slot on its way to the
  // consumer. The taken and read counts of the half differ by its tokens, so
  // a half with a token is never freed.
  localparam int unsigned JobQueueDepth = 4;
  localparam int unsigned PairQueueDepth = 8;
  localparam int unsigned TagLast = 0;
  localparam int unsigned TagHalf = 1;
  localparam int unsigned TokenWidth = 5;

  logic [NumHalves-1:0][5:0] drain;
  logic [NumHalves-1:0][CountWidth-1:0] issued;
  logic [NumHalves-1:0][CountWidth-1:0] read_done;
  logic [NumHalves-1:0] offered_all;
  logic emit_active;
  logic emit_half;

  assign drain = u_halves.drain_q;
  assign issued = u_halves.issued_q;
  assign read_done = u_halves.done_q;
  assign offered_all = u_halves.offered_all_q;
  assign emit_active = u_halves.emit_active_q;
  assign emit_half = u_halves.emit_half_q;

  // Find the tokens of each port
  logic [NumPipelines-1:0][NumHalves-1:0][TokenWidth-1:0] port_tokens;
  logic [NumPipelines-1:0] access_fetching;

  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_port_inv
    logic fetch_busy;
    logic fetch_half;
    logic [PairQueueDepth-1:0] pair_valid;
    logic [PairQueueDepth-1:0] pair_half;
    logic [PairQueueDepth-1:0] pair_last;

    assign fetch_busy = u_ports.g_port[pipe].u_read.fetch_busy_q;
    assign fetch_half = u_ports.g_port[pipe].u_read.fetch_half_q;
    assign pair_valid = u_ports.g_port[pipe].u_read.u_fifo.u_fifo_inv.entry_valid;
    assign pair_half = u_ports.g_port[pipe].u_read.u_fifo.u_fifo_inv.entry_top;
    assign pair_last = u_ports.g_port[pipe].u_read.u_fifo.u_fifo_inv.entry_next;

    // A pair that is not the last of its slot belongs to the slot in fetch
    assign access_fetching[pipe] = !u_ports.u_buffer.grant_r1[pipe] ||
        u_ports.u_buffer.tag_r1[pipe][TagLast] ||
        (fetch_busy && fetch_half == u_ports.u_buffer.half_r1[pipe]);

    // Count the slots of each half that the port holds, and the last pairs
    // of each half in its prefetch FIFO
    logic [NumHalves-1:0][TokenWidth-1:0] slots_q;
    logic [NumHalves-1:0][TokenWidth-1:0] fifo_lasts_q;
    logic [NumHalves-1:0] slots_counted;
    logic [NumHalves-1:0] fifo_lasts_counted;

    for (genvar half = 0; half < NumHalves; half++) begin : g_half
      logic slot_taken;
      logic slot_done;
      logic last_pushed;
      logic [TokenWidth-1:0] queued;

      assign slot_taken = u_ports.g_port[pipe].u_read.request_accept &&
          u_ports.g_port[pipe].u_read.seq_ing_read_half == 1'(half);
      assign slot_done = done[pipe] && done_half[pipe] == 1'(half);
      assign last_pushed = u_ports.g_port[pipe].u_read.decode_valid_s4 &&
          u_ports.g_port[pipe].u_read.decode_pair_s4.last &&
          u_ports.g_port[pipe].u_read.decode_pair_s4.half == 1'(half);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slots_q[half] <= '0;
          fifo_lasts_q[half] <= '0;
        end else begin
          slots_q[half] <= slots_q[half] + TokenWidth'(slot_taken) - TokenWidth'(slot_done);
          fifo_lasts_q[half] <= fifo_lasts_q[half] + TokenWidth'(last_pushed) -
              TokenWidth'(slot_done);
        end
      end

      always_comb begin
        queued = '0;
        for (int unsigned age = 0; age < PairQueueDepth; age++) begin
          queued = queued + TokenWidth'(pair_valid[age] && pair_last[age] &&
                                        pair_half[age] == 1'(half));
        end
      end

      assign fifo_lasts_counted[half] = fifo_lasts_q[half] == queued;
      assign slots_counted[half] = slots_q[half] == fifo_lasts_q[half] +
          TokenWidth'(fetch_busy && fetch_half == 1'(half)) +
          TokenWidth'(u_ports.u_buffer.grant_r1[pipe] && u_ports.u_buffer.tag_r1[pipe][TagLast] &&
                      u_ports.u_buffer.half_r1[pipe] == 1'(half)) +
          TokenWidth'(u_ports.u_buffer.grant_r2[pipe] && u_ports.u_buffer.tag_r2[pipe][TagLast] &&
                      u_ports.u_buffer.half_r2[pipe] == 1'(half)) +
          TokenWidth'(buffer_valid[pipe] && buffer_read_tag[pipe][TagLast] &&
                      buffer_read_tag[pipe][TagHalf] == 1'(half)) +
          TokenWidth'(last_pushed);
      assign port_tokens[pipe][half] = TokenWidth'(!g_pipe[pipe].u_input.next_requested_q &&
                                                   g_pipe[pipe].u_input.next_valid_q &&
                                                   g_pipe[pipe].u_input.next_read_q.half ==
                                                   1'(half)) + slots_q[half];
    end

    always_comb begin
      if (rst_n) begin
        assert (&fifo_lasts_counted);
        assert (&slots_counted);
      end
    end
  end

  // Find the tokens of the sequencer queue
  logic [JobQueueDepth-1:0] job_queue_valid;
  logic [JobQueueDepth-1:0] job_queue_half;
  logic [NumHalves-1:0][TokenWidth-1:0] queue_tokens;

  assign job_queue_valid = u_jobs.u_queue.u_fifo_inv.entry_valid;
  assign job_queue_half  = u_jobs.u_queue.u_fifo_inv.entry_top;

  always_comb begin
    for (int unsigned half = 0; half < NumHalves; half++) begin
      queue_tokens[half] = '0;
      for (int unsigned age = 0; age < JobQueueDepth; age++) begin
        queue_tokens[half] = queue_tokens[half] +
            TokenWidth'(job_queue_valid[age] && job_queue_half[age] == 1'(half));
      end
    end
  end

  // Check the halves and their counts
  for (genvar half = 0; half < NumHalves; half++) begin : g_half_inv
    logic open_owned;
    logic drain_owned;
    logic idle_counts;
    logic tokens_counted;

    assign open_owned = !open_q[half] || (half_state[half] == HalfWriting && drain[half] == '0);
    assign drain_owned = drain[half] == '0 || half_state[half] == HalfWriting;
    assign idle_counts = half_state[half] == HalfReading ||
        (issued[half] == '0 && read_done[half] == '0 && !offered_all[half]);
    assign tokens_counted = issued[half] - read_done[half] ==
        CountWidth'(queue_tokens[half] + port_tokens[0][half] + port_tokens[1][half]);

    always_comb begin
      if (rst_n) begin
        assert (open_owned);
        assert (drain_owned);
        assert (idle_counts);
        assert (tokens_counted);
      end
    end
  end

  // Check the bank wait of the read checker in the same cycle. The checker's
  // own assertions are sampled one cycle late.
  logic bank_legal;

  assign bank_legal = (u_half_read_chk.refused_q & buffer_request & ~buffer_grant) == '0;

  // Check the job emitter and its record queue
  logic [JobQueueDepth-1:0] record_valid;
  logic [JobQueueDepth-1:0] record_last;
  logic [JobQueueDepth-1:0] record_youngest;
  logic [2:0] record_level;
  logic emitter_owned;
  logic job_owned;
  logic last_job_apart;
  logic emitter_drained;
  logic last_youngest;
  logic last_read;

  assign record_valid = u_halves.u_queue.u_fifo_inv.entry_valid;
  assign record_last = u_halves.u_queue.u_fifo_inv.entry_low;
  assign record_youngest = u_halves.u_queue.u_fifo_inv.entry_youngest;
  assign record_level = u_halves.u_queue.level_q;

  assign emitter_owned = !emit_active ||
      (half_state[emit_half] == HalfReading && !offered_all[emit_half]);
  assign job_owned = !job_valid || (half_state[job.half] == HalfReading && !offered_all[job.half]);
  assign last_job_apart = !job_valid || !job.last_of_half || !emit_active || emit_half != job.half;
  assign emitter_drained = emit_active || (record_level == '0 && !u_halves.record_read_s1);
  assign last_read = !(u_halves.record_read_s1 && u_halves.record_last_s1) ||
      ((record_valid & record_last) == '0 && u_halves.emit_read_q == u_halves.emit_count_q);

  assign last_youngest = (record_valid & record_last & ~record_youngest) == '0 &&
      ((record_valid & record_last) == '0 ||
       (!u_halves.record_read_s1 && u_halves.emit_read_q == u_halves.emit_count_q));

  always_comb begin
    if (rst_n) begin
      assert (emitter_owned);
      assert (job_owned);
      assert (last_job_apart);
      assert (emitter_drained);
      assert (last_youngest);
      assert (last_read);
      assert (!u_halves.record_last_s1 || u_halves.record_read_s1);
      assert (&access_fetching);
      assert (bank_legal);
    end
  end

  // Cover a write of one half during a read of the other, and a half read,
  // freed and acquired again, for a cover run of this file
  logic [NumHalves-1:0] freed_q;
  logic write_during_read;
  logic reused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else begin
      for (int unsigned half = 0; half < NumHalves; half++) begin
        if (u_halves.release_half[half]) begin
          freed_q[half] <= 1'b1;
        end
      end
    end
  end

  assign write_during_read = write_valid && buffer_grant[0] && buffer_half[0] != write_half;
  assign reused = acquire && freed_q[acquire_half];

  always_comb begin
    cover (write_during_read);
    cover (reused);
  end

  // Check the read ownership of both halves
  mrs_ingest_half_read_chk u_half_read_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .half_state  (half_state),
      .write_valid (write_valid),
      .write_half  (write_half),
      .read_request(buffer_request),
      .read_grant  (buffer_grant),
      .read_half   (buffer_half),
      .access_valid(u_ports.u_buffer.grant_r1),
      .access_half (u_ports.u_buffer.half_r1)
  );

endmodule
