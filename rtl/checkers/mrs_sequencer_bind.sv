// Checker bind for the sequencer

bind mrs_sequencer mrs_sequencer_chk #(
    .OutstandingWidth(OutstandingWidth),
    .NumFinish       (NumFinish)
) u_sequencer_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ing_seq_job_valid  (ing_seq_job_valid),
    .seq_ing_job_ready  (seq_ing_job_ready),
    .ing_seq_job        (ing_seq_job),
    .ro_fft_advance     ({ro1_fft_advance, ro0_fft_advance}),
    .seq_fft_tag        ({seq_fft1_tag, seq_fft0_tag}),
    .seq_fft_desc       ({seq_fft1_desc, seq_fft0_desc}),
    .seq_ing_read_valid ({seq_ing_read1_valid, seq_ing_read0_valid}),
    .seq_ing_read_half  ({seq_ing_read1_half, seq_ing_read0_half}),
    .seq_ing_read_slot  ({seq_ing_read1_slot, seq_ing_read0_slot}),
    .ing_seq_read_ready ({ing_seq_read1_ready, ing_seq_read0_ready}),
    .ing_seq_data_valid ({ing_seq_data1_valid, ing_seq_data0_valid}),
    .ing_seq_data       ({ing_seq_data1, ing_seq_data0}),
    .ing_seq_data_last  ({ing_seq_data1_last, ing_seq_data0_last}),
    .seq_ing_data_ready ({seq_ing_data1_ready, seq_ing_data0_ready}),
    .route_seq_done     ({route1_seq_done, route0_seq_done}),
    .route_seq_tag      ({route1_seq_tag, route0_seq_tag}),
    .frame_start_s1     (u_frames.start_s1),
    .frame_taken_s1     (u_frames.take_frame),
    .seq_ing_frame_valid(seq_ing_frame_valid),
    .seq_ing_frame_slot (seq_ing_frame_slot),
    .phase              (u_frames.phase_q),
    .aborted            (u_frames.aborted_q),
    .seq_frames         (seq_frames),
    .outstanding        (u_frames.outstanding_q),
    .chirp_stored       (ing_seq_chirp_stored),
    .chirp_frame        (ing_seq_chirp_frame),
    .finish_valid       (finish_frames_valid),
    .finish_frame       (finish_frames_frame),
    .event_busy         (seq_host_event.busy),
    .event_aborted      (seq_host_event.frame_aborted)
);
