// Pipeline input engine

module mrs_sequencer_input (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 jobs_input_valid,
    output logic                                                 input_jobs_ready,
    output logic                                                 input_jobs_idle,
    input  mrs_pkg::xform_desc_t                                 jobs_input_desc,
    input  mrs_pkg::size_code_t                                  jobs_input_size,
    input  mrs_pkg::fft_schedule_t                               jobs_input_schedule,
    input  logic                                                 jobs_input_half,
    input  logic                   [mrs_pkg::ChirpSlotWidth-1:0] jobs_input_slot,
    input  logic                   [ mrs_pkg::NumFrameSlots-1:0] frames_input_aborted,
    input  mrs_pkg::size_code_t    [ mrs_pkg::NumFrameSlots-1:0] frames_input_loops,
    input  mrs_pkg::fft_schedule_t [ mrs_pkg::NumFrameSlots-1:0] frames_input_schedule,
    input  logic                                                 dr_seq_valid,
    output logic                                                 dr_seq_ready,
    input  mrs_pkg::sample_t                                     dr_seq_data,
    input  logic                                                 dr_seq_first,
    input  logic                                                 dr_seq_last,
    input  mrs_pkg::xform_desc_t                                 dr_seq_desc,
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
  import mrs_pkg::xform_desc_t;
  import mrs_pkg::size_code_t;
  import mrs_pkg::fft_schedule_t;
  import mrs_pkg::fft_cplx_t;
  import mrs_pkg::fft_tag_t;
  import mrs_pkg::sample_t;

  typedef struct packed {
    xform_desc_t desc;
    size_code_t size;
    fft_schedule_t schedule;
  } input_xform_t;

  typedef struct packed {
    input_xform_t xform;
    logic half;
    logic [ChirpSlotWidth-1:0] slot;
  } input_job_t;

  // Job waiting for its read, and job being streamed
  logic next_valid_q;
  logic next_requested_q;
  input_job_t next_job_q;
  logic active_valid_q;
  logic active_doppler_q;
  logic active_discard_q;
  logic active_first_q;
  input_xform_t active_job_q;
  logic issue_q;
  logic [mrs_pkg::FrameIdWidth-1:0] issue_frame_q;

  logic job_load;
  logic read_accept;
  logic take_ready;
  logic data_valid;
  sample_t data_sample;
  logic data_first;
  logic data_last;
  logic data_take;
  logic active_end;
  logic promote;
  logic doppler_promote;
  logic stream_sample;
  fft_cplx_t sample_wide;
  fft_tag_t sample_tag;

  // Hold one job ahead of the active one
  assign input_jobs_ready = !next_valid_q;
  assign input_jobs_idle = !next_valid_q && !active_valid_q;
  assign job_load = jobs_input_valid && !next_valid_q;

  // Request the slot read of the waiting job at once, so its data follows
  assign seq_ing_read_valid = next_valid_q && !next_requested_q;
  assign seq_ing_read_half = next_job_q.half;
  assign seq_ing_read_slot = next_job_q.slot;
  assign read_accept = seq_ing_read_valid && ing_seq_read_ready;

  // Take samples on advancing cycles, or drain a discarded job at full rate
  assign take_ready = active_valid_q && (active_discard_q || ro_fft_advance);
  assign seq_ing_data_ready = take_ready && !active_doppler_q;
  assign dr_seq_ready = take_ready && active_doppler_q;
  assign data_valid = active_doppler_q ? dr_seq_valid : ing_seq_data_valid;
  assign data_sample = active_doppler_q ? dr_seq_data : ing_seq_data;
  assign data_first = active_doppler_q ? dr_seq_first : active_first_q;
  assign data_last = active_doppler_q ? dr_seq_last : ing_seq_data_last;
  assign data_take = take_ready && data_valid;
  assign active_end = data_take && data_last;
  assign promote = next_valid_q && next_requested_q && (!active_valid_q || active_end);
  assign stream_sample = data_take && !active_discard_q;

  // Start a Doppler transform only when no range job is held or offered.
  // The end of a Doppler transform leaves one idle cycle, because the reader's
  // valid in that cycle still belongs to the transform that ends.
  assign doppler_promote = dr_seq_valid && !next_valid_q && !jobs_input_valid &&
      (!active_valid_q || (active_end && !active_doppler_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
      next_requested_q <= 1'b0;
    end else begin
      if (job_load) begin
        next_valid_q <= 1'b1;
        next_requested_q <= 1'b0;
      end else if (promote) begin
        next_valid_q <= 1'b0;
        next_requested_q <= 1'b0;
      end else if (read_accept) begin
        next_requested_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      next_job_q <= '{
          xform: '{desc: jobs_input_desc, size: jobs_input_size, schedule: jobs_input_schedule},
          half: jobs_input_half,
          slot: jobs_input_slot
      };
    end
  end

  // Start the waiting job when the active one has sent its last sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid_q   <= 1'b0;
      active_doppler_q <= 1'b0;
      active_discard_q <= 1'b0;
      active_first_q   <= 1'b0;
    end else begin
      if (promote) begin
        active_valid_q   <= 1'b1;
        active_doppler_q <= 1'b0;
        active_discard_q <= frames_input_aborted[next_job_q.xform.desc.frame];
        active_first_q   <= 1'b1;
      end else if (doppler_promote) begin
        active_valid_q   <= 1'b1;
        active_doppler_q <= 1'b1;
        active_discard_q <= frames_input_aborted[dr_seq_desc.frame];
        active_first_q   <= 1'b1;
      end else if (active_end) begin
        active_valid_q <= 1'b0;
      end else if (data_take) begin
        active_first_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (promote) begin
      active_job_q <= next_job_q.xform;
    end else if (doppler_promote) begin
      active_job_q <= '{
          desc: dr_seq_desc,
          size: frames_input_loops[dr_seq_desc.frame],
          schedule: frames_input_schedule[dr_seq_desc.frame]
      };
    end
  end

  // Count every Doppler transform taken, kept or dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= doppler_promote;
    end
  end

  always_ff @(posedge clk) begin
    if (doppler_promote) begin
      issue_frame_q <= dr_seq_desc.frame;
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
    sample_tag.size = active_job_q.size;
    sample_tag.schedule = active_job_q.schedule;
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
      seq_fft_desc <= active_job_q.desc;
    end
  end

  // Report drained jobs and busy cycles
  assign input_frames_discard = active_end && active_discard_q;
  assign input_frames_discard_frame = active_job_q.desc.frame;
  assign input_frames_issue = issue_q;
  assign input_frames_issue_frame = issue_frame_q;
  assign input_host_busy = ro_fft_advance && seq_fft_tag.valid;

endmodule
