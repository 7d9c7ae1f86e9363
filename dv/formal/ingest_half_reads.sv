// Chirp-buffer read ownership proof harness

module mrs_ingest_half_reads_fv (
    input logic                                               clk,
    input logic                                               acquire,
    input logic                                               acquire_half,
    input logic                 [  mrs_pkg::FrameIdWidth-1:0] acquire_frame,
    input mrs_pkg::size_code_t                                acquire_log_size,
    input logic                 [                        4:0] acquire_lane_count,
    input logic                                               record,
    input logic                                               record_half,
    input logic                 [mrs_pkg::ChirpSlotWidth-1:0] record_slot,
    input logic                 [   mrs_pkg::TxSlotWidth-1:0] record_tx,
    input logic                 [     mrs_pkg::LoopWidth-1:0] record_loop,
    input logic                                               close,
    input logic                                               close_half,
    input logic                                               write_valid,
    input logic                                               write_half,
    input mrs_pkg::frame_desc_t [ mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input logic                 [ mrs_pkg::NumFrameSlots-1:0] frames_input_aborted,
    input logic                 [                        1:0] ro_fft_advance
);

  import mrs_pkg::*;

  // Small chirps and groups, and a short drain
  localparam int unsigned LogMaxSize = 4;
  localparam int unsigned MinLogSize = 3;
  localparam int unsigned MaxLanes = 2;
  localparam int unsigned MaxRecords = 2;
  localparam int unsigned DrainCycles = 2;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumPipelines = 2;
  localparam int unsigned CountWidth = 12;
  localparam int unsigned TagWidth = 2;

  // Hold reset for the first cycle only
  bit   boot_q = 1'b0;
  logic rst_n;
  always @(posedge clk) begin
    boot_q <= 1'b1;
  end
  assign rst_n = boot_q;

  half_state_t [NumHalves-1:0] half_state;
  logic [NumHalves-1:0] open_q;
  logic [NumHalves-1:0][CountWidth-1:0] records_q;
  logic [NumHalves-1:0][FrameIdWidth-1:0] read_frame;
  size_code_t [NumHalves-1:0] read_log_size;
  logic [NumPipelines-1:0] done;
  logic [NumPipelines-1:0] done_half;
  logic job_valid;
  range_job_t job;
  logic job_ready;
  logic [NumPipelines-1:0] input_valid;
  logic [NumPipelines-1:0] input_ready;
  logic [NumPipelines-1:0] input_idle;
  xform_desc_t input_desc;
  size_code_t input_size;
  fft_schedule_t input_schedule;
  logic input_half;
  logic [ChirpSlotWidth-1:0] input_slot;
  logic [NumPipelines-1:0] read_valid;
  logic [NumPipelines-1:0] read_half;
  logic [NumPipelines-1:0][ChirpSlotWidth-1:0] read_slot;
  logic [NumPipelines-1:0] read_ready;
  logic [NumPipelines-1:0] data_valid;
  sample_t [NumPipelines-1:0] data;
  logic [NumPipelines-1:0] data_last;
  logic [NumPipelines-1:0] data_ready;
  logic [NumPipelines-1:0] buffer_request;
  logic [NumPipelines-1:0] buffer_half;
  logic [NumPipelines-1:0][2:0] buffer_bank;
  logic [NumPipelines-1:0][10:0] buffer_row;
  logic [NumPipelines-1:0][TagWidth-1:0] buffer_tag;
  logic [NumPipelines-1:0] buffer_grant;
  logic [NumPipelines-1:0] buffer_valid;
  logic [NumPipelines-1:0][1:0][EccWordWidth-1:0] buffer_code;
  logic [NumPipelines-1:0][TagWidth-1:0] buffer_read_tag;

  // Follow the group the front end holds in each half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      records_q <= '0;
    end else begin
      for (int unsigned half = 0; half < NumHalves; half++) begin
        if (acquire && acquire_half == 1'(half)) begin
          open_q[half] <= 1'b1;
          records_q[half] <= '0;
        end else if (close && close_half == 1'(half)) begin
          open_q[half] <= 1'b0;
        end else if (record && record_half == 1'(half)) begin
          records_q[half] <= records_q[half] + 1'b1;
        end
      end
    end
  end

  // Acquire a free half, record chirps and close it as the front end does. A
  // close counts the record of its own cycle. Writes go only to a half in its
  // writing state, which the write ownership proof checks on the whole ingest.
  logic [CountWidth-1:0] close_count;
  logic acquire_legal;
  logic record_legal;
  logic close_legal;
  logic write_legal;

  assign acquire_legal = !acquire || (half_state[acquire_half] == HalfFree &&
      acquire_frame < FrameIdWidth'(NumFrameSlots) &&
      !open_q[acquire_half] && acquire_log_size >= size_code_t'(MinLogSize) &&
      acquire_log_size <= size_code_t'(LogMaxSize) && acquire_lane_count != '0 &&
      acquire_lane_count <= 5'(MaxLanes));
  assign record_legal = !record || (open_q[record_half] &&
      !(acquire && acquire_half == record_half) && records_q[record_half] < CountWidth'(MaxRecords));
  assign close_legal = !close || (open_q[close_half] && !(acquire && acquire_half == close_half));
  assign close_count = records_q[close_half] + CountWidth'(record && record_half == close_half);
  assign write_legal = !write_valid || half_state[write_half] == HalfWriting;

  always_comb begin
    assume (acquire_legal);
    assume (record_legal);
    assume (close_legal);
    assume (write_legal);
  end

  mrs_ingest_jobs #(
      .DrainCycles(DrainCycles)
  ) u_halves (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .front_jobs_acquire           (acquire),
      .front_jobs_acquire_half      (acquire_half),
      .front_jobs_acquire_frame     (acquire_frame),
      .front_jobs_acquire_log_size  (acquire_log_size),
      .front_jobs_acquire_lane_count(acquire_lane_count),
      .front_jobs_record            (record),
      .front_jobs_record_half       (record_half),
      .front_jobs_record_index      (ChirpSlotWidth'(records_q[record_half])),
      .front_jobs_record_slot       (record_slot),
      .front_jobs_record_tx         (record_tx),
      .front_jobs_record_loop       (record_loop),
      .front_jobs_close             (close),
      .front_jobs_close_half        (close_half),
      .front_jobs_close_count       (close_count),
      .jobs_front_state             (half_state),
      .jobs_read_frame              (read_frame),
      .jobs_read_log_size           (read_log_size),
      .read_jobs_done               (done),
      .read_jobs_done_half          (done_half),
      .ing_seq_job_valid            (job_valid),
      .ing_seq_job                  (job),
      .seq_ing_job_ready            (job_ready)
  );

  mrs_ingest_buffer #(
      .TagWidth(TagWidth)
  ) u_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .lanes_buffer_write (write_valid),
      .lanes_buffer_half  (write_half),
      .lanes_buffer_second(1'b0),
      .lanes_buffer_bank  ('0),
      .lanes_buffer_row   ('0),
      .lanes_buffer_code  ('0),
      .host_ing_inject    ('0),
      .read_buffer_request(buffer_request),
      .read_buffer_half   (buffer_half),
      .read_buffer_bank   (buffer_bank),
      .read_buffer_row    (buffer_row),
      .read_buffer_tag    (buffer_tag),
      .buffer_read_grant  (buffer_grant),
      .buffer_read_valid  (buffer_valid),
      .buffer_read_code   (buffer_code),
      .buffer_read_tag    (buffer_read_tag)
  );

  mrs_sequencer_jobs u_jobs (
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_seq_job_valid  (job_valid),
      .ing_seq_job        (job),
      .seq_ing_job_ready  (job_ready),
      .seq_frames         (seq_frames),
      .jobs_input0_valid  (input_valid[0]),
      .input0_jobs_ready  (input_ready[0]),
      .input0_jobs_idle   (input_idle[0]),
      .jobs_input1_valid  (input_valid[1]),
      .input1_jobs_ready  (input_ready[1]),
      .input1_jobs_idle   (input_idle[1]),
      .jobs_input_desc    (input_desc),
      .jobs_input_size    (input_size),
      .jobs_input_schedule(input_schedule),
      .jobs_input_half    (input_half),
      .jobs_input_slot    (input_slot)
  );

  // Run both engines with no post-processing stream. The free advance
  // already gives every pattern in which a range transform takes its samples.
  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_pipe
    mrs_sequencer_input u_input (
        .clk                       (clk),
        .rst_n                     (rst_n),
        .jobs_input_valid          (input_valid[pipe]),
        .input_jobs_ready          (input_ready[pipe]),
        .input_jobs_idle           (input_idle[pipe]),
        .jobs_input_desc           (input_desc),
        .jobs_input_size           (input_size),
        .jobs_input_schedule       (input_schedule),
        .jobs_input_half           (input_half),
        .jobs_input_slot           (input_slot),
        .frames_input_aborted      (frames_input_aborted),
        .seq_frames                (seq_frames),
        .dr_seq_valid              (1'b0),
        .dr_seq_ready              (),
        .dr_seq_data               ('0),
        .dr_seq_first              (1'b0),
        .dr_seq_last               (1'b0),
        .dr_seq_desc               ('0),
        .ang_seq_valid             (1'b0),
        .ang_seq_ready             (),
        .ang_seq_data              ('0),
        .ang_seq_first             (1'b0),
        .ang_seq_last              (1'b0),
        .ang_seq_desc              ('0),
        .seq_ing_read_valid        (read_valid[pipe]),
        .seq_ing_read_half         (read_half[pipe]),
        .seq_ing_read_slot         (read_slot[pipe]),
        .ing_seq_read_ready        (read_ready[pipe]),
        .ing_seq_data_valid        (data_valid[pipe]),
        .ing_seq_data              (data[pipe]),
        .ing_seq_data_last         (data_last[pipe]),
        .seq_ing_data_ready        (data_ready[pipe]),
        .ro_fft_advance            (ro_fft_advance[pipe]),
        .seq_fft_data              (),
        .seq_fft_tag               (),
        .seq_fft_desc              (),
        .input_frames_discard      (),
        .input_frames_discard_frame(),
        .input_frames_issue        (),
        .input_frames_issue_frame  (),
        .input_host_busy           ()
    );

    mrs_ingest_read u_read (
        .clk                (clk),
        .rst_n              (rst_n),
        .seq_ing_read_valid (read_valid[pipe]),
        .seq_ing_read_half  (read_half[pipe]),
        .seq_ing_read_slot  (read_slot[pipe]),
        .ing_seq_read_ready (read_ready[pipe]),
        .ing_seq_data_valid (data_valid[pipe]),
        .ing_seq_data       (data[pipe]),
        .ing_seq_data_last  (data_last[pipe]),
        .seq_ing_data_ready (data_ready[pipe]),
        .jobs_read_log_size (read_log_size),
        .read_buffer_request(buffer_request[pipe]),
        .read_buffer_half   (buffer_half[pipe]),
        .read_buffer_bank   (buffer_bank[pipe]),
        .read_buffer_row    (buffer_row[pipe]),
        .read_buffer_tag    (buffer_tag[pipe]),
        .buffer_read_grant  (buffer_grant[pipe]),
        .buffer_read_valid  (buffer_valid[pipe]),
        .buffer_read_code   (buffer_code[pipe]),
        .buffer_read_tag    (buffer_read_tag[pipe]),
        .read_jobs_done     (done[pipe]),
        .read_jobs_done_half(done_half[pipe]),
        .read_events_single (),
        .read_events_double (),
        .read_events_half   ()
    );
  end

  // Reach a write of one half during a read of the other, and a half read,
  // freed and acquired again. Run the file in cover mode to see them.
  logic [NumHalves-1:0] freed_q;
  logic write_during_read;
  logic reused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else begin
      for (int unsigned half = 0; half < NumHalves; half++) begin
        if (u_halves.release_half[half]) begin
          freed_q[half] <= 1'b1;
        end
      end
    end
  end

  assign write_during_read = write_valid && buffer_grant[0] && buffer_half[0] != write_half;
  assign reused = acquire && freed_q[acquire_half];

  always_comb begin
    cover (write_during_read);
    cover (reused);
  end

  // Check the read ownership of both halves
  mrs_ingest_half_read_chk u_half_read_chk (
      .clk         (clk),
      .rst_n       (rst_n),
      .half_state  (half_state),
      .write_valid (write_valid),
      .write_half  (write_half),
      .read_grant  (buffer_grant),
      .read_half   (buffer_half),
      .access_valid(u_buffer.grant_r1),
      .access_half (u_buffer.half_r1)
  );

endmodule
