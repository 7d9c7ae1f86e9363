// Pipeline input engine

module mrs_sequencer_input #(
    parameter int unsigned FftLogMaxSize = mrs_pkg::LogMaxFftSize
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 jobs_input_valid,
    output logic                                                 input_jobs_ready,
    output logic                                                 input_jobs_idle,
    input  logic                                                 jobs_input_describe,
    input  mrs_pkg::xform_desc_t                                 jobs_input_desc,
    input  mrs_pkg::size_code_t                                  jobs_input_size,
    input  mrs_pkg::fft_schedule_t                               jobs_input_schedule,
    input  logic                                                 jobs_input_half,
    input  logic                   [mrs_pkg::ChirpSlotWidth-1:0] jobs_input_slot,
    input  logic                   [ mrs_pkg::NumFrameSlots-1:0] frames_input_aborted,
    // Only the sizes and schedules of the post-processing jobs are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrs_pkg::frame_desc_t   [ mrs_pkg::NumFrameSlots-1:0] seq_frames,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                 dr_seq_valid,
    output logic                                                 dr_seq_ready,
    input  mrs_pkg::sample_t                                     dr_seq_data,
    input  logic                                                 dr_seq_first,
    input  logic                                                 dr_seq_last,
    input  mrs_pkg::xform_desc_t                                 dr_seq_desc,
    input  logic                                                 ang_seq_valid,
    output logic                                                 ang_seq_ready,
    input  mrs_pkg::sample_t                                     ang_seq_data,
    input  logic                                                 ang_seq_first,
    input  logic                                                 ang_seq_last,
    input  mrs_pkg::xform_desc_t                                 ang_seq_desc,
    output logic                                                 seq_ing_read_valid,
    output logic                                                 seq_ing_read_half,
    output logic                   [mrs_pkg::ChirpSlotWidth-1:0] seq_ing_read_slot,
    input  logic                                                 ing_seq_read_ready,
    input  logic                                                 ing_seq_data_valid,
    input  mrs_pkg::sample_t                                     ing_seq_data,
    input  logic                                                 ing_seq_data_last,
    output logic                                                 seq_ing_data_ready,
    input  logic                                                 ro_fft_advance,
    output mrs_pkg::fft_cplx_t                                   seq_fft_data,
    output mrs_pkg::fft_tag_t                                    seq_fft_tag,
    output mrs_pkg::xform_desc_t                                 seq_fft_desc,
    output logic                                                 input_frames_discard,
    output logic                   [  mrs_pkg::FrameIdWidth-1:0] input_frames_discard_frame,
    output logic                                                 input_frames_issue,
    output logic                   [  mrs_pkg::FrameIdWidth-1:0] input_frames_issue_frame,
    output logic                                                 input_host_busy
);

  import mrs_pkg::ChirpSlotWidth;
  import mrs_pkg::FftWidth;
  import mrs_pkg::JobAzimuth;
  import mrs_pkg::JobElevation;
  import mrs_pkg::xform_desc_t;
  import mrs_pkg::size_code_t;
  import mrs_pkg::fft_schedule_t;
  import mrs_pkg::fft_cplx_t;
  import mrs_pkg::fft_tag_t;
  import mrs_pkg::sample_t;
  import mrs_pkg::fft_build_schedule;

  typedef struct packed {
    xform_desc_t desc;
    size_code_t size;
    fft_schedule_t schedule;
  } input_xform_t;

  typedef struct packed {
    logic half;
    logic [ChirpSlotWidth-1:0] slot;
  } input_read_t;

  typedef enum logic [1:0] {
    SourceRange   = 2'd0,
    SourceDoppler = 2'd1,
    SourceAngle   = 2'd2
  } input_source_t;

  // Job waiting for its read, and job being streamed
  logic next_valid_q;
  logic next_requested_q;
  logic next_described_q;
  input_read_t next_read_q;
  input_xform_t next_job_q;
  logic active_valid_q;
  input_source_t active_source_q;
  logic active_discard_q;
  logic active_first_q;
  input_xform_t active_job_q;
  logic issue_q;
  logic [mrs_pkg::FrameIdWidth-1:0] issue_frame_q;

  logic job_load;
  logic read_accept;
  logic promote;
  logic post_valid;
  logic post_angle;
  sample_t post_sample;
  logic post_last;
  input_xform_t post_job;
  logic post_discard;
  logic post_start;
  logic active_ready;
  logic data_valid;
  sample_t data_sample;
  logic data_first;
  logic data_last;
  logic data_take;
  logic data_discard;
  logic active_end;
  logic stream_sample;
  input_xform_t stream_job;
  fft_cplx_t sample_wide;
  fft_tag_t sample_tag;

  // Hold one job ahead of the active one
  assign input_jobs_ready = !next_valid_q;
  assign input_jobs_idle = !next_valid_q && !active_valid_q;
  assign job_load = jobs_input_valid && !next_valid_q;

  // Request the slot read in the cycle the job is taken, so its data follows
  assign seq_ing_read_valid = job_load || (next_valid_q && !next_requested_q);
  assign seq_ing_read_half = next_valid_q ? next_read_q.half : jobs_input_half;
  assign seq_ing_read_slot = next_valid_q ? next_read_q.slot : jobs_input_slot;
  assign read_accept = seq_ing_read_valid && ing_seq_read_ready;

  // Offer the post-processing streams in turn, the Doppler reader first.
  // Only one of them is active at a time, so the order only settles a tie.
  assign post_valid = dr_seq_valid || ang_seq_valid;
  assign post_angle = !dr_seq_valid;
  assign post_sample = post_angle ? ang_seq_data : dr_seq_data;
  assign post_last = post_angle ? ang_seq_last : dr_seq_last;

  // Look up the size and schedule from the job and its frame
  always_comb begin
    post_job.desc = post_angle ? ang_seq_desc : dr_seq_desc;
    if (post_job.desc.job == JobAzimuth) begin
      post_job.size = seq_frames[post_job.desc.frame].azimuth_size;
      post_job.schedule = seq_frames[post_job.desc.frame].azimuth_schedule;
    end else if (post_job.desc.job == JobElevation) begin
      post_job.size = seq_frames[post_job.desc.frame].elevation_size;
      post_job.schedule = seq_frames[post_job.desc.frame].elevation_schedule;
    end else begin
      post_job.size = size_code_t'(seq_frames[post_job.desc.frame].log_loops);
      post_job.schedule = seq_frames[post_job.desc.frame].doppler_schedule;
    end
  end

  // Drop the Doppler transforms of an aborted frame. Angle transforms always
  // run, because the angle unit waits for their outputs to drain its pass.
  assign post_discard = !post_angle && frames_input_aborted[post_job.desc.frame];

  // Start a post-processing transform on its first sample, only when no range
  // job is held or offered, so it follows the previous transform gaplessly
  assign post_start = post_valid && !active_valid_q && !next_valid_q && !jobs_input_valid &&
      (ro_fft_advance || post_discard);

  // Start the waiting range job when the active one has sent its last sample
  // and the descriptor, one cycle behind the job, has arrived
  assign promote = next_valid_q && next_requested_q && next_described_q &&
      (!active_valid_q || active_end);

  // Take samples on advancing cycles, or drain a discarded job at full rate
  assign active_ready = active_valid_q && (active_discard_q || ro_fft_advance);
  assign seq_ing_data_ready = active_ready && active_source_q == SourceRange;
  assign dr_seq_ready = (active_ready && active_source_q == SourceDoppler) ||
      (post_start && !post_angle);
  assign ang_seq_ready = (active_ready && active_source_q == SourceAngle) ||
      (post_start && post_angle);

  // Select the sample of this cycle
  always_comb begin
    data_valid  = ing_seq_data_valid;
    data_sample = ing_seq_data;
    data_first  = active_first_q;
    data_last   = ing_seq_data_last;
    if (!active_valid_q) begin
      data_valid  = post_valid;
      data_sample = post_sample;
      data_first  = 1'b1;
      data_last   = post_last;
    end else if (active_source_q == SourceDoppler) begin
      data_valid  = dr_seq_valid;
      data_sample = dr_seq_data;
      data_first  = dr_seq_first;
      data_last   = dr_seq_last;
    end else if (active_source_q == SourceAngle) begin
      data_valid  = ang_seq_valid;
      data_sample = ang_seq_data;
      data_first  = ang_seq_first;
      data_last   = ang_seq_last;
    end
  end

  assign data_take = active_valid_q ? active_ready && data_valid : post_start;
  assign data_discard = active_valid_q ? active_discard_q : post_discard;
  assign active_end = active_valid_q && data_take && data_last;
  assign stream_sample = data_take && !data_discard;
  assign stream_job = active_valid_q ? active_job_q : post_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_requested_q <= 1'b0;
      next_described_q <= 1'b0;
    end else begin
      if (job_load) begin
        next_valid_q <= 1'b1;
        next_requested_q <= read_accept;
        next_described_q <= 1'b0;
      end else if (promote) begin
        next_valid_q <= 1'b0;
        next_requested_q <= 1'b0;
        next_described_q <= 1'b0;
      end else begin
        if (read_accept) begin
          next_requested_q <= 1'b1;
        end
        if (jobs_input_describe) begin
          next_described_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      next_read_q <= '{half: jobs_input_half, slot: jobs_input_slot};
    end
  end

  always_ff @(posedge clk) begin
    if (jobs_input_describe) begin
      next_job_q <= '{
          desc: jobs_input_desc,
          size: jobs_input_size,
          schedule: jobs_input_schedule
      };
    end
  end

  // Track the active transform and its source
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q   <= 1'b0;
      active_source_q  <= SourceRange;
      active_discard_q <= 1'b0;
      active_first_q   <= 1'b0;
    end else begin
      if (promote) begin
        active_valid_q   <= 1'b1;
        active_source_q  <= SourceRange;
        active_discard_q <= frames_input_aborted[next_job_q.desc.frame];
        active_first_q   <= 1'b1;
      end else if (post_start) begin
        active_valid_q   <= !post_last;
        active_source_q  <= post_angle ? SourceAngle : SourceDoppler;
        active_discard_q <= post_discard;
        active_first_q   <= 1'b0;
      end else if (active_end) begin
        active_valid_q <= 1'b0;
      end else if (data_take) begin
        active_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (promote) begin
      active_job_q <= next_job_q;
    end else if (post_start) begin
      active_job_q <= post_job;
    end
  end

  // Count every post-processing transform taken, kept or dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= post_start;
    end
  end

  always_ff @(posedge clk) begin
    if (post_start) begin
      issue_frame_q <= post_job.desc.frame;
    end
  end

  // Widen the sample and tag it
  assign sample_wide = '{
          im: FftWidth'($signed(data_sample.q)),
          re: FftWidth'($signed(data_sample.i))
      };

  always_comb begin
    sample_tag = '0;
    sample_tag.valid = stream_sample;
    sample_tag.first = data_first;
    sample_tag.last = data_last;
    sample_tag.size = stream_job.size;
    sample_tag.schedule = fft_build_schedule(stream_job.schedule, FftLogMaxSize);
  end

  // Present one sample per advancing cycle, invalid between transforms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_fft_tag <= '0;
    end else if (ro_fft_advance) begin
      seq_fft_tag <= sample_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (ro_fft_advance && stream_sample) begin
      seq_fft_data <= sample_wide;
      seq_fft_desc <= stream_job.desc;
    end
  end

  // Report drained jobs and busy cycles
  assign input_frames_discard = active_end && active_discard_q;
  assign input_frames_discard_frame = active_job_q.desc.frame;
  assign input_frames_issue = issue_q;
  assign input_frames_issue_frame = issue_frame_q;
  assign input_host_busy = ro_fft_advance && seq_fft_tag.valid;

endmodule
