// Sample ingest

module mrs_ingest #(
    parameter int unsigned NumLanes = mrs_pkg::NumLanes
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    fe_valid,
    input  mrs_pkg::sample_word_t [                   NumLanes-1:0] fe_i,
    input  mrs_pkg::sample_word_t [                   NumLanes-1:0] fe_q,
    input  logic                                                    fe_frame_start,
    input  logic                                                    fe_chirp_start,
    input  logic                  [       mrs_pkg::TxSlotWidth-1:0] fe_tx_slot,
    input  logic                                                    host_ing_enable,
    input  logic                                                    host_ing_end_frame,
    input  logic                  [                            1:0] host_ing_inject,
    output logic                                                    ing_host_window_valid,
    output logic                                                    ing_host_window_bank,
    output logic                  [                           10:0] ing_host_window_index,
    input  logic                  [   mrs_pkg::WindowCoefWidth-1:0] host_ing_window_coef,
    output mrs_pkg::host_event_t                                    ing_host_event,
    output logic                                                    ing_seq_frame_start,
    input  logic                                                    seq_ing_frame_valid,
    input  logic                  [      mrs_pkg::FrameIdWidth-1:0] seq_ing_frame_slot,
    input  mrs_pkg::frame_desc_t  [     mrs_pkg::NumFrameSlots-1:0] seq_frames,
    output logic                                                    ing_seq_frame_end,
    output logic                  [mrs_pkg::ChirpPositionWidth-1:0] ing_seq_missing,
    output logic                                                    ing_seq_chirp_stored,
    output logic                  [      mrs_pkg::FrameIdWidth-1:0] ing_seq_chirp_frame,
    output logic                  [         mrs_pkg::LoopWidth-1:0] ing_seq_chirp_loop,
    output logic                  [       mrs_pkg::TxSlotWidth-1:0] ing_seq_chirp_tx,
    output logic                  [ mrs_pkg::ChirpBlankedWidth-1:0] ing_seq_blanked,
    output logic                  [      mrs_pkg::FrameIdWidth-1:0] ing_seq_blanked_frame,
    output logic                                                    ing_seq_ecc_double,
    output logic                  [      mrs_pkg::FrameIdWidth-1:0] ing_seq_ecc_frame,
    output logic                                                    ing_seq_job_valid,
    output mrs_pkg::range_job_t                                     ing_seq_job,
    input  logic                                                    seq_ing_job_ready,
    input  logic                                                    seq_ing_read0_valid,
    input  logic                                                    seq_ing_read0_half,
    input  logic                  [    mrs_pkg::ChirpSlotWidth-1:0] seq_ing_read0_slot,
    output logic                                                    ing_seq_read0_ready,
    output logic                                                    ing_seq_data0_valid,
    output mrs_pkg::sample_t                                        ing_seq_data0,
    output logic                                                    ing_seq_data0_last,
    input  logic                                                    seq_ing_data0_ready,
    input  logic                                                    seq_ing_read1_valid,
    input  logic                                                    seq_ing_read1_half,
    input  logic                  [    mrs_pkg::ChirpSlotWidth-1:0] seq_ing_read1_slot,
    output logic                                                    ing_seq_read1_ready,
    output logic                                                    ing_seq_data1_valid,
    output mrs_pkg::sample_t                                        ing_seq_data1,
    output logic                                                    ing_seq_data1_last,
    input  logic                                                    seq_ing_data1_ready
);

  import mrs_pkg::SampleWidth;
  import mrs_pkg::TxSlotWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::ChirpSlotWidth;
  import mrs_pkg::ChirpPositionWidth;
  import mrs_pkg::LoopWidth;
  import mrs_pkg::LogMaxFftSize;
  import mrs_pkg::EccWordWidth;
  import mrs_pkg::sample_word_t;
  import mrs_pkg::size_code_t;
  import mrs_pkg::half_state_t;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned TagWidth = 2;

  // Lanes go through the pair engine two at a time and are ranked by index
  localparam bit LanesValid = NumLanes >= 4 && NumLanes <= mrs_pkg::NumLanes &&
      (NumLanes & (NumLanes - 1)) == 0;

  if (!LanesValid) begin : g_lanes_check
    $error(
        "mrs_ingest: NumLanes %0d is not a power of two from 4 to %0d", NumLanes, mrs_pkg::NumLanes
    );
  end

  // Registered front end
  logic fe_valid_s1;
  logic fe_frame_start_s1;
  logic fe_chirp_start_s1;
  logic [TxSlotWidth-1:0] fe_tx_slot_s1;
  logic host_end_frame_s1;
  sample_word_t [NumLanes-1:0] fe_i_s1;
  sample_word_t [NumLanes-1:0] fe_q_s1;

  // Front-end control to the lanes and the job queue
  logic front_lanes_sample_valid;
  logic front_lanes_sample_first;
  logic front_lanes_sample_last;
  logic front_lanes_write_start;
  size_code_t front_lanes_log_size;
  logic [NumLanes-1:0] front_lanes_lane_mask;
  logic front_lanes_dc_enable;
  logic front_blank_half;
  logic [ChirpSlotWidth-1:0] front_blank_slot;
  logic [LogMaxFftSize-1:0] front_blank_index;
  logic [4:0] front_blank_lane_count;
  logic [FrameIdWidth-1:0] front_blank_frame;
  logic front_blank_window_enable;
  logic front_blank_window_bank;
  logic front_blank_enable;
  logic [15:0] front_blank_threshold;
  half_state_t [1:0] jobs_front_state;
  logic front_jobs_acquire;
  logic front_jobs_acquire_half;
  logic [FrameIdWidth-1:0] front_jobs_acquire_frame;
  size_code_t front_jobs_acquire_log_size;
  logic [4:0] front_jobs_acquire_lane_count;
  logic front_jobs_record;
  logic front_jobs_record_half;
  logic [ChirpSlotWidth-1:0] front_jobs_record_index;
  logic [ChirpSlotWidth-1:0] front_jobs_record_slot;
  logic [TxSlotWidth-1:0] front_jobs_record_tx;
  logic [LoopWidth-1:0] front_jobs_record_loop;
  logic front_jobs_close;
  logic front_jobs_close_half;
  logic [11:0] front_jobs_close_count;
  logic front_event_stored;
  logic front_event_dropped;
  logic [4:0] front_event_cause;
  logic [ChirpPositionWidth-1:0] front_event_missing;
  logic front_event_extra_sample;
  logic front_event_extra_chirp;

  // Blanking look-ahead and the lane passes
  logic [NumLanes-1:0][1:0][SampleWidth:0] lanes_blank_diff;
  logic blank_lanes_start;
  logic blank_lanes_flush;
  logic blank_lanes_half;
  logic [ChirpSlotWidth-1:0] blank_lanes_slot;
  logic [LogMaxFftSize-1:0] blank_lanes_index;
  size_code_t blank_lanes_log_size;
  logic [4:0] blank_lanes_lane_count;
  logic [FrameIdWidth-1:0] blank_lanes_frame;
  logic blank_lanes_window_enable;
  logic [NumLanes-1:0][1:0][SampleWidth:0] blank_lanes_value;
  logic [NumLanes-1:0][2:0] blank_lanes_level;
  logic [1:0] lanes_blanked_count;
  logic lanes_blanked_restart;
  logic lanes_blanked_commit;
  logic [FrameIdWidth-1:0] lanes_blanked_frame;

  // Lanes to the chirp buffer
  logic lanes_buffer_write;
  logic lanes_buffer_half;
  logic lanes_buffer_second;
  logic [2:0] lanes_buffer_bank;
  logic [1:0][10:0] lanes_buffer_row;
  logic [1:0][EccWordWidth-1:0] lanes_buffer_code;

  // Read ports and the chirp buffer
  logic [NumPorts-1:0] read_buffer_request;
  logic [NumPorts-1:0] read_buffer_half;
  logic [NumPorts-1:0][2:0] read_buffer_bank;
  logic [NumPorts-1:0][10:0] read_buffer_row;
  logic [NumPorts-1:0][TagWidth-1:0] read_buffer_tag;
  logic [NumPorts-1:0] read_buffer_first;
  logic [NumPorts-1:0] buffer_read_grant;
  logic [NumPorts-1:0] buffer_read_valid;
  logic [NumPorts-1:0][1:0][EccWordWidth-1:0] buffer_read_code;
  logic [NumPorts-1:0][TagWidth-1:0] buffer_read_tag;
  logic [1:0][FrameIdWidth-1:0] jobs_read_frame;
  size_code_t [1:0] jobs_read_log_size;
  logic [NumPorts-1:0] read_jobs_done;
  logic [NumPorts-1:0] read_jobs_done_half;
  logic [NumPorts-1:0][1:0] read_events_single;
  logic [NumPorts-1:0][1:0] read_events_double;
  logic [NumPorts-1:0] read_events_half;

  // Register the front end
  mrs_ingest_input #(
      .NumLanes(NumLanes)
  ) u_input (
      .clk               (clk),
      .rst_n             (rst_n),
      .fe_valid          (fe_valid),
      .fe_i              (fe_i),
      .fe_q              (fe_q),
      .fe_frame_start    (fe_frame_start),
      .fe_chirp_start    (fe_chirp_start),
      .fe_tx_slot        (fe_tx_slot),
      .host_ing_enable   (host_ing_enable),
      .host_ing_end_frame(host_ing_end_frame),
      .fe_valid_s1       (fe_valid_s1),
      .fe_frame_start_s1 (fe_frame_start_s1),
      .fe_chirp_start_s1 (fe_chirp_start_s1),
      .fe_tx_slot_s1     (fe_tx_slot_s1),
      .host_end_frame_s1 (host_end_frame_s1),
      .fe_i_s1           (fe_i_s1),
      .fe_q_s1           (fe_q_s1)
  );

  mrs_ingest_front #(
      .NumLanes(NumLanes)
  ) u_front (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .fe_valid_s1                  (fe_valid_s1),
      .fe_frame_start_s1            (fe_frame_start_s1),
      .fe_chirp_start_s1            (fe_chirp_start_s1),
      .fe_tx_slot_s1                (fe_tx_slot_s1),
      .host_end_frame_s1            (host_end_frame_s1),
      .ing_seq_frame_start          (ing_seq_frame_start),
      .seq_ing_frame_valid          (seq_ing_frame_valid),
      .seq_ing_frame_slot           (seq_ing_frame_slot),
      .seq_frames                   (seq_frames),
      .ing_seq_frame_end            (ing_seq_frame_end),
      .ing_seq_missing              (ing_seq_missing),
      .ing_seq_chirp_stored         (ing_seq_chirp_stored),
      .ing_seq_chirp_frame          (ing_seq_chirp_frame),
      .ing_seq_chirp_loop           (ing_seq_chirp_loop),
      .ing_seq_chirp_tx             (ing_seq_chirp_tx),
      .front_lanes_sample_valid     (front_lanes_sample_valid),
      .front_lanes_sample_first     (front_lanes_sample_first),
      .front_lanes_sample_last      (front_lanes_sample_last),
      .front_lanes_write_start      (front_lanes_write_start),
      .front_lanes_log_size         (front_lanes_log_size),
      .front_lanes_lane_mask        (front_lanes_lane_mask),
      .front_lanes_dc_enable        (front_lanes_dc_enable),
      .front_blank_half             (front_blank_half),
      .front_blank_slot             (front_blank_slot),
      .front_blank_index            (front_blank_index),
      .front_blank_lane_count       (front_blank_lane_count),
      .front_blank_frame            (front_blank_frame),
      .front_blank_window_enable    (front_blank_window_enable),
      .front_blank_window_bank      (front_blank_window_bank),
      .front_blank_enable           (front_blank_enable),
      .front_blank_threshold        (front_blank_threshold),
      .jobs_front_state             (jobs_front_state),
      .front_jobs_acquire           (front_jobs_acquire),
      .front_jobs_acquire_half      (front_jobs_acquire_half),
      .front_jobs_acquire_frame     (front_jobs_acquire_frame),
      .front_jobs_acquire_log_size  (front_jobs_acquire_log_size),
      .front_jobs_acquire_lane_count(front_jobs_acquire_lane_count),
      .front_jobs_record            (front_jobs_record),
      .front_jobs_record_half       (front_jobs_record_half),
      .front_jobs_record_index      (front_jobs_record_index),
      .front_jobs_record_slot       (front_jobs_record_slot),
      .front_jobs_record_tx         (front_jobs_record_tx),
      .front_jobs_record_loop       (front_jobs_record_loop),
      .front_jobs_close             (front_jobs_close),
      .front_jobs_close_half        (front_jobs_close_half),
      .front_jobs_close_count       (front_jobs_close_count),
      .front_event_stored           (front_event_stored),
      .front_event_dropped          (front_event_dropped),
      .front_event_cause            (front_event_cause),
      .front_event_missing          (front_event_missing),
      .front_event_extra_sample     (front_event_extra_sample),
      .front_event_extra_chirp      (front_event_extra_chirp)
  );

  mrs_ingest_blank #(
      .NumLanes(NumLanes)
  ) u_blank (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lanes_blank_diff         (lanes_blank_diff),
      .front_lanes_write_start  (front_lanes_write_start),
      .front_lanes_sample_first (front_lanes_sample_first),
      .front_lanes_sample_last  (front_lanes_sample_last),
      .front_lanes_log_size     (front_lanes_log_size),
      .front_blank_half         (front_blank_half),
      .front_blank_slot         (front_blank_slot),
      .front_blank_index        (front_blank_index),
      .front_blank_lane_count   (front_blank_lane_count),
      .front_blank_frame        (front_blank_frame),
      .front_blank_window_enable(front_blank_window_enable),
      .front_blank_window_bank  (front_blank_window_bank),
      .front_blank_enable       (front_blank_enable),
      .front_blank_threshold    (front_blank_threshold),
      .ing_host_window_valid    (ing_host_window_valid),
      .ing_host_window_bank     (ing_host_window_bank),
      .ing_host_window_index    (ing_host_window_index),
      .blank_lanes_start        (blank_lanes_start),
      .blank_lanes_flush        (blank_lanes_flush),
      .blank_lanes_half         (blank_lanes_half),
      .blank_lanes_slot         (blank_lanes_slot),
      .blank_lanes_index        (blank_lanes_index),
      .blank_lanes_log_size     (blank_lanes_log_size),
      .blank_lanes_lane_count   (blank_lanes_lane_count),
      .blank_lanes_frame        (blank_lanes_frame),
      .blank_lanes_window_enable(blank_lanes_window_enable),
      .blank_lanes_value        (blank_lanes_value),
      .blank_lanes_level        (blank_lanes_level)
  );

  mrs_ingest_lanes #(
      .NumLanes(NumLanes)
  ) u_lanes (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fe_i_s1                  (fe_i_s1),
      .fe_q_s1                  (fe_q_s1),
      .front_lanes_sample_valid (front_lanes_sample_valid),
      .front_lanes_sample_first (front_lanes_sample_first),
      .front_lanes_sample_last  (front_lanes_sample_last),
      .front_lanes_write_start  (front_lanes_write_start),
      .front_lanes_log_size     (front_lanes_log_size),
      .front_lanes_lane_mask    (front_lanes_lane_mask),
      .front_lanes_dc_enable    (front_lanes_dc_enable),
      .lanes_blank_diff         (lanes_blank_diff),
      .blank_lanes_start        (blank_lanes_start),
      .blank_lanes_flush        (blank_lanes_flush),
      .blank_lanes_half         (blank_lanes_half),
      .blank_lanes_slot         (blank_lanes_slot),
      .blank_lanes_index        (blank_lanes_index),
      .blank_lanes_log_size     (blank_lanes_log_size),
      .blank_lanes_lane_count   (blank_lanes_lane_count),
      .blank_lanes_frame        (blank_lanes_frame),
      .blank_lanes_window_enable(blank_lanes_window_enable),
      .blank_lanes_value        (blank_lanes_value),
      .blank_lanes_level        (blank_lanes_level),
      .host_ing_window_coef     (host_ing_window_coef),
      .lanes_blanked_count      (lanes_blanked_count),
      .lanes_blanked_restart    (lanes_blanked_restart),
      .lanes_blanked_commit     (lanes_blanked_commit),
      .lanes_blanked_frame      (lanes_blanked_frame),
      .lanes_buffer_write       (lanes_buffer_write),
      .lanes_buffer_half        (lanes_buffer_half),
      .lanes_buffer_second      (lanes_buffer_second),
      .lanes_buffer_bank        (lanes_buffer_bank),
      .lanes_buffer_row         (lanes_buffer_row),
      .lanes_buffer_code        (lanes_buffer_code)
  );

  mrs_ingest_buffer #(
      .TagWidth(TagWidth)
  ) u_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .lanes_buffer_write (lanes_buffer_write),
      .lanes_buffer_half  (lanes_buffer_half),
      .lanes_buffer_second(lanes_buffer_second),
      .lanes_buffer_bank  (lanes_buffer_bank),
      .lanes_buffer_row   (lanes_buffer_row),
      .lanes_buffer_code  (lanes_buffer_code),
      .host_ing_inject    (host_ing_inject),
      .read_buffer_request(read_buffer_request),
      .read_buffer_half   (read_buffer_half),
      .read_buffer_bank   (read_buffer_bank),
      .read_buffer_row    (read_buffer_row),
      .read_buffer_tag    (read_buffer_tag),
      .read_buffer_first  (read_buffer_first),
      .buffer_read_grant  (buffer_read_grant),
      .buffer_read_valid  (buffer_read_valid),
      .buffer_read_code   (buffer_read_code),
      .buffer_read_tag    (buffer_read_tag)
  );

  mrs_ingest_read u_read0 (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_ing_read_valid (seq_ing_read0_valid),
      .seq_ing_read_half  (seq_ing_read0_half),
      .seq_ing_read_slot  (seq_ing_read0_slot),
      .ing_seq_read_ready (ing_seq_read0_ready),
      .ing_seq_data_valid (ing_seq_data0_valid),
      .ing_seq_data       (ing_seq_data0),
      .ing_seq_data_last  (ing_seq_data0_last),
      .seq_ing_data_ready (seq_ing_data0_ready),
      .jobs_read_log_size (jobs_read_log_size),
      .read_buffer_request(read_buffer_request[0]),
      .read_buffer_half   (read_buffer_half[0]),
      .read_buffer_bank   (read_buffer_bank[0]),
      .read_buffer_row    (read_buffer_row[0]),
      .read_buffer_tag    (read_buffer_tag[0]),
      .read_buffer_first  (read_buffer_first[0]),
      .buffer_read_grant  (buffer_read_grant[0]),
      .buffer_read_valid  (buffer_read_valid[0]),
      .buffer_read_code   (buffer_read_code[0]),
      .buffer_read_tag    (buffer_read_tag[0]),
      .read_jobs_done     (read_jobs_done[0]),
      .read_jobs_done_half(read_jobs_done_half[0]),
      .read_events_single (read_events_single[0]),
      .read_events_double (read_events_double[0]),
      .read_events_half   (read_events_half[0])
  );

  mrs_ingest_read u_read1 (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_ing_read_valid (seq_ing_read1_valid),
      .seq_ing_read_half  (seq_ing_read1_half),
      .seq_ing_read_slot  (seq_ing_read1_slot),
      .ing_seq_read_ready (ing_seq_read1_ready),
      .ing_seq_data_valid (ing_seq_data1_valid),
      .ing_seq_data       (ing_seq_data1),
      .ing_seq_data_last  (ing_seq_data1_last),
      .seq_ing_data_ready (seq_ing_data1_ready),
      .jobs_read_log_size (jobs_read_log_size),
      .read_buffer_request(read_buffer_request[1]),
      .read_buffer_half   (read_buffer_half[1]),
      .read_buffer_bank   (read_buffer_bank[1]),
      .read_buffer_row    (read_buffer_row[1]),
      .read_buffer_tag    (read_buffer_tag[1]),
      .read_buffer_first  (read_buffer_first[1]),
      .buffer_read_grant  (buffer_read_grant[1]),
      .buffer_read_valid  (buffer_read_valid[1]),
      .buffer_read_code   (buffer_read_code[1]),
      .buffer_read_tag    (buffer_read_tag[1]),
      .read_jobs_done     (read_jobs_done[1]),
      .read_jobs_done_half(read_jobs_done_half[1]),
      .read_events_single (read_events_single[1]),
      .read_events_double (read_events_double[1]),
      .read_events_half   (read_events_half[1])
  );

  mrs_ingest_jobs u_jobs (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .front_jobs_acquire           (front_jobs_acquire),
      .front_jobs_acquire_half      (front_jobs_acquire_half),
      .front_jobs_acquire_frame     (front_jobs_acquire_frame),
      .front_jobs_acquire_log_size  (front_jobs_acquire_log_size),
      .front_jobs_acquire_lane_count(front_jobs_acquire_lane_count),
      .front_jobs_record            (front_jobs_record),
      .front_jobs_record_half       (front_jobs_record_half),
      .front_jobs_record_index      (front_jobs_record_index),
      .front_jobs_record_slot       (front_jobs_record_slot),
      .front_jobs_record_tx         (front_jobs_record_tx),
      .front_jobs_record_loop       (front_jobs_record_loop),
      .front_jobs_close             (front_jobs_close),
      .front_jobs_close_half        (front_jobs_close_half),
      .front_jobs_close_count       (front_jobs_close_count),
      .jobs_front_state             (jobs_front_state),
      .jobs_read_frame              (jobs_read_frame),
      .jobs_read_log_size           (jobs_read_log_size),
      .read_jobs_done               (read_jobs_done),
      .read_jobs_done_half          (read_jobs_done_half),
      .ing_seq_job_valid            (ing_seq_job_valid),
      .ing_seq_job                  (ing_seq_job),
      .seq_ing_job_ready            (seq_ing_job_ready)
  );

  // Report the chirp, ECC and blanking events
  mrs_ingest_events u_events (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .front_event_stored      (front_event_stored),
      .front_event_dropped     (front_event_dropped),
      .front_event_cause       (front_event_cause),
      .front_event_missing     (front_event_missing),
      .front_event_extra_sample(front_event_extra_sample),
      .front_event_extra_chirp (front_event_extra_chirp),
      .lanes_blanked_count     (lanes_blanked_count),
      .lanes_blanked_restart   (lanes_blanked_restart),
      .lanes_blanked_commit    (lanes_blanked_commit),
      .lanes_blanked_frame     (lanes_blanked_frame),
      .jobs_read_frame         (jobs_read_frame),
      .read_events_single      (read_events_single),
      .read_events_double      (read_events_double),
      .read_events_half        (read_events_half),
      .ing_host_event          (ing_host_event),
      .ing_seq_blanked         (ing_seq_blanked),
      .ing_seq_blanked_frame   (ing_seq_blanked_frame),
      .ing_seq_ecc_double      (ing_seq_ecc_double),
      .ing_seq_ecc_frame       (ing_seq_ecc_frame)
  );

endmodule
