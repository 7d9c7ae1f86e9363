// Ingest front-end control

module mrs_ingest_front #(
    parameter int unsigned NumLanes = mrs_pkg::NumLanes
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   fe_valid_s1,
    input  logic                                                   fe_frame_start_s1,
    input  logic                                                   fe_chirp_start_s1,
    input  logic                 [       mrs_pkg::TxSlotWidth-1:0] fe_tx_slot_s1,
    input  logic                                                   host_end_frame_s1,
    output logic                                                   ing_seq_frame_start,
    input  logic                                                   seq_ing_frame_valid,
    input  logic                 [      mrs_pkg::FrameIdWidth-1:0] seq_ing_frame_slot,
    input  mrs_pkg::frame_desc_t [     mrs_pkg::NumFrameSlots-1:0] seq_frames,
    output logic                                                   ing_seq_frame_end,
    output logic                 [mrs_pkg::ChirpPositionWidth-1:0] ing_seq_missing,
    output logic                                                   ing_seq_chirp_stored,
    output logic                 [      mrs_pkg::FrameIdWidth-1:0] ing_seq_chirp_frame,
    output logic                 [         mrs_pkg::LoopWidth-1:0] ing_seq_chirp_loop,
    output logic                 [       mrs_pkg::TxSlotWidth-1:0] ing_seq_chirp_tx,
    output logic                                                   front_lanes_sample_valid,
    output logic                                                   front_lanes_sample_first,
    output logic                                                   front_lanes_sample_last,
    output logic                                                   front_lanes_write_start,
    output mrs_pkg::size_code_t                                    front_lanes_log_size,
    output logic                 [                   NumLanes-1:0] front_lanes_lane_mask,
    output logic                                                   front_lanes_dc_enable,
    output logic                                                   front_blank_half,
    output logic                 [    mrs_pkg::ChirpSlotWidth-1:0] front_blank_slot,
    output logic                 [     mrs_pkg::LogMaxFftSize-1:0] front_blank_index,
    output logic                 [                            4:0] front_blank_lane_count,
    output logic                 [      mrs_pkg::FrameIdWidth-1:0] front_blank_frame,
    output logic                                                   front_blank_window_enable,
    output logic                                                   front_blank_window_bank,
    output logic                                                   front_blank_enable,
    output logic                 [                           15:0] front_blank_threshold,
    input  mrs_pkg::half_state_t [                            1:0] jobs_front_state,
    output logic                                                   front_jobs_acquire,
    output logic                                                   front_jobs_acquire_half,
    output logic                 [      mrs_pkg::FrameIdWidth-1:0] front_jobs_acquire_frame,
    output mrs_pkg::size_code_t                                    front_jobs_acquire_log_size,
    output logic                 [                            4:0] front_jobs_acquire_lane_count,
    output logic                                                   front_jobs_record,
    output logic                                                   front_jobs_record_half,
    output logic                 [    mrs_pkg::ChirpSlotWidth-1:0] front_jobs_record_index,
    output logic                 [    mrs_pkg::ChirpSlotWidth-1:0] front_jobs_record_slot,
    output logic                 [       mrs_pkg::TxSlotWidth-1:0] front_jobs_record_tx,
    output logic                 [         mrs_pkg::LoopWidth-1:0] front_jobs_record_loop,
    output logic                                                   front_jobs_close,
    output logic                                                   front_jobs_close_half,
    output logic                 [                           11:0] front_jobs_close_count,
    output logic                                                   front_event_stored,
    output logic                                                   front_event_dropped,
    output logic                 [                            4:0] front_event_cause,
    output logic                 [mrs_pkg::ChirpPositionWidth-1:0] front_event_missing,
    output logic                                                   front_event_extra_sample,
    output logic                                                   front_event_extra_chirp
);

  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::TxSlotWidth;
  import mrs_pkg::MaxTxSlots;
  import mrs_pkg::LoopWidth;
  import mrs_pkg::ChirpSlotWidth;
  import mrs_pkg::ChirpPositionWidth;
  import mrs_pkg::LogMaxFftSize;
  import mrs_pkg::MinValidSpacing;
  import mrs_pkg::frame_desc_t;
  import mrs_pkg::size_code_t;
  import mrs_pkg::HalfFree;

  localparam int unsigned IndexWidth = LogMaxFftSize;
  localparam int unsigned ThresholdWidth = 16;
  localparam int unsigned GroupWidth = 12;
  localparam int unsigned CountWidth = 12;
  localparam int unsigned LaneCountWidth = 5;
  localparam int unsigned GapWidth = 4;
  localparam int unsigned CauseWidth = 5;
  localparam logic [GapWidth-1:0] GapMax = GapWidth'(MinValidSpacing);

  // Descriptor taken this many cycles after the frame-start pulse leaves
  localparam logic [2:0] LatchDelay = 3'd5;

  // Cycles from the frame-start pulse to the first cycle the sequencer's
  // answer to it is seen here, and the ages of the frame-starts followed
  localparam int unsigned AnswerAge = 3;
  localparam int unsigned NumAges = AnswerAge + 1;

  // Drop causes, bit positions of DROP_CAUSE
  localparam int unsigned CauseNoBuffer = 0;
  localparam int unsigned CauseShort = 1;
  localparam int unsigned CauseTxSlot = 2;
  localparam int unsigned CauseSpacing = 3;
  localparam int unsigned CauseMissing = 4;

  // Frame and profile
  logic frame_active_q;
  logic frame_ready_q;
  logic [2:0] latch_wait_q;
  logic frame_valid_q;
  logic [FrameIdWidth-1:0] frame_slot_q;
  size_code_t log_size_q;
  logic [LaneCountWidth-1:0] lane_count_q;
  logic [NumLanes-1:0] lane_mask_q;
  logic [TxSlotWidth-1:0] tx_slots_q;
  logic ddm_enable_q;
  logic [ChirpPositionWidth-1:0] total_q;
  logic [IndexWidth-1:0] index_last_q;
  logic [GroupWidth-1:0] group_last_q;
  logic dc_enable_q;
  logic window_enable_q;
  logic window_bank_q;
  logic blank_enable_q;
  logic [ThresholdWidth-1:0] blank_threshold_q;
  // Only the range fields of the descriptor are read here
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LaneCountWidth-1:0] desc_lane_count;

  // Frames cut before their descriptor was latched
  logic [NumAges-1:0] start_age_q;
  logic [NumAges-1:0] early_cut_q;
  logic [AnswerAge-1:0] youngest;
  logic [AnswerAge-1:0] cut_mark;
  logic answer_seen;
  logic early_cut;
  logic [ChirpPositionWidth-1:0] early_total_q;
  logic [ChirpPositionWidth-1:0] early_missing;

  // Positions and groups
  logic [ChirpPositionWidth-1:0] position_q;
  logic [TxSlotWidth-1:0] tx_count_q;
  logic [LoopWidth-1:0] loop_q;
  logic [MaxTxSlots-1:0] loop_slots_q;
  logic [GroupWidth-1:0] group_position_q;
  logic group_has_half_q;
  logic group_half_q;
  logic last_half_q;
  logic [ChirpSlotWidth-1:0] slot_base_q;
  logic [CountWidth-1:0] stored_count_q;

  // Chirp in progress
  logic chirp_active_q;
  logic [CauseWidth-1:0] chirp_cause_q;
  logic [IndexWidth-1:0] chirp_index_q;
  logic [TxSlotWidth-1:0] chirp_tx_q;
  logic [LoopWidth-1:0] chirp_loop_q;
  logic [ChirpSlotWidth-1:0] chirp_slot_q;
  logic chirp_group_last_q;
  logic chirp_final_q;
  logic [GapWidth-1:0] gap_q;

  // Decisions of this cycle
  logic frame_cut;
  logic positions_left;
  logic chirp_take;
  logic [TxSlotWidth-1:0] chirp_tx_slot;
  logic [MaxTxSlots-1:0] slot_bit;
  logic slot_high;
  logic slot_repeat;
  logic chirp_short;
  logic sample_chirp;
  logic sample_valid;
  logic [IndexWidth-1:0] sample_index;
  logic sample_last;
  logic spacing_bad;
  logic next_half;
  logic group_close;
  logic frame_end;
  logic chirp_ending;
  logic chirp_stored;
  logic [CauseWidth-1:0] ending_cause;
  logic [CauseWidth-1:0] event_cause;
  logic [GroupWidth-1:0] group_position_take;
  logic group_has_half_take;
  logic [ChirpSlotWidth-1:0] slot_base_take;
  logic acquire;
  logic half_ok;
  logic take_half;
  logic [CauseWidth-1:0] take_cause;
  logic [CauseWidth-1:0] base_cause;
  logic [CauseWidth-1:0] cause_now;
  logic [ChirpPositionWidth-1:0] missing;

  // Read the descriptor of the new frame
  assign desc = seq_frames[seq_ing_frame_slot];
  always_comb begin
    desc_lane_count = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      desc_lane_count = desc_lane_count + LaneCountWidth'(desc.lane_mask[lane]);
    end
  end

  // Cut the frame on frame-start or END_FRAME
  assign frame_cut = frame_active_q && (fe_frame_start_s1 || host_end_frame_s1);
  assign positions_left = !frame_valid_q || (position_q != total_q);

  // Take a chirp-start as the next position, or count it as extra
  assign chirp_take = fe_chirp_start_s1 && frame_active_q && frame_ready_q &&
      !fe_frame_start_s1 && !host_end_frame_s1 && positions_left;
  assign chirp_short = chirp_active_q && (frame_cut || fe_chirp_start_s1);

  // Take every chirp of a DDM frame as slot 0, so each one is the next loop
  assign chirp_tx_slot = ddm_enable_q ? '0 : fe_tx_slot_s1;

  // Check the TX slot against T and the slots taken in this loop
  assign slot_bit = MaxTxSlots'(1) << chirp_tx_slot;
  assign slot_high = chirp_tx_slot >= tx_slots_q;
  assign slot_repeat = (loop_slots_q & slot_bit) != '0;

  // Place the valid in its chirp
  assign sample_chirp = chirp_take || (chirp_active_q && !chirp_short);
  assign sample_valid = fe_valid_s1 && sample_chirp;
  assign sample_index = chirp_take ? '0 : chirp_index_q;
  assign sample_last = sample_valid && (sample_index == index_last_q);
  assign spacing_bad = fe_valid_s1 && (gap_q < GapMax);

  // End the chirp, the group and the frame
  assign chirp_ending = chirp_short || sample_last;
  assign frame_end = frame_cut || (chirp_ending && chirp_final_q);
  assign group_close = frame_end || (chirp_ending && chirp_group_last_q);
  assign missing = frame_ready_q ? (frame_valid_q ? total_q - position_q : '0) :
      (answer_seen ? early_total_q : '0);

  // Start a new group after a close in the same cycle
  assign group_position_take = group_close ? '0 : group_position_q;
  assign group_has_half_take = group_close ? 1'b0 : group_has_half_q;
  assign slot_base_take = group_close ? '0 : slot_base_q;

  // Acquire the next half when the group has none yet
  assign next_half = !last_half_q;
  assign acquire = chirp_take && !group_has_half_take && frame_valid_q &&
      (jobs_front_state[next_half] == HalfFree);
  assign half_ok = group_has_half_take || acquire;
  assign take_half = group_has_half_take ? group_half_q : next_half;

  // Collect every cause that applies to the chirp
  always_comb begin
    take_cause = '0;
    take_cause[CauseNoBuffer] = !half_ok;
    take_cause[CauseTxSlot] = slot_high || slot_repeat;
    base_cause = chirp_take ? take_cause : chirp_cause_q;
    cause_now = base_cause;
    if (sample_valid && spacing_bad) begin
      cause_now[CauseSpacing] = 1'b1;
    end
  end

  always_comb begin
    ending_cause = '0;
    chirp_stored = 1'b0;
    if (chirp_short) begin
      ending_cause = chirp_cause_q;
      ending_cause[CauseShort] = 1'b1;
    end else if (sample_last) begin
      ending_cause = cause_now;
      chirp_stored = (cause_now == '0);
    end
  end

  // Follow the frame-starts until the sequencer's answer is seen
  always_comb begin
    for (int unsigned age = 0; age < AnswerAge; age++) begin
      youngest[age] = start_age_q[age];
      for (int unsigned younger = 0; younger < age; younger++) begin
        if (start_age_q[younger]) begin
          youngest[age] = 1'b0;
        end
      end
    end
  end

  assign answer_seen = (start_age_q[AnswerAge-1:0] == '0);
  assign early_cut = frame_cut && !frame_ready_q;
  assign cut_mark = (early_cut && !answer_seen) ? youngest : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_age_q <= '0;
      early_cut_q <= '0;
    end else begin
      start_age_q <= {start_age_q[NumAges-2:0], fe_frame_start_s1};
      early_cut_q <= {early_cut_q[NumAges-2:0] | cut_mark, 1'b0};
    end
  end

  // Take T x L of the new frame from the answer, 0 when it has no slot. No
  // chirp is taken before the latch, so a frame cut by then misses them all.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_total_q <= '0;
    end else if (start_age_q[AnswerAge-1]) begin
      early_total_q <= seq_ing_frame_valid ?
          ChirpPositionWidth'(desc.tx_slots) << desc.log_loops : '0;
    end
  end

  // Report the positions of a frame cut before the answer once it is seen.
  // No other frame can end with missing positions in that cycle.
  assign early_missing = early_cut_q[NumAges-1] ? early_total_q : '0;

  // Report missing positions with the outcome of the chirp that ended
  always_comb begin
    event_cause = (chirp_ending && !chirp_stored) ? ending_cause : '0;
    if ((frame_end && missing != '0) || early_missing != '0) begin
      event_cause[CauseMissing] = 1'b1;
    end
  end

  // Update the frame and its profile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_active_q <= 1'b0;
      frame_ready_q  <= 1'b0;
      latch_wait_q   <= '0;
    end else begin
      if (fe_frame_start_s1) begin
        frame_active_q <= 1'b1;
      end else if (frame_end) begin
        frame_active_q <= 1'b0;
      end
      if (fe_frame_start_s1) begin
        frame_ready_q <= 1'b0;
        latch_wait_q  <= LatchDelay;
      end else if (latch_wait_q != '0) begin
        latch_wait_q <= latch_wait_q - 1'b1;
        if (latch_wait_q == 3'd1) begin
          frame_ready_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_q <= 1'b0;
    end else if (latch_wait_q == 3'd1) begin
      frame_valid_q <= seq_ing_frame_valid;
    end
  end

  // Keep the profile of the last frame taken when this one has no slot, so
  // its chirps still end at their Nth valid and update the lane means
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_slot_q <= '0;
      log_size_q <= size_code_t'(LogMaxFftSize);
      lane_count_q <= '0;
      lane_mask_q <= '0;
      tx_slots_q <= '0;
      ddm_enable_q <= 1'b0;
      total_q <= '0;
      index_last_q <= '1;
      group_last_q <= '0;
      dc_enable_q <= 1'b0;
      window_enable_q <= 1'b0;
      window_bank_q <= 1'b0;
      blank_enable_q <= 1'b0;
      blank_threshold_q <= '0;
    end else if (latch_wait_q == 3'd1 && seq_ing_frame_valid) begin
      frame_slot_q <= seq_ing_frame_slot;
      log_size_q <= desc.range_size;
      lane_count_q <= desc_lane_count;
      lane_mask_q <= desc.lane_mask[NumLanes-1:0];
      tx_slots_q <= desc.tx_slots;
      ddm_enable_q <= desc.ddm.enable;
      total_q <= ChirpPositionWidth'(desc.tx_slots) << desc.log_loops;
      index_last_q <= IndexWidth'((1 << desc.range_size) - 1);
      group_last_q <= desc.group_chirps - 1'b1;
      dc_enable_q <= desc.dc_enable;
      window_enable_q <= desc.range_window_enable;
      window_bank_q <= desc.range_window_bank;
      blank_enable_q <= desc.blank_enable;
      blank_threshold_q <= desc.blank_threshold;
    end
  end

  // Count positions, TX slots and loops, and mark the slots of this loop.
  // Every chirp taken marks its slot, whatever its outcome, so a repeat is
  // dropped even when the first chirp of that slot was dropped too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      tx_count_q <= '0;
      loop_q <= '0;
      loop_slots_q <= '0;
    end else if (fe_frame_start_s1) begin
      position_q <= '0;
      tx_count_q <= '0;
      loop_q <= '0;
      loop_slots_q <= '0;
    end else if (chirp_take) begin
      position_q <= position_q + 1'b1;
      if (tx_count_q == tx_slots_q - 1'b1) begin
        tx_count_q <= '0;
        loop_q <= loop_q + 1'b1;
        loop_slots_q <= '0;
      end else begin
        tx_count_q <= tx_count_q + 1'b1;
        if (!slot_high) begin
          loop_slots_q <= loop_slots_q | slot_bit;
        end
      end
    end
  end

  // Track the group and its half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_position_q <= '0;
      group_has_half_q <= 1'b0;
      group_half_q <= 1'b0;
      last_half_q <= 1'b1;
      slot_base_q <= '0;
      stored_count_q <= '0;
    end else begin
      if (chirp_take) begin
        group_position_q <= group_position_take + 1'b1;
        group_has_half_q <= half_ok;
        group_half_q <= take_half;
        slot_base_q <= slot_base_take + ChirpSlotWidth'(lane_count_q);
      end else if (group_close) begin
        group_position_q <= '0;
        group_has_half_q <= 1'b0;
        slot_base_q <= '0;
      end
      if (acquire) begin
        last_half_q <= next_half;
      end
      if (group_close) begin
        stored_count_q <= '0;
      end else if (chirp_stored) begin
        stored_count_q <= stored_count_q + 1'b1;
      end
    end
  end

  // Track the chirp in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_active_q <= 1'b0;
      chirp_cause_q <= '0;
      chirp_index_q <= '0;
      chirp_tx_q <= '0;
      chirp_loop_q <= '0;
      chirp_slot_q <= '0;
      chirp_group_last_q <= 1'b0;
      chirp_final_q <= 1'b0;
    end else begin
      if (chirp_take) begin
        chirp_tx_q <= chirp_tx_slot;
        chirp_loop_q <= loop_q;
        chirp_slot_q <= slot_base_take;
        chirp_group_last_q <= (group_position_take == group_last_q);
        chirp_final_q <= frame_valid_q && (position_q == total_q - 1'b1);
        chirp_cause_q <= cause_now;
        chirp_index_q <= '0;
      end
      if (sample_valid) begin
        chirp_cause_q <= cause_now;
        chirp_index_q <= sample_index + 1'b1;
      end
      if (chirp_take) begin
        chirp_active_q <= 1'b1;
      end else if (chirp_ending) begin
        chirp_active_q <= 1'b0;
      end
    end
  end

  // Measure the gap since the last valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= GapMax;
    end else if (fe_valid_s1) begin
      gap_q <= GapWidth'(1);
    end else if (gap_q != GapMax) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Drive the lane datapath and the blanking look-ahead
  assign front_lanes_sample_valid = sample_valid;
  assign front_lanes_sample_first = (sample_index == '0);
  assign front_lanes_sample_last = sample_last;
  assign front_lanes_write_start = sample_valid && (cause_now == '0);
  assign front_lanes_log_size = log_size_q;
  assign front_lanes_lane_mask = lane_mask_q;
  assign front_lanes_dc_enable = dc_enable_q;
  assign front_blank_half = chirp_take ? take_half : group_half_q;
  assign front_blank_slot = chirp_take ? slot_base_take : chirp_slot_q;
  assign front_blank_index = sample_index;
  assign front_blank_lane_count = lane_count_q;
  assign front_blank_frame = frame_slot_q;
  assign front_blank_window_enable = window_enable_q;
  assign front_blank_window_bank = window_bank_q;
  assign front_blank_enable = blank_enable_q;
  assign front_blank_threshold = blank_threshold_q;

  // Drive the half and record updates
  assign front_jobs_acquire = acquire;
  assign front_jobs_acquire_half = next_half;
  assign front_jobs_acquire_frame = frame_slot_q;
  assign front_jobs_acquire_log_size = log_size_q;
  assign front_jobs_acquire_lane_count = lane_count_q;
  assign front_jobs_record = chirp_stored;
  assign front_jobs_record_half = group_half_q;
  assign front_jobs_record_index = ChirpSlotWidth'(stored_count_q);
  assign front_jobs_record_slot = chirp_slot_q;
  assign front_jobs_record_tx = chirp_tx_q;
  assign front_jobs_record_loop = chirp_loop_q;
  assign front_jobs_close = group_close && group_has_half_q;
  assign front_jobs_close_half = group_half_q;
  assign front_jobs_close_count = stored_count_q + CountWidth'(chirp_stored);

  // Register the sequencer pulses and the counter events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_seq_frame_start <= 1'b0;
      ing_seq_frame_end <= 1'b0;
      ing_seq_missing <= '0;
      ing_seq_chirp_stored <= 1'b0;
      ing_seq_chirp_frame <= '0;
      ing_seq_chirp_loop <= '0;
      ing_seq_chirp_tx <= '0;
      front_event_stored <= 1'b0;
      front_event_dropped <= 1'b0;
      front_event_cause <= '0;
      front_event_missing <= '0;
      front_event_extra_sample <= 1'b0;
      front_event_extra_chirp <= 1'b0;
    end else begin
      ing_seq_frame_start <= fe_frame_start_s1;
      ing_seq_frame_end <= frame_end;
      ing_seq_missing <= frame_end ? missing : '0;
      ing_seq_chirp_stored <= chirp_stored;
      if (chirp_stored) begin
        ing_seq_chirp_frame <= frame_slot_q;
        ing_seq_chirp_loop <= chirp_loop_q;
        ing_seq_chirp_tx <= chirp_tx_q;
      end
      front_event_stored <= chirp_stored;
      front_event_dropped <= chirp_ending && !chirp_stored;
      front_event_cause <= event_cause;
      front_event_missing <= early_cut_q[NumAges-1] ? early_missing : (frame_end ? missing : '0);
      front_event_extra_sample <= fe_valid_s1 && !sample_chirp;
      front_event_extra_chirp <= fe_chirp_start_s1 && !chirp_take;
    end
  end

endmodule
