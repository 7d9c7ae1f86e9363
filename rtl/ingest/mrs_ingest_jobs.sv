// Chirp-buffer halves and range job queue

module mrs_ingest_jobs #(
    // The blanking flush writes the last samples of a chirp up to 41 cycles after
    // its Nth valid, so a closed half waits this long before its jobs are offered
    parameter int unsigned DrainCycles = 47
) (
    input logic clk,
    input logic rst_n,
    input logic front_jobs_acquire,
    input logic front_jobs_acquire_half,
    input logic [mrs_pkg::FrameIdWidth-1:0] front_jobs_acquire_frame,
    input mrs_pkg::size_code_t front_jobs_acquire_log_size,
    input logic [4:0] front_jobs_acquire_lane_count,
    input logic front_jobs_record,
    input logic front_jobs_record_half,
    input logic [mrs_pkg::ChirpSlotWidth-1:0] front_jobs_record_index,
    input logic [mrs_pkg::ChirpSlotWidth-1:0] front_jobs_record_slot,
    input logic [mrs_pkg::TxSlotWidth-1:0] front_jobs_record_tx,
    input logic [mrs_pkg::LoopWidth-1:0] front_jobs_record_loop,
    input logic front_jobs_close,
    input logic front_jobs_close_half,
    input logic [11:0] front_jobs_close_count,
    output mrs_pkg::half_state_t [1:0] jobs_front_state,
    output logic [1:0][mrs_pkg::FrameIdWidth-1:0] jobs_read_frame,
    output mrs_pkg::size_code_t [1:0] jobs_read_log_size,
    input logic [1:0] read_jobs_done,
    input logic [1:0] read_jobs_done_half,
    output logic ing_seq_job_valid,
    output mrs_pkg::range_job_t ing_seq_job,
    input logic seq_ing_job_ready
);

  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::ChirpSlotWidth;
  import mrs_pkg::TxSlotWidth;
  import mrs_pkg::LoopWidth;
  import mrs_pkg::size_code_t;
  import mrs_pkg::half_state_t;
  import mrs_pkg::range_job_t;
  import mrs_pkg::HalfFree;
  import mrs_pkg::HalfWriting;
  import mrs_pkg::HalfClosed;
  import mrs_pkg::HalfReading;

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned RecordDepth = 2048;
  localparam int unsigned CountWidth = 12;
  localparam int unsigned LaneCountWidth = 5;
  localparam int unsigned RankWidth = 4;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueLevelWidth = $clog2(QueueDepth + 1);

  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  if (DrainCycles < 1) begin : g_drain_check
    $error("mrs_ingest_jobs: DrainCycles must be at least 1");
  end

  typedef struct packed {
    logic [ChirpSlotWidth-1:0] slot;
    logic [TxSlotWidth-1:0] tx;
    logic [LoopWidth-1:0] loop;
  } record_t;

  typedef struct packed {
    record_t record;
    logic last;
  } queue_entry_t;

  // Half state
  half_state_t [NumHalves-1:0] state_q;
  logic [NumHalves-1:0][FrameIdWidth-1:0] frame_q;
  size_code_t [NumHalves-1:0] log_size_q;
  logic [NumHalves-1:0][LaneCountWidth-1:0] lane_count_q;
  logic [NumHalves-1:0][CountWidth-1:0] record_count_q;
  logic [NumHalves-1:0][DrainWidth-1:0] drain_q;
  logic [NumHalves-1:0][CountWidth-1:0] issued_q;
  logic [NumHalves-1:0][CountWidth-1:0] done_q;
  logic [NumHalves-1:0] offered_all_q;
  logic [NumHalves-1:0] release_half;

  // Emitter
  logic emit_half_q;
  logic emit_active_q;
  logic [CountWidth-1:0] emit_read_q;
  logic [CountWidth-1:0] emit_count_q;
  logic [LaneCountWidth-1:0] emit_lanes_q;
  logic [RankWidth-1:0] emit_rank_q;
  logic emit_start;
  logic emit_skip;
  logic record_read;
  logic record_read_s1;
  logic record_last_s1;
  record_t record_rdata[NumHalves];
  record_t record_rdata_s1;
  logic queue_out_valid;
  queue_entry_t queue_head;
  logic queue_pop;
  logic [QueueLevelWidth-1:0] queue_level;
  // Reads are issued against the level, the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic job_load;
  logic job_last_rank;
  logic job_accept;
  queue_entry_t queue_entry_s1;

  // Start the next closed half in turn, or free it when it holds no chirp
  assign emit_start = !emit_active_q && (state_q[emit_half_q] == HalfClosed) &&
      (record_count_q[emit_half_q] != '0);
  assign emit_skip = !emit_active_q && (state_q[emit_half_q] == HalfClosed) &&
      (record_count_q[emit_half_q] == '0);

  // Free a half once every job is taken and every slot read
  for (genvar half = 0; half < NumHalves; half++) begin : g_release
    assign release_half[half] = (state_q[half] == HalfReading) && offered_all_q[half] &&
        (issued_q[half] == done_q[half]);
  end

  // Move every half through its states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {HalfFree, HalfFree};
      drain_q <= '0;
      record_count_q <= '0;
    end else begin
      for (int unsigned half = 0; half < NumHalves; half++) begin
        if (front_jobs_acquire && front_jobs_acquire_half == 1'(half)) begin
          state_q[half] <= HalfWriting;
        end
        if (front_jobs_close && front_jobs_close_half == 1'(half)) begin
          drain_q[half] <= DrainWidth'(DrainCycles);
          record_count_q[half] <= front_jobs_close_count;
        end else if (drain_q[half] != '0) begin
          drain_q[half] <= drain_q[half] - 1'b1;
          if (drain_q[half] == DrainWidth'(1)) begin
            state_q[half] <= HalfClosed;
          end
        end
        if ((emit_start || emit_skip) && emit_half_q == 1'(half)) begin
          state_q[half] <= emit_start ? HalfReading : HalfFree;
        end
        if (release_half[half]) begin
          state_q[half] <= HalfFree;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned half = 0; half < NumHalves; half++) begin
      if (front_jobs_acquire && front_jobs_acquire_half == 1'(half)) begin
        frame_q[half] <= front_jobs_acquire_frame;
        log_size_q[half] <= front_jobs_acquire_log_size;
        lane_count_q[half] <= front_jobs_acquire_lane_count;
      end
    end
  end

  // Count jobs taken and slots read per half
  assign job_accept = ing_seq_job_valid && seq_ing_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      done_q <= '0;
      offered_all_q <= '0;
    end else begin
      for (int unsigned half = 0; half < NumHalves; half++) begin
        logic [1:0] done_now;
        done_now = '0;
        for (int unsigned port = 0; port < NumPorts; port++) begin
          done_now = done_now + 2'(read_jobs_done[port] && read_jobs_done_half[port] == 1'(half));
        end
        if (release_half[half]) begin
          issued_q[half] <= '0;
          done_q[half] <= '0;
          offered_all_q[half] <= 1'b0;
        end else begin
          if (job_accept && ing_seq_job.half == 1'(half)) begin
            issued_q[half] <= issued_q[half] + 1'b1;
            if (ing_seq_job.last_of_half) begin
              offered_all_q[half] <= 1'b1;
            end
          end
          done_q[half] <= done_q[half] + CountWidth'(done_now);
        end
      end
    end
  end

  // Keep the chirp records of each half
  for (genvar half = 0; half < NumHalves; half++) begin : g_record
    logic record_write;
    logic record_en;
    logic [ChirpSlotWidth-1:0] record_addr;
    record_t record_wdata;

    assign record_write = front_jobs_record && (front_jobs_record_half == 1'(half));
    assign record_en = record_write || (record_read && emit_half_q == 1'(half));
    assign record_addr = record_write ? front_jobs_record_index : ChirpSlotWidth'(emit_read_q);
    assign record_wdata = '{
            slot: front_jobs_record_slot,
            tx: front_jobs_record_tx,
            loop: front_jobs_record_loop
        };

    mrs_ram_sp #(
        .Depth(RecordDepth),
        .Width($bits(record_t))
    ) u_records (
        .clk  (clk),
        .en   (record_en),
        .we   (record_write),
        .addr (record_addr),
        .wdata(record_wdata),
        .rdata(record_rdata[half])
    );
  end

  // Fetch the records of the half being offered
  assign record_read = emit_active_q && (emit_read_q != emit_count_q) &&
      ((QueueLevelWidth + 1)'(queue_level) + (QueueLevelWidth + 1)'(record_read_s1) <
       (QueueLevelWidth + 1)'(QueueDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_half_q <= 1'b0;
      emit_active_q <= 1'b0;
      emit_read_q <= '0;
      emit_count_q <= '0;
      emit_lanes_q <= '0;
      record_read_s1 <= 1'b0;
      record_last_s1 <= 1'b0;
    end else begin
      record_read_s1 <= record_read;
      record_last_s1 <= record_read && (emit_read_q == emit_count_q - 1'b1);
      if (emit_start) begin
        emit_active_q <= 1'b1;
        emit_read_q   <= '0;
        emit_count_q  <= record_count_q[emit_half_q];
        emit_lanes_q  <= lane_count_q[emit_half_q];
      end else begin
        if (record_read) begin
          emit_read_q <= emit_read_q + 1'b1;
        end
        if (job_load && queue_head.last && job_last_rank) begin
          emit_active_q <= 1'b0;
          emit_half_q   <= !emit_half_q;
        end
      end
      if (emit_skip) begin
        emit_half_q <= !emit_half_q;
      end
    end
  end

  assign record_rdata_s1 = record_rdata[emit_half_q];
  assign queue_entry_s1  = '{record: record_rdata_s1, last: record_last_s1};

  mrs_fifo #(
      .Width($bits(queue_entry_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_read_s1),
      .in_ready (queue_in_ready),
      .in_data  (queue_entry_s1),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .level    (queue_level)
  );

  // Offer one job per lane of every record
  assign job_load = queue_out_valid && (!ing_seq_job_valid || seq_ing_job_ready);
  assign job_last_rank = (LaneCountWidth'(emit_rank_q) == emit_lanes_q - 1'b1);
  assign queue_pop = job_load && job_last_rank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_seq_job_valid <= 1'b0;
      emit_rank_q <= '0;
    end else begin
      if (job_load) begin
        ing_seq_job_valid <= 1'b1;
        emit_rank_q <= job_last_rank ? '0 : emit_rank_q + 1'b1;
      end else if (seq_ing_job_ready) begin
        ing_seq_job_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      ing_seq_job.half <= emit_half_q;
      ing_seq_job.frame <= frame_q[emit_half_q];
      ing_seq_job.slot <= queue_head.record.slot + ChirpSlotWidth'(emit_rank_q);
      ing_seq_job.tx_slot <= queue_head.record.tx;
      ing_seq_job.loop <= queue_head.record.loop;
      ing_seq_job.lane_rank <= emit_rank_q;
      ing_seq_job.last_of_half <= queue_head.last && job_last_rank;
    end
  end

  assign jobs_front_state = state_q;
  assign jobs_read_frame = frame_q;
  assign jobs_read_log_size = log_size_q;

endmodule
