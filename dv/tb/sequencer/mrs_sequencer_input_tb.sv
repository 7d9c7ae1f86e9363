// Input engine testbench wrapper

module mrs_sequencer_input_tb
  import mrs_pkg::*;
(
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        jobs_input_valid,
    output logic                                                        input_jobs_ready,
    output logic                                                        input_jobs_idle,
    input  logic [         FrameIdWidth-1:0]                            jobs_input_frame,
    input  logic [           IndexWidth-1:0]                            jobs_input_index,
    input  logic [        SizeCodeWidth-1:0]                            jobs_input_size,
    input  logic [$bits(fft_schedule_t)-1:0]                            jobs_input_schedule,
    input  logic                                                        jobs_input_half,
    input  logic [       ChirpSlotWidth-1:0]                            jobs_input_slot,
    input  logic [        NumFrameSlots-1:0]                            frames_input_aborted,
    input  logic [        NumFrameSlots-1:0][                      3:0] frame_log_loops,
    input  logic [        NumFrameSlots-1:0][                      3:0] frame_azimuth_size,
    input  logic [        NumFrameSlots-1:0][                      3:0] frame_elevation_size,
    input  logic [        NumFrameSlots-1:0][$bits(fft_schedule_t)-1:0] frame_doppler_schedule,
    input  logic [        NumFrameSlots-1:0][$bits(fft_schedule_t)-1:0] frame_azimuth_schedule,
    input  logic [        NumFrameSlots-1:0][$bits(fft_schedule_t)-1:0] frame_elevation_schedule,
    input  logic                                                        dr_seq_valid,
    output logic                                                        dr_seq_ready,
    input  logic [        2*SampleWidth-1:0]                            dr_seq_data,
    input  logic                                                        dr_seq_first,
    input  logic                                                        dr_seq_last,
    input  logic [                      1:0]                            dr_seq_job,
    input  logic [         FrameIdWidth-1:0]                            dr_seq_frame,
    input  logic [           IndexWidth-1:0]                            dr_seq_index,
    input  logic                                                        ang_seq_valid,
    output logic                                                        ang_seq_ready,
    input  logic [        2*SampleWidth-1:0]                            ang_seq_data,
    input  logic                                                        ang_seq_first,
    input  logic                                                        ang_seq_last,
    input  logic [                      1:0]                            ang_seq_job,
    input  logic [         FrameIdWidth-1:0]                            ang_seq_frame,
    input  logic [           IndexWidth-1:0]                            ang_seq_index,
    output logic                                                        seq_ing_read_valid,
    output logic                                                        seq_ing_read_half,
    output logic [       ChirpSlotWidth-1:0]                            seq_ing_read_slot,
    input  logic                                                        ing_seq_read_ready,
    input  logic                                                        ing_seq_data_valid,
    input  logic [        2*SampleWidth-1:0]                            ing_seq_data,
    input  logic                                                        ing_seq_data_last,
    output logic                                                        seq_ing_data_ready,
    input  logic                                                        ro_fft_advance,
    output logic                                                        fft_valid,
    output logic                                                        fft_first,
    output logic                                                        fft_last,
    output logic [        SizeCodeWidth-1:0]                            fft_size,
    output logic [$bits(fft_schedule_t)-1:0]                            fft_schedule,
    output logic [                      1:0]                            fft_job,
    output logic [         FrameIdWidth-1:0]                            fft_frame,
    output logic [           IndexWidth-1:0]                            fft_index,
    output logic [             FftWidth-1:0]                            fft_re,
    output logic [             FftWidth-1:0]                            fft_im,
    output logic                                                        input_frames_discard,
    output logic [         FrameIdWidth-1:0]                            input_frames_discard_frame,
    output logic                                                        input_frames_issue,
    output logic [         FrameIdWidth-1:0]                            input_frames_issue_frame,
    output logic                                                        input_host_busy
);

  frame_desc_t [NumFrameSlots-1:0] frames;
  xform_desc_t jobs_desc;
  logic describe_q;
  xform_desc_t jobs_desc_q;
  size_code_t jobs_size_q;
  fft_schedule_t jobs_schedule_q;
  xform_desc_t dr_desc;
  xform_desc_t ang_desc;
  fft_tag_t fft_tag;
  xform_desc_t fft_desc;
  fft_cplx_t fft_data;

  // Build the descriptors from their fields
  always_comb begin
    for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
      frames[slot] = '0;
      frames[slot].log_loops = frame_log_loops[slot];
      frames[slot].azimuth_size = frame_azimuth_size[slot];
      frames[slot].elevation_size = frame_elevation_size[slot];
      frames[slot].doppler_schedule = frame_doppler_schedule[slot];
      frames[slot].azimuth_schedule = frame_azimuth_schedule[slot];
      frames[slot].elevation_schedule = frame_elevation_schedule[slot];
    end
    jobs_desc = '0;
    jobs_desc.job = JobRange;
    jobs_desc.frame = jobs_input_frame;
    jobs_desc.index = jobs_input_index;
    dr_desc = '0;
    dr_desc.job = job_t'(dr_seq_job);
    dr_desc.frame = dr_seq_frame;
    dr_desc.index = dr_seq_index;
    ang_desc = '0;
    ang_desc.job = job_t'(ang_seq_job);
    ang_desc.frame = ang_seq_frame;
    ang_desc.index = ang_seq_index;
  end

  // Hand over the descriptor one cycle after the job, as the job stage does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      describe_q <= 1'b0;
    end else begin
      describe_q <= jobs_input_valid && input_jobs_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (jobs_input_valid && input_jobs_ready) begin
      jobs_desc_q <= jobs_desc;
      jobs_size_q <= size_code_t'(jobs_input_size);
      jobs_schedule_q <= fft_schedule_t'(jobs_input_schedule);
    end
  end

  mrs_sequencer_input u_input (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .jobs_input_valid          (jobs_input_valid),
      .input_jobs_ready          (input_jobs_ready),
      .input_jobs_idle           (input_jobs_idle),
      .jobs_input_describe       (describe_q),
      .jobs_input_desc           (jobs_desc_q),
      .jobs_input_size           (jobs_size_q),
      .jobs_input_schedule       (jobs_schedule_q),
      .jobs_input_half           (jobs_input_half),
      .jobs_input_slot           (jobs_input_slot),
      .frames_input_aborted      (frames_input_aborted),
      .seq_frames                (frames),
      .dr_seq_valid              (dr_seq_valid),
      .dr_seq_ready              (dr_seq_ready),
      .dr_seq_data               (dr_seq_data),
      .dr_seq_first              (dr_seq_first),
      .dr_seq_last               (dr_seq_last),
      .dr_seq_desc               (dr_desc),
      .ang_seq_valid             (ang_seq_valid),
      .ang_seq_ready             (ang_seq_ready),
      .ang_seq_data              (ang_seq_data),
      .ang_seq_first             (ang_seq_first),
      .ang_seq_last              (ang_seq_last),
      .ang_seq_desc              (ang_desc),
      .seq_ing_read_valid        (seq_ing_read_valid),
      .seq_ing_read_half         (seq_ing_read_half),
      .seq_ing_read_slot         (seq_ing_read_slot),
      .ing_seq_read_ready        (ing_seq_read_ready),
      .ing_seq_data_valid        (ing_seq_data_valid),
      .ing_seq_data              (ing_seq_data),
      .ing_seq_data_last         (ing_seq_data_last),
      .seq_ing_data_ready        (seq_ing_data_ready),
      .ro_fft_advance            (ro_fft_advance),
      .seq_fft_data              (fft_data),
      .seq_fft_tag               (fft_tag),
      .seq_fft_desc              (fft_desc),
      .input_frames_discard      (input_frames_discard),
      .input_frames_discard_frame(input_frames_discard_frame),
      .input_frames_issue        (input_frames_issue),
      .input_frames_issue_frame  (input_frames_issue_frame),
      .input_host_busy           (input_host_busy)
  );

  // Flatten the pipeline input
  assign fft_valid = fft_tag.valid;
  assign fft_first = fft_tag.first;
  assign fft_last = fft_tag.last;
  assign fft_size = fft_tag.size;
  assign fft_schedule = fft_tag.schedule;
  assign fft_job = fft_desc.job;
  assign fft_frame = fft_desc.frame;
  assign fft_index = fft_desc.index;
  assign fft_re = fft_data.re;
  assign fft_im = fft_data.im;

endmodule
