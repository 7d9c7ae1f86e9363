// Frame sequencer and pipeline input mux

module mrs_sequencer
  import mrs_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  frame_desc_t                                host_seq_profile,
    input  logic                                       host_seq_commit_pending,
    input  logic                                       host_seq_profile_valid,
    output logic                                       seq_host_commit_taken,
    output logic                                       seq_host_commit_refused,
    output logic        [                  15:0]       seq_host_bank_busy,
    output logic        [                  31:0]       seq_host_frame_number,
    output logic                                       seq_host_range_active,
    output logic                                       seq_host_post_active,
    output logic        [                   1:0]       seq_host_frames_live,
    output host_event_t                                seq_host_event,
    input  logic                                       ing_seq_frame_start,
    output logic                                       seq_ing_frame_valid,
    output logic        [      FrameIdWidth-1:0]       seq_ing_frame_slot,
    input  logic                                       ing_seq_frame_end,
    input  logic        [ChirpPositionWidth-1:0]       ing_seq_missing,
    input  logic                                       ing_seq_chirp_stored,
    input  logic        [      FrameIdWidth-1:0]       ing_seq_chirp_frame,
    input  logic        [         LoopWidth-1:0]       ing_seq_chirp_loop,
    input  logic        [       TxSlotWidth-1:0]       ing_seq_chirp_tx,
    input  logic                                       ing_seq_ecc_double,
    input  logic        [      FrameIdWidth-1:0]       ing_seq_ecc_frame,
    input  logic                                       ing_seq_job_valid,
    input  range_job_t                                 ing_seq_job,
    output logic                                       seq_ing_job_ready,
    output logic                                       seq_ing_read0_valid,
    output logic                                       seq_ing_read0_half,
    output logic        [    ChirpSlotWidth-1:0]       seq_ing_read0_slot,
    input  logic                                       ing_seq_read0_ready,
    input  logic                                       ing_seq_data0_valid,
    input  sample_t                                    ing_seq_data0,
    input  logic                                       ing_seq_data0_last,
    output logic                                       seq_ing_data0_ready,
    output logic                                       seq_ing_read1_valid,
    output logic                                       seq_ing_read1_half,
    output logic        [    ChirpSlotWidth-1:0]       seq_ing_read1_slot,
    input  logic                                       ing_seq_read1_ready,
    input  logic                                       ing_seq_data1_valid,
    input  sample_t                                    ing_seq_data1,
    input  logic                                       ing_seq_data1_last,
    output logic                                       seq_ing_data1_ready,
    output frame_desc_t [     NumFrameSlots-1:0]       seq_frames,
    output logic        [     NumFrameSlots-1:0][31:0] seq_frame_numbers,
    output logic        [     NumFrameSlots-1:0][ 1:0] seq_frame_cubes,
    output logic        [     NumFrameSlots-1:0]       seq_frame_lists,
    input  logic                                       ro0_fft_advance,
    output fft_cplx_t                                  seq_fft0_data,
    output fft_tag_t                                   seq_fft0_tag,
    output xform_desc_t                                seq_fft0_desc,
    input  logic                                       ro1_fft_advance,
    output fft_cplx_t                                  seq_fft1_data,
    output fft_tag_t                                   seq_fft1_tag,
    output xform_desc_t                                seq_fft1_desc,
    input  logic                                       route0_seq_done,
    // Only the frame and the overflow flag of a finished transform are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  xform_tag_t                                 route0_seq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       route1_seq_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input  xform_tag_t                                 route1_seq_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [     NumFrameSlots-1:0]       cw_seq_pending,
    input  logic                                       cw_seq_error_valid,
    input  logic        [      FrameIdWidth-1:0]       cw_seq_error_frame
);

  localparam int unsigned NumPipelines = 2;
  localparam int unsigned NumFinish = 2 * NumPipelines;

  // Transforms of one frame, V x L at most
  localparam int unsigned OutstandingWidth = 17;

  // Chirp map and error records of a frame, read once post-processing exists
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_header_inputs;
  assign unused_header_inputs = ^{
      ing_seq_missing,
      ing_seq_chirp_loop,
      ing_seq_chirp_tx,
      ing_seq_ecc_double,
      ing_seq_ecc_frame,
      cw_seq_error_valid,
      cw_seq_error_frame
  };
  /* verilator lint_on UNUSEDSIGNAL */

  logic jobs_input0_valid;
  logic jobs_input1_valid;
  logic input0_jobs_ready;
  logic input1_jobs_ready;
  logic input0_jobs_idle;
  logic input1_jobs_idle;
  xform_desc_t jobs_input_desc;
  size_code_t jobs_input_size;
  fft_schedule_t jobs_input_schedule;
  logic jobs_input_half;
  logic [ChirpSlotWidth-1:0] jobs_input_slot;
  logic [NumFrameSlots-1:0] frames_input_aborted;
  logic [NumPipelines-1:0] input_frames_discard;
  logic [NumPipelines-1:0][FrameIdWidth-1:0] input_frames_discard_frame;
  logic [NumPipelines-1:0] input_host_busy;
  logic frames_host_done;
  logic frames_host_aborted;

  // Finished transforms, registered at the router boundary
  logic [NumPipelines-1:0] route_done_s1;
  logic [NumPipelines-1:0][FrameIdWidth-1:0] route_frame_s1;
  logic [NumPipelines-1:0] route_overflow_s1;
  logic [NumFinish-1:0] finish_frames_valid;
  logic [NumFinish-1:0][FrameIdWidth-1:0] finish_frames_frame;

  mrs_sequencer_frames #(
      .NumFinish       (NumFinish),
      .OutstandingWidth(OutstandingWidth)
  ) u_frames (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_seq_profile       (host_seq_profile),
      .host_seq_commit_pending(host_seq_commit_pending),
      .host_seq_profile_valid (host_seq_profile_valid),
      .seq_host_commit_taken  (seq_host_commit_taken),
      .seq_host_commit_refused(seq_host_commit_refused),
      .seq_host_bank_busy     (seq_host_bank_busy),
      .seq_host_frame_number  (seq_host_frame_number),
      .seq_host_range_active  (seq_host_range_active),
      .seq_host_post_active   (seq_host_post_active),
      .seq_host_frames_live   (seq_host_frames_live),
      .frames_host_done       (frames_host_done),
      .frames_host_aborted    (frames_host_aborted),
      .ing_seq_frame_start    (ing_seq_frame_start),
      .seq_ing_frame_valid    (seq_ing_frame_valid),
      .seq_ing_frame_slot     (seq_ing_frame_slot),
      .ing_seq_frame_end      (ing_seq_frame_end),
      .seq_frames             (seq_frames),
      .seq_frame_numbers      (seq_frame_numbers),
      .seq_frame_cubes        (seq_frame_cubes),
      .seq_frame_lists        (seq_frame_lists),
      .frames_input_aborted   (frames_input_aborted),
      .ing_seq_chirp_stored   (ing_seq_chirp_stored),
      .ing_seq_chirp_frame    (ing_seq_chirp_frame),
      .finish_frames_valid    (finish_frames_valid),
      .finish_frames_frame    (finish_frames_frame),
      .cw_seq_pending         (cw_seq_pending)
  );

  mrs_sequencer_jobs u_jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_seq_job_valid  (ing_seq_job_valid),
      .ing_seq_job        (ing_seq_job),
      .seq_ing_job_ready  (seq_ing_job_ready),
      .seq_frames         (seq_frames),
      .jobs_input0_valid  (jobs_input0_valid),
      .input0_jobs_ready  (input0_jobs_ready),
      .input0_jobs_idle   (input0_jobs_idle),
      .jobs_input1_valid  (jobs_input1_valid),
      .input1_jobs_ready  (input1_jobs_ready),
      .input1_jobs_idle   (input1_jobs_idle),
      .jobs_input_desc    (jobs_input_desc),
      .jobs_input_size    (jobs_input_size),
      .jobs_input_schedule(jobs_input_schedule),
      .jobs_input_half    (jobs_input_half),
      .jobs_input_slot    (jobs_input_slot)
  );

  mrs_sequencer_input u_input0 (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .jobs_input_valid          (jobs_input0_valid),
      .input_jobs_ready          (input0_jobs_ready),
      .input_jobs_idle           (input0_jobs_idle),
      .jobs_input_desc           (jobs_input_desc),
      .jobs_input_size           (jobs_input_size),
      .jobs_input_schedule       (jobs_input_schedule),
      .jobs_input_half           (jobs_input_half),
      .jobs_input_slot           (jobs_input_slot),
      .frames_input_aborted      (frames_input_aborted),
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
      .input_host_busy           (input_host_busy[0])
  );

  mrs_sequencer_input u_input1 (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .jobs_input_valid          (jobs_input1_valid),
      .input_jobs_ready          (input1_jobs_ready),
      .input_jobs_idle           (input1_jobs_idle),
      .jobs_input_desc           (jobs_input_desc),
      .jobs_input_size           (jobs_input_size),
      .jobs_input_schedule       (jobs_input_schedule),
      .jobs_input_half           (jobs_input_half),
      .jobs_input_slot           (jobs_input_slot),
      .frames_input_aborted      (frames_input_aborted),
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
      .input_host_busy           (input_host_busy[1])
  );

  // Register the finished transforms of both routers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_done_s1 <= '0;
    end else begin
      route_done_s1 <= {route1_seq_done, route0_seq_done};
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
  end

endmodule
