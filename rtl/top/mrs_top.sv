// Mersing-RSP top level

module mrs_top
  import mrs_pkg::*;
#(
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned AngleLogMaxAzimuth = LogMaxAzimuthSize,
    parameter int unsigned IngestNumLanes = NumLanes
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output logic                              irq,
    input  logic                              fe_valid,
    input  sample_word_t [IngestNumLanes-1:0] fe_i,
    input  sample_word_t [IngestNumLanes-1:0] fe_q,
    input  logic                              fe_frame_start,
    input  logic                              fe_chirp_start,
    input  logic         [   TxSlotWidth-1:0] fe_tx_slot,
    input  logic                              apb_psel,
    input  logic                              apb_penable,
    input  logic                              apb_pwrite,
    input  logic         [  ApbAddrWidth-1:0] apb_paddr,
    input  logic         [  ApbDataWidth-1:0] apb_pwdata,
    input  logic         [               3:0] apb_pstrb,
    input  logic         [               2:0] apb_pprot,
    output logic         [  ApbDataWidth-1:0] apb_prdata,
    output logic                              apb_pready,
    output logic                              apb_pslverr,
    output logic         [    AxiIdWidth-1:0] axi_awid,
    output logic         [  AxiAddrWidth-1:0] axi_awaddr,
    output logic         [   AxiLenWidth-1:0] axi_awlen,
    output logic         [               2:0] axi_awsize,
    output logic         [               1:0] axi_awburst,
    output logic                              axi_awlock,
    output logic         [               3:0] axi_awcache,
    output logic         [               2:0] axi_awprot,
    output logic         [               3:0] axi_awqos,
    output logic                              axi_awvalid,
    input  logic                              axi_awready,
    output logic         [  AxiDataWidth-1:0] axi_wdata,
    output logic         [  AxiStrbWidth-1:0] axi_wstrb,
    output logic                              axi_wlast,
    output logic                              axi_wvalid,
    input  logic                              axi_wready,
    input  logic         [    AxiIdWidth-1:0] axi_bid,
    input  logic         [               1:0] axi_bresp,
    input  logic                              axi_bvalid,
    output logic                              axi_bready,
    output logic         [    AxiIdWidth-1:0] axi_arid,
    output logic         [  AxiAddrWidth-1:0] axi_araddr,
    output logic         [   AxiLenWidth-1:0] axi_arlen,
    output logic         [               2:0] axi_arsize,
    output logic         [               1:0] axi_arburst,
    output logic                              axi_arlock,
    output logic         [               3:0] axi_arcache,
    output logic         [               2:0] axi_arprot,
    output logic         [               3:0] axi_arqos,
    output logic                              axi_arvalid,
    input  logic                              axi_arready,
    input  logic         [    AxiIdWidth-1:0] axi_rid,
    input  logic         [  AxiDataWidth-1:0] axi_rdata,
    input  logic         [               1:0] axi_rresp,
    input  logic                              axi_rlast,
    input  logic                              axi_rvalid,
    output logic                              axi_rready
);

  localparam int unsigned WindowIndexWidth = 11;
  localparam int unsigned DopplerIndexWidth = 8;
  localparam int unsigned TableBankWidth = 2;
  localparam int unsigned BankBusyWidth = 16;
  localparam int unsigned NumberWidth = 32;
  localparam int unsigned CubeWidth = 2;
  localparam int unsigned LiveWidth = 2;
  localparam int unsigned InjectWidth = 2;
  localparam int unsigned NumPipelines = 2;
  localparam int unsigned DetectionCountWidth = $clog2(MaxDetections + 1);

  logic rst_sync_n;

  // Host and sequencer
  frame_desc_t host_seq_profile;
  logic host_seq_commit_pending;
  logic host_seq_profile_valid;
  logic host_seq_abort_post;
  logic seq_host_commit_taken;
  logic seq_host_commit_refused;
  logic [BankBusyWidth-1:0] seq_host_bank_busy;
  logic [NumberWidth-1:0] seq_host_frame_number;
  logic [NumberWidth-1:0] seq_host_aborted_frame;
  logic seq_host_range_active;
  logic seq_host_post_active;
  logic [LiveWidth-1:0] seq_host_frames_live;
  host_event_t seq_host_event;
  host_event_t ing_host_event;
  host_event_t cw_host_event;
  logic host_ing_enable;
  logic host_ing_end_frame;
  logic [InjectWidth-1:0] host_ing_inject;
  logic [InjectWidth-1:0] host_ro0_inject;
  logic [InjectWidth-1:0] host_ro1_inject;
  logic ing_host_window_valid;
  logic ing_host_window_bank;
  logic [WindowIndexWidth-1:0] ing_host_window_index;
  logic [WindowCoefWidth-1:0] host_ing_window_coef;

  logic dr_host_window_valid;
  logic [TableBankWidth-1:0] dr_host_window_bank;
  logic [DopplerIndexWidth-1:0] dr_host_window_index;
  logic [WindowCoefWidth-1:0] host_dr_window_coef;
  host_event_t dr_host_event;

  logic ang_host_table_valid;
  logic ang_host_table_map;
  logic [TableBankWidth-1:0] ang_host_table_bank;
  logic [ChannelWidth-1:0] ang_host_table_channel;
  logic [ApbDataWidth-1:0] host_ang_calibration;
  logic [ApbDataWidth-1:0] host_ang_array_map;

  // Ingest and sequencer
  logic ing_seq_frame_start;
  logic seq_ing_frame_valid;
  logic [FrameIdWidth-1:0] seq_ing_frame_slot;
  frame_desc_t [NumFrameSlots-1:0] seq_frames;
  logic [NumFrameSlots-1:0][NumberWidth-1:0] seq_frame_numbers;
  logic [NumFrameSlots-1:0][CubeWidth-1:0] seq_frame_cubes;
  logic [NumFrameSlots-1:0] seq_frame_lists;
  logic ing_seq_frame_end;
  logic [ChirpPositionWidth-1:0] ing_seq_missing;
  logic ing_seq_chirp_stored;
  logic [FrameIdWidth-1:0] ing_seq_chirp_frame;
  logic [LoopWidth-1:0] ing_seq_chirp_loop;
  logic [TxSlotWidth-1:0] ing_seq_chirp_tx;
  logic ing_seq_ecc_double;
  logic [FrameIdWidth-1:0] ing_seq_ecc_frame;
  logic [ChirpBlankedWidth-1:0] ing_seq_blanked;
  logic [FrameIdWidth-1:0] ing_seq_blanked_frame;
  logic ing_seq_job_valid;
  range_job_t ing_seq_job;
  logic seq_ing_job_ready;
  logic seq_ing_read0_valid;
  logic seq_ing_read0_half;
  logic [ChirpSlotWidth-1:0] seq_ing_read0_slot;
  logic ing_seq_read0_ready;
  logic ing_seq_data0_valid;
  sample_t ing_seq_data0;
  logic ing_seq_data0_last;
  logic seq_ing_data0_ready;
  logic seq_ing_read1_valid;
  logic seq_ing_read1_half;
  logic [ChirpSlotWidth-1:0] seq_ing_read1_slot;
  logic ing_seq_read1_ready;
  logic ing_seq_data1_valid;
  sample_t ing_seq_data1;
  logic ing_seq_data1_last;
  logic seq_ing_data1_ready;

  // Pipelines
  logic ro0_fft_advance;
  fft_cplx_t seq_fft0_data;
  fft_tag_t seq_fft0_tag;
  xform_desc_t seq_fft0_desc;
  fft_cplx_t fft0_ro_data;
  fft_tag_t fft0_ro_tag;
  xform_desc_t fft0_ro_desc;
  logic ro0_sink_valid;
  logic ro0_sink_ready;
  sample_t ro0_sink_sample;
  xform_tag_t ro0_sink_tag;
  logic ro0_host_saturate;
  logic ro0_host_ecc_single;
  logic ro0_host_ecc_double;
  logic ro1_fft_advance;
  fft_cplx_t seq_fft1_data;
  fft_tag_t seq_fft1_tag;
  xform_desc_t seq_fft1_desc;
  fft_cplx_t fft1_ro_data;
  fft_tag_t fft1_ro_tag;
  xform_desc_t fft1_ro_desc;
  logic ro1_sink_valid;
  logic ro1_sink_ready;
  sample_t ro1_sink_sample;
  xform_tag_t ro1_sink_tag;
  logic ro1_host_saturate;
  logic ro1_host_ecc_single;
  logic ro1_host_ecc_double;

  // Routers and cube writer
  logic route0_cw_valid;
  logic route0_cw_ready;
  sample_t route0_cw_sample;
  xform_tag_t route0_cw_tag;
  logic route0_seq_done;
  xform_tag_t route0_seq_tag;
  logic route0_seq_ecc_error;
  logic route1_cw_valid;
  logic route1_cw_ready;
  sample_t route1_cw_sample;
  xform_tag_t route1_cw_tag;
  logic route1_seq_done;
  xform_tag_t route1_seq_tag;
  logic route1_seq_ecc_error;
  logic route0_nci_valid;
  logic route0_nci_ready;
  sample_t route0_nci_sample;
  xform_tag_t route0_nci_tag;
  logic route1_nci_valid;
  logic route1_nci_ready;
  sample_t route1_nci_sample;
  xform_tag_t route1_nci_tag;
  logic route0_ang_valid;
  logic route0_ang_ready;
  sample_t route0_ang_sample;
  xform_tag_t route0_ang_tag;
  logic route1_ang_valid;
  logic route1_ang_ready;
  sample_t route1_ang_sample;
  xform_tag_t route1_ang_tag;
  logic [NumFrameSlots-1:0] cw_seq_pending;
  logic cw_seq_error_valid;
  logic [FrameIdWidth-1:0] cw_seq_error_frame;
  logic seq_cw_header_valid;
  logic cw_seq_header_ready;
  logic [AxiDataWidth-1:0] seq_cw_header;
  logic [FrameIdWidth-1:0] seq_cw_header_frame;
  logic cw_seq_header_done;
  logic [FrameIdWidth-1:0] cw_seq_header_done_frame;

  // Doppler reader and sequencer
  logic seq_dr_open;
  logic [FrameIdWidth-1:0] seq_dr_open_frame;
  logic seq_dr_start;
  logic [FrameIdWidth-1:0] seq_dr_frame;
  logic seq_dr_abort;
  logic dr_seq0_valid;
  logic dr_seq0_ready;
  sample_t dr_seq0_data;
  logic dr_seq0_first;
  logic dr_seq0_last;
  xform_desc_t dr_seq0_desc;
  logic dr_seq1_valid;
  logic dr_seq1_ready;
  sample_t dr_seq1_data;
  logic dr_seq1_first;
  logic dr_seq1_last;
  xform_desc_t dr_seq1_desc;
  logic dr_seq_done;
  logic dr_seq_error_valid;
  logic [FrameIdWidth-1:0] dr_seq_error_frame;

  // Angle gathers
  logic ang_dr_gather_valid;
  gather_req_t ang_dr_gather;
  logic ang_dr_gather_ready;
  logic dr_ang_gather_valid;
  gather_beat_t dr_ang_gather;

  // Detection map, CFAR and peak grouping
  logic [NumPipelines-1:0] nci_seq_map_writes;
  logic [FrameIdWidth-1:0] seq_nci_frame;
  logic seq_cfar_start;
  logic [FrameIdWidth-1:0] seq_cfar_frame;
  logic cfar_seq_done;
  logic cfar_nci_read_valid;
  logic [MapKeyWidth-1:0] cfar_nci_read_k;
  logic [DopplerBinWidth-1:0] cfar_nci_read_d;
  logic [MapValueWidth-1:0] nci_cfar_read_value;
  logic [RotationWidth-1:0] nci_cfar_read_rotation;
  logic cfar_pk_valid;
  logic cfar_pk_ready;
  cfar_cell_t cfar_pk_cell;
  logic [FrameIdWidth-1:0] seq_pk_frame;
  logic pk_ang_valid;
  logic pk_ang_ready;
  logic [AxiDataWidth-1:0] pk_ang_record;
  logic [FrameIdWidth-1:0] pk_ang_frame;
  logic pk_seq_done;
  logic [DetectionCountWidth-1:0] pk_seq_count;
  logic [NumberWidth-1:0] pk_seq_overflow;

  // Angle pass
  logic seq_ang_start;
  logic [FrameIdWidth-1:0] seq_ang_frame;
  logic seq_ang_abort;
  logic ang_seq_done;
  logic ang_seq0_valid;
  logic ang_seq0_ready;
  sample_t ang_seq0_data;
  logic ang_seq0_first;
  logic ang_seq0_last;
  xform_desc_t ang_seq0_desc;
  logic ang_seq1_valid;
  logic ang_seq1_ready;
  sample_t ang_seq1_data;
  logic ang_seq1_first;
  logic ang_seq1_last;
  xform_desc_t ang_seq1_desc;
  logic ang_cw_valid;
  logic ang_cw_ready;
  logic [AxiDataWidth-1:0] ang_cw_record;
  logic [FrameIdWidth-1:0] ang_cw_frame;

  // Synchronize the reset release
  mrs_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  mrs_host #(
      .FftLogMaxSize     (FftLogMaxSize),
      .AngleLogMaxAzimuth(AngleLogMaxAzimuth),
      .IngestNumLanes    (IngestNumLanes)
  ) u_host (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .irq                    (irq),
      .host_seq_profile       (host_seq_profile),
      .host_seq_commit_pending(host_seq_commit_pending),
      .host_seq_profile_valid (host_seq_profile_valid),
      .host_seq_abort_post    (host_seq_abort_post),
      .seq_host_commit_taken  (seq_host_commit_taken),
      .seq_host_commit_refused(seq_host_commit_refused),
      .seq_host_bank_busy     (seq_host_bank_busy),
      .seq_host_frame_number  (seq_host_frame_number),
      .seq_host_aborted_frame (seq_host_aborted_frame),
      .seq_host_range_active  (seq_host_range_active),
      .seq_host_post_active   (seq_host_post_active),
      .seq_host_frames_live   (seq_host_frames_live),
      .fe_host_frame_start    (fe_frame_start),
      .host_ing_enable        (host_ing_enable),
      .host_ing_end_frame     (host_ing_end_frame),
      .host_ing_inject        (host_ing_inject),
      .host_ro0_inject        (host_ro0_inject),
      .host_ro1_inject        (host_ro1_inject),
      .ing_host_window_valid  (ing_host_window_valid),
      .ing_host_window_bank   (ing_host_window_bank),
      .ing_host_window_index  (ing_host_window_index),
      .host_ing_window_coef   (host_ing_window_coef),
      .dr_host_window_valid   (dr_host_window_valid),
      .dr_host_window_bank    (dr_host_window_bank),
      .dr_host_window_index   (dr_host_window_index),
      .host_dr_window_coef    (host_dr_window_coef),
      .ang_host_table_valid   (ang_host_table_valid),
      .ang_host_table_map     (ang_host_table_map),
      .ang_host_table_bank    (ang_host_table_bank),
      .ang_host_table_channel (ang_host_table_channel),
      .host_ang_calibration   (host_ang_calibration),
      .host_ang_array_map     (host_ang_array_map),
      .ing_host_event         (ing_host_event),
      .seq_host_event         (seq_host_event),
      .cw_host_event          (cw_host_event),
      .dr_host_event          (dr_host_event),
      .ro0_host_saturate      (ro0_host_saturate),
      .ro0_host_ecc_single    (ro0_host_ecc_single),
      .ro0_host_ecc_double    (ro0_host_ecc_double),
      .ro1_host_saturate      (ro1_host_saturate),
      .ro1_host_ecc_single    (ro1_host_ecc_single),
      .ro1_host_ecc_double    (ro1_host_ecc_double)
  );

  mrs_ingest #(
      .NumLanes(IngestNumLanes)
  ) u_ingest (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .fe_valid             (fe_valid),
      .fe_i                 (fe_i),
      .fe_q                 (fe_q),
      .fe_frame_start       (fe_frame_start),
      .fe_chirp_start       (fe_chirp_start),
      .fe_tx_slot           (fe_tx_slot),
      .host_ing_enable      (host_ing_enable),
      .host_ing_end_frame   (host_ing_end_frame),
      .host_ing_inject      (host_ing_inject),
      .ing_host_window_valid(ing_host_window_valid),
      .ing_host_window_bank (ing_host_window_bank),
      .ing_host_window_index(ing_host_window_index),
      .host_ing_window_coef (host_ing_window_coef),
      .ing_host_event       (ing_host_event),
      .ing_seq_frame_start  (ing_seq_frame_start),
      .seq_ing_frame_valid  (seq_ing_frame_valid),
      .seq_ing_frame_slot   (seq_ing_frame_slot),
      .seq_frames           (seq_frames),
      .ing_seq_frame_end    (ing_seq_frame_end),
      .ing_seq_missing      (ing_seq_missing),
      .ing_seq_chirp_stored (ing_seq_chirp_stored),
      .ing_seq_chirp_frame  (ing_seq_chirp_frame),
      .ing_seq_chirp_loop   (ing_seq_chirp_loop),
      .ing_seq_chirp_tx     (ing_seq_chirp_tx),
      .ing_seq_blanked      (ing_seq_blanked),
      .ing_seq_blanked_frame(ing_seq_blanked_frame),
      .ing_seq_ecc_double   (ing_seq_ecc_double),
      .ing_seq_ecc_frame    (ing_seq_ecc_frame),
      .ing_seq_job_valid    (ing_seq_job_valid),
      .ing_seq_job          (ing_seq_job),
      .seq_ing_job_ready    (seq_ing_job_ready),
      .seq_ing_read0_valid  (seq_ing_read0_valid),
      .seq_ing_read0_half   (seq_ing_read0_half),
      .seq_ing_read0_slot   (seq_ing_read0_slot),
      .ing_seq_read0_ready  (ing_seq_read0_ready),
      .ing_seq_data0_valid  (ing_seq_data0_valid),
      .ing_seq_data0        (ing_seq_data0),
      .ing_seq_data0_last   (ing_seq_data0_last),
      .seq_ing_data0_ready  (seq_ing_data0_ready),
      .seq_ing_read1_valid  (seq_ing_read1_valid),
      .seq_ing_read1_half   (seq_ing_read1_half),
      .seq_ing_read1_slot   (seq_ing_read1_slot),
      .ing_seq_read1_ready  (ing_seq_read1_ready),
      .ing_seq_data1_valid  (ing_seq_data1_valid),
      .ing_seq_data1        (ing_seq_data1),
      .ing_seq_data1_last   (ing_seq_data1_last),
      .seq_ing_data1_ready  (seq_ing_data1_ready)
  );

  mrs_sequencer #(
      .FftLogMaxSize     (FftLogMaxSize),
      .AngleLogMaxAzimuth(AngleLogMaxAzimuth)
  ) u_sequencer (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .host_seq_profile        (host_seq_profile),
      .host_seq_commit_pending (host_seq_commit_pending),
      .host_seq_profile_valid  (host_seq_profile_valid),
      .host_seq_abort_post     (host_seq_abort_post),
      .seq_host_commit_taken   (seq_host_commit_taken),
      .seq_host_commit_refused (seq_host_commit_refused),
      .seq_host_bank_busy      (seq_host_bank_busy),
      .seq_host_frame_number   (seq_host_frame_number),
      .seq_host_aborted_frame  (seq_host_aborted_frame),
      .seq_host_range_active   (seq_host_range_active),
      .seq_host_post_active    (seq_host_post_active),
      .seq_host_frames_live    (seq_host_frames_live),
      .seq_host_event          (seq_host_event),
      .ing_seq_frame_start     (ing_seq_frame_start),
      .seq_ing_frame_valid     (seq_ing_frame_valid),
      .seq_ing_frame_slot      (seq_ing_frame_slot),
      .ing_seq_frame_end       (ing_seq_frame_end),
      .ing_seq_missing         (ing_seq_missing),
      .ing_seq_chirp_stored    (ing_seq_chirp_stored),
      .ing_seq_chirp_frame     (ing_seq_chirp_frame),
      .ing_seq_chirp_loop      (ing_seq_chirp_loop),
      .ing_seq_chirp_tx        (ing_seq_chirp_tx),
      .ing_seq_ecc_double      (ing_seq_ecc_double),
      .ing_seq_ecc_frame       (ing_seq_ecc_frame),
      .ing_seq_blanked         (ing_seq_blanked),
      .ing_seq_blanked_frame   (ing_seq_blanked_frame),
      .ing_seq_job_valid       (ing_seq_job_valid),
      .ing_seq_job             (ing_seq_job),
      .seq_ing_job_ready       (seq_ing_job_ready),
      .seq_ing_read0_valid     (seq_ing_read0_valid),
      .seq_ing_read0_half      (seq_ing_read0_half),
      .seq_ing_read0_slot      (seq_ing_read0_slot),
      .ing_seq_read0_ready     (ing_seq_read0_ready),
      .ing_seq_data0_valid     (ing_seq_data0_valid),
      .ing_seq_data0           (ing_seq_data0),
      .ing_seq_data0_last      (ing_seq_data0_last),
      .seq_ing_data0_ready     (seq_ing_data0_ready),
      .seq_ing_read1_valid     (seq_ing_read1_valid),
      .seq_ing_read1_half      (seq_ing_read1_half),
      .seq_ing_read1_slot      (seq_ing_read1_slot),
      .ing_seq_read1_ready     (ing_seq_read1_ready),
      .ing_seq_data1_valid     (ing_seq_data1_valid),
      .ing_seq_data1           (ing_seq_data1),
      .ing_seq_data1_last      (ing_seq_data1_last),
      .seq_ing_data1_ready     (seq_ing_data1_ready),
      .seq_frames              (seq_frames),
      .seq_frame_numbers       (seq_frame_numbers),
      .seq_frame_cubes         (seq_frame_cubes),
      .seq_frame_lists         (seq_frame_lists),
      .ro0_fft_advance         (ro0_fft_advance),
      .seq_fft0_data           (seq_fft0_data),
      .seq_fft0_tag            (seq_fft0_tag),
      .seq_fft0_desc           (seq_fft0_desc),
      .ro1_fft_advance         (ro1_fft_advance),
      .seq_fft1_data           (seq_fft1_data),
      .seq_fft1_tag            (seq_fft1_tag),
      .seq_fft1_desc           (seq_fft1_desc),
      .route0_seq_done         (route0_seq_done),
      .route0_seq_tag          (route0_seq_tag),
      .route0_seq_ecc_error    (route0_seq_ecc_error),
      .route1_seq_done         (route1_seq_done),
      .route1_seq_tag          (route1_seq_tag),
      .route1_seq_ecc_error    (route1_seq_ecc_error),
      .cw_seq_pending          (cw_seq_pending),
      .cw_seq_error_valid      (cw_seq_error_valid),
      .cw_seq_error_frame      (cw_seq_error_frame),
      .seq_dr_open             (seq_dr_open),
      .seq_dr_open_frame       (seq_dr_open_frame),
      .seq_dr_start            (seq_dr_start),
      .seq_dr_frame            (seq_dr_frame),
      .seq_dr_abort            (seq_dr_abort),
      .dr_seq0_valid           (dr_seq0_valid),
      .dr_seq0_ready           (dr_seq0_ready),
      .dr_seq0_data            (dr_seq0_data),
      .dr_seq0_first           (dr_seq0_first),
      .dr_seq0_last            (dr_seq0_last),
      .dr_seq0_desc            (dr_seq0_desc),
      .dr_seq1_valid           (dr_seq1_valid),
      .dr_seq1_ready           (dr_seq1_ready),
      .dr_seq1_data            (dr_seq1_data),
      .dr_seq1_first           (dr_seq1_first),
      .dr_seq1_last            (dr_seq1_last),
      .dr_seq1_desc            (dr_seq1_desc),
      .dr_seq_done             (dr_seq_done),
      .dr_seq_error_valid      (dr_seq_error_valid),
      .dr_seq_error_frame      (dr_seq_error_frame),
      .nci_seq_map_writes      (nci_seq_map_writes),
      .seq_nci_frame           (seq_nci_frame),
      .seq_cfar_start          (seq_cfar_start),
      .seq_cfar_frame          (seq_cfar_frame),
      .cfar_seq_done           (cfar_seq_done),
      .seq_pk_frame            (seq_pk_frame),
      .pk_seq_done             (pk_seq_done),
      .pk_seq_count            (pk_seq_count),
      .pk_seq_overflow         (pk_seq_overflow),
      .seq_ang_start           (seq_ang_start),
      .seq_ang_frame           (seq_ang_frame),
      .seq_ang_abort           (seq_ang_abort),
      .ang_seq_done            (ang_seq_done),
      .ang_seq0_valid          (ang_seq0_valid),
      .ang_seq0_ready          (ang_seq0_ready),
      .ang_seq0_data           (ang_seq0_data),
      .ang_seq0_first          (ang_seq0_first),
      .ang_seq0_last           (ang_seq0_last),
      .ang_seq0_desc           (ang_seq0_desc),
      .ang_seq1_valid          (ang_seq1_valid),
      .ang_seq1_ready          (ang_seq1_ready),
      .ang_seq1_data           (ang_seq1_data),
      .ang_seq1_first          (ang_seq1_first),
      .ang_seq1_last           (ang_seq1_last),
      .ang_seq1_desc           (ang_seq1_desc),
      .seq_cw_header_valid     (seq_cw_header_valid),
      .cw_seq_header_ready     (cw_seq_header_ready),
      .seq_cw_header           (seq_cw_header),
      .seq_cw_header_frame     (seq_cw_header_frame),
      .cw_seq_header_done      (cw_seq_header_done),
      .cw_seq_header_done_frame(cw_seq_header_done_frame)
  );

  // Pipeline 0
  mrs_fft #(
      .LogMaxSize(FftLogMaxSize)
  ) u_fft0 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ro_fft_advance(ro0_fft_advance),
      .seq_fft_data  (seq_fft0_data),
      .seq_fft_tag   (seq_fft0_tag),
      .seq_fft_desc  (seq_fft0_desc),
      .fft_ro_data   (fft0_ro_data),
      .fft_ro_tag    (fft0_ro_tag),
      .fft_ro_desc   (fft0_ro_desc)
  );

  mrs_reorder #(
      .LogMaxSize(FftLogMaxSize),
      .Entries   (ReorderEntries >> (LogMaxFftSize - FftLogMaxSize))
  ) u_reorder0 (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ro_fft_advance    (ro0_fft_advance),
      .fft_ro_data       (fft0_ro_data),
      .fft_ro_tag        (fft0_ro_tag),
      .fft_ro_desc       (fft0_ro_desc),
      .ro_sink_valid     (ro0_sink_valid),
      .ro_sink_ready     (ro0_sink_ready),
      .ro_sink_sample    (ro0_sink_sample),
      .ro_sink_tag       (ro0_sink_tag),
      .host_ro_inject    (host_ro0_inject),
      .ro_host_saturate  (ro0_host_saturate),
      .ro_host_ecc_single(ro0_host_ecc_single),
      .ro_host_ecc_double(ro0_host_ecc_double)
  );

  // Route outputs to the cube writer, the NCI and the angle unit
  mrs_sink_route #(
      .NciPresent  (1'b1),
      .AnglePresent(1'b1)
  ) u_route0 (
      .ro_sink_valid      (ro0_sink_valid),
      .ro_sink_ready      (ro0_sink_ready),
      .ro_sink_sample     (ro0_sink_sample),
      .ro_sink_tag        (ro0_sink_tag),
      .route_cw_valid     (route0_cw_valid),
      .route_cw_ready     (route0_cw_ready),
      .route_cw_sample    (route0_cw_sample),
      .route_cw_tag       (route0_cw_tag),
      .route_nci_valid    (route0_nci_valid),
      .route_nci_ready    (route0_nci_ready),
      .route_nci_sample   (route0_nci_sample),
      .route_nci_tag      (route0_nci_tag),
      .route_ang_valid    (route0_ang_valid),
      .route_ang_ready    (route0_ang_ready),
      .route_ang_sample   (route0_ang_sample),
      .route_ang_tag      (route0_ang_tag),
      .route_seq_done     (route0_seq_done),
      .route_seq_tag      (route0_seq_tag),
      .route_seq_ecc_error(route0_seq_ecc_error)
  );

  // Pipeline 1
  mrs_fft #(
      .LogMaxSize(FftLogMaxSize)
  ) u_fft1 (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ro_fft_advance(ro1_fft_advance),
      .seq_fft_data  (seq_fft1_data),
      .seq_fft_tag   (seq_fft1_tag),
      .seq_fft_desc  (seq_fft1_desc),
      .fft_ro_data   (fft1_ro_data),
      .fft_ro_tag    (fft1_ro_tag),
      .fft_ro_desc   (fft1_ro_desc)
  );

  mrs_reorder #(
      .LogMaxSize(FftLogMaxSize),
      .Entries   (ReorderEntries >> (LogMaxFftSize - FftLogMaxSize))
  ) u_reorder1 (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ro_fft_advance    (ro1_fft_advance),
      .fft_ro_data       (fft1_ro_data),
      .fft_ro_tag        (fft1_ro_tag),
      .fft_ro_desc       (fft1_ro_desc),
      .ro_sink_valid     (ro1_sink_valid),
      .ro_sink_ready     (ro1_sink_ready),
      .ro_sink_sample    (ro1_sink_sample),
      .ro_sink_tag       (ro1_sink_tag),
      .host_ro_inject    (host_ro1_inject),
      .ro_host_saturate  (ro1_host_saturate),
      .ro_host_ecc_single(ro1_host_ecc_single),
      .ro_host_ecc_double(ro1_host_ecc_double)
  );

  mrs_sink_route #(
      .NciPresent  (1'b1),
      .AnglePresent(1'b1)
  ) u_route1 (
      .ro_sink_valid      (ro1_sink_valid),
      .ro_sink_ready      (ro1_sink_ready),
      .ro_sink_sample     (ro1_sink_sample),
      .ro_sink_tag        (ro1_sink_tag),
      .route_cw_valid     (route1_cw_valid),
      .route_cw_ready     (route1_cw_ready),
      .route_cw_sample    (route1_cw_sample),
      .route_cw_tag       (route1_cw_tag),
      .route_nci_valid    (route1_nci_valid),
      .route_nci_ready    (route1_nci_ready),
      .route_nci_sample   (route1_nci_sample),
      .route_nci_tag      (route1_nci_tag),
      .route_ang_valid    (route1_ang_valid),
      .route_ang_ready    (route1_ang_ready),
      .route_ang_sample   (route1_ang_sample),
      .route_ang_tag      (route1_ang_tag),
      .route_seq_done     (route1_seq_done),
      .route_seq_tag      (route1_seq_tag),
      .route_seq_ecc_error(route1_seq_ecc_error)
  );

  mrs_cube_writer u_cube_writer (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .route0_cw_valid         (route0_cw_valid),
      .route0_cw_ready         (route0_cw_ready),
      .route0_cw_sample        (route0_cw_sample),
      .route0_cw_tag           (route0_cw_tag),
      .route1_cw_valid         (route1_cw_valid),
      .route1_cw_ready         (route1_cw_ready),
      .route1_cw_sample        (route1_cw_sample),
      .route1_cw_tag           (route1_cw_tag),
      .seq_frames              (seq_frames),
      .seq_frame_numbers       (seq_frame_numbers),
      .seq_frame_cubes         (seq_frame_cubes),
      .seq_frame_lists         (seq_frame_lists),
      .ang_cw_valid            (ang_cw_valid),
      .ang_cw_ready            (ang_cw_ready),
      .ang_cw_record           (ang_cw_record),
      .ang_cw_frame            (ang_cw_frame),
      .seq_cw_header_valid     (seq_cw_header_valid),
      .cw_seq_header_ready     (cw_seq_header_ready),
      .seq_cw_header           (seq_cw_header),
      .seq_cw_header_frame     (seq_cw_header_frame),
      .cw_seq_header_done      (cw_seq_header_done),
      .cw_seq_header_done_frame(cw_seq_header_done_frame),
      .axi_awid                (axi_awid),
      .axi_awaddr              (axi_awaddr),
      .axi_awlen               (axi_awlen),
      .axi_awsize              (axi_awsize),
      .axi_awburst             (axi_awburst),
      .axi_awlock              (axi_awlock),
      .axi_awcache             (axi_awcache),
      .axi_awprot              (axi_awprot),
      .axi_awqos               (axi_awqos),
      .axi_awvalid             (axi_awvalid),
      .axi_awready             (axi_awready),
      .axi_wdata               (axi_wdata),
      .axi_wstrb               (axi_wstrb),
      .axi_wlast               (axi_wlast),
      .axi_wvalid              (axi_wvalid),
      .axi_wready              (axi_wready),
      .axi_bid                 (axi_bid),
      .axi_bresp               (axi_bresp),
      .axi_bvalid              (axi_bvalid),
      .axi_bready              (axi_bready),
      .cw_seq_pending          (cw_seq_pending),
      .cw_seq_error_valid      (cw_seq_error_valid),
      .cw_seq_error_frame      (cw_seq_error_frame),
      .cw_host_event           (cw_host_event)
  );


  mrs_doppler_reader u_doppler_reader (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .seq_dr_start        (seq_dr_start),
      .seq_dr_frame        (seq_dr_frame),
      .seq_dr_abort        (seq_dr_abort),
      .seq_dr_open         (seq_dr_open),
      .seq_dr_open_frame   (seq_dr_open_frame),
      .ing_dr_chirp_stored (ing_seq_chirp_stored),
      .ing_dr_chirp_frame  (ing_seq_chirp_frame),
      .ing_dr_chirp_loop   (ing_seq_chirp_loop),
      .ing_dr_chirp_tx     (ing_seq_chirp_tx),
      .seq_frames          (seq_frames),
      .seq_frame_cubes     (seq_frame_cubes),
      .dr_seq0_valid       (dr_seq0_valid),
      .dr_seq0_ready       (dr_seq0_ready),
      .dr_seq0_data        (dr_seq0_data),
      .dr_seq0_first       (dr_seq0_first),
      .dr_seq0_last        (dr_seq0_last),
      .dr_seq0_desc        (dr_seq0_desc),
      .dr_seq1_valid       (dr_seq1_valid),
      .dr_seq1_ready       (dr_seq1_ready),
      .dr_seq1_data        (dr_seq1_data),
      .dr_seq1_first       (dr_seq1_first),
      .dr_seq1_last        (dr_seq1_last),
      .dr_seq1_desc        (dr_seq1_desc),
      .dr_seq_done         (dr_seq_done),
      .ang_dr_gather_valid (ang_dr_gather_valid),
      .ang_dr_gather_ready (ang_dr_gather_ready),
      .ang_dr_gather       (ang_dr_gather),
      .dr_ang_gather_valid (dr_ang_gather_valid),
      .dr_ang_gather       (dr_ang_gather),
      .dr_host_window_valid(dr_host_window_valid),
      .dr_host_window_bank (dr_host_window_bank),
      .dr_host_window_index(dr_host_window_index),
      .host_dr_window_coef (host_dr_window_coef),
      .axi_arid            (axi_arid),
      .axi_araddr          (axi_araddr),
      .axi_arlen           (axi_arlen),
      .axi_arsize          (axi_arsize),
      .axi_arburst         (axi_arburst),
      .axi_arlock          (axi_arlock),
      .axi_arcache         (axi_arcache),
      .axi_arprot          (axi_arprot),
      .axi_arqos           (axi_arqos),
      .axi_arvalid         (axi_arvalid),
      .axi_arready         (axi_arready),
      .axi_rid             (axi_rid),
      .axi_rdata           (axi_rdata),
      .axi_rresp           (axi_rresp),
      .axi_rlast           (axi_rlast),
      .axi_rvalid          (axi_rvalid),
      .axi_rready          (axi_rready),
      .dr_seq_error_valid  (dr_seq_error_valid),
      .dr_seq_error_frame  (dr_seq_error_frame),
      .dr_host_event       (dr_host_event)
  );

  mrs_nci u_nci (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .route0_nci_valid      (route0_nci_valid),
      .route0_nci_ready      (route0_nci_ready),
      .route0_nci_sample     (route0_nci_sample),
      .route0_nci_tag        (route0_nci_tag),
      .route1_nci_valid      (route1_nci_valid),
      .route1_nci_ready      (route1_nci_ready),
      .route1_nci_sample     (route1_nci_sample),
      .route1_nci_tag        (route1_nci_tag),
      .seq_frames            (seq_frames),
      .seq_nci_frame         (seq_nci_frame),
      .cfar_nci_read_valid   (cfar_nci_read_valid),
      .cfar_nci_read_k       (cfar_nci_read_k),
      .cfar_nci_read_d       (cfar_nci_read_d),
      .nci_cfar_read_value   (nci_cfar_read_value),
      .nci_cfar_read_rotation(nci_cfar_read_rotation),
      .nci_seq_map_writes    (nci_seq_map_writes)
  );

  mrs_cfar u_cfar (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .seq_cfar_start        (seq_cfar_start),
      .seq_cfar_frame        (seq_cfar_frame),
      .seq_frames            (seq_frames),
      .cfar_nci_read_valid   (cfar_nci_read_valid),
      .cfar_nci_read_k       (cfar_nci_read_k),
      .cfar_nci_read_d       (cfar_nci_read_d),
      .nci_cfar_read_value   (nci_cfar_read_value),
      .nci_cfar_read_rotation(nci_cfar_read_rotation),
      .cfar_pk_valid         (cfar_pk_valid),
      .cfar_pk_ready         (cfar_pk_ready),
      .cfar_pk_cell          (cfar_pk_cell),
      .cfar_seq_done         (cfar_seq_done)
  );


  mrs_peak u_peak (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .cfar_pk_valid  (cfar_pk_valid),
      .cfar_pk_ready  (cfar_pk_ready),
      .cfar_pk_cell   (cfar_pk_cell),
      .seq_frames     (seq_frames),
      .seq_pk_frame   (seq_pk_frame),
      .pk_ang_valid   (pk_ang_valid),
      .pk_ang_ready   (pk_ang_ready),
      .pk_ang_record  (pk_ang_record),
      .pk_ang_frame   (pk_ang_frame),
      .pk_seq_done    (pk_seq_done),
      .pk_seq_count   (pk_seq_count),
      .pk_seq_overflow(pk_seq_overflow)
  );

  mrs_angle #(
      .LogMaxAzimuth(AngleLogMaxAzimuth)
  ) u_angle (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .seq_frames            (seq_frames),
      .seq_ang_start         (seq_ang_start),
      .seq_ang_frame         (seq_ang_frame),
      .seq_ang_abort         (seq_ang_abort),
      .ang_seq_done          (ang_seq_done),
      .pk_ang_valid          (pk_ang_valid),
      .pk_ang_ready          (pk_ang_ready),
      .pk_ang_record         (pk_ang_record),
      .pk_ang_frame          (pk_ang_frame),
      .pk_seq_done           (pk_seq_done),
      .ang_cw_valid          (ang_cw_valid),
      .ang_cw_ready          (ang_cw_ready),
      .ang_cw_record         (ang_cw_record),
      .ang_cw_frame          (ang_cw_frame),
      .ang_dr_gather_valid   (ang_dr_gather_valid),
      .ang_dr_gather_ready   (ang_dr_gather_ready),
      .ang_dr_gather         (ang_dr_gather),
      .dr_ang_gather_valid   (dr_ang_gather_valid),
      .dr_ang_gather         (dr_ang_gather),
      .ang_seq0_valid        (ang_seq0_valid),
      .ang_seq0_ready        (ang_seq0_ready),
      .ang_seq0_data         (ang_seq0_data),
      .ang_seq0_first        (ang_seq0_first),
      .ang_seq0_last         (ang_seq0_last),
      .ang_seq0_desc         (ang_seq0_desc),
      .ang_seq1_valid        (ang_seq1_valid),
      .ang_seq1_ready        (ang_seq1_ready),
      .ang_seq1_data         (ang_seq1_data),
      .ang_seq1_first        (ang_seq1_first),
      .ang_seq1_last         (ang_seq1_last),
      .ang_seq1_desc         (ang_seq1_desc),
      .route0_ang_valid      (route0_ang_valid),
      .route0_ang_ready      (route0_ang_ready),
      .route0_ang_sample     (route0_ang_sample),
      .route0_ang_tag        (route0_ang_tag),
      .route1_ang_valid      (route1_ang_valid),
      .route1_ang_ready      (route1_ang_ready),
      .route1_ang_sample     (route1_ang_sample),
      .route1_ang_tag        (route1_ang_tag),
      .ang_host_table_valid  (ang_host_table_valid),
      .ang_host_table_map    (ang_host_table_map),
      .ang_host_table_bank   (ang_host_table_bank),
      .ang_host_table_channel(ang_host_table_channel),
      .host_ang_calibration  (host_ang_calibration),
      .host_ang_array_map    (host_ang_array_map)
  );

endmodule
