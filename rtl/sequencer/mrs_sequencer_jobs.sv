// Range job intake and dispatch

module mrs_sequencer_jobs (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 ing_seq_job_valid,
    // The ingest frees its halves itself, so last_of_half is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrs_pkg::range_job_t                                  ing_seq_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                 seq_ing_job_ready,
    // Only the range fields of a frame are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrs_pkg::frame_desc_t   [ mrs_pkg::NumFrameSlots-1:0] seq_frames,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                 jobs_input0_valid,
    input  logic                                                 input0_jobs_ready,
    input  logic                                                 input0_jobs_idle,
    output logic                                                 jobs_input1_valid,
    input  logic                                                 input1_jobs_ready,
    input  logic                                                 input1_jobs_idle,
    output mrs_pkg::xform_desc_t                                 jobs_input_desc,
    output mrs_pkg::size_code_t                                  jobs_input_size,
    output mrs_pkg::fft_schedule_t                               jobs_input_schedule,
    output logic                                                 jobs_input_half,
    output logic                   [mrs_pkg::ChirpSlotWidth-1:0] jobs_input_slot
);

  import mrs_pkg::*;

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);
  localparam int unsigned InFlightWidth = QueueLevelWidth + 1;

  typedef struct packed {
    xform_desc_t desc;
    size_code_t size;
    fft_schedule_t schedule;
    logic half;
    logic [ChirpSlotWidth-1:0] slot;
  } queue_entry_t;

  typedef struct packed {
    logic half;
    logic [FrameIdWidth-1:0] frame;
    logic [ChirpSlotWidth-1:0] slot;
    logic [LoopWidth-1:0] loop;
    logic [3:0] lane_rank;
  } job_fields_t;

  typedef struct packed {
    size_code_t range_size;
    fft_schedule_t range_schedule;
    logic [OutShiftWidth-1:0] range_out_shift;
    logic [BinWidth-1:0] bin_start;
    logic [BinCountWidth-1:0] bin_count;
  } range_profile_t;

  // Stage 1: job, the fields of its frame and TX slot times lane count
  logic valid_s1;
  job_fields_t job_s1;
  range_profile_t frame_s1;
  logic [ChannelWidth-1:0] product_s1;

  queue_entry_t entry_s1;
  // The credit check keeps the queue from filling, the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic queue_out_valid;
  logic queue_push;
  logic queue_pop;
  queue_entry_t queue_head;
  logic head_valid;
  queue_entry_t head_entry;
  logic [QueueLevelWidth-1:0] queue_level;
  logic job_accept;
  logic pick_q;
  logic pick_input1;

  // Accept a job only when the queue has room for everything in flight
  assign seq_ing_job_ready = (InFlightWidth'(queue_level) + InFlightWidth'(valid_s1)) <
      InFlightWidth'(QueueDepth);
  assign job_accept = ing_seq_job_valid && seq_ing_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= job_accept;
    end
  end

  // Look up the frame and multiply in one stage. The TX slot and the lane
  // count are only 4 and 5 bits wide.
  always_ff @(posedge clk) begin
    if (job_accept) begin
      job_s1 <= '{
          half: ing_seq_job.half,
          frame: ing_seq_job.frame,
          slot: ing_seq_job.slot,
          loop: ing_seq_job.loop,
          lane_rank: ing_seq_job.lane_rank
      };
      product_s1 <= ChannelWidth'(ing_seq_job.tx_slot) *
          ChannelWidth'(seq_frames[ing_seq_job.frame].rx_count);
      frame_s1 <= '{
          range_size: seq_frames[ing_seq_job.frame].range_size,
          range_schedule: seq_frames[ing_seq_job.frame].range_schedule,
          range_out_shift: seq_frames[ing_seq_job.frame].range_out_shift,
          bin_start: seq_frames[ing_seq_job.frame].bin_start,
          bin_count: seq_frames[ing_seq_job.frame].bin_count
      };
    end
  end

  // Build the transform, channel v = t x R + r
  always_comb begin
    entry_s1 = '0;
    entry_s1.desc.job = JobRange;
    entry_s1.desc.frame = job_s1.frame;
    entry_s1.desc.channel = product_s1 + ChannelWidth'(job_s1.lane_rank);
    entry_s1.desc.index = IndexWidth'(job_s1.loop);
    entry_s1.desc.aux = '0;
    entry_s1.desc.fft_shift = '0;
    entry_s1.desc.out_shift = frame_s1.range_out_shift;
    entry_s1.desc.bin_start = frame_s1.bin_start;
    entry_s1.desc.bin_count = frame_s1.bin_count;
    entry_s1.size = frame_s1.range_size;
    entry_s1.schedule = frame_s1.range_schedule;
    entry_s1.half = job_s1.half;
    entry_s1.slot = job_s1.slot;
  end

  // Pass a job straight to an engine when the queue is empty
  assign head_valid = queue_out_valid || valid_s1;
  assign head_entry = queue_out_valid ? queue_head : entry_s1;
  assign queue_push = valid_s1 && (queue_out_valid || !queue_pop);

  mrs_fifo #(
      .Width($bits(queue_entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_in_ready),
      .in_data  (entry_s1),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .level    (queue_level)
  );

  // Prefer an idle engine, otherwise alternate
  always_comb begin
    if (input0_jobs_ready && input1_jobs_ready) begin
      if (input0_jobs_idle != input1_jobs_idle) begin
        pick_input1 = input1_jobs_idle;
      end else begin
        pick_input1 = pick_q;
      end
    end else begin
      pick_input1 = input1_jobs_ready;
    end
  end

  assign jobs_input0_valid = head_valid && !pick_input1;
  assign jobs_input1_valid = head_valid && pick_input1;
  assign queue_pop = (jobs_input0_valid && input0_jobs_ready) ||
      (jobs_input1_valid && input1_jobs_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= 1'b0;
    end else if (queue_pop) begin
      pick_q <= !pick_input1;
    end
  end

  assign jobs_input_desc = head_entry.desc;
  assign jobs_input_size = head_entry.size;
  assign jobs_input_schedule = head_entry.schedule;
  assign jobs_input_half = head_entry.half;
  assign jobs_input_slot = head_entry.slot;

endmodule
