// Sequencer testbench wrapper

module mrs_sequencer_tb
  import mrs_pkg::*;
#(
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned AngleLogMaxAzimuth = LogMaxAzimuthSize
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         profile_post_enable,
    input  logic                         profile_angle_enable,
    input  logic [                  1:0] profile_calibration_bank,
    input  logic [                  1:0] profile_array_map_bank,
    input  logic                         profile_ddm_enable,
    input  logic [                  2:0] profile_ddm_log_bands,
    input  fft_schedule_t                profile_range_schedule,
    input  fft_schedule_t                profile_doppler_schedule,
    input  fft_schedule_t                profile_azimuth_schedule,
    input  fft_schedule_t                profile_elevation_schedule,
    input  logic                         profile_valid,
    input  logic                         commit_pending,
    input  logic                         abort_post,
    output logic [                 31:0] aborted_number,
    output logic [    NumFrameSlots-1:0] frame_lists,
    output logic                         dr_abort,
    output logic                         commit_taken,
    output logic                         commit_refused,
    output logic                         range_active,
    output logic [                  1:0] frames_live,
    output logic [                 15:0] bank_busy,
    input  logic                         frame_start,
    output logic                         frame_valid,
    output logic [     FrameIdWidth-1:0] frame_slot,
    output frame_desc_t                  frame_profile,
    input  logic                         frame_end,
    input  logic                         chirp_stored,
    input  logic [     FrameIdWidth-1:0] chirp_frame,
    input  logic [ChirpBlankedWidth-1:0] blanked,
    input  logic [     FrameIdWidth-1:0] blanked_frame,
    input  logic                         job_valid,
    output logic                         job_ready,
    input  logic [     FrameIdWidth-1:0] job_frame,
    input  logic [   ChirpSlotWidth-1:0] job_slot,
    input  logic [        LoopWidth-1:0] job_loop,
    input  logic [    NumFrameSlots-1:0] cw_pending,
    output logic                         dr_start,
    output logic [     FrameIdWidth-1:0] dr_frame,
    input  logic [                  1:0] dr_valid,
    output logic [                  1:0] dr_ready,
    input  logic [                  1:0] dr_first,
    input  logic [                  1:0] dr_last,
    input  logic [     FrameIdWidth-1:0] dr_desc_frame,
    input  logic [     ChannelWidth-1:0] dr_desc_channel,
    input  logic [       IndexWidth-1:0] dr_desc_index,
    input  logic                         dr_done,
    input  logic [                  1:0] map_writes,
    output logic                         cfar_start,
    output logic [     FrameIdWidth-1:0] cfar_frame,
    input  logic                         cfar_done,
    input  logic                         pk_done,
    input  logic [                 12:0] pk_count,
    output logic                         ang_start,
    output logic [     FrameIdWidth-1:0] ang_frame,
    output logic                         ang_abort,
    input  logic                         ang_done,
    input  logic [                  1:0] ang_valid,
    output logic [                  1:0] ang_ready,
    input  logic [                  1:0] ang_first,
    input  logic [                  1:0] ang_last,
    input  logic [                  1:0] ang_desc_job,
    input  logic [     FrameIdWidth-1:0] ang_desc_frame,
    input  logic [       IndexWidth-1:0] ang_desc_index,
    output logic                         header_valid,
    input  logic                         header_ready,
    output logic [     AxiDataWidth-1:0] header,
    output logic [     FrameIdWidth-1:0] header_frame,
    input  logic                         header_done,
    input  logic [     FrameIdWidth-1:0] header_done_frame,
    output logic                         frame_done,
    output logic                         frame_aborted,
    output logic [                  1:0] angle_taken,
    output logic [                  1:0] fft_valid,
    output job_t [                  1:0] fft_job,
    output logic [1:0][FrameIdWidth-1:0]  fft_frame,
    output fft_schedule_t [1:0]          fft_schedule
);

  localparam int unsigned NumPipelines = 2;
  localparam int unsigned RangeLogSize = 3;
  localparam int unsigned RangeSize = 1 << RangeLogSize;
  localparam int unsigned RouteDelay = 16;
  localparam int unsigned SampleCountWidth = 4;

  // Small frames: one lane, one TX slot, L = 8, K = 2, A = 8, E = 4, TDM or
  // DDM with M = 2 or 4
  frame_desc_t profile;
  always_comb begin
    profile = '0;
    profile.lane_mask = 16'h0001;
    profile.rx_count = 5'd1;
    profile.tx_slots = 4'd1;
    profile.channel_count = 8'd1;
    profile.log_loops = 4'd3;
    profile.range_size = size_code_t'(RangeLogSize);
    profile.bin_count = 13'd2;
    profile.azimuth_size = 4'd3;
    profile.elevation_size = 4'd2;
    profile.range_schedule = profile_range_schedule;
    profile.doppler_schedule = profile_doppler_schedule;
    profile.azimuth_schedule = profile_azimuth_schedule;
    profile.elevation_schedule = profile_elevation_schedule;
    profile.post_enable = profile_post_enable;
    profile.angle_enable = profile_angle_enable;
    profile.calibration_bank = profile_calibration_bank;
    profile.array_map_bank = profile_array_map_bank;
    profile.ddm.enable = profile_ddm_enable;
    profile.ddm.log_bands = profile_ddm_log_bands;
  end

  range_job_t job;
  always_comb begin
    job = '0;
    job.frame = job_frame;
    job.slot = job_slot;
    job.loop = job_loop;
  end

  xform_desc_t [NumPipelines-1:0] dr_desc;
  xform_desc_t [NumPipelines-1:0] ang_desc;
  always_comb begin
    for (int unsigned pipe = 0; pipe < NumPipelines; pipe++) begin
      dr_desc[pipe] = '0;
      dr_desc[pipe].job = JobDoppler;
      dr_desc[pipe].frame = dr_desc_frame;
      dr_desc[pipe].channel = dr_desc_channel;
      dr_desc[pipe].index = dr_desc_index;
      ang_desc[pipe] = '0;
      ang_desc[pipe].job = job_t'(ang_desc_job);
      ang_desc[pipe].frame = ang_desc_frame;
      ang_desc[pipe].index = ang_desc_index;
    end
  end

  // Chirp-buffer read ports, one slot of RangeSize samples per request
  logic [NumPipelines-1:0] read_valid;
  logic [NumPipelines-1:0] read_ready;
  logic [NumPipelines-1:0] data_ready;
  logic [NumPipelines-1:0] data_valid;
  logic [NumPipelines-1:0] data_last;
  logic [NumPipelines-1:0] stream_q;
  logic [NumPipelines-1:0][SampleCountWidth-1:0] count_q;

  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_read
    assign read_ready[pipe] = !stream_q[pipe];
    assign data_valid[pipe] = stream_q[pipe];
    assign data_last[pipe]  = count_q[pipe] == SampleCountWidth'(RangeSize - 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_q[pipe] <= 1'b0;
        count_q[pipe]  <= '0;
      end else if (read_valid[pipe] && read_ready[pipe]) begin
        stream_q[pipe] <= 1'b1;
        count_q[pipe]  <= '0;
      end else if (data_valid[pipe] && data_ready[pipe]) begin
        stream_q[pipe] <= !data_last[pipe];
        count_q[pipe]  <= count_q[pipe] + 1'b1;
      end
    end
  end

  // Pipelines stand-in: report every transform at its router after a delay
  fft_tag_t [NumPipelines-1:0] fft_tag;
  xform_desc_t [NumPipelines-1:0] fft_desc;
  logic [NumPipelines-1:0][RouteDelay-1:0] route_done_q;
  xform_tag_t [NumPipelines-1:0][RouteDelay-1:0] route_tag_q;

  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_route
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        route_done_q[pipe] <= '0;
      end else begin
        route_done_q[pipe] <= {
          route_done_q[pipe][RouteDelay-2:0], fft_tag[pipe].valid && fft_tag[pipe].last
        };
      end
    end

    always_ff @(posedge clk) begin
      xform_tag_t tag;
      tag = '0;
      tag.job = fft_desc[pipe].job;
      tag.frame = fft_desc[pipe].frame;
      tag.last = 1'b1;
      route_tag_q[pipe] <= {route_tag_q[pipe][RouteDelay-2:0], tag};
    end

    assign angle_taken[pipe] = fft_tag[pipe].valid && fft_tag[pipe].first &&
        fft_desc[pipe].job inside {JobAzimuth, JobElevation};

    // Show the tag schedule of every sample at the FFT input
    assign fft_valid[pipe] = fft_tag[pipe].valid;
    assign fft_job[pipe] = fft_desc[pipe].job;
    assign fft_frame[pipe] = fft_desc[pipe].frame;
    assign fft_schedule[pipe] = fft_tag[pipe].schedule;
  end

  host_event_t event_bits;
  assign frame_done = event_bits.frame_done;
  assign frame_aborted = event_bits.frame_aborted;

  // Show the profile of the frame in range processing
  frame_desc_t [NumFrameSlots-1:0] frames;
  assign frame_profile = frames[frame_slot];

  mrs_sequencer #(
      .FftLogMaxSize     (FftLogMaxSize),
      .AngleLogMaxAzimuth(AngleLogMaxAzimuth)
  ) u_sequencer (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_seq_profile        (profile),
      .host_seq_commit_pending (commit_pending),
      .host_seq_profile_valid  (profile_valid),
      .host_seq_abort_post     (abort_post),
      .seq_host_commit_taken   (commit_taken),
      .seq_host_commit_refused (commit_refused),
      .seq_host_bank_busy      (bank_busy),
      .seq_host_frame_number   (),
      .seq_host_aborted_frame  (aborted_number),
      .seq_host_range_active   (range_active),
      .seq_host_post_active    (),
      .seq_host_frames_live    (frames_live),
      .seq_host_event          (event_bits),
      .ing_seq_frame_start     (frame_start),
      .seq_ing_frame_valid     (frame_valid),
      .seq_ing_frame_slot      (frame_slot),
      .ing_seq_frame_end       (frame_end),
      .ing_seq_missing         ('0),
      .ing_seq_chirp_stored    (chirp_stored),
      .ing_seq_chirp_frame     (chirp_frame),
      .ing_seq_chirp_loop      ('0),
      .ing_seq_chirp_tx        ('0),
      .ing_seq_ecc_double      (1'b0),
      .ing_seq_ecc_frame       ('0),
      .ing_seq_blanked         (blanked),
      .ing_seq_blanked_frame   (blanked_frame),
      .ing_seq_job_valid       (job_valid),
      .ing_seq_job             (job),
      .seq_ing_job_ready       (job_ready),
      .seq_ing_read0_valid     (read_valid[0]),
      .seq_ing_read0_half      (),
      .seq_ing_read0_slot      (),
      .ing_seq_read0_ready     (read_ready[0]),
      .ing_seq_data0_valid     (data_valid[0]),
      .ing_seq_data0           ('0),
      .ing_seq_data0_last      (data_last[0]),
      .seq_ing_data0_ready     (data_ready[0]),
      .seq_ing_read1_valid     (read_valid[1]),
      .seq_ing_read1_half      (),
      .seq_ing_read1_slot      (),
      .ing_seq_read1_ready     (read_ready[1]),
      .ing_seq_data1_valid     (data_valid[1]),
      .ing_seq_data1           ('0),
      .ing_seq_data1_last      (data_last[1]),
      .seq_ing_data1_ready     (data_ready[1]),
      .seq_frames              (frames),
      .seq_frame_numbers       (),
      .seq_frame_cubes         (),
      .seq_frame_lists         (frame_lists),
      .ro0_fft_advance         (1'b1),
      .seq_fft0_data           (),
      .seq_fft0_tag            (fft_tag[0]),
      .seq_fft0_desc           (fft_desc[0]),
      .ro1_fft_advance         (1'b1),
      .seq_fft1_data           (),
      .seq_fft1_tag            (fft_tag[1]),
      .seq_fft1_desc           (fft_desc[1]),
      .route0_seq_done         (route_done_q[0][RouteDelay-1]),
      .route0_seq_tag          (route_tag_q[0][RouteDelay-1]),
      .route0_seq_ecc_error    (1'b0),
      .route1_seq_done         (route_done_q[1][RouteDelay-1]),
      .route1_seq_tag          (route_tag_q[1][RouteDelay-1]),
      .route1_seq_ecc_error    (1'b0),
      .cw_seq_pending          (cw_pending),
      .cw_seq_error_valid      (1'b0),
      .cw_seq_error_frame      ('0),
      .seq_dr_open             (),
      .seq_dr_open_frame       (),
      .seq_dr_start            (dr_start),
      .seq_dr_frame            (dr_frame),
      .seq_dr_abort            (dr_abort),
      .dr_seq0_valid           (dr_valid[0]),
      .dr_seq0_ready           (dr_ready[0]),
      .dr_seq0_data            ('0),
      .dr_seq0_first           (dr_first[0]),
      .dr_seq0_last            (dr_last[0]),
      .dr_seq0_desc            (dr_desc[0]),
      .dr_seq1_valid           (dr_valid[1]),
      .dr_seq1_ready           (dr_ready[1]),
      .dr_seq1_data            ('0),
      .dr_seq1_first           (dr_first[1]),
      .dr_seq1_last            (dr_last[1]),
      .dr_seq1_desc            (dr_desc[1]),
      .dr_seq_done             (dr_done),
      .dr_seq_error_valid      (1'b0),
      .dr_seq_error_frame      ('0),
      .nci_seq_map_writes      (map_writes),
      .seq_nci_frame           (),
      .seq_cfar_start          (cfar_start),
      .seq_cfar_frame          (cfar_frame),
      .cfar_seq_done           (cfar_done),
      .seq_pk_frame            (),
      .pk_seq_done             (pk_done),
      .pk_seq_count            (pk_count),
      .pk_seq_overflow         ('0),
      .seq_ang_start           (ang_start),
      .seq_ang_frame           (ang_frame),
      .seq_ang_abort           (ang_abort),
      .ang_seq_done            (ang_done),
      .ang_seq0_valid          (ang_valid[0]),
      .ang_seq0_ready          (ang_ready[0]),
      .ang_seq0_data           ('0),
      .ang_seq0_first          (ang_first[0]),
      .ang_seq0_last           (ang_last[0]),
      .ang_seq0_desc           (ang_desc[0]),
      .ang_seq1_valid          (ang_valid[1]),
      .ang_seq1_ready          (ang_ready[1]),
      .ang_seq1_data           ('0),
      .ang_seq1_first          (ang_first[1]),
      .ang_seq1_last           (ang_last[1]),
      .ang_seq1_desc           (ang_desc[1]),
      .seq_cw_header_valid     (header_valid),
      .cw_seq_header_ready     (header_ready),
      .seq_cw_header           (header),
      .seq_cw_header_frame     (header_frame),
      .cw_seq_header_done      (header_done),
      .cw_seq_header_done_frame(header_done_frame)
  );

endmodule
