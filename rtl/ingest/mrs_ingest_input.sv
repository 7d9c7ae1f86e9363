// Ingest input register

module mrs_ingest_input #(
    parameter int unsigned NumLanes = mrs_pkg::NumLanes
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              fe_valid,
    input  mrs_pkg::sample_word_t [             NumLanes-1:0] fe_i,
    input  mrs_pkg::sample_word_t [             NumLanes-1:0] fe_q,
    input  logic                                              fe_frame_start,
    input  logic                                              fe_chirp_start,
    input  logic                  [mrs_pkg::TxSlotWidth-1:0] fe_tx_slot,
    input  logic                                              host_ing_enable,
    input  logic                                              host_ing_end_frame,
    output logic                                              fe_valid_s1,
    output logic                                              fe_frame_start_s1,
    output logic                                              fe_chirp_start_s1,
    output logic                  [mrs_pkg::TxSlotWidth-1:0] fe_tx_slot_s1,
    output logic                                              host_end_frame_s1,
    output mrs_pkg::sample_word_t [             NumLanes-1:0] fe_i_s1,
    output mrs_pkg::sample_word_t [             NumLanes-1:0] fe_q_s1
);

  // Register the front end, ignored while disabled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_valid_s1 <= 1'b0;
      fe_frame_start_s1 <= 1'b0;
      fe_chirp_start_s1 <= 1'b0;
      fe_tx_slot_s1 <= '0;
      host_end_frame_s1 <= 1'b0;
    end else begin
      fe_valid_s1 <= fe_valid && host_ing_enable;
      fe_frame_start_s1 <= fe_frame_start && host_ing_enable;
      fe_chirp_start_s1 <= fe_chirp_start && host_ing_enable;
      fe_tx_slot_s1 <= fe_tx_slot;
      host_end_frame_s1 <= host_ing_end_frame;
    end
  end

  always_ff @(posedge clk) begin
    if (fe_valid && host_ing_enable) begin
      fe_i_s1 <= fe_i;
      fe_q_s1 <= fe_q;
    end
  end

endmodule
