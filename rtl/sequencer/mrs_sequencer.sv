// Frame sequencer and pipeline input mux

module mrs_sequencer
  import mrs_pkg::*;
#(
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned AngleLogMaxAzimuth = LogMaxAzimuthSize
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  frame_desc_t                                     host_seq_profile,
    input  logic                                            host_seq_commit_pending,
    input  logic                                            host_seq_profile_valid,
    input  logic                                            host_seq_abort_post,
    output logic                                            seq_host_commit_taken,
    output logic                                            seq_host_commit_refused,
    output logic        [                       15:0]       seq_host_bank_busy,
    output logic        [                       31:0]       seq_host_frame_number,
    output logic        [                       31:0]       seq_host_aborted_frame,
    output logic                                            seq_host_range_active,
    output logic                                            seq_host_post_active,
    output logic        [                        1:0]       seq_host_frames_live,
    output host_event_t                                     seq_host_event,
    input  logic                                            ing_seq_frame_start,
    output logic                                            seq_ing_frame_valid,
    output logic        [           FrameIdWidth-1:0]       seq_ing_frame_slot,
    input  logic                                            ing_seq_frame_end,
    input  logic        [     ChirpPositionWidth-1:0]       ing_seq_missing,
    input  logic                                            ing_seq_chirp_stored,
    input  logic        [           FrameIdWidth-1:0]       ing_seq_chirp_frame,
    input  logic        [              LoopWidth-1:0]       ing_seq_chirp_loop,
    input  logic        [            TxSlotWidth-1:0]       ing_seq_chirp_tx,
    input  logic                                            ing_seq_ecc_double,
    input  logic        [           FrameIdWidth-1:0]       ing_seq_ecc_frame,
    input  logic        [      ChirpBlankedWidth-1:0]       ing_seq_blanked,
    input  logic        [           FrameIdWidth-1:0]       ing_seq_blanked_frame,
    input  logic                                            ing_seq_job_valid,
    input  range_job_t                                      ing_seq_job,
    output logic                                            seq_ing_job_ready,
    output logic                                            seq_ing_read0_valid,
    output logic                                            seq_ing_read0_half,
    output logic        [         ChirpSlotWidth-1:0]       seq_ing_read0_slot,
    input  logic                                            ing_seq_read0_ready,
    input  logic                                            ing_seq_data0_valid,
    input  sample_t                                         ing_seq_data0,
    input  logic                                            ing_seq_data0_last,
    output logic                                            seq_ing_data0_ready,
    output logic                                            seq_ing_read1_valid,
    output logic                                            seq_ing_read1_half,
    output logic        [         ChirpSlotWidth-1:0]       seq_ing_read1_slot,
    input  logic                                            ing_seq_read1_ready,
    input  logic                                            ing_seq_data1_valid,
    input  sample_t                                         ing_seq_data1,
    input  logic                                            ing_seq_data1_last,
    output logic                                            seq_ing_data1_ready,
    output frame_desc_t [          NumFrameSlots-1:0]       seq_frames,
    output logic        [          NumFrameSlots-1:0][31:0] seq_frame_numbers,
    output logic        [          NumFrameSlots-1:0][ 1:0] seq_frame_cubes,
    output logic        [          NumFrameSlots-1:0]       seq_frame_lists,
    input  logic                                            ro0_fft_advance,
    output fft_cplx_t                                       seq_fft0_data,
    output fft_tag_t                                        seq_fft0_tag,
    output xform_desc_t                                     seq_fft0_desc,
    input  logic                                            ro1_fft_advance,
    output fft_cplx_t                                       seq_fft1_data,
    output fft_tag_t                                        seq_fft1_tag,
    output xform_desc_t                                     seq_fft1_desc,
    input  logic                                            route0_seq_done,
    // Only the frame and the overflow flag of a router's sample are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  xform_tag_t                                      route0_seq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            route0_seq_ecc_error,
    input  logic                                            route1_seq_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input  xform_tag_t                                      route1_seq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            route1_seq_ecc_error,
    input  logic        [          NumFrameSlots-1:0]       cw_seq_pending,
    input  logic                                            cw_seq_error_valid,
    input  logic        [           FrameIdWidth-1:0]       cw_seq_error_frame,
    output logic                                            seq_dr_open,
    output logic        [           FrameIdWidth-1:0]       seq_dr_open_frame,
    output logic                                            seq_dr_start,
    output logic        [           FrameIdWidth-1:0]       seq_dr_frame,
    output logic                                            seq_dr_abort,
    input  logic                                            dr_seq0_valid,
    output logic                                            dr_seq0_ready,
    input  sample_t                                         dr_seq0_data,
    input  logic                                            dr_seq0_first,
    input  logic                                            dr_seq0_last,
    input  xform_desc_t                                     dr_seq0_desc,
    input  logic                                            dr_seq1_valid,
    output logic                                            dr_seq1_ready,
    input  sample_t                                         dr_seq1_data,
    input  logic                                            dr_seq1_first,
    input  logic                                            dr_seq1_last,
    input  xform_desc_t                                     dr_seq1_desc,
    input  logic                                            dr_seq_done,
    input  logic                                            dr_seq_error_valid,
    input  logic        [           FrameIdWidth-1:0]       dr_seq_error_frame,
    input  logic        [                        1:0]       nci_seq_map_writes,
    output logic        [           FrameIdWidth-1:0]       seq_nci_frame,
    output logic                                            seq_cfar_start,
    output logic        [           FrameIdWidth-1:0]       seq_cfar_frame,
    input  logic                                            cfar_seq_done,
    output logic        [           FrameIdWidth-1:0]       seq_pk_frame,
    input  logic                                            pk_seq_done,
    input  logic        [$clog2(MaxDetections+1)-1:0]       pk_seq_count,
    input  logic        [                       31:0]       pk_seq_overflow,
    output logic                                            seq_ang_start,
    output logic        [           FrameIdWidth-1:0]       seq_ang_frame,
    output logic                                            seq_ang_abort,
    input  logic                                            ang_seq_done,
    input  logic                                            ang_seq0_valid,
    output logic                                            ang_seq0_ready,
    input  sample_t                                         ang_seq0_data,
    input  logic                                            ang_seq0_first,
    input  logic                                            ang_seq0_last,
    input  xform_desc_t                                     ang_seq0_desc,
    input  logic                                            ang_seq1_valid,
    output logic                                            ang_seq1_ready,
    input  sample_t                                         ang_seq1_data,
    input  logic                                            ang_seq1_first,
    input  logic                                            ang_seq1_last,
    input  xform_desc_t                                     ang_seq1_desc,
    output logic                                            seq_cw_header_valid,
    input  logic                                            cw_seq_header_ready,
    output logic        [           AxiDataWidth-1:0]       seq_cw_header,
    output logic        [           FrameIdWidth-1:0]       seq_cw_header_frame,
    input  logic                                            cw_seq_header_done,
    input  logic        [           FrameIdWidth-1:0]       cw_seq_header_done_frame
);

  localparam int unsigned NumPipelines = 2;
  localparam int unsigned NumFinish = 2 * NumPipelines;

  // Transforms of one frame, V x L at most
  localparam int unsigned OutstandingWidth = 17;

  // The header counts missing chirps from the stored ones, and the Doppler
  // reader keeps the chirp map itself
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_chirp_inputs;
  assign unused_chirp_inputs = ^{ing_seq_missing, ing_seq_chirp_loop, ing_seq_chirp_tx};
  /* verilator lint_on UNUSEDSIGNAL */

  logic jobs_input0_valid;
  logic jobs_input1_valid;
  logic input0_jobs_ready;
  logic input1_jobs_ready;
  logic input0_jobs_idle;
  logic input1_jobs_idle;
  logic jobs_input0_describe;
  logic jobs_input1_describe;
  xform_desc_t jobs_input_desc;
  size_code_t jobs_input_size;
  fft_schedule_t jobs_input_schedule;
  logic jobs_input_half;
  logic [ChirpSlotWidth-1:0] jobs_input_slot;
  logic [NumFrameSlots-1:0] frames_input_aborted;
  logic [NumPipelines-1:0] input_frames_issue;
  logic [NumPipelines-1:0][FrameIdWidth-1:0] input_frames_issue_frame;
  frame_phase_t [NumFrameSlots-1:0] frames_post_phase;
  logic [NumFrameSlots-1:0] frames_post_aborted;
  logic [NumFrameSlots-1:0][NumFrameSlots-1:0] frames_post_older;
  logic [NumFrameSlots-1:0] frames_post_work_idle;
  logic [NumFrameSlots-1:0] frames_post_pending;
  logic frames_post_take;
  logic [FrameIdWidth-1:0] frames_post_take_slot;
  logic frames_post_done_busy;
  logic post_frames_advance;
  logic [FrameIdWidth-1:0] post_frames_advance_slot;
  frame_phase_t post_frames_advance_phase;
  logic post_frames_finish;
  logic [FrameIdWidth-1:0] post_frames_finish_slot;
  logic post_host_list_overflow;
  logic [NumPipelines-1:0] input_frames_discard;
  logic [NumPipelines-1:0][FrameIdWidth-1:0] input_frames_discard_frame;
  logic [NumPipelines-1:0] input_host_busy;
  logic frames_host_done;
  logic frames_host_aborted;

  // Finished transforms, registered at the router boundary
  logic [NumPipelines-1:0] route_done_s1;
  logic [NumPipelines-1:0][FrameIdWidth-1:0] route_frame_s1;
  logic [NumPipelines-1:0] route_overflow_s1;
  logic [NumPipelines-1:0] route_ecc_s1;
  logic [NumPipelines-1:0][FrameIdWidth-1:0] route_ecc_frame_s1;
  logic [NumFinish-1:0] finish_frames_valid;
  logic [NumFinish-1:0][FrameIdWidth-1:0] finish_frames_frame;

  mrs_sequencer_frames #(
      .FftLogMaxSize     (FftLogMaxSize),
      .AngleLogMaxAzimuth(AngleLogMaxAzimuth),
      .NumFinish         (NumFinish),
      .NumIssue          (NumPipelines),
      .OutstandingWidth  (OutstandingWidth)
  ) u_frames (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .host_seq_profile         (host_seq_profile),
      .host_seq_commit_pending  (host_seq_commit_pending),
      .host_seq_profile_valid   (host_seq_profile_valid),
      .host_seq_abort_post      (host_seq_abort_post),
      .seq_host_commit_taken    (seq_host_commit_taken),
      .seq_host_commit_refused  (seq_host_commit_refused),
      .seq_host_bank_busy       (seq_host_bank_busy),
      .seq_host_frame_number    (seq_host_frame_number),
      .seq_host_aborted_frame   (seq_host_aborted_frame),
      .seq_host_range_active    (seq_host_range_active),
      .seq_host_post_active     (seq_host_post_active),
      .seq_host_frames_live     (seq_host_frames_live),
      .frames_host_done         (frames_host_done),
      .frames_host_aborted      (frames_host_aborted),
      .ing_seq_frame_start      (ing_seq_frame_start),
      .seq_ing_frame_valid      (seq_ing_frame_valid),
      .seq_ing_frame_slot       (seq_ing_frame_slot),
      .ing_seq_frame_end        (ing_seq_frame_end),
      .seq_frames               (seq_frames),
      .seq_frame_numbers        (seq_frame_numbers),
      .seq_frame_cubes          (seq_frame_cubes),
      .seq_frame_lists          (seq_frame_lists),
      .frames_input_aborted     (frames_input_aborted),
      .ing_seq_chirp_stored     (ing_seq_chirp_stored),
      .ing_seq_chirp_frame      (ing_seq_chirp_frame),
      .finish_frames_valid      (finish_frames_valid),
      .finish_frames_frame      (finish_frames_frame),
      .issue_frames_valid       (input_frames_issue),
      .issue_frames_frame       (input_frames_issue_frame),
      .cw_seq_pending           (cw_seq_pending),
      .frames_post_phase        (frames_post_phase),
      .frames_post_aborted      (frames_post_aborted),
      .frames_post_older        (frames_post_older),
      .frames_post_work_idle    (frames_post_work_idle),
      .frames_post_pending      (frames_post_pending),
      .frames_post_take         (frames_post_take),
      .frames_post_take_slot    (frames_post_take_slot),
      .frames_post_done_busy    (frames_post_done_busy),
      .post_frames_advance      (post_frames_advance),
      .post_frames_advance_slot (post_frames_advance_slot),
      .post_frames_advance_phase(post_frames_advance_phase),
      .post_frames_finish       (post_frames_finish),
      .post_frames_finish_slot  (post_frames_finish_slot)
  );

  mrs_sequencer_post #(
      .NumPipelines(NumPipelines)
  ) u_post (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .frames_post_phase        (frames_post_phase),
      .frames_post_aborted      (frames_post_aborted),
      .frames_post_older        (frames_post_older),
      .frames_post_work_idle    (frames_post_work_idle),
      .frames_post_pending      (frames_post_pending),
      .frames_post_take         (frames_post_take),
      .frames_post_take_slot    (frames_post_take_slot),
      .frames_post_done_busy    (frames_post_done_busy),
      .post_frames_advance      (post_frames_advance),
      .post_frames_advance_slot (post_frames_advance_slot),
      .post_frames_advance_phase(post_frames_advance_phase),
      .post_frames_finish       (post_frames_finish),
      .post_frames_finish_slot  (post_frames_finish_slot),
      .seq_frames               (seq_frames),
      .seq_frame_numbers        (seq_frame_numbers),
      .ing_seq_chirp_stored     (ing_seq_chirp_stored),
      .ing_seq_chirp_frame      (ing_seq_chirp_frame),
      .ing_seq_ecc_double       (ing_seq_ecc_double),
      .ing_seq_ecc_frame        (ing_seq_ecc_frame),
      .ing_seq_blanked          (ing_seq_blanked),
      .ing_seq_blanked_frame    (ing_seq_blanked_frame),
      .route_post_ecc           (route_ecc_s1),
      .route_post_ecc_frame     (route_ecc_frame_s1),
      .route_post_overflow      (route_done_s1 & route_overflow_s1),
      .route_post_overflow_frame(route_frame_s1),
      .cw_seq_error_valid       (cw_seq_error_valid),
      .cw_seq_error_frame       (cw_seq_error_frame),
      .dr_seq_error_valid       (dr_seq_error_valid),
      .dr_seq_error_frame       (dr_seq_error_frame),
      .seq_dr_open              (seq_dr_open),
      .seq_dr_open_frame        (seq_dr_open_frame),
      .seq_dr_start             (seq_dr_start),
      .seq_dr_frame             (seq_dr_frame),
      .seq_dr_abort             (seq_dr_abort),
      .dr_seq_done              (dr_seq_done),
      .nci_seq_map_writes       (nci_seq_map_writes),
      .seq_nci_frame            (seq_nci_frame),
      .seq_cfar_start           (seq_cfar_start),
      .seq_cfar_frame           (seq_cfar_frame),
      .cfar_seq_done            (cfar_seq_done),
      .seq_pk_frame             (seq_pk_frame),
      .pk_seq_done              (pk_seq_done),
      .pk_seq_count             (pk_seq_count),
      .pk_seq_overflow          (pk_seq_overflow),
      .seq_ang_start            (seq_ang_start),
      .seq_ang_frame            (seq_ang_frame),
      .seq_ang_abort            (seq_ang_abort),
      .ang_seq_done             (ang_seq_done),
      .seq_cw_header_valid      (seq_cw_header_valid),
      .cw_seq_header_ready      (cw_seq_header_ready),
      .seq_cw_header            (seq_cw_header),
      .seq_cw_header_frame      (seq_cw_header_frame),
      .cw_seq_header_done       (cw_seq_header_done),
      .cw_seq_header_done_frame (cw_seq_header_done_frame),
      .post_host_list_overflow  (post_host_list_overflow)
  );

  mrs_sequencer_jobs u_jobs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ing_seq_job_valid   (ing_seq_job_valid),
      .ing_seq_job         (ing_seq_job),
      .seq_ing_job_ready   (seq_ing_job_ready),
      .seq_frames          (seq_frames),
      .jobs_input0_valid   (jobs_input0_valid),
      .input0_jobs_ready   (input0_jobs_ready),
      .input0_jobs_idle    (input0_jobs_idle),
      .jobs_input0_describe(jobs_input0_describe),
      .jobs_input1_valid   (jobs_input1_valid),
      .input1_jobs_ready   (input1_jobs_ready),
      .input1_jobs_idle    (input1_jobs_idle),
      .jobs_input1_describe(jobs_input1_describe),
      .jobs_input_desc     (jobs_input_desc),
      .jobs_input_size     (jobs_input_size),
      .jobs_input_schedule (jobs_input_schedule),
      .jobs_input_half     (jobs_input_half),
      .jobs_input_slot     (jobs_input_slot)
  );

  mrs_sequencer_input #(
      .FftLogMaxSize(FftLogMaxSize)
  ) u_input0 (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .jobs_input_valid          (jobs_input0_valid),
      .input_jobs_ready          (input0_jobs_ready),
      .input_jobs_idle           (input0_jobs_idle),
      .jobs_input_describe       (jobs_input0_describe),
      .jobs_input_desc           (jobs_input_desc),
      .jobs_input_size           (jobs_input_size),
      .jobs_input_schedule       (jobs_input_schedule),
      .jobs_input_half           (jobs_input_half),
      .jobs_input_slot           (jobs_input_slot),
      .frames_input_aborted      (frames_input_aborted),
      .seq_frames                (seq_frames),
      .dr_seq_valid              (dr_seq0_valid),
      .dr_seq_ready              (dr_seq0_ready),
      .dr_seq_data               (dr_seq0_data),
      .dr_seq_first              (dr_seq0_first),
      .dr_seq_last               (dr_seq0_last),
      .dr_seq_desc               (dr_seq0_desc),
      .ang_seq_valid             (ang_seq0_valid),
      .ang_seq_ready             (ang_seq0_ready),
      .ang_seq_data              (ang_seq0_data),
      .ang_seq_first             (ang_seq0_first),
      .ang_seq_last              (ang_seq0_last),
      .ang_seq_desc              (ang_seq0_desc),
      .seq_ing_read_valid        (seq_ing_read0_valid),
      .seq_ing_read_half         (seq_ing_read0_half),
      .seq_ing_read_slot         (seq_ing_read0_slot),
      .ing_seq_read_ready        (ing_seq_read0_ready),
      .ing_seq_data_valid        (ing_seq_data0_valid),
      .ing_seq_data              (ing_seq_data0),
      .ing_seq_data_last         (ing_seq_data0_last),
      .seq_ing_data_ready        (seq_ing_data0_ready),
      .ro_fft_advance            (ro0_fft_advance),
      .seq_fft_data              (seq_fft0_data),
      .seq_fft_tag               (seq_fft0_tag),
      .seq_fft_desc              (seq_fft0_desc),
      .input_frames_discard      (input_frames_discard[0]),
      .input_frames_discard_frame(input_frames_discard_frame[0]),
      .input_frames_issue        (input_frames_issue[0]),
      .input_frames_issue_frame  (input_frames_issue_frame[0]),
      .input_host_busy           (input_host_busy[0])
  );

  mrs_sequencer_input #(
      .FftLogMaxSize(FftLogMaxSize)
  ) u_input1 (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .jobs_input_valid          (jobs_input1_valid),
      .input_jobs_ready          (input1_jobs_ready),
      .input_jobs_idle           (input1_jobs_idle),
      .jobs_input_describe       (jobs_input1_describe),
      .jobs_input_desc           (jobs_input_desc),
      .jobs_input_size           (jobs_input_size),
      .jobs_input_schedule       (jobs_input_schedule),
      .jobs_input_half           (jobs_input_half),
      .jobs_input_slot           (jobs_input_slot),
      .frames_input_aborted      (frames_input_aborted),
      .seq_frames                (seq_frames),
      .dr_seq_valid              (dr_seq1_valid),
      .dr_seq_ready              (dr_seq1_ready),
      .dr_seq_data               (dr_seq1_data),
      .dr_seq_first              (dr_seq1_first),
      .dr_seq_last               (dr_seq1_last),
      .dr_seq_desc               (dr_seq1_desc),
      .ang_seq_valid             (ang_seq1_valid),
      .ang_seq_ready             (ang_seq1_ready),
      .ang_seq_data              (ang_seq1_data),
      .ang_seq_first             (ang_seq1_first),
      .ang_seq_last              (ang_seq1_last),
      .ang_seq_desc              (ang_seq1_desc),
      .seq_ing_read_valid        (seq_ing_read1_valid),
      .seq_ing_read_half         (seq_ing_read1_half),
      .seq_ing_read_slot         (seq_ing_read1_slot),
      .ing_seq_read_ready        (ing_seq_read1_ready),
      .ing_seq_data_valid        (ing_seq_data1_valid),
      .ing_seq_data              (ing_seq_data1),
      .ing_seq_data_last         (ing_seq_data1_last),
      .seq_ing_data_ready        (seq_ing_data1_ready),
      .ro_fft_advance            (ro1_fft_advance),
      .seq_fft_data              (seq_fft1_data),
      .seq_fft_tag               (seq_fft1_tag),
      .seq_fft_desc              (seq_fft1_desc),
      .input_frames_discard      (input_frames_discard[1]),
      .input_frames_discard_frame(input_frames_discard_frame[1]),
      .input_frames_issue        (input_frames_issue[1]),
      .input_frames_issue_frame  (input_frames_issue_frame[1]),
      .input_host_busy           (input_host_busy[1])
  );

  // Register the finished transforms of both routers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_done_s1 <= '0;
      route_ecc_s1  <= '0;
    end else begin
      route_done_s1 <= {route1_seq_done, route0_seq_done};
      route_ecc_s1  <= {route1_seq_ecc_error, route0_seq_ecc_error};
    end
  end

  always_ff @(posedge clk) begin
    if (route0_seq_done) begin
      route_frame_s1[0] <= route0_seq_tag.frame;
      route_overflow_s1[0] <= route0_seq_tag.overflow;
    end
    if (route1_seq_done) begin
      route_frame_s1[1] <= route1_seq_tag.frame;
      route_overflow_s1[1] <= route1_seq_tag.overflow;
    end
    if (route0_seq_ecc_error) begin
      route_ecc_frame_s1[0] <= route0_seq_tag.frame;
    end
    if (route1_seq_ecc_error) begin
      route_ecc_frame_s1[1] <= route1_seq_tag.frame;
    end
  end

  // Count finished and drained transforms against their frames
  assign finish_frames_valid = {input_frames_discard, route_done_s1};
  assign finish_frames_frame = {input_frames_discard_frame, route_frame_s1};

  // Assemble the frame events
  always_comb begin
    seq_host_event = '0;
    seq_host_event.busy = input_host_busy;
    seq_host_event.fft_overflow = route_done_s1 & route_overflow_s1;
    seq_host_event.frame_done = frames_host_done;
    seq_host_event.frame_aborted = frames_host_aborted;
    seq_host_event.list_overflow = post_host_list_overflow;
  end

endmodule
