// Sequencer checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_sequencer_chk
  import mrs_pkg::*;
#(
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned OutstandingWidth = 17,
    parameter int unsigned NumFinish = 4
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   ing_seq_job_valid,
    input logic                                                   seq_ing_job_ready,
    input range_job_t                                             ing_seq_job,
    input logic         [              1:0]                       ro_fft_advance,
    input fft_tag_t     [              1:0]                       seq_fft_tag,
    input xform_desc_t  [              1:0]                       seq_fft_desc,
    input logic         [              1:0]                       seq_ing_read_valid,
    input logic         [              1:0]                       seq_ing_read_half,
    input logic         [              1:0][  ChirpSlotWidth-1:0] seq_ing_read_slot,
    input logic         [              1:0]                       ing_seq_read_ready,
    input logic         [              1:0]                       ing_seq_data_valid,
    input sample_t      [              1:0]                       ing_seq_data,
    input logic         [              1:0]                       ing_seq_data_last,
    input logic         [              1:0]                       seq_ing_data_ready,
    input logic         [              1:0]                       route_seq_done,
    input xform_tag_t   [              1:0]                       route_seq_tag,
    input logic                                                   frame_start_s1,
    input logic                                                   frame_taken_s1,
    input logic                                                   frame_end,
    input logic                                                   commit_answer,
    input logic         [ FrameIdWidth-1:0]                       frame_take_slot,
    input logic         [NumFrameSlots-1:0][              31:0]   numbers,
    input logic                                                   abort_post,
    input logic         [             31:0]                       aborted_frame,
    input logic                                                   advance,
    input logic         [ FrameIdWidth-1:0]                       advance_slot,
    input frame_phase_t                                           advance_phase,
    input logic                                                   finish,
    input logic         [ FrameIdWidth-1:0]                       finish_slot,
    input logic                                                   seq_ing_frame_valid,
    input logic         [ FrameIdWidth-1:0]                       seq_ing_frame_slot,
    input frame_phase_t [NumFrameSlots-1:0]                       phase,
    input logic         [NumFrameSlots-1:0]                       aborted,
    input frame_desc_t  [NumFrameSlots-1:0]                       seq_frames,
    input logic         [NumFrameSlots-1:0][OutstandingWidth-1:0] outstanding,
    input logic         [NumFrameSlots-1:0]                       end_seen,
    input logic         [NumFrameSlots-1:0]                       pending,
    input logic         [              1:0]                       issue_valid,
    input logic         [              1:0][    FrameIdWidth-1:0] issue_frame,
    input logic         [              1:0]                       post_start,
    input logic         [              1:0]                       post_angle,
    input logic         [              1:0]                       dr_seq_first,
    input logic         [              1:0]                       ang_seq_first,
    input logic         [              1:0]                       post_last,
    input xform_desc_t  [              1:0]                       post_desc,
    input logic         [              1:0]                       active_discard,
    input logic                                                   seq_dr_start,
    input logic         [ FrameIdWidth-1:0]                       seq_dr_frame,
    input logic                                                   dr_seq_done,
    input logic                                                   seq_cfar_start,
    input logic         [ FrameIdWidth-1:0]                       seq_cfar_frame,
    input logic         [ FrameIdWidth-1:0]                       seq_nci_frame,
    input logic         [ FrameIdWidth-1:0]                       seq_pk_frame,
    input logic                                                   pk_seq_done,
    input logic                                                   cfar_seq_done,
    input logic                                                   seq_ang_start,
    input logic         [ FrameIdWidth-1:0]                       seq_ang_frame,
    input logic                                                   seq_ang_abort,
    input logic                                                   ang_seq_done,
    input logic         [             16:0]                       map_count,
    input logic         [             16:0]                       map_target,
    input logic                                                   seq_cw_header_valid,
    input logic                                                   cw_seq_header_ready,
    input logic         [ AxiDataWidth-1:0]                       seq_cw_header,
    input logic         [ FrameIdWidth-1:0]                       seq_cw_header_frame,
    input logic                                                   cw_seq_header_done,
    input logic         [ FrameIdWidth-1:0]                       cw_seq_header_done_frame,
    input logic                                                   event_done,
    input logic                                                   chirp_stored,
    input logic         [ FrameIdWidth-1:0]                       chirp_frame,
    input logic         [    NumFinish-1:0]                       finish_valid,
    input logic         [    NumFinish-1:0][    FrameIdWidth-1:0] finish_frame,
    input logic         [              1:0]                       event_busy,
    input logic                                                   event_aborted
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

  localparam int unsigned NumPipelines = 2;

  // List header fields
  localparam int unsigned HeaderCountLsb = 32;
  localparam int unsigned HeaderCountMsb = 44;
  localparam int unsigned HeaderAbortedBit = 49;
  localparam int unsigned HeaderBlankedBit = 55;
  localparam int unsigned HeaderSlotLsb = 56;
  localparam int unsigned HeaderSlotMsb = 57;
  localparam int unsigned HeaderBlankedLsb = 128;
  localparam int unsigned HeaderBlankedMsb = 159;

  // Bound the range job wait loosely, the range checker holds the exact bound
  localparam int unsigned JobWaitMargin = 64;
  localparam int unsigned JobWaitBound = MaxFftSize + FftLatency + JobWaitMargin;
  localparam int unsigned JobWaitWidth = $clog2(JobWaitBound + 2);

  logic [JobWaitWidth-1:0] job_wait_q;
  logic [NumPipelines-1:0] post_first;
  logic [NumPipelines-1:0] in_xform_q;
  size_code_t [NumPipelines-1:0] xform_size_q;
  fft_schedule_t [NumPipelines-1:0] xform_schedule_q;

  // Check the streams on the ingest side
  mrs_handshake_chk #(
      .Width($bits(range_job_t))
  ) u_job_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ing_seq_job_valid),
      .ready  (seq_ing_job_ready),
      .payload(ing_seq_job)
  );

  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_pipe
    mrs_handshake_chk #(
        .Width(1 + ChirpSlotWidth)
    ) u_read_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (seq_ing_read_valid[pipe]),
        .ready  (ing_seq_read_ready[pipe]),
        .payload({seq_ing_read_half[pipe], seq_ing_read_slot[pipe]})
    );

    mrs_handshake_chk #(
        .Width($bits(sample_t) + 1)
    ) u_data_chk (
        .clk    (clk),
        .rst_n  (rst_n),
        .valid  (ing_seq_data_valid[pipe]),
        .ready  (seq_ing_data_ready[pipe]),
        .payload({ing_seq_data[pipe], ing_seq_data_last[pipe]})
    );

    // Track the transform entering the pipeline
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_xform_q[pipe] <= 1'b0;
      end else if (ro_fft_advance[pipe] && seq_fft_tag[pipe].valid) begin
        in_xform_q[pipe] <= !seq_fft_tag[pipe].last;
      end
    end

    always_ff @(posedge clk) begin
      if (ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first) begin
        xform_size_q[pipe] <= seq_fft_tag[pipe].size;
        xform_schedule_q[pipe] <= seq_fft_tag[pipe].schedule;
      end
    end

    // Check that no bubble enters a transform
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        in_xform_q[pipe] && ro_fft_advance[pipe] |-> seq_fft_tag[pipe].valid &&
        !seq_fft_tag[pipe].first)
    else $error("mrs_sequencer_chk: bubble or new first inside a transform on pipeline %0d", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        !in_xform_q[pipe] && ro_fft_advance[pipe] && seq_fft_tag[pipe].valid |->
        seq_fft_tag[pipe].first)
    else $error("mrs_sequencer_chk: transform on pipeline %0d starts without first", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        in_xform_q[pipe] && ro_fft_advance[pipe] |->
        seq_fft_tag[pipe].size == xform_size_q[pipe] &&
        seq_fft_tag[pipe].schedule == xform_schedule_q[pipe])
    else
      $error(
          "mrs_sequencer_chk: size or schedule changed inside a transform on pipeline %0d", pipe
      );

    // Check that the first sample carries a range descriptor of a live frame
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first &&
        seq_fft_desc[pipe].job == JobRange |->
        phase[seq_fft_desc[pipe].frame] != FrameIdle &&
        seq_fft_tag[pipe].size == seq_frames[seq_fft_desc[pipe].frame].range_size &&
        seq_fft_tag[pipe].schedule ==
        fft_build_schedule(seq_frames[seq_fft_desc[pipe].frame].range_schedule, FftLogMaxSize))
    else $error("mrs_sequencer_chk: pipeline %0d took a transform of no live range frame", pipe);

    // Check that an angle transform belongs to the frame in its angle pass
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first &&
        seq_fft_desc[pipe].job == JobAzimuth |->
        phase[seq_fft_desc[pipe].frame] == FrameAngle &&
        seq_fft_tag[pipe].size == seq_frames[seq_fft_desc[pipe].frame].azimuth_size &&
        seq_fft_tag[pipe].schedule ==
        fft_build_schedule(seq_frames[seq_fft_desc[pipe].frame].azimuth_schedule, FftLogMaxSize))
    else $error("mrs_sequencer_chk: pipeline %0d took an azimuth transform out of its pass", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first &&
        seq_fft_desc[pipe].job == JobElevation |->
        phase[seq_fft_desc[pipe].frame] == FrameAngle &&
        seq_fft_tag[pipe].size == seq_frames[seq_fft_desc[pipe].frame].elevation_size &&
        seq_fft_tag[pipe].schedule ==
        fft_build_schedule(seq_frames[seq_fft_desc[pipe].frame].elevation_schedule, FftLogMaxSize))
    else
      $error("mrs_sequencer_chk: pipeline %0d took an elevation transform out of its pass", pipe);

    // Check that a Doppler transform belongs to the frame in its Doppler pass
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first &&
        seq_fft_desc[pipe].job == JobDoppler |->
        phase[seq_fft_desc[pipe].frame] == FrameDoppler &&
        seq_fft_desc[pipe].index[0] == pipe[0] &&
        seq_fft_tag[pipe].size == size_code_t'(seq_frames[seq_fft_desc[pipe].frame].log_loops) &&
        seq_fft_tag[pipe].schedule ==
        fft_build_schedule(seq_frames[seq_fft_desc[pipe].frame].doppler_schedule, FftLogMaxSize))
    else $error("mrs_sequencer_chk: pipeline %0d took a Doppler transform out of its pass", pipe);

    // Check that every transform returns during the pass of its job
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        route_seq_done[pipe] |-> route_seq_tag[pipe].job == JobRange ||
        (route_seq_tag[pipe].job == JobDoppler &&
         phase[route_seq_tag[pipe].frame] == FrameDoppler) ||
        (route_seq_tag[pipe].job inside {JobAzimuth, JobElevation} &&
         phase[route_seq_tag[pipe].frame] == FrameAngle))
    else $error("mrs_sequencer_chk: a transform reached router %0d outside its pass", pipe);

    // Check that a post-processing transform starts on a first sample and has
    // more than one
    assign post_first[pipe] = post_angle[pipe] ? ang_seq_first[pipe] : dr_seq_first[pipe];

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        post_start[pipe] |-> post_desc[pipe].job != JobRange && post_first[pipe] &&
        !post_last[pipe])
    else $error("mrs_sequencer_chk: bad post-processing transform on pipeline %0d", pipe);

    // Check that only the Doppler transforms of an aborted frame are dropped.
    // The start is kept in flops, because the abort flag can rise at the
    // edge that ends the start cycle.
    logic start_dropped;
    logic post_start_q;
    logic start_dropped_q;
    assign start_dropped = post_desc[pipe].job == JobDoppler && aborted[post_desc[pipe].frame];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        post_start_q <= 1'b0;
        start_dropped_q <= 1'b0;
      end else begin
        post_start_q <= post_start[pipe];
        start_dropped_q <= start_dropped;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        post_start_q |-> active_discard[pipe] == start_dropped_q)
    else
      $error(
          "mrs_sequencer_chk: post-processing transform on pipeline %0d kept or dropped wrongly",
          pipe
      );

    // Cover a Doppler transform taken and one dropped
    cover property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first &&
        seq_fft_desc[pipe].job == JobDoppler);
    cover property (@(posedge clk) disable iff (!rst_n || checks_off)
        post_start[pipe] && start_dropped);

    // Check the busy event
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        event_busy[pipe] == (ro_fft_advance[pipe] && seq_fft_tag[pipe].valid))
    else $error("mrs_sequencer_chk: busy event of pipeline %0d wrong", pipe);

    // Cover transforms that follow back to back
    cover property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].last ##1
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first);
  end

  // Count the advancing cycles a ready job waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_wait_q <= '0;
    end else if (!ing_seq_job_valid || seq_ing_job_ready) begin
      job_wait_q <= '0;
    end else if (ro_fft_advance != '0 && job_wait_q <= JobWaitWidth'(JobWaitBound)) begin
      job_wait_q <= job_wait_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) job_wait_q <= JobWaitWidth'(JobWaitBound))
  else
    $error(
        "mrs_sequencer_chk: a ready range job waited more than %0d advancing cycles", JobWaitBound
    );

  // Check the answer to a frame-start
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      frame_start_s1 |=> seq_ing_frame_valid == $past(
      frame_taken_s1
  ))
  else $error("mrs_sequencer_chk: frame-start answered wrongly");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      frame_start_s1 && frame_taken_s1 |=> phase[seq_ing_frame_slot] == FrameRange &&
      !aborted[seq_ing_frame_slot])
  else $error("mrs_sequencer_chk: taken frame not in range processing");

  // Give every frame end to its frame. An end in the cycle of a frame-start
  // decision belongs to the frame decided then, because the ingest cuts a
  // frame one cycle after its frame-start at the earliest.
  localparam int unsigned EndBound = 8;
  localparam int unsigned EndWaitWidth = $clog2(EndBound + 2);

  logic end_owner_q;
  logic [FrameIdWidth-1:0] end_slot_q;
  logic end_owned;
  logic [FrameIdWidth-1:0] end_slot;
  logic [NumFrameSlots-1:0] end_due_q;
  logic [NumFrameSlots-1:0][EndWaitWidth-1:0] end_wait_q;

  assign end_owned = frame_start_s1 ? frame_taken_s1 : end_owner_q;
  assign end_slot  = frame_start_s1 ? frame_take_slot : end_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_owner_q <= 1'b0;
      end_slot_q  <= '0;
    end else if (frame_start_s1) begin
      end_owner_q <= frame_taken_s1 && !frame_end;
      end_slot_q  <= frame_take_slot;
    end else if (frame_end) begin
      end_owner_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_due_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        if (frame_taken_s1 && frame_take_slot == FrameIdWidth'(slot)) begin
          end_due_q[slot] <= 1'b0;
        end
        if (frame_end && end_owned && end_slot == FrameIdWidth'(slot)) begin
          end_due_q[slot] <= 1'b1;
        end
      end
    end
  end

  // Check that a frame whose end came leaves range processing once its range
  // work has drained
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_wait_q[slot] <= '0;
      end else if (end_due_q[slot] && phase[slot] == FrameRange && outstanding[slot] == '0 &&
                   !pending[slot]) begin
        if (end_wait_q[slot] <= EndWaitWidth'(EndBound)) begin
          end_wait_q[slot] <= end_wait_q[slot] + 1'b1;
        end
      end else begin
        end_wait_q[slot] <= '0;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        end_wait_q[slot] <= EndWaitWidth'(EndBound))
    else $error("mrs_sequencer_chk: slot %0d kept range processing %0d cycles after its end", slot, EndBound);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        end_seen[slot] |-> end_due_q[slot] || phase[slot] == FrameIdle)
    else $error("mrs_sequencer_chk: slot %0d saw an end that was not its own", slot);
  end

  // Cover an end in the cycle of its frame-start decision and in the cycle after
  c_end_at_decision :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      frame_end && frame_start_s1 && frame_taken_s1);
  c_end_after_decision :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      frame_end && $past(frame_start_s1 && frame_taken_s1));

  // Check that a commit is answered once. A frame-start right behind the one
  // that answered it still finds it pending at the host.
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      commit_answer |=> !commit_answer ##1 !commit_answer)
  else $error("mrs_sequencer_chk: commit answered twice within three cycles");

  // Check that one frame at most is in its Doppler or detection pass
  logic [NumFrameSlots-1:0] in_post;
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_in_post
    assign in_post[slot] = phase[slot] inside {FrameDoppler, FrameDetect, FrameAngle};
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $onehot0(in_post))
  else $error("mrs_sequencer_chk: more than one frame in post-processing");

  // Check the phase starts of the frame in post-processing
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_dr_start |-> phase[seq_dr_frame] == FrameDoppler && seq_nci_frame == seq_dr_frame)
  else $error("mrs_sequencer_chk: Doppler pass started for a frame not in its Doppler phase");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_cfar_start |-> phase[seq_cfar_frame] == FrameDetect && outstanding[seq_cfar_frame] == '0 &&
      !pending[seq_cfar_frame] && map_count == map_target && $past(
      seq_nci_frame
  ) == seq_cfar_frame && seq_pk_frame == seq_cfar_frame)
  else $error("mrs_sequencer_chk: CFAR started before the Doppler pass was complete");

  // Keep the reader, CFAR, peak and angle completions of every slot
  logic [NumFrameSlots-1:0] dr_seen_q;
  logic [NumFrameSlots-1:0] cfar_seen_q;
  logic [NumFrameSlots-1:0] pk_seen_q;
  logic [NumFrameSlots-1:0] ang_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_seen_q   <= '0;
      cfar_seen_q <= '0;
      pk_seen_q   <= '0;
      ang_seen_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        if (phase[slot] == FrameIdle) begin
          dr_seen_q[slot]   <= 1'b0;
          cfar_seen_q[slot] <= 1'b0;
          pk_seen_q[slot]   <= 1'b0;
          ang_seen_q[slot]  <= 1'b0;
        end else begin
          if (dr_seq_done && seq_dr_frame == FrameIdWidth'(slot)) begin
            dr_seen_q[slot] <= 1'b1;
          end
          if (cfar_seq_done && seq_cfar_frame == FrameIdWidth'(slot)) begin
            cfar_seen_q[slot] <= 1'b1;
          end
          if (pk_seq_done && seq_pk_frame == FrameIdWidth'(slot)) begin
            pk_seen_q[slot] <= 1'b1;
          end
          if (ang_seq_done && seq_ang_frame == FrameIdWidth'(slot)) begin
            ang_seen_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Check the start of the angle pass and its abort level
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_ang_start |-> phase[seq_ang_frame] == FrameDetect)
  else $error("mrs_sequencer_chk: angle pass started for a frame not in its CFAR and peak pass");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_ang_abort |-> phase[seq_ang_frame] == FrameAngle && aborted[seq_ang_frame])
  else $error("mrs_sequencer_chk: angle abort without an aborted frame in its angle pass");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      ang_seq_done |-> phase[seq_ang_frame] == FrameAngle)
  else $error("mrs_sequencer_chk: end of an angle pass that was not started");

  // Keep last cycle's open writes of every slot, because the header's slot
  // changes in the cycle its valid rises
  logic [NumFrameSlots-1:0] pending_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_s1 <= '0;
    end else begin
      pending_s1 <= pending;
    end
  end

  // Check that a header follows the peak pass, or an abort, and the frame's writes
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_cw_header_valid |-> phase[seq_cw_header_frame] == FrameList &&
      (pk_seen_q[seq_cw_header_frame] || aborted[seq_cw_header_frame]))
  else $error("mrs_sequencer_chk: list header offered before the peak pass ended");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $rose(
      seq_cw_header_valid
  ) |-> !pending_s1[seq_cw_header_frame])
  else $error("mrs_sequencer_chk: list header offered while writes of its frame were open");

  mrs_handshake_chk #(
      .Width(AxiDataWidth + FrameIdWidth)
  ) u_header_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (seq_cw_header_valid),
      .ready  (cw_seq_header_ready),
      .payload({seq_cw_header, seq_cw_header_frame})
  );

  // Check that the blanking flag follows the blanking count
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_cw_header_valid |->
      seq_cw_header[HeaderBlankedBit] == (seq_cw_header[HeaderBlankedMsb:HeaderBlankedLsb] != '0))
  else $error("mrs_sequencer_chk: blanking flag and count of the header disagree");

  // Check that the header names the slot of its frame
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_cw_header_valid |-> seq_cw_header[HeaderSlotMsb:HeaderSlotLsb] == seq_cw_header_frame)
  else $error("mrs_sequencer_chk: list header names another slot");

  // Check that the header of an aborted frame reports no detection
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_cw_header_valid && seq_cw_header[HeaderAbortedBit] |->
      seq_cw_header[HeaderCountMsb:HeaderCountLsb] == '0)
  else $error("mrs_sequencer_chk: aborted frame's header reports detections");

  // Check that the CFAR starts after the reader finished
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_cfar_start |-> dr_seen_q[seq_cfar_frame])
  else $error("mrs_sequencer_chk: CFAR started before the reader finished");

  // Check that a header answer belongs to a listed frame
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      cw_seq_header_done |-> phase[cw_seq_header_done_frame] == FrameList)
  else $error("mrs_sequencer_chk: header answer for a frame that is not listed");

  // Cover a whole post-processed frame
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      cw_seq_header_done ##[1:$] event_done);

  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_slot
    logic [$clog2(NumFinish+1)-1:0] finished;
    logic [1:0] issued;
    logic accepted;
    logic [$bits(seq_frames[0].rx_count)-1:0] stored;

    always_comb begin
      finished = '0;
      for (int unsigned source = 0; source < NumFinish; source++) begin
        finished = finished +
            ($clog2(NumFinish + 1))'(finish_valid[source] && finish_frame[source] == slot);
      end
      issued = '0;
      for (int unsigned source = 0; source < 2; source++) begin
        issued = issued + 2'(issue_valid[source] && issue_frame[source] == slot);
      end
    end
    assign accepted = ing_seq_job_valid && seq_ing_job_ready && ing_seq_job.frame == slot;
    assign stored   = chirp_stored && chirp_frame == slot ? seq_frames[slot].rx_count : '0;

    // Check that a live descriptor changes only when a new frame takes the slot
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) phase[slot] != FrameIdle && $past(
        phase[slot] != FrameIdle && !(frame_taken_s1 && frame_take_slot == slot)
    ) |-> $stable(
        seq_frames[slot]
    ))
    else $error("mrs_sequencer_chk: descriptor of live slot %0d changed", slot);

    // Check the transform count of every slot
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        OutstandingWidth'(finished) <=
        outstanding[slot] + OutstandingWidth'(stored) + OutstandingWidth'(issued))
    else $error("mrs_sequencer_chk: slot %0d finished more transforms than it stored", slot);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        phase[slot] == FrameIdle |-> outstanding[slot] == '0 && !accepted && finished == '0 &&
        !(chirp_stored && chirp_frame == slot))
    else $error("mrs_sequencer_chk: idle slot %0d has chirps or transforms", slot);

    // Check the order of the phases, the Doppler pass only after the range work
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        phase[slot] == FrameWaitPost && $past(
        phase[slot]
    ) != FrameWaitPost |-> $past(
        phase[slot] == FrameRange && outstanding[slot] == '0 && end_seen[slot] && !pending[slot]
    ))
    else
      $error(
          "mrs_sequencer_chk: slot %0d waits for post-processing before its range work ended", slot
      );

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        phase[slot] == FrameDoppler && $past(
        phase[slot]
    ) != FrameDoppler |-> $past(
        phase[slot] == FrameWaitPost && !aborted[slot]
    ))
    else $error("mrs_sequencer_chk: slot %0d entered its Doppler pass out of order", slot);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        phase[slot] == FrameDetect && $past(
        phase[slot]
    ) != FrameDetect |-> $past(
        phase[slot] == FrameDoppler && dr_seen_q[slot] && outstanding[slot] == '0
    ))
    else
      $error("mrs_sequencer_chk: slot %0d entered detection before its Doppler pass ended", slot);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        phase[slot] == FrameAngle && $past(
        phase[slot]
    ) != FrameAngle |-> $past(
        phase[slot] == FrameDetect && cfar_seen_q[slot] && !pending[slot] &&
        seq_frames[slot].post_enable && seq_frames[slot].angle_enable
    ))
    else $error("mrs_sequencer_chk: slot %0d entered its angle pass before the CFAR ended", slot);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        phase[slot] == FrameList && $past(
        phase[slot]
    ) != FrameList |-> $past(
        phase[slot] == FrameDetect && pk_seen_q[slot] && !seq_frames[slot].angle_enable &&
        !pending[slot] ||
        phase[slot] == FrameAngle && pk_seen_q[slot] && ang_seen_q[slot] &&
        outstanding[slot] == '0 ||
        aborted[slot] && phase[slot] == FrameDoppler
    ))
    else $error("mrs_sequencer_chk: slot %0d listed before its peak or angle pass ended", slot);

    // Check that no post-processing transform is taken after the pass of its frame
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        issue_valid[0] && issue_frame[0] == slot || issue_valid[1] && issue_frame[1] == slot |->
        phase[slot] inside {FrameDoppler, FrameAngle})
    else
      $error(
          "mrs_sequencer_chk: post-processing transform of slot %0d taken outside its pass", slot
      );
  end

  // Cover the transform changes of the test plan on one pipeline, back to back
  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_change
    c_range_to_doppler :
    cover property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].last &&
        seq_fft_desc[pipe].job == JobRange ##1
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first &&
        seq_fft_desc[pipe].job == JobDoppler);

    c_doppler_to_range :
    cover property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].last &&
        seq_fft_desc[pipe].job == JobDoppler ##1
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first &&
        seq_fft_desc[pipe].job == JobRange);

    c_range_size_change :
    cover property (@(posedge clk) disable iff (!rst_n || checks_off)
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].last &&
        seq_fft_desc[pipe].job == JobRange ##1
        ro_fft_advance[pipe] && seq_fft_tag[pipe].valid && seq_fft_tag[pipe].first &&
        seq_fft_desc[pipe].job == JobRange && seq_fft_tag[pipe].size != $past(seq_fft_tag[pipe].size));
  end

  // Cover an abort in the angle pass
  c_angle_abort :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) seq_ang_abort);

  // Cover a job held back and a frame overrun
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) ing_seq_job_valid && !seq_ing_job_ready);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) event_aborted);

  // Classify the slot that a frame-start takes
  logic doppler_advance;
  logic take_free;
  logic take_waiting;
  logic take_victim;
  frame_phase_t take_phase;
  logic [31:0] take_number;

  assign doppler_advance = advance && advance_phase == FrameDoppler;
  assign take_phase = phase[frame_take_slot];
  assign take_number = numbers[frame_take_slot];
  assign take_free = take_phase == FrameIdle ||
      (take_phase == FrameList && finish && finish_slot == frame_take_slot) ||
      (take_phase == FrameRange && !seq_frames[frame_take_slot].post_enable &&
       end_seen[frame_take_slot] && outstanding[frame_take_slot] == '0 &&
       !pending[frame_take_slot]);
  assign take_waiting = seq_frames[frame_take_slot].post_enable &&
      (take_phase == FrameWaitPost ||
       (take_phase == FrameRange && end_seen[frame_take_slot] &&
        outstanding[frame_take_slot] == '0 && !pending[frame_take_slot])) &&
      !(doppler_advance && advance_slot == frame_take_slot);
  assign take_victim = frame_taken_s1 && !take_free;

  // Check that a slot changes hands only when it is free or its frame waits
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      frame_taken_s1 |-> take_free || take_waiting)
  else $error("mrs_sequencer_chk: frame-start took slot %0d from a frame that was not waiting",
              frame_take_slot);

  // Check that the frame giving way has no work left and no open write
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      take_victim |-> outstanding[frame_take_slot] == '0 && !pending[frame_take_slot] &&
      end_seen[frame_take_slot] && !aborted[frame_take_slot])
  else $error("mrs_sequencer_chk: frame aborted at a frame-start with work or writes left");

  // Check that a frame-start never aborts the frame in post-processing
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      frame_taken_s1 |-> !(take_phase inside {FrameDoppler, FrameDetect, FrameAngle}) &&
      !(doppler_advance && advance_slot == frame_take_slot))
  else $error("mrs_sequencer_chk: frame-start took the slot of the frame in post-processing");

  // Check that a free slot wins over a waiting frame
  logic [NumFrameSlots-1:0] slot_free;
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_slot_free
    assign slot_free[slot] = phase[slot] == FrameIdle ||
        (phase[slot] == FrameList && finish && finish_slot == slot);
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      take_victim |-> slot_free == '0)
  else $error("mrs_sequencer_chk: waiting frame aborted while a slot was free");

  // Check that a frame-start with a waiting frame is always taken
  logic [NumFrameSlots-1:0] slot_waiting;
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_slot_waiting
    assign slot_waiting[slot] = phase[slot] == FrameWaitPost &&
        !(doppler_advance && advance_slot == slot);
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      frame_start_s1 && (slot_waiting != '0 || slot_free != '0) |-> frame_taken_s1)
  else $error("mrs_sequencer_chk: frame not taken although a slot was free or a frame waited");

  // Check that only the command sets the abort flag, and only in post-processing
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_abort_flag
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        !aborted[slot] ##1 aborted[slot] |-> $past(
        abort_post && (phase[slot] inside {FrameDoppler, FrameDetect, FrameAngle} ||
                       doppler_advance && advance_slot == slot)
    ))
    else $error("mrs_sequencer_chk: slot %0d aborted without the command in post-processing", slot);
  end

  // Count the aborts that are due and their events, one event per abort
  logic command_hit;
  logic [1:0] aborts_due_q;
  logic [1:0] aborts_new;

  always_comb begin
    command_hit = 1'b0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (abort_post && !aborted[slot] && (phase[slot] inside {FrameDoppler, FrameDetect, FrameAngle} ||
          doppler_advance && advance_slot == FrameIdWidth'(slot))) begin
        command_hit = 1'b1;
      end
    end
    aborts_new = 2'(take_victim) + 2'(command_hit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborts_due_q <= '0;
    end else begin
      aborts_due_q <= aborts_due_q + aborts_new - 2'(event_aborted);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      event_aborted |-> aborts_due_q != '0)
  else $error("mrs_sequencer_chk: abort event without an abort");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      aborts_due_q != '0 |-> event_aborted)
  else $error("mrs_sequencer_chk: abort not reported in the next cycle");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) aborts_due_q <= 2'd2)
  else $error("mrs_sequencer_chk: more than two aborts waiting for their events");

  // Check that a frame-start aborts one frame at most and reports its number
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      take_victim |=> event_aborted && aborted_frame == $past(take_number))
  else $error("mrs_sequencer_chk: waiting frame aborted without its event and number");

  // Cover a waiting frame aborted, a refused frame-start and both aborts in one cycle
  c_waiting_abort :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) take_victim);
  c_frame_refused :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) frame_start_s1 && !frame_taken_s1);
  c_abort_command :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) command_hit);
  c_abort_both :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) command_hit && take_victim);

endmodule
