// Chirp-buffer write ownership proof harness

module mrs_ingest_half_writes_fv (
    input logic clk,
    input logic fe_valid,
    input mrs_pkg::sample_word_t [mrs_pkg::NumLanes-1:0] fe_i,
    input mrs_pkg::sample_word_t [mrs_pkg::NumLanes-1:0] fe_q,
    input logic fe_frame_start,
    input logic fe_chirp_start,
    input logic [mrs_pkg::TxSlotWidth-1:0] fe_tx_slot,
    input logic host_ing_enable,
    input logic host_ing_end_frame,
    input logic [1:0] host_ing_inject,
    input logic [mrs_pkg::WindowCoefWidth-1:0] host_ing_window_coef,
    input logic seq_ing_frame_valid,
    input logic [mrs_pkg::FrameIdWidth-1:0] seq_ing_frame_slot,
    input mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input logic job_ready,
    input logic [1:0] read_valid,
    input logic [1:0] read_half,
    input logic [1:0][mrs_pkg::ChirpSlotWidth-1:0] read_slot,
    input logic [1:0] data_ready
);

  import mrs_pkg::*;

  // Profile limits of the interface chapter
  localparam int unsigned MinLogSize = 3;
  localparam int unsigned MaxTxSlots = 12;
  localparam int unsigned MaxLogLoops = 9;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumPipelines = 2;
  localparam int unsigned PassStages = 7;
  localparam int unsigned PassSpacing = MinValidSpacing;
  localparam int unsigned FlushPasses = 3;
  localparam int unsigned DrainCycles = 47;
  localparam int unsigned LatencyWidth = 7;

  // Hold reset for the first cycle only
  bit   boot_q = 1'b0;
  logic rst_n;
  always @(posedge clk) begin
    boot_q <= 1'b1;
  end
  assign rst_n = boot_q;

  logic job_valid;
  range_job_t job;
  logic [NumPipelines-1:0] read_ready;
  logic [NumPipelines-1:0] data_valid;
  sample_t [NumPipelines-1:0] data;
  logic [NumPipelines-1:0] data_last;

  // Keep every frame descriptor within the profile limits, any lane mask
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_slot
    logic size_legal;
    logic frame_legal;

    assign size_legal = seq_frames[slot].range_size >= size_code_t'(MinLogSize) &&
        seq_frames[slot].range_size <= size_code_t'(LogMaxFftSize);
    assign frame_legal = seq_frames[slot].tx_slots != '0 &&
        seq_frames[slot].tx_slots <= TxSlotWidth'(MaxTxSlots) &&
        seq_frames[slot].log_loops <= 4'(MaxLogLoops) && seq_frames[slot].group_chirps != '0;

    always_comb begin
      assume (size_legal);
      assume (frame_legal);
    end
  end

  // Answer a frame-start with a slot that exists
  logic answer_legal;

  assign answer_legal = !seq_ing_frame_valid || seq_ing_frame_slot < FrameIdWidth'(NumFrameSlots);

  always_comb begin
    assume (answer_legal);
  end

  mrs_ingest u_ingest (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_valid             (fe_valid),
      .fe_i                 (fe_i),
      .fe_q                 (fe_q),
      .fe_frame_start       (fe_frame_start),
      .fe_chirp_start       (fe_chirp_start),
      .fe_tx_slot           (fe_tx_slot),
      .host_ing_enable      (host_ing_enable),
      .host_ing_end_frame   (host_ing_end_frame),
      .host_ing_inject      (host_ing_inject),
      .ing_host_window_valid(),
      .ing_host_window_bank (),
      .ing_host_window_index(),
      .host_ing_window_coef (host_ing_window_coef),
      .ing_host_event       (),
      .ing_seq_frame_start  (),
      .seq_ing_frame_valid  (seq_ing_frame_valid),
      .seq_ing_frame_slot   (seq_ing_frame_slot),
      .seq_frames           (seq_frames),
      .ing_seq_frame_end    (),
      .ing_seq_missing      (),
      .ing_seq_chirp_stored (),
      .ing_seq_chirp_frame  (),
      .ing_seq_chirp_loop   (),
      .ing_seq_chirp_tx     (),
      .ing_seq_blanked      (),
      .ing_seq_blanked_frame(),
      .ing_seq_ecc_double   (),
      .ing_seq_ecc_frame    (),
      .ing_seq_job_valid    (job_valid),
      .ing_seq_job          (job),
      .seq_ing_job_ready    (job_ready),
      .seq_ing_read0_valid  (read_valid[0]),
      .seq_ing_read0_half   (read_half[0]),
      .seq_ing_read0_slot   (read_slot[0]),
      .ing_seq_read0_ready  (read_ready[0]),
      .ing_seq_data0_valid  (data_valid[0]),
      .ing_seq_data0        (data[0]),
      .ing_seq_data0_last   (data_last[0]),
      .seq_ing_data0_ready  (data_ready[0]),
      .seq_ing_read1_valid  (read_valid[1]),
      .seq_ing_read1_half   (read_half[1]),
      .seq_ing_read1_slot   (read_slot[1]),
      .ing_seq_read1_ready  (read_ready[1]),
      .ing_seq_data1_valid  (data_valid[1]),
      .ing_seq_data1        (data[1]),
      .ing_seq_data1_last   (data_last[1]),
      .seq_ing_data1_ready  (data_ready[1])
  );

  // Helper invariants for the induction. Every pass on its way to the chirp
  // buffer names a half in its writing state, and when that half has closed,
  // its drain outlasts the cycles left until the last write of the pass.
  half_state_t [NumHalves-1:0] half_state;
  logic [NumHalves-1:0][5:0] drain;

  assign half_state = u_ingest.u_jobs.state_q;
  assign drain = u_ingest.u_jobs.drain_q;

  function automatic logic pass_owned(input logic half, input logic [LatencyWidth-1:0] left);
    return half_state[half] == HalfWriting && (drain[half] == '0 || drain[half] > 6'(left));
  endfunction

  function automatic logic [LatencyWidth-1:0] pair_last(input logic [4:0] lane_count);
    return LatencyWidth'(3'((lane_count - 1'b1) >> 1));
  endfunction

  // Check the halves that no pass can use
  for (genvar half = 0; half < NumHalves; half++) begin : g_half_inv
    logic drain_owned;

    assign drain_owned = drain[half] == '0 || half_state[half] == HalfWriting;

    always_comb begin
      if (rst_n) begin
        assert (drain_owned);
      end
    end
  end

  // Check the open group and the chirp in progress
  logic group_owned;
  logic group_last_half;
  logic chirp_owned;

  assign group_owned = !u_ingest.u_front.group_has_half_q ||
      (half_state[u_ingest.u_front.group_half_q] == HalfWriting &&
       drain[u_ingest.u_front.group_half_q] == '0);
  assign group_last_half = !u_ingest.u_front.group_has_half_q ||
      u_ingest.u_front.group_half_q == u_ingest.u_front.last_half_q;
  assign chirp_owned = !u_ingest.u_front.chirp_active_q ||
      u_ingest.u_front.chirp_cause_q != '0 || u_ingest.u_front.group_has_half_q;

  // Check the look-ahead stages and the flush
  logic s1_owned;
  logic s2_owned;
  logic flush_owned;
  logic [LatencyWidth-1:0] s1_left;
  logic [LatencyWidth-1:0] s2_left;
  logic [LatencyWidth-1:0] flush_left;

  assign s2_left = pair_last(
      u_ingest.u_blank.pass_s2.lane_count
  ) + LatencyWidth
      '(u_ingest.u_blank.last_s2 ? FlushPasses * PassSpacing + PassStages + 1 : PassStages + 1);
  assign s1_left = pair_last(
      u_ingest.u_blank.pass_s1.lane_count
  ) + LatencyWidth
      '(u_ingest.u_blank.last_s1 ? FlushPasses * PassSpacing + PassStages + 2 : PassStages + 2);
  assign flush_left = pair_last(
      u_ingest.u_blank.flush_pass_q.lane_count
  ) + LatencyWidth'(u_ingest.u_blank.flush_wait_q) +
      LatencyWidth'(u_ingest.u_blank.flush_left_q - 1'b1) * LatencyWidth'(PassSpacing) +
      LatencyWidth'(PassStages + 1);
  assign s1_owned = !u_ingest.u_blank.take_s1 || pass_owned(u_ingest.u_blank.pass_s1.half, s1_left);
  assign s2_owned = !u_ingest.u_blank.take_s2 || pass_owned(u_ingest.u_blank.pass_s2.half, s2_left);
  assign flush_owned = u_ingest.u_blank.flush_left_q == '0 || pass_owned(
      u_ingest.u_blank.flush_pass_q.half, flush_left
  );

  // Check the lane engine and its pair stages
  logic engine_owned;
  logic [PassStages-1:0] stage_valid;
  logic [PassStages-1:0] stage_half;
  logic [PassStages-1:0] stage_owned;

  assign engine_owned = !u_ingest.u_lanes.engine_active_q || pass_owned(
      u_ingest.u_lanes.engine_half_q,
      LatencyWidth'(3'(u_ingest.u_lanes.engine_pair_last_q -
                                  u_ingest.u_lanes.engine_pair_q)) + LatencyWidth'(PassStages)
  );
  assign stage_valid = {
    u_ingest.u_lanes.valid_p7,
    u_ingest.u_lanes.valid_p6,
    u_ingest.u_lanes.valid_p5,
    u_ingest.u_lanes.valid_p4,
    u_ingest.u_lanes.valid_p3,
    u_ingest.u_lanes.valid_p2,
    u_ingest.u_lanes.valid_p1
  };
  assign stage_half = {
    u_ingest.u_lanes.place_p7.half,
    u_ingest.u_lanes.place_p6.half,
    u_ingest.u_lanes.place_p5.half,
    u_ingest.u_lanes.place_p4.half,
    u_ingest.u_lanes.place_p3.half,
    u_ingest.u_lanes.place_p2.half,
    u_ingest.u_lanes.half_p1
  };
  for (genvar stage = 0; stage < PassStages; stage++) begin : g_stage
    assign stage_owned[stage] = !stage_valid[stage] || pass_owned(
        stage_half[stage], LatencyWidth'(PassStages - 1 - stage)
    );
  end

  always_comb begin
    if (rst_n) begin
      assert (group_owned);
      assert (group_last_half);
      assert (chirp_owned);
      assert (s1_owned);
      assert (s2_owned);
      assert (flush_owned);
      assert (engine_owned);
      assert (&stage_owned);
    end
  end

  // Cover a write after its half closed, the close of a half on a stored
  // chirp and a write 40 cycles after a close, which only a blanking flush
  // makes, for a cover run of this file
  localparam int unsigned FlushDelay = 40;

  logic late_write;
  logic stored_close;
  logic flush_write;

  assign late_write = u_ingest.lanes_buffer_write && drain[u_ingest.lanes_buffer_half] != '0;
  assign stored_close = u_ingest.front_jobs_close && u_ingest.front_jobs_record;
  assign flush_write = late_write &&
      drain[u_ingest.lanes_buffer_half] <= 6'(DrainCycles - FlushDelay);

  always_comb begin
    cover (late_write);
    cover (stored_close);
    cover (flush_write);
  end

endmodule

// Check the write ownership of both halves
bind mrs_ingest mrs_ingest_half_write_chk u_half_write_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .half_state (jobs_front_state),
    .write_valid(lanes_buffer_write),
    .write_half (lanes_buffer_half)
);
