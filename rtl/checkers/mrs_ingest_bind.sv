// Checker bind for the ingest

bind mrs_ingest mrs_ingest_chk #(
    .NumLanes(NumLanes)
) u_ingest_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .half_state    (jobs_front_state),
    .half_log_size (jobs_read_log_size),
    .write_valid   (lanes_buffer_write),
    .write_half    (lanes_buffer_half),
    .read_grant    (buffer_read_grant),
    .read_half     (read_buffer_half),
    .job_valid     (ing_seq_job_valid),
    .job_ready     (seq_ing_job_ready),
    .job           (ing_seq_job),
    .request_valid ({seq_ing_read1_valid, seq_ing_read0_valid}),
    .request_ready ({ing_seq_read1_ready, ing_seq_read0_ready}),
    .request_half  ({seq_ing_read1_half, seq_ing_read0_half}),
    .request_slot  ({seq_ing_read1_slot, seq_ing_read0_slot}),
    .data_valid    ({ing_seq_data1_valid, ing_seq_data0_valid}),
    .data_ready    ({seq_ing_data1_ready, seq_ing_data0_ready}),
    .data_last     ({ing_seq_data1_last, ing_seq_data0_last}),
    .data          ({ing_seq_data1, ing_seq_data0}),
    .done_half     (read_jobs_done_half),
    .prefetch_push ({u_read1.decode_valid_s4, u_read0.decode_valid_s4}),
    .prefetch_space({u_read1.fifo_in_ready, u_read0.fifo_in_ready}),
    .queue_push    (u_jobs.record_read_s1),
    .queue_space   (u_jobs.queue_in_ready),
    .event_stored  (ing_host_event.chirp_stored),
    .event_dropped (ing_host_event.chirp_dropped),
    .frame_start   (fe_frame_start_s1),
    .answer_valid  (seq_ing_frame_valid),
    .answer_slot   (seq_ing_frame_slot),
    .answer_frames (seq_frames),
    .answer_sample (u_front.start_age_q[u_front.AnswerAge-1]),
    .answer_latch  (u_front.latch_wait_q == 3'd1),
    .record_valid  (front_jobs_record),
    .record_loop   (front_jobs_record_loop),
    .record_tx     (front_jobs_record_tx),
    .pass_normal   (u_blank.normal_start),
    .pass_flush    (u_blank.flush_start),
    .pass_slot     (u_blank.start_pass.index[1:0]),
    .engine_active (u_lanes.engine_active_q),
    .engine_pair   (u_lanes.engine_pair_q),
    .engine_last   (u_lanes.engine_pair_last_q),
    .ring_write    (u_blank.take_s2),
    .write_slot    (u_blank.write_slot_s2),
    .read_slot     (u_blank.read_slot_q),
    .flush_load    (u_blank.take_s2 && u_blank.last_s2),
    .flush_left    (u_blank.flush_left_q),
    .blanked_count (lanes_blanked_count)
);

bind mrs_ingest mrs_ingest_half_write_chk u_half_write_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .half_state (jobs_front_state),
    .write_valid(lanes_buffer_write),
    .write_half (lanes_buffer_half)
);

bind mrs_ingest mrs_ingest_half_read_chk u_half_read_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .half_state  (jobs_front_state),
    .write_valid (lanes_buffer_write),
    .write_half  (lanes_buffer_half),
    .read_request(read_buffer_request),
    .read_grant  (buffer_read_grant),
    .read_half   (read_buffer_half),
    .access_valid(u_buffer.grant_r1),
    .access_half (u_buffer.half_r1)
);
