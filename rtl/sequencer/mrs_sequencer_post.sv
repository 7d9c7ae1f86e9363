// Post-processing phases and list header

module mrs_sequencer_post
  import mrs_pkg::*;
#(
    parameter int unsigned NumPipelines = 2
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  frame_phase_t [          NumFrameSlots-1:0]                    frames_post_phase,
    input  logic         [          NumFrameSlots-1:0]                    frames_post_aborted,
    input  logic         [          NumFrameSlots-1:0][NumFrameSlots-1:0] frames_post_older,
    input  logic         [          NumFrameSlots-1:0]                    frames_post_work_idle,
    input  logic         [          NumFrameSlots-1:0]                    frames_post_pending,
    input  logic                                                          frames_post_take,
    input  logic         [           FrameIdWidth-1:0]                    frames_post_take_slot,
    input  logic                                                          frames_post_done_busy,
    output logic                                                          post_frames_advance,
    output logic         [           FrameIdWidth-1:0]                    post_frames_advance_slot,
    output frame_phase_t                                                  post_frames_advance_phase,
    output logic                                                          post_frames_finish,
    output logic         [           FrameIdWidth-1:0]                    post_frames_finish_slot,
    // Only the chirp count, map size, mode, pass enables and number of a frame are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_desc_t  [          NumFrameSlots-1:0]                    seq_frames,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [          NumFrameSlots-1:0][             31:0] seq_frame_numbers,
    input  logic                                                          ing_seq_chirp_stored,
    input  logic         [           FrameIdWidth-1:0]                    ing_seq_chirp_frame,
    input  logic                                                          ing_seq_ecc_double,
    input  logic         [           FrameIdWidth-1:0]                    ing_seq_ecc_frame,
    input  logic         [      ChirpBlankedWidth-1:0]                    ing_seq_blanked,
    input  logic         [           FrameIdWidth-1:0]                    ing_seq_blanked_frame,
    input  logic         [           NumPipelines-1:0]                    route_post_ecc,
    input  logic         [           NumPipelines-1:0][ FrameIdWidth-1:0] route_post_ecc_frame,
    input  logic         [           NumPipelines-1:0]                    route_post_overflow,
    input  logic         [           NumPipelines-1:0][ FrameIdWidth-1:0] route_post_overflow_frame,
    input  logic                                                          cw_seq_error_valid,
    input  logic         [           FrameIdWidth-1:0]                    cw_seq_error_frame,
    input  logic                                                          dr_seq_error_valid,
    input  logic         [           FrameIdWidth-1:0]                    dr_seq_error_frame,
    output logic                                                          seq_dr_open,
    output logic         [           FrameIdWidth-1:0]                    seq_dr_open_frame,
    output logic                                                          seq_dr_start,
    output logic         [           FrameIdWidth-1:0]                    seq_dr_frame,
    output logic                                                          seq_dr_abort,
    input  logic                                                          dr_seq_done,
    input  logic         [           NumPipelines-1:0]                    nci_seq_map_writes,
    output logic         [           FrameIdWidth-1:0]                    seq_nci_frame,
    output logic                                                          seq_cfar_start,
    output logic         [           FrameIdWidth-1:0]                    seq_cfar_frame,
    input  logic                                                          cfar_seq_done,
    output logic         [           FrameIdWidth-1:0]                    seq_pk_frame,
    input  logic                                                          pk_seq_done,
    input  logic         [$clog2(MaxDetections+1)-1:0]                    pk_seq_count,
    input  logic         [                       31:0]                    pk_seq_overflow,
    output logic                                                          seq_ang_start,
    output logic         [           FrameIdWidth-1:0]                    seq_ang_frame,
    output logic                                                          seq_ang_abort,
    input  logic                                                          ang_seq_done,
    output logic                                                          seq_cw_header_valid,
    input  logic                                                          cw_seq_header_ready,
    output logic         [           AxiDataWidth-1:0]                    seq_cw_header,
    output logic         [           FrameIdWidth-1:0]                    seq_cw_header_frame,
    input  logic                                                          cw_seq_header_done,
    input  logic         [           FrameIdWidth-1:0]                    cw_seq_header_done_frame,
    output logic                                                          post_host_list_overflow
);

  localparam int unsigned NumberWidth = 32;
  localparam int unsigned CountWidth = $clog2(MaxDetections + 1);
  localparam int unsigned MapCountWidth = $clog2(MapCells + 1);
  localparam int unsigned MapWritesWidth = $clog2(NumPipelines + 1);

  // Cycles after the last Doppler transform leaves its router in which the
  // NCI can still write the map. An aborted pass has no write count to wait
  // for, so every pass waits this long before the map is handed on.
  localparam int unsigned MapDrainCycles = 16;
  localparam int unsigned DrainWidth = $clog2(MapDrainCycles + 1);

  // List header beat
  localparam int unsigned HeaderPadWidth = 96;
  localparam int unsigned FlagPadWidth = 6;
  localparam int unsigned CountPadWidth = 3;

  typedef struct packed {
    logic [HeaderPadWidth-1:0] zero;
    logic [NumberWidth-1:0] blanked_count;
    logic [NumberWidth-1:0] beyond;
    logic [NumberWidth-1:0] missing;
    logic [FlagPadWidth-1:0] reserved_flags;
    logic [FrameIdWidth-1:0] slot;
    logic blanked;
    logic fft_overflow;
    logic chirps_missing;
    logic ecc_double;
    logic read_error;
    logic write_error;
    logic aborted;
    logic list_overflow;
    logic [CountPadWidth-1:0] reserved_count;
    logic [CountWidth-1:0] count;
    logic [NumberWidth-1:0] number;
  } list_header_t;

  // Frame records, cleared when a frame takes the slot
  logic [NumFrameSlots-1:0] write_error_q;
  logic [NumFrameSlots-1:0] read_error_q;
  logic [NumFrameSlots-1:0] ecc_error_q;
  logic [NumFrameSlots-1:0] overflow_q;
  logic [NumFrameSlots-1:0][ChirpPositionWidth-1:0] missing_q;
  logic [NumFrameSlots-1:0][CountWidth-1:0] count_q;
  logic [NumFrameSlots-1:0][NumberWidth-1:0] beyond_q;
  logic [NumFrameSlots-1:0][NumberWidth-1:0] blanked_q;
  logic blanked_s1;
  logic [ChirpBlankedWidth-1:0] blanked_count_s1;
  logic [FrameIdWidth-1:0] blanked_frame_s1;
  logic [NumFrameSlots-1:0] header_sent_q;
  logic [NumFrameSlots-1:0] header_done_q;
  logic take_s1;
  logic [FrameIdWidth-1:0] take_slot_s1;

  // Pass of the frame in post-processing
  logic [FrameIdWidth-1:0] post_slot_q;
  logic dr_start_q;
  logic dr_abort_q;
  logic dr_done_seen_q;
  logic [MapCountWidth-1:0] map_count_q;
  logic [MapCountWidth-1:0] map_target_q;
  logic [3:0] post_log_fold;
  logic [DrainWidth-1:0] drain_q;
  logic cfar_start_q;
  logic cfar_done_seen_q;
  logic pk_done_seen_q;
  logic ang_start_q;
  logic ang_done_seen_q;
  logic list_overflow_q;

  // Header stream
  logic header_valid_q;
  list_header_t header_q;
  logic [FrameIdWidth-1:0] header_frame_q;

  logic post_busy;
  logic [NumFrameSlots-1:0] waiting;
  logic [NumFrameSlots-1:0] next_waiting;
  logic start_found;
  logic [FrameIdWidth-1:0] start_slot;
  logic start_post;
  logic doppler_ready;
  logic doppler_done;
  logic detect_done;
  logic angle_wanted;
  logic angle_ready;
  logic angle_done;
  logic [MapWritesWidth-1:0] map_writes;
  logic [NumFrameSlots-1:0] header_wanted;
  logic header_found;
  logic [FrameIdWidth-1:0] header_slot;
  logic header_load;
  list_header_t header_next;
  logic [NumFrameSlots-1:0] list_ended;
  logic finish_found;
  logic [FrameIdWidth-1:0] finish_slot;

  // Find the oldest frame waiting for post-processing. A frame writing its
  // header still holds post-processing, so that a frame-start never finds two
  // slots in post-processing and refuses a frame while range load is low.
  always_comb begin
    post_busy = 1'b0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      waiting[slot] = frames_post_phase[slot] == FrameWaitPost;
      if (frames_post_phase[slot] inside {FrameDoppler, FrameDetect, FrameAngle, FrameList}) begin
        post_busy = 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      next_waiting[slot] = waiting[slot];
      for (int unsigned other = 0; other < NumFrameSlots; other++) begin
        if (other != slot && waiting[other] && !frames_post_older[slot][other]) begin
          next_waiting[slot] = 1'b0;
        end
      end
    end
    start_found = 1'b0;
    start_slot  = '0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (next_waiting[slot] && !start_found) begin
        start_found = 1'b1;
        start_slot  = FrameIdWidth'(slot);
      end
    end
  end

  // Start it once the map is free
  assign start_post = !post_busy && start_found;

  // End the Doppler pass when every transform, map cell and write is done
  assign doppler_ready = frames_post_phase[post_slot_q] == FrameDoppler && dr_done_seen_q &&
      frames_post_work_idle[post_slot_q] && !frames_post_pending[post_slot_q] &&
      (frames_post_aborted[post_slot_q] || map_count_q == map_target_q);
  assign doppler_done = doppler_ready && drain_q == DrainWidth'(MapDrainCycles);

  // Start the angle pass with the CFAR pass, so the angle unit sees the peak
  // grouping's end of list even when the list is empty. The frame leaves
  // detection when the CFAR has ended and its range-Doppler writes are
  // answered, because the peak grouping holds its records until the angle
  // unit takes them. An aborted frame still runs the pass, so the angle unit
  // drops those records.
  assign angle_wanted = seq_frames[post_slot_q].post_enable && seq_frames[post_slot_q].angle_enable;
  assign angle_ready = cfar_done_seen_q && !frames_post_pending[post_slot_q];

  // End the detection pass when both units report and every write of the frame
  // is answered, so the next Doppler pass owns every later write. With the
  // angle pass it ends when that pass may start.
  assign detect_done = frames_post_phase[post_slot_q] == FrameDetect &&
      (angle_wanted ? angle_ready :
                      cfar_done_seen_q && pk_done_seen_q && !frames_post_pending[post_slot_q]);

  // End the angle pass when the angle unit and the peak grouping are done and
  // every angle transform has left its router
  assign angle_done = frames_post_phase[post_slot_q] == FrameAngle && ang_done_seen_q &&
      pk_done_seen_q && frames_post_work_idle[post_slot_q];

  // Move one slot to its next phase, the four cases never meet
  always_comb begin
    post_frames_advance = 1'b0;
    post_frames_advance_slot = post_slot_q;
    post_frames_advance_phase = FrameList;
    if (start_post) begin
      post_frames_advance = 1'b1;
      post_frames_advance_slot = start_slot;
      post_frames_advance_phase = FrameDoppler;
    end else if (doppler_done) begin
      post_frames_advance = 1'b1;
      post_frames_advance_phase = frames_post_aborted[post_slot_q] ? FrameList : FrameDetect;
    end else if (detect_done) begin
      post_frames_advance = 1'b1;
      post_frames_advance_phase = angle_wanted ? FrameAngle : FrameList;
    end else if (angle_done) begin
      post_frames_advance = 1'b1;
    end
  end

  // Add up the map writes of both pipelines
  always_comb begin
    map_writes = '0;
    for (int unsigned pipe = 0; pipe < NumPipelines; pipe++) begin
      map_writes = map_writes + MapWritesWidth'(nci_seq_map_writes[pipe]);
    end
  end

  // Track the pass of the frame in post-processing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_slot_q <= '0;
      dr_start_q <= 1'b0;
      dr_done_seen_q <= 1'b0;
      map_count_q <= '0;
      drain_q <= '0;
      cfar_start_q <= 1'b0;
      cfar_done_seen_q <= 1'b0;
      pk_done_seen_q <= 1'b0;
      ang_start_q <= 1'b0;
      ang_done_seen_q <= 1'b0;
    end else begin
      dr_start_q   <= start_post;
      cfar_start_q <= doppler_done && !frames_post_aborted[post_slot_q];
      ang_start_q  <= doppler_done && !frames_post_aborted[post_slot_q] && angle_wanted;
      if (start_post) begin
        post_slot_q <= start_slot;
        dr_done_seen_q <= 1'b0;
        map_count_q <= '0;
        cfar_done_seen_q <= 1'b0;
        pk_done_seen_q <= 1'b0;
        ang_done_seen_q <= 1'b0;
      end else begin
        if (dr_seq_done) begin
          dr_done_seen_q <= 1'b1;
        end
        if (map_writes != '0) begin
          map_count_q <= map_count_q + MapCountWidth'(map_writes);
        end
        if (cfar_seq_done) begin
          cfar_done_seen_q <= 1'b1;
        end
        if (pk_seq_done) begin
          pk_done_seen_q <= 1'b1;
        end
        if (ang_seq_done) begin
          ang_done_seen_q <= 1'b1;
        end
      end
      if (!doppler_ready) begin
        drain_q <= '0;
      end else if (drain_q != DrainWidth'(MapDrainCycles)) begin
        drain_q <= drain_q + 1'b1;
      end
    end
  end

  // Tell the reader that the frame in its Doppler pass was aborted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_abort_q <= 1'b0;
    end else begin
      dr_abort_q <= frames_post_phase[post_slot_q] == FrameDoppler && frames_post_aborted[post_slot_q];
    end
  end

  // Expect K x L map cells, K x L / M in a DDM frame. The target follows the
  // registered slot, whose descriptor holds through the pass, and is read
  // only after the reader reports its end.
  assign post_log_fold = seq_frames[post_slot_q].ddm.enable ?
      seq_frames[post_slot_q].log_loops - 4'(seq_frames[post_slot_q].ddm.log_bands) :
      seq_frames[post_slot_q].log_loops;

  always_ff @(posedge clk) begin
    map_target_q <= MapCountWidth'(seq_frames[post_slot_q].bin_count) << post_log_fold;
  end

  // Keep the peak results of the frame
  always_ff @(posedge clk) begin
    if (pk_seq_done) begin
      count_q[post_slot_q]  <= pk_seq_count;
      beyond_q[post_slot_q] <= pk_seq_overflow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_overflow_q <= 1'b0;
    end else begin
      list_overflow_q <= pk_seq_done && pk_seq_overflow != '0 && !frames_post_aborted[post_slot_q];
    end
  end

  // Clear the chirp map of a new frame one cycle after it takes its slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s1 <= 1'b0;
    end else begin
      take_s1 <= frames_post_take;
    end
  end

  always_ff @(posedge clk) begin
    if (frames_post_take) begin
      take_slot_s1 <= frames_post_take_slot;
    end
  end

  // Count the chirp positions that are not stored, from T x L down
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (take_s1 && take_slot_s1 == FrameIdWidth'(slot)) begin
        missing_q[slot] <= ChirpPositionWidth'(seq_frames[slot].tx_slots) <<
            seq_frames[slot].log_loops;
      end else if (ing_seq_chirp_stored && ing_seq_chirp_frame == FrameIdWidth'(slot)) begin
        missing_q[slot] <= missing_q[slot] - 1'b1;
      end
    end
  end

  // Register the blanking counts of the ingest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blanked_s1 <= 1'b0;
    end else begin
      blanked_s1 <= ing_seq_blanked != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_seq_blanked != '0) begin
      blanked_count_s1 <= ing_seq_blanked;
      blanked_frame_s1 <= ing_seq_blanked_frame;
    end
  end

  // Count the blanked lane samples of every frame, saturating at all ones
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      logic [NumberWidth:0] sum;
      sum = {1'b0, blanked_q[slot]} + (NumberWidth + 1)'(blanked_count_s1);
      if (frames_post_take && frames_post_take_slot == FrameIdWidth'(slot)) begin
        blanked_q[slot] <= '0;
      end else if (blanked_s1 && blanked_frame_s1 == FrameIdWidth'(slot)) begin
        blanked_q[slot] <= sum[NumberWidth] ? '1 : sum[NumberWidth-1:0];
      end
    end
  end

  // Record the errors of every frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_error_q <= '0;
      read_error_q  <= '0;
      ecc_error_q   <= '0;
      overflow_q    <= '0;
      header_sent_q <= '0;
      header_done_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        if (frames_post_take && frames_post_take_slot == FrameIdWidth'(slot)) begin
          write_error_q[slot] <= 1'b0;
          read_error_q[slot]  <= 1'b0;
          ecc_error_q[slot]   <= 1'b0;
          overflow_q[slot]    <= 1'b0;
          header_sent_q[slot] <= 1'b0;
          header_done_q[slot] <= 1'b0;
        end else begin
          if (cw_seq_error_valid && cw_seq_error_frame == FrameIdWidth'(slot)) begin
            write_error_q[slot] <= 1'b1;
          end
          if (dr_seq_error_valid && dr_seq_error_frame == FrameIdWidth'(slot)) begin
            read_error_q[slot] <= 1'b1;
          end
          if (ing_seq_ecc_double && ing_seq_ecc_frame == FrameIdWidth'(slot)) begin
            ecc_error_q[slot] <= 1'b1;
          end
          for (int unsigned pipe = 0; pipe < NumPipelines; pipe++) begin
            if (route_post_ecc[pipe] && route_post_ecc_frame[pipe] == FrameIdWidth'(slot)) begin
              ecc_error_q[slot] <= 1'b1;
            end
            if (route_post_overflow[pipe] &&
                route_post_overflow_frame[pipe] == FrameIdWidth'(slot)) begin
              overflow_q[slot] <= 1'b1;
            end
          end
          if (header_load && header_slot == FrameIdWidth'(slot)) begin
            header_sent_q[slot] <= 1'b1;
          end
          if (cw_seq_header_done && cw_seq_header_done_frame == FrameIdWidth'(slot)) begin
            header_done_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  // Pick a listed frame whose writes have all been answered, so the header
  // carries every write error of its records
  always_comb begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      header_wanted[slot] = frames_post_phase[slot] == FrameList && !header_sent_q[slot] &&
          !frames_post_pending[slot];
    end
    header_found = 1'b0;
    header_slot  = '0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (header_wanted[slot] && !header_found) begin
        header_found = 1'b1;
        header_slot  = FrameIdWidth'(slot);
      end
    end
  end

  assign header_load = header_found && !header_valid_q;

  // Build the header, an aborted frame reports no detections
  always_comb begin
    logic aborted;
    aborted = frames_post_aborted[header_slot];
    header_next = '0;
    header_next.number = seq_frame_numbers[header_slot];
    header_next.slot = header_slot;
    header_next.aborted = aborted;
    header_next.write_error = write_error_q[header_slot];
    header_next.read_error = read_error_q[header_slot];
    header_next.ecc_double = ecc_error_q[header_slot];
    header_next.fft_overflow = overflow_q[header_slot];
    header_next.missing = NumberWidth'(missing_q[header_slot]);
    header_next.chirps_missing = missing_q[header_slot] != '0;
    header_next.blanked_count = blanked_q[header_slot];
    header_next.blanked = blanked_q[header_slot] != '0;
    if (!aborted) begin
      header_next.count = count_q[header_slot];
      header_next.beyond = beyond_q[header_slot];
      header_next.list_overflow = beyond_q[header_slot] != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_q <= 1'b0;
    end else if (header_load) begin
      header_valid_q <= 1'b1;
    end else if (cw_seq_header_ready) begin
      header_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (header_load) begin
      header_q <= header_next;
      header_frame_q <= header_slot;
    end
  end

  // Free a slot once its header is answered, one per cycle and never in the
  // cycle where a range-only frame reports its own end
  always_comb begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      list_ended[slot] = frames_post_phase[slot] == FrameList && header_done_q[slot] &&
          !frames_post_pending[slot];
    end
    finish_found = 1'b0;
    finish_slot  = '0;
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      if (list_ended[slot] && !finish_found) begin
        finish_found = 1'b1;
        finish_slot  = FrameIdWidth'(slot);
      end
    end
  end

  assign post_frames_finish = finish_found && !frames_post_done_busy;
  assign post_frames_finish_slot = finish_slot;

  assign seq_dr_open = take_s1;
  assign seq_dr_open_frame = take_slot_s1;
  assign seq_dr_start = dr_start_q;
  assign seq_dr_frame = post_slot_q;
  assign seq_dr_abort = dr_abort_q;
  assign seq_nci_frame = post_slot_q;
  assign seq_cfar_start = cfar_start_q;
  assign seq_cfar_frame = post_slot_q;
  assign seq_pk_frame = post_slot_q;
  assign seq_ang_start = ang_start_q;
  assign seq_ang_frame = post_slot_q;
  assign seq_ang_abort = frames_post_phase[post_slot_q] == FrameAngle &&
      frames_post_aborted[post_slot_q];
  assign seq_cw_header_valid = header_valid_q;
  assign seq_cw_header = header_q;
  assign seq_cw_header_frame = header_frame_q;
  assign post_host_list_overflow = list_overflow_q;

endmodule
