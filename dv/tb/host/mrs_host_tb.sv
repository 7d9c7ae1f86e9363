// Host port testbench harness

module mrs_host_tb
  import mrs_pkg::*;
#(
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned AngleLogMaxAzimuth = LogMaxAzimuthSize,
    parameter int unsigned IngestNumLanes = NumLanes
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         apb_psel,
    input  logic                         apb_penable,
    input  logic                         apb_pwrite,
    input  logic [     ApbAddrWidth-1:0] apb_paddr,
    input  logic [     ApbDataWidth-1:0] apb_pwdata,
    output logic [     ApbDataWidth-1:0] apb_prdata,
    output logic                         apb_pready,
    output logic                         apb_pslverr,
    output logic                         irq,
    output logic                         commit_pending,
    output logic                         profile_valid,
    output logic [                  1:0] profile_array_map_bank,
    output logic [                  3:0] profile_tx_slots,
    output logic [                  4:0] profile_rx_count,
    output logic [                  7:0] profile_channel_count,
    output logic [                  3:0] profile_log_loops,
    output logic                         profile_ddm_enable,
    output logic [                  2:0] profile_ddm_log_bands,
    output logic [                  3:0] profile_ddm_tx_count,
    output logic [                 47:0] profile_ddm_bands,
    input  logic                         commit_taken,
    input  logic                         commit_refused,
    input  logic [                 15:0] bank_busy,
    input  logic [                 31:0] aborted_frame,
    input  logic                         seq_aborted,
    output logic                         abort_post,
    output logic                         end_frame,
    output logic                         enable,
    input  logic                         fe_frame_start,
    input  logic                         ing_window_valid,
    input  logic                         ing_window_bank,
    input  logic [                 10:0] ing_window_index,
    output logic [  WindowCoefWidth-1:0] ing_window_coef,
    input  logic                         dr_window_valid,
    input  logic [                  1:0] dr_window_bank,
    input  logic [                  7:0] dr_window_index,
    output logic [  WindowCoefWidth-1:0] dr_window_coef,
    input  logic                         ang_table_valid,
    input  logic                         ang_table_map,
    input  logic [                  1:0] ang_table_bank,
    input  logic [                  7:0] ang_table_channel,
    output logic [     ApbDataWidth-1:0] ang_calibration,
    output logic [     ApbDataWidth-1:0] ang_array_map,
    input  logic [ChirpBlankedWidth-1:0] ing_blanked,
    input  logic [ChirpBlankedWidth-1:0] seq_blanked,
    input  logic [ChirpBlankedWidth-1:0] cw_blanked,
    input  logic [ChirpBlankedWidth-1:0] dr_blanked
);

  frame_desc_t profile;
  host_event_t ing_event;
  host_event_t seq_event;
  host_event_t cw_event;
  host_event_t dr_event;

  // Drive only the blanking count of each source
  always_comb begin
    ing_event = '0;
    seq_event = '0;
    cw_event = '0;
    dr_event = '0;
    ing_event.blanked = ing_blanked;
    seq_event.blanked = seq_blanked;
    seq_event.frame_aborted = seq_aborted;
    cw_event.blanked = cw_blanked;
    dr_event.blanked = dr_blanked;
  end

  assign profile_array_map_bank = profile.array_map_bank;
  assign profile_tx_slots = profile.tx_slots;
  assign profile_rx_count = profile.rx_count;
  assign profile_channel_count = profile.channel_count;
  assign profile_log_loops = profile.log_loops;
  assign profile_ddm_enable = profile.ddm.enable;
  assign profile_ddm_log_bands = profile.ddm.log_bands;
  assign profile_ddm_tx_count = profile.ddm.tx_count;
  assign profile_ddm_bands = profile.ddm.bands;

  mrs_host #(
      .FftLogMaxSize     (FftLogMaxSize),
      .AngleLogMaxAzimuth(AngleLogMaxAzimuth),
      .IngestNumLanes    (IngestNumLanes)
  ) u_host (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (4'hF),
      .apb_pprot              (3'd0),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .irq                    (irq),
      .host_seq_profile       (profile),
      .host_seq_commit_pending(commit_pending),
      .host_seq_profile_valid (profile_valid),
      .host_seq_abort_post    (abort_post),
      .seq_host_commit_taken  (commit_taken),
      .seq_host_commit_refused(commit_refused),
      .seq_host_bank_busy     (bank_busy),
      .seq_host_frame_number  (32'd0),
      .seq_host_aborted_frame (aborted_frame),
      .seq_host_range_active  (1'b0),
      .seq_host_post_active   (1'b0),
      .seq_host_frames_live   (2'd0),
      .fe_host_frame_start    (fe_frame_start),
      .host_ing_enable        (enable),
      .host_ing_end_frame     (end_frame),
      .host_ing_inject        (),
      .host_ro0_inject        (),
      .host_ro1_inject        (),
      .ing_host_window_valid  (ing_window_valid),
      .ing_host_window_bank   (ing_window_bank),
      .ing_host_window_index  (ing_window_index),
      .host_ing_window_coef   (ing_window_coef),
      .dr_host_window_valid   (dr_window_valid),
      .dr_host_window_bank    (dr_window_bank),
      .dr_host_window_index   (dr_window_index),
      .host_dr_window_coef    (dr_window_coef),
      .ang_host_table_valid   (ang_table_valid),
      .ang_host_table_map     (ang_table_map),
      .ang_host_table_bank    (ang_table_bank),
      .ang_host_table_channel (ang_table_channel),
      .host_ang_calibration   (ang_calibration),
      .host_ang_array_map     (ang_array_map),
      .ing_host_event         (ing_event),
      .seq_host_event         (seq_event),
      .cw_host_event          (cw_event),
      .dr_host_event          (dr_event),
      .ro0_host_saturate      (1'b0),
      .ro0_host_ecc_single    (1'b0),
      .ro0_host_ecc_double    (1'b0),
      .ro1_host_saturate      (1'b0),
      .ro1_host_ecc_single    (1'b0),
      .ro1_host_ecc_double    (1'b0)
  );

endmodule
