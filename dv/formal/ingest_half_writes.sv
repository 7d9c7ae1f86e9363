// Chirp-buffer write ownership proof harness

module mrs_ingest_half_writes_fv (
    input logic clk,
    input logic fe_valid,
    input mrs_pkg::sample_word_t [mrs_pkg::NumLanes-1:0] fe_i,
    input mrs_pkg::sample_word_t [mrs_pkg::NumLanes-1:0] fe_q,
    input logic fe_frame_start,
    input logic fe_chirp_start,
    input logic [mrs_pkg::TxSlotWidth-1:0] fe_tx_slot,
    input logic host_ing_enable,
    input logic host_ing_end_frame,
    input logic [1:0] host_ing_inject,
    input logic [mrs_pkg::WindowCoefWidth-1:0] host_ing_window_coef,
    input logic seq_ing_frame_valid,
    input logic [mrs_pkg::FrameIdWidth-1:0] seq_ing_frame_slot,
    input mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input logic job_ready,
    input logic [1:0] read_valid,
    input logic [1:0] read_half,
    input logic [1:0][mrs_pkg::ChirpSlotWidth-1:0] read_slot,
    input logic [1:0] data_ready
);

  import mrs_pkg::*;

  // Small largest transform and small frames
  localparam int unsigned MaxSize = 16;
  localparam int unsigned LogMaxSize = $clog2(MaxSize);
  localparam int unsigned MinLogSize = 3;
  localparam int unsigned MaxTxSlots = 2;
  localparam int unsigned MaxLogLoops = 1;
  localparam int unsigned MaxGroup = 2;
  localparam int unsigned NumPipelines = 2;

  // Hold reset for the first cycle only
  bit   boot_q = 1'b0;
  logic rst_n;
  always @(posedge clk) begin
    boot_q <= 1'b1;
  end
  assign rst_n = boot_q;

  logic job_valid;
  range_job_t job;
  logic [NumPipelines-1:0] read_ready;
  logic [NumPipelines-1:0] data_valid;
  sample_t [NumPipelines-1:0] data;
  logic [NumPipelines-1:0] data_last;

  // Keep every frame descriptor small, with any lane mask
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_slot
    logic size_legal;
    logic frame_legal;

    assign size_legal = seq_frames[slot].range_size >= size_code_t'(MinLogSize) &&
        seq_frames[slot].range_size <= size_code_t'(LogMaxSize);
    assign frame_legal = seq_frames[slot].tx_slots != '0 &&
        seq_frames[slot].tx_slots <= TxSlotWidth'(MaxTxSlots) &&
        seq_frames[slot].log_loops <= 4'(MaxLogLoops) && seq_frames[slot].group_chirps != '0 &&
        seq_frames[slot].group_chirps <= 12'(MaxGroup);

    always_comb begin
      assume (size_legal);
      assume (frame_legal);
    end
  end

  // Answer a frame-start with a slot that exists
  logic answer_legal;

  assign answer_legal = !seq_ing_frame_valid || seq_ing_frame_slot < FrameIdWidth'(NumFrameSlots);

  always_comb begin
    assume (answer_legal);
  end

  mrs_ingest u_ingest (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_valid             (fe_valid),
      .fe_i                 (fe_i),
      .fe_q                 (fe_q),
      .fe_frame_start       (fe_frame_start),
      .fe_chirp_start       (fe_chirp_start),
      .fe_tx_slot           (fe_tx_slot),
      .host_ing_enable      (host_ing_enable),
      .host_ing_end_frame   (host_ing_end_frame),
      .host_ing_inject      (host_ing_inject),
      .ing_host_window_valid(),
      .ing_host_window_bank (),
      .ing_host_window_index(),
      .host_ing_window_coef (host_ing_window_coef),
      .ing_host_event       (),
      .ing_seq_frame_start  (),
      .seq_ing_frame_valid  (seq_ing_frame_valid),
      .seq_ing_frame_slot   (seq_ing_frame_slot),
      .seq_frames           (seq_frames),
      .ing_seq_frame_end    (),
      .ing_seq_missing      (),
      .ing_seq_chirp_stored (),
      .ing_seq_chirp_frame  (),
      .ing_seq_chirp_loop   (),
      .ing_seq_chirp_tx     (),
      .ing_seq_blanked      (),
      .ing_seq_blanked_frame(),
      .ing_seq_ecc_double   (),
      .ing_seq_ecc_frame    (),
      .ing_seq_job_valid    (job_valid),
      .ing_seq_job          (job),
      .seq_ing_job_ready    (job_ready),
      .seq_ing_read0_valid  (read_valid[0]),
      .seq_ing_read0_half   (read_half[0]),
      .seq_ing_read0_slot   (read_slot[0]),
      .ing_seq_read0_ready  (read_ready[0]),
      .ing_seq_data0_valid  (data_valid[0]),
      .ing_seq_data0        (data[0]),
      .ing_seq_data0_last   (data_last[0]),
      .seq_ing_data0_ready  (data_ready[0]),
      .seq_ing_read1_valid  (read_valid[1]),
      .seq_ing_read1_half   (read_half[1]),
      .seq_ing_read1_slot   (read_slot[1]),
      .ing_seq_read1_ready  (read_ready[1]),
      .ing_seq_data1_valid  (data_valid[1]),
      .ing_seq_data1        (data[1]),
      .ing_seq_data1_last   (data_last[1]),
      .seq_ing_data1_ready  (data_ready[1])
  );

  // Reach a write after its half closed, the close of a half on a stored
  // chirp and a write 40 cycles after a close, which only a blanking flush
  // makes. Run the file in cover mode to see them. The drain is the one of
  // the shipped build.
  localparam int unsigned DrainCycles = 47;
  localparam int unsigned FlushDelay = 40;

  logic late_write;
  logic stored_close;
  logic flush_write;

  assign late_write = u_ingest.lanes_buffer_write &&
      u_ingest.u_jobs.drain_q[u_ingest.lanes_buffer_half] != '0;
  assign stored_close = u_ingest.front_jobs_close && u_ingest.front_jobs_record;
  assign flush_write = late_write &&
      u_ingest.u_jobs.drain_q[u_ingest.lanes_buffer_half] <= DrainCycles - FlushDelay;

  always_comb begin
    cover (late_write);
    cover (stored_close);
    cover (flush_write);
  end

endmodule

// Check the write ownership of both halves
bind mrs_ingest mrs_ingest_half_write_chk u_half_write_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .half_state (jobs_front_state),
    .write_valid(lanes_buffer_write),
    .write_half (lanes_buffer_half)
);
