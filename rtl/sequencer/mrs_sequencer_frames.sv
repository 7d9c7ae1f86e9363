// Frame descriptor slots

module mrs_sequencer_frames
  import mrs_pkg::*;
#(
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned AngleLogMaxAzimuth = LogMaxAzimuthSize,
    parameter int unsigned NumFinish = 4,
    parameter int unsigned NumIssue = 2,
    parameter int unsigned OutstandingWidth = 17
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  frame_desc_t                                         host_seq_profile,
    input  logic                                                host_seq_commit_pending,
    input  logic                                                host_seq_profile_valid,
    input  logic                                                host_seq_abort_post,
    output logic                                                seq_host_commit_taken,
    output logic                                                seq_host_commit_refused,
    output logic         [             15:0]                    seq_host_bank_busy,
    output logic         [             31:0]                    seq_host_frame_number,
    output logic         [             31:0]                    seq_host_aborted_frame,
    output logic                                                seq_host_range_active,
    output logic                                                seq_host_post_active,
    output logic         [              1:0]                    seq_host_frames_live,
    output logic                                                frames_host_done,
    output logic                                                frames_host_aborted,
    input  logic                                                ing_seq_frame_start,
    output logic                                                seq_ing_frame_valid,
    output logic         [ FrameIdWidth-1:0]                    seq_ing_frame_slot,
    input  logic                                                ing_seq_frame_end,
    output frame_desc_t  [NumFrameSlots-1:0]                    seq_frames,
    output logic         [NumFrameSlots-1:0][             31:0] seq_frame_numbers,
    output logic         [NumFrameSlots-1:0][              1:0] seq_frame_cubes,
    output logic         [NumFrameSlots-1:0]                    seq_frame_lists,
    output logic         [NumFrameSlots-1:0]                    frames_input_aborted,
    input  logic                                                ing_seq_chirp_stored,
    input  logic         [ FrameIdWidth-1:0]                    ing_seq_chirp_frame,
    input  logic         [    NumFinish-1:0]                    finish_frames_valid,
    input  logic         [    NumFinish-1:0][ FrameIdWidth-1:0] finish_frames_frame,
    input  logic         [     NumIssue-1:0]                    issue_frames_valid,
    input  logic         [     NumIssue-1:0][ FrameIdWidth-1:0] issue_frames_frame,
    input  logic         [NumFrameSlots-1:0]                    cw_seq_pending,
    output frame_phase_t [NumFrameSlots-1:0]                    frames_post_phase,
    output logic         [NumFrameSlots-1:0]                    frames_post_aborted,
    output logic         [NumFrameSlots-1:0][NumFrameSlots-1:0] frames_post_older,
    output logic         [NumFrameSlots-1:0]                    frames_post_work_idle,
    output logic         [NumFrameSlots-1:0]                    frames_post_pending,
    output logic                                                frames_post_take,
    output logic         [ FrameIdWidth-1:0]                    frames_post_take_slot,
    output logic                                                frames_post_done_busy,
    input  logic                                                post_frames_advance,
    input  logic         [ FrameIdWidth-1:0]                    post_frames_advance_slot,
    input  frame_phase_t                                        post_frames_advance_phase,
    input  logic                                                post_frames_finish,
    input  logic         [ FrameIdWidth-1:0]                    post_frames_finish_slot
);

  localparam int unsigned NumberWidth = 32;
  localparam int unsigned CubeWidth = 2;
  localparam int unsigned LiveWidth = 2;
  localparam int unsigned BankBusyWidth = 16;
  localparam int unsigned FinishCountWidth = $clog2(NumFinish + 1);
  localparam int unsigned IssueCountWidth = $clog2(NumIssue + 1);
  localparam int unsigned RxCountWidth = 5;

  // BANK_BUSY field offsets
  localparam int unsigned RangeWindowBusy = 0;
  localparam int unsigned DopplerWindowBusy = 4;
  localparam int unsigned CalibrationBusy = 8;
  localparam int unsigned ArrayMapBusy = 12;

  // Profile of the frames before the first commit, as the host registers reset
  localparam frame_desc_t ResetProfile = reset_profile(FftLogMaxSize, AngleLogMaxAzimuth);

  // Banks of the reset profile, busy from reset on
  localparam logic [BankBusyWidth-1:0] ResetBankBusy =
      (BankBusyWidth'(1) << (RangeWindowBusy + 32'(ResetProfile.range_window_bank))) |
      (BankBusyWidth'(1) << (DopplerWindowBusy + 32'(ResetProfile.doppler_window_bank))) |
      (BankBusyWidth'(1) << (CalibrationBusy + 32'(ResetProfile.calibration_bank))) |
      (BankBusyWidth'(1) << (ArrayMapBusy + 32'(ResetProfile.array_map_bank)));

  // Slots
  frame_phase_t [NumFrameSlots-1:0] phase_q;
  frame_desc_t [NumFrameSlots-1:0] desc_q;
  logic [NumFrameSlots-1:0][NumberWidth-1:0] number_q;
  logic [NumFrameSlots-1:0] list_q;
  logic [NumFrameSlots-1:0] end_seen_q;
  logic [NumFrameSlots-1:0] aborted_q;
  logic [NumFrameSlots-1:0][OutstandingWidth-1:0] outstanding_q;
  logic [NumFrameSlots-1:0][NumFrameSlots-1:0] older_q;
  logic [NumFrameSlots-1:0] pending_s1;

  // Frame numbering and the profile a frame-start keeps
  frame_desc_t kept_q;
  logic [NumberWidth-1:0] number_next_q;
  logic [NumberWidth-1:0] number_last_q;
  logic list_next_q;

  // Aborted frames
  logic [NumberWidth-1:0] aborted_number_q;
  logic report_held_q;
  logic [NumberWidth-1:0] report_number_q;

  // Frame in range processing
  logic range_open_q;
  logic [FrameIdWidth-1:0] range_slot_q;
  logic end_held_q;
  logic frame_end;

  // Frame-start, stage 1
  logic start_s1;
  frame_desc_t profile_s1;
  logic commit_pending_s1;
  logic commit_valid_s1;
  logic commit_answered;

  logic [NumFrameSlots-1:0] live;
  logic [NumFrameSlots-1:0] drained;
  logic [NumFrameSlots-1:0] retire;
  logic [NumFrameSlots-1:0] free;
  logic [NumFrameSlots-1:0] waiting;
  logic [NumFrameSlots-1:0] victim;
  logic [NumFrameSlots-1:0] in_post;
  logic [NumFrameSlots-1:0] post_abort;
  logic retire_found;
  logic [FrameIdWidth-1:0] retire_slot;
  logic retire_done;
  logic free_found;
  logic [FrameIdWidth-1:0] free_slot;
  logic victim_found;
  logic [FrameIdWidth-1:0] victim_slot;
  logic doppler_start;
  logic take_frame;
  logic [FrameIdWidth-1:0] take_slot;
  logic commit_take;
  logic abort_waiting;
  logic post_abort_found;
  logic [NumberWidth-1:0] post_abort_number;
  logic report_post;
  logic [NumberWidth-1:0] report_post_number;
  frame_desc_t start_profile;
  logic [BankBusyWidth-1:0] bank_busy;
  logic [LiveWidth-1:0] live_count;
  logic range_active;
  logic post_active;

  // Capture the host set in the cycle of the frame-start. A commit taken or
  // refused in this cycle or the last one still reads as pending at the host,
  // so a frame-start right behind it must not answer it a second time.
  assign commit_answered = (take_frame && commit_pending_s1) || seq_host_commit_taken ||
      seq_host_commit_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1 <= 1'b0;
      commit_pending_s1 <= 1'b0;
      commit_valid_s1 <= 1'b0;
    end else begin
      start_s1 <= ing_seq_frame_start;
      if (ing_seq_frame_start) begin
        commit_pending_s1 <= host_seq_commit_pending && !commit_answered;
        commit_valid_s1   <= host_seq_profile_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ing_seq_frame_start) begin
      profile_s1 <= host_seq_profile;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_s1 <= '0;
    end else begin
      pending_s1 <= cw_seq_pending;
    end
  end

  // Retire a slot whose range work has drained
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_retire
    assign live[slot] = (phase_q[slot] != FrameIdle);
    assign drained[slot] = end_seen_q[slot] && (outstanding_q[slot] == '0) && !pending_s1[slot];
    assign retire[slot] = drained[slot] && phase_q[slot] == FrameRange;
  end

  // Handle one slot per cycle, so frame_done pulses once per frame
  always_comb begin
    retire_found = 1'b0;
    retire_slot  = '0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (retire[slot] && !retire_found) begin
        retire_found = 1'b1;
        retire_slot  = FrameIdWidth'(slot);
      end
    end
  end

  // Report the end of a range-only frame, a listed frame waits a cycle for it
  assign retire_done = retire_found && !aborted_q[retire_slot] && !desc_q[retire_slot].post_enable;

  // Find a free slot, counting one that is freed in this cycle
  always_comb begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      free[slot] = !live[slot] ||
          (retire_found && retire_slot == FrameIdWidth'(slot) && !desc_q[slot].post_enable) ||
          (post_frames_finish && post_frames_finish_slot == FrameIdWidth'(slot));
    end
    free_found = 1'b0;
    free_slot  = '0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (free[slot] && !free_found) begin
        free_found = 1'b1;
        free_slot  = FrameIdWidth'(slot);
      end
    end
  end

  // Mark the frames that wait for their Doppler pass. A frame whose last range
  // write is answered in this cycle already waits, and one whose Doppler pass
  // starts in this cycle does not.
  assign doppler_start = post_frames_advance && post_frames_advance_phase == FrameDoppler;

  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_waiting
    assign waiting[slot] = desc_q[slot].post_enable &&
        (phase_q[slot] == FrameWaitPost || retire[slot]) &&
        !(doppler_start && post_frames_advance_slot == FrameIdWidth'(slot));
  end

  // Find the older waiting frame
  always_comb begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      victim[slot] = waiting[slot];
      for (int unsigned other = 0; other < NumFrameSlots; other++) begin
        if (other != slot && waiting[other] && !older_q[slot][other]) begin
          victim[slot] = 1'b0;
        end
      end
    end
    victim_found = 1'b0;
    victim_slot  = '0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (victim[slot] && !victim_found) begin
        victim_found = 1'b1;
        victim_slot  = FrameIdWidth'(slot);
      end
    end
  end

  // Decide the frame-start, a waiting frame gives way only when no slot is free
  assign take_frame = start_s1 && (free_found || victim_found);
  assign take_slot = free_found ? free_slot : victim_slot;
  assign abort_waiting = start_s1 && !free_found && victim_found;
  assign commit_take = take_frame && commit_pending_s1 && commit_valid_s1;
  assign start_profile = commit_take ? profile_s1 : kept_q;

  // Abort the frame in post-processing on the host command, including a
  // frame whose Doppler pass starts in this cycle
  always_comb begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      in_post[slot] = phase_q[slot] inside {FrameDoppler, FrameDetect, FrameAngle} ||
          (doppler_start && post_frames_advance_slot == FrameIdWidth'(slot));
      post_abort[slot] = host_seq_abort_post && in_post[slot] && !aborted_q[slot];
    end
    post_abort_found  = 1'b0;
    post_abort_number = '0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (post_abort[slot]) begin
        post_abort_found  = 1'b1;
        post_abort_number = number_q[slot];
      end
    end
  end

  // Report one abort per cycle. An abort by the command that meets a
  // frame-start abort is reported in a later cycle, so the counter sees both.
  assign report_post = post_abort_found || report_held_q;
  assign report_post_number = report_held_q ? report_number_q : post_abort_number;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_held_q <= 1'b0;
      report_number_q <= '0;
      aborted_number_q <= '0;
    end else begin
      report_held_q <= report_post && abort_waiting;
      if (report_post && abort_waiting && !report_held_q) begin
        report_number_q <= post_abort_number;
      end
      if (abort_waiting) begin
        aborted_number_q <= number_q[victim_slot];
      end else if (report_post) begin
        aborted_number_q <= report_post_number;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_host_commit_taken <= 1'b0;
      seq_host_commit_refused <= 1'b0;
      frames_host_aborted <= 1'b0;
      frames_host_done <= 1'b0;
    end else begin
      seq_host_commit_taken <= commit_take;
      seq_host_commit_refused <= take_frame && commit_pending_s1 && !commit_valid_s1;
      frames_host_aborted <= abort_waiting || report_post;
      frames_host_done <= retire_done || post_frames_finish;
    end
  end

  // Keep every profile a frame takes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= ResetProfile;
    end else if (take_frame) begin
      kept_q <= start_profile;
    end
  end

  // Number every frame-start, taken or not
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      number_next_q <= '0;
      number_last_q <= '0;
    end else if (start_s1) begin
      number_next_q <= number_next_q + 1'b1;
      number_last_q <= number_next_q;
    end
  end

  // Alternate the list base at every Doppler start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_next_q <= 1'b0;
      list_q <= '0;
    end else if (doppler_start) begin
      list_next_q <= !list_next_q;
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        if (post_frames_advance_slot == FrameIdWidth'(slot)) begin
          list_q[slot] <= list_next_q;
        end
      end
    end
  end

  // Hold a frame end that meets the decision of its frame-start. The ingest
  // cuts a frame one cycle after its frame-start at the earliest, so such an
  // end belongs to the frame decided now and acts on its slot a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_held_q <= 1'b0;
    end else begin
      end_held_q <= ing_seq_frame_end && start_s1;
    end
  end

  assign frame_end = (ing_seq_frame_end && !start_s1) || end_held_q;

  // Track the frame in range processing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_open_q <= 1'b0;
      range_slot_q <= '0;
    end else if (start_s1) begin
      range_open_q <= take_frame;
      range_slot_q <= take_slot;
    end else if (frame_end) begin
      range_open_q <= 1'b0;
    end
  end

  // Move the slots through their phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= {NumFrameSlots{FrameIdle}};
      end_seen_q <= '0;
      aborted_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        if (frame_end && range_open_q && range_slot_q == FrameIdWidth'(slot)) begin
          end_seen_q[slot] <= 1'b1;
        end
        if (post_abort[slot]) begin
          aborted_q[slot] <= 1'b1;
        end
        if (retire_found && retire_slot == FrameIdWidth'(slot)) begin
          if (desc_q[slot].post_enable) begin
            phase_q[slot] <= FrameWaitPost;
          end else begin
            phase_q[slot] <= FrameIdle;
          end
        end
        if (post_frames_advance && post_frames_advance_slot == FrameIdWidth'(slot)) begin
          phase_q[slot] <= post_frames_advance_phase;
        end
        if (post_frames_finish && post_frames_finish_slot == FrameIdWidth'(slot)) begin
          phase_q[slot] <= FrameIdle;
        end
        if (take_frame && take_slot == FrameIdWidth'(slot)) begin
          phase_q[slot] <= FrameRange;
          end_seen_q[slot] <= 1'b0;
          aborted_q[slot] <= 1'b0;
        end
      end
    end
  end

  // Load a slot at its frame-start
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (take_frame && take_slot == FrameIdWidth'(slot)) begin
        desc_q[slot]   <= start_profile;
        number_q[slot] <= number_next_q;
      end
    end
  end

  // Order the slots by age, a new frame is younger than every other
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (take_frame) begin
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        if (take_slot == FrameIdWidth'(slot)) begin
          older_q[slot] <= '0;
        end else begin
          older_q[slot][take_slot] <= 1'b1;
        end
      end
    end
  end

  // Count the transforms of stored chirps that have not finished. The ingest
  // offers R jobs per stored chirp, and counting them at the store rather than
  // at the job handshake keeps a frame live while its last half waits to close.
  // Doppler transforms count from the cycle after an input engine takes them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        logic [FinishCountWidth-1:0] finished;
        logic [IssueCountWidth-1:0] issued;
        logic [RxCountWidth-1:0] stored;
        finished = '0;
        for (int unsigned source = 0; source < NumFinish; source++) begin
          finished = finished + FinishCountWidth'(finish_frames_valid[source] &&
                                                  finish_frames_frame[source] ==
                                                  FrameIdWidth'(slot));
        end
        issued = '0;
        for (int unsigned source = 0; source < NumIssue; source++) begin
          issued = issued + IssueCountWidth'(issue_frames_valid[source] &&
                                             issue_frames_frame[source] == FrameIdWidth'(slot));
        end
        stored = (ing_seq_chirp_stored && ing_seq_chirp_frame == FrameIdWidth'(slot)) ?
            desc_q[slot].rx_count : '0;
        outstanding_q[slot] <= outstanding_q[slot] + OutstandingWidth'(stored) +
            OutstandingWidth'(issued) - OutstandingWidth'(finished);
      end
    end
  end

  // Mark the banks that live frames and the kept profile still use
  always_comb begin
    bank_busy = '0;
    bank_busy[RangeWindowBusy+32'(kept_q.range_window_bank)] = 1'b1;
    bank_busy[DopplerWindowBusy+32'(kept_q.doppler_window_bank)] = 1'b1;
    bank_busy[CalibrationBusy+32'(kept_q.calibration_bank)] = 1'b1;
    bank_busy[ArrayMapBusy+32'(kept_q.array_map_bank)] = 1'b1;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      logic doppler_left;
      logic angle_left;
      // Keep the Doppler window of an aborted pass busy, the reader may still load it
      doppler_left = (desc_q[slot].post_enable && phase_q[slot] inside {FrameRange, FrameWaitPost}) ||
          phase_q[slot] == FrameDoppler;
      // Keep the angle tables of an aborted frame busy once its detection
      // pass has begun, because it still runs the angle pass to drop its records
      angle_left = live[slot] && desc_q[slot].post_enable && desc_q[slot].angle_enable &&
          (phase_q[slot] inside {FrameDetect, FrameAngle} ||
           (!aborted_q[slot] && phase_q[slot] inside {FrameRange, FrameWaitPost, FrameDoppler}));
      if (phase_q[slot] == FrameRange) begin
        bank_busy[RangeWindowBusy+32'(desc_q[slot].range_window_bank)] = 1'b1;
      end
      if (doppler_left) begin
        bank_busy[DopplerWindowBusy+32'(desc_q[slot].doppler_window_bank)] = 1'b1;
      end
      if (angle_left) begin
        bank_busy[CalibrationBusy+32'(desc_q[slot].calibration_bank)] = 1'b1;
        bank_busy[ArrayMapBusy+32'(desc_q[slot].array_map_bank)] = 1'b1;
      end
    end
  end

  // Summarize the slots for STATUS
  always_comb begin
    live_count   = '0;
    range_active = 1'b0;
    post_active  = 1'b0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      live_count = live_count + LiveWidth'(live[slot]);
      if (phase_q[slot] == FrameRange) begin
        range_active = 1'b1;
      end
      if (phase_q[slot] inside {FrameDoppler, FrameDetect, FrameAngle, FrameList}) begin
        post_active = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_host_bank_busy <= ResetBankBusy;
      seq_host_range_active <= 1'b0;
      seq_host_post_active <= 1'b0;
      seq_host_frames_live <= '0;
    end else begin
      seq_host_bank_busy <= bank_busy;
      seq_host_range_active <= range_active;
      seq_host_post_active <= post_active;
      seq_host_frames_live <= live_count;
    end
  end

  assign seq_host_frame_number = number_last_q;
  assign seq_host_aborted_frame = aborted_number_q;
  assign seq_ing_frame_valid = range_open_q;
  assign seq_ing_frame_slot = range_slot_q;
  assign seq_frames = desc_q;
  assign seq_frame_numbers = number_q;
  // Give every slot its own range cube
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_cube
    assign seq_frame_cubes[slot] = CubeWidth'(slot);
  end

  assign seq_frame_lists = list_q;
  assign frames_input_aborted = aborted_q;

  // Hand the slots to the post-processing control
  always_comb begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      frames_post_work_idle[slot] = outstanding_q[slot] == '0;
    end
  end

  assign frames_post_phase = phase_q;
  assign frames_post_aborted = aborted_q;
  assign frames_post_older = older_q;
  assign frames_post_pending = pending_s1;
  assign frames_post_take = take_frame;
  assign frames_post_take_slot = take_slot;
  assign frames_post_done_busy = retire_done;

endmodule
