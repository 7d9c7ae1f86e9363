// Ingest unit testbench

module mrs_ingest_tb #(
    parameter int unsigned IngestNumLanes = mrs_pkg::NumLanes
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       fe_valid,
    input  logic [mrs_pkg::NumLanes*mrs_pkg::SampleWidth-1:0] fe_i,
    input  logic [mrs_pkg::NumLanes*mrs_pkg::SampleWidth-1:0] fe_q,
    input  logic                                       fe_frame_start,
    input  logic                                       fe_chirp_start,
    input  logic [                                3:0] fe_tx_slot,
    input  logic                                       end_frame,
    input  logic [                               15:0] lane_mask,
    input  logic [                                3:0] range_size,
    input  logic [                                3:0] tx_slots,
    input  logic                                       ddm_enable,
    input  logic [                                3:0] log_loops,
    input  logic [                               11:0] group_chirps,
    input  logic                                       dc_enable,
    input  logic                                       window_enable,
    input  logic                                       blank_enable,
    input  logic [                               15:0] blank_threshold,
    output logic                                       job_valid,
    input  logic                                       job_ready,
    output logic                                       job_half,
    output logic [                               10:0] job_slot,
    output logic [                                1:0] job_frame,
    output logic [                                8:0] job_loop,
    output logic [                                3:0] job_tx,
    output logic [                                3:0] job_rank,
    input  logic                                       read_valid,
    output logic                                       read_ready,
    input  logic                                       read_half,
    input  logic [                               10:0] read_slot,
    output logic                                       data_valid,
    output logic [                               15:0] data_i,
    output logic [                               15:0] data_q,
    output logic                                       data_last,
    input  logic                                       data_ready,
    input  logic                                       read1_valid,
    output logic                                       read1_ready,
    input  logic                                       read1_half,
    input  logic [                               10:0] read1_slot,
    output logic                                       data1_valid,
    output logic [                               15:0] data1_i,
    output logic [                               15:0] data1_q,
    output logic                                       data1_last,
    input  logic                                       data1_ready,
    output logic [                                1:0] buffer_refused,
    output logic [           mrs_pkg::ChirpBlankedWidth-1:0] blanked,
    output logic [                                1:0] blanked_frame,
    output logic [           mrs_pkg::ChirpBlankedWidth-1:0] event_blanked,
    output logic                                       event_stored,
    output logic                                       event_dropped,
    output logic [                                4:0] event_cause,
    output logic [        mrs_pkg::ChirpPositionWidth-1:0] event_missing,
    output logic                                       frame_end,
    output logic [                               31:0] lane_count
);

  import mrs_pkg::NumFrameSlots;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::WindowCoefWidth;
  import mrs_pkg::frame_desc_t;
  import mrs_pkg::host_event_t;
  import mrs_pkg::range_job_t;
  import mrs_pkg::sample_t;
  import mrs_pkg::sample_word_t;

  // Test window, 1.0 at index 0 and falling by 61 per index
  localparam int unsigned WindowOne = 1 << 17;
  localparam int unsigned WindowStep = 61;

  sample_word_t [IngestNumLanes-1:0] fe_i_lanes;
  sample_word_t [IngestNumLanes-1:0] fe_q_lanes;
  frame_desc_t desc;
  frame_desc_t [NumFrameSlots-1:0] frames;
  logic frame_decide_q;
  logic [FrameIdWidth-1:0] frame_slot_q;
  logic frame_start;
  logic window_valid;
  logic window_bank;
  logic [10:0] window_index;
  logic [10:0] window_index_s1;
  logic [WindowCoefWidth-1:0] window_coef_q;
  host_event_t host_event;
  range_job_t job;
  sample_t data;
  sample_t data1;

  // Take the lowest lanes of the inputs in a reduced build
  assign fe_i_lanes = fe_i[IngestNumLanes*mrs_pkg::SampleWidth-1:0];
  assign fe_q_lanes = fe_q[IngestNumLanes*mrs_pkg::SampleWidth-1:0];
  assign lane_count = IngestNumLanes;

  // Build the profile of every frame slot
  always_comb begin
    desc = '0;
    desc.lane_mask = lane_mask;
    desc.tx_slots = tx_slots;
    desc.ddm.enable = ddm_enable;
    desc.log_loops = log_loops;
    desc.range_size = range_size;
    desc.group_chirps = group_chirps;
    desc.dc_enable = dc_enable;
    desc.range_window_enable = window_enable;
    desc.blank_enable = blank_enable;
    desc.blank_threshold = blank_threshold;
  end

  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_frames
    assign frames[slot] = desc;
  end

  // Give each frame the next slot, decided in the cycle after the frame-start
  // pulse and shown in the cycle after that, as the sequencer answers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_decide_q <= 1'b0;
      frame_slot_q <= '0;
    end else begin
      frame_decide_q <= frame_start;
      if (frame_decide_q) begin
        frame_slot_q <= (frame_slot_q == FrameIdWidth'(NumFrameSlots - 1)) ? '0 : frame_slot_q + 1'b1;
      end
    end
  end

  // Answer a window read two cycles after its request
  always_ff @(posedge clk) begin
    if (window_valid) begin
      window_index_s1 <= window_index;
    end
    window_coef_q <= WindowCoefWidth'(WindowOne - WindowStep * window_index_s1);
  end

  mrs_ingest #(
      .NumLanes(IngestNumLanes)
  ) u_ingest (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fe_valid             (fe_valid),
      .fe_i                 (fe_i_lanes),
      .fe_q                 (fe_q_lanes),
      .fe_frame_start       (fe_frame_start),
      .fe_chirp_start       (fe_chirp_start),
      .fe_tx_slot           (fe_tx_slot),
      .host_ing_enable      (1'b1),
      .host_ing_end_frame   (end_frame),
      .host_ing_inject      (2'b00),
      .ing_host_window_valid(window_valid),
      .ing_host_window_bank (window_bank),
      .ing_host_window_index(window_index),
      .host_ing_window_coef (window_coef_q),
      .ing_host_event       (host_event),
      .ing_seq_frame_start  (frame_start),
      .seq_ing_frame_valid  (1'b1),
      .seq_ing_frame_slot   (frame_slot_q),
      .seq_frames           (frames),
      .ing_seq_frame_end    (frame_end),
      .ing_seq_missing      (),
      .ing_seq_chirp_stored (),
      .ing_seq_chirp_frame  (),
      .ing_seq_chirp_loop   (),
      .ing_seq_chirp_tx     (),
      .ing_seq_blanked      (blanked),
      .ing_seq_blanked_frame(blanked_frame),
      .ing_seq_ecc_double   (),
      .ing_seq_ecc_frame    (),
      .ing_seq_job_valid    (job_valid),
      .ing_seq_job          (job),
      .seq_ing_job_ready    (job_ready),
      .seq_ing_read0_valid  (read_valid),
      .seq_ing_read0_half   (read_half),
      .seq_ing_read0_slot   (read_slot),
      .ing_seq_read0_ready  (read_ready),
      .ing_seq_data0_valid  (data_valid),
      .ing_seq_data0        (data),
      .ing_seq_data0_last   (data_last),
      .seq_ing_data0_ready  (data_ready),
      .seq_ing_read1_valid  (read1_valid),
      .seq_ing_read1_half   (read1_half),
      .seq_ing_read1_slot   (read1_slot),
      .ing_seq_read1_ready  (read1_ready),
      .ing_seq_data1_valid  (data1_valid),
      .ing_seq_data1        (data1),
      .ing_seq_data1_last   (data1_last),
      .seq_ing_data1_ready  (data1_ready)
  );

  assign job_half = job.half;
  assign job_slot = job.slot;
  assign job_frame = job.frame;
  assign job_loop = job.loop;
  assign job_tx = job.tx_slot;
  assign job_rank = job.lane_rank;
  assign data_i = data.i;
  assign data_q = data.q;
  assign data1_i = data1.i;
  assign data1_q = data1.q;

  // Show the ports that lose a chirp-buffer bank conflict
  assign buffer_refused = u_ingest.read_buffer_request & ~u_ingest.buffer_read_grant;
  assign event_blanked = host_event.blanked;
  assign event_stored = host_event.chirp_stored;
  assign event_dropped = host_event.chirp_dropped;
  assign event_cause = host_event.drop_cause;
  assign event_missing = host_event.missing_count;

endmodule
