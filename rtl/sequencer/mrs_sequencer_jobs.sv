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
    output logic                                                 jobs_input0_describe,
    output logic                                                 jobs_input1_valid,
    input  logic                                                 input1_jobs_ready,
    input  logic                                                 input1_jobs_idle,
    output logic                                                 jobs_input1_describe,
    output mrs_pkg::xform_desc_t                                 jobs_input_desc,
    output mrs_pkg::size_code_t                                  jobs_input_size,
    output mrs_pkg::fft_schedule_t                               jobs_input_schedule,
    output logic                                                 jobs_input_half,
    output logic                   [mrs_pkg::ChirpSlotWidth-1:0] jobs_input_slot
);

  import mrs_pkg::*;

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic half;
    logic [FrameIdWidth-1:0] frame;
    logic [ChirpSlotWidth-1:0] slot;
    logic [TxSlotWidth-1:0] tx_slot;
    logic [LoopWidth-1:0] loop;
    logic [3:0] lane_rank;
  } queue_entry_t;

  typedef struct packed {
    logic [FrameIdWidth-1:0] frame;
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

  queue_entry_t offered;
  // The level check keeps the queue from filling, the checker watches in_ready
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

  // Stage 1: the fields of the dispatched job's frame and TX slot times lane count
  logic [1:0] describe_s1;
  job_fields_t job_s1;
  range_profile_t frame_s1;
  logic [ChannelWidth-1:0] product_s1;

  // Accept a job while the queue has room
  assign seq_ing_job_ready = queue_level < QueueLevelWidth'(QueueDepth);
  assign job_accept = ing_seq_job_valid && seq_ing_job_ready;

  assign offered = '{
          half: ing_seq_job.half,
          frame: ing_seq_job.frame,
          slot: ing_seq_job.slot,
          tx_slot: ing_seq_job.tx_slot,
          loop: ing_seq_job.loop,
          lane_rank: ing_seq_job.lane_rank
      };

  // Pass the offered job straight to an engine when the queue is empty, so
  // the engine requests its chirp-buffer slot in the cycle of the offer
  assign head_valid = queue_out_valid || job_accept;
  assign head_entry = queue_out_valid ? queue_head : offered;
  assign queue_push = job_accept && (queue_out_valid || !queue_pop);

  mrs_fifo #(
      .Width($bits(queue_entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_in_ready),
      .in_data  (offered),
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
  assign jobs_input_half = head_entry.half;
  assign jobs_input_slot = head_entry.slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= 1'b0;
    end else if (queue_pop) begin
      pick_q <= !pick_input1;
    end
  end

  // Look up the frame and multiply in the stage after dispatch. The TX slot
  // and the lane count are only 4 and 5 bits wide. The engine starts the
  // transform only once it holds the descriptor, which is well before its
  // first sample arrives from the chirp buffer.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      describe_s1 <= '0;
    end else begin
      describe_s1 <= {
        jobs_input1_valid && input1_jobs_ready, jobs_input0_valid && input0_jobs_ready
      };
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      job_s1 <= '{
          frame: head_entry.frame,
          loop: head_entry.loop,
          lane_rank: head_entry.lane_rank
      };
      product_s1 <= ChannelWidth'(head_entry.tx_slot) *
          ChannelWidth'(seq_frames[head_entry.frame].rx_count);
      frame_s1 <= '{
          range_size: seq_frames[head_entry.frame].range_size,
          range_schedule: seq_frames[head_entry.frame].range_schedule,
          range_out_shift: seq_frames[head_entry.frame].range_out_shift,
          bin_start: seq_frames[head_entry.frame].bin_start,
          bin_count: seq_frames[head_entry.frame].bin_count
      };
    end
  end

  // Build the transform, channel v = t x R + r
  always_comb begin
    jobs_input_desc = '0;
    jobs_input_desc.job = JobRange;
    jobs_input_desc.frame = job_s1.frame;
    jobs_input_desc.channel = product_s1 + ChannelWidth'(job_s1.lane_rank);
    jobs_input_desc.index = IndexWidth'(job_s1.loop);
    jobs_input_desc.out_shift = frame_s1.range_out_shift;
    jobs_input_desc.bin_start = frame_s1.bin_start;
    jobs_input_desc.bin_count = frame_s1.bin_count;
  end

  assign jobs_input_size = frame_s1.range_size;
  assign jobs_input_schedule = frame_s1.range_schedule;
  assign jobs_input0_describe = describe_s1[0];
  assign jobs_input1_describe = describe_s1[1];

endmodule
