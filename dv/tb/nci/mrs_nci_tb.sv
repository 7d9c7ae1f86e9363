// NCI testbench harness

module mrs_nci_tb
  import mrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Descriptor fields, one entry per slot
    input logic [NumFrameSlots-1:0][ChannelWidth-1:0] frame_channel_count,
    input logic [NumFrameSlots-1:0][3:0] frame_log_loops,
    input logic [NumFrameSlots-1:0][BinCountWidth-1:0] frame_bin_count,
    input logic [NumFrameSlots-1:0] frame_ddm_enable,
    input logic [NumFrameSlots-1:0][DdmLogBandsWidth-1:0] frame_ddm_log_bands,
    input logic [NumFrameSlots-1:0][DdmTxWidth-1:0] frame_ddm_tx_count,
    input logic [NumFrameSlots-1:0][DdmMaxTx*DdmBandWidth-1:0] frame_ddm_bands,

    // Frame in post-processing
    input logic [FrameIdWidth-1:0] post_frame,

    // Doppler outputs of pipeline 0
    input logic route0_valid,
    output logic route0_ready,
    input sample_word_t route0_i,
    input sample_word_t route0_q,
    input logic [FrameIdWidth-1:0] route0_frame,
    input logic [ChannelWidth-1:0] route0_channel,
    input logic [IndexWidth-1:0] route0_index,
    input logic [BinWidth-1:0] route0_bin,
    input size_code_t route0_size,
    input logic route0_first,
    input logic route0_last,

    // Doppler outputs of pipeline 1
    input logic route1_valid,
    output logic route1_ready,
    input sample_word_t route1_i,
    input sample_word_t route1_q,
    input logic [FrameIdWidth-1:0] route1_frame,
    input logic [ChannelWidth-1:0] route1_channel,
    input logic [IndexWidth-1:0] route1_index,
    input logic [BinWidth-1:0] route1_bin,
    input size_code_t route1_size,
    input logic route1_first,
    input logic route1_last,

    // Map read port
    input logic read_valid,
    input logic [MapKeyWidth-1:0] read_k,
    input logic [DopplerBinWidth-1:0] read_d,
    output logic [MapValueWidth-1:0] read_value,
    output logic [RotationWidth-1:0] read_rotation,

    // Counters
    output logic [31:0] cycle_count,
    output logic [31:0] map_write_count,
    output logic [31:0] held_count
);

  frame_desc_t [NumFrameSlots-1:0] seq_frames;
  sample_t route0_nci_sample;
  sample_t route1_nci_sample;
  xform_tag_t route0_nci_tag;
  xform_tag_t route1_nci_tag;
  logic [1:0] nci_seq_map_writes;
  logic [1:0] route_held;

  // Build the descriptor slots, a DDM frame has one TX slot and V = R
  always_comb begin
    seq_frames = '0;
    for (int slot = 0; slot < NumFrameSlots; slot++) begin
      seq_frames[slot].tx_slots = frame_ddm_enable[slot] ? 4'd1 : 4'd3;
      seq_frames[slot].channel_count = frame_channel_count[slot];
      seq_frames[slot].log_loops = frame_log_loops[slot];
      seq_frames[slot].bin_count = frame_bin_count[slot];
      seq_frames[slot].post_enable = 1'b1;
      seq_frames[slot].ddm.enable = frame_ddm_enable[slot];
      seq_frames[slot].ddm.log_bands = frame_ddm_log_bands[slot];
      seq_frames[slot].ddm.tx_count = frame_ddm_tx_count[slot];
      seq_frames[slot].ddm.bands = frame_ddm_bands[slot];
    end
  end

  // Pack the Doppler outputs
  always_comb begin
    route0_nci_sample.i = route0_i;
    route0_nci_sample.q = route0_q;
    route0_nci_tag = '0;
    route0_nci_tag.job = JobDoppler;
    route0_nci_tag.frame = route0_frame;
    route0_nci_tag.channel = route0_channel;
    route0_nci_tag.index = route0_index;
    route0_nci_tag.bin = route0_bin;
    route0_nci_tag.size = route0_size;
    route0_nci_tag.first = route0_first;
    route0_nci_tag.last = route0_last;
    route1_nci_sample.i = route1_i;
    route1_nci_sample.q = route1_q;
    route1_nci_tag = '0;
    route1_nci_tag.job = JobDoppler;
    route1_nci_tag.frame = route1_frame;
    route1_nci_tag.channel = route1_channel;
    route1_nci_tag.index = route1_index;
    route1_nci_tag.bin = route1_bin;
    route1_nci_tag.size = route1_size;
    route1_nci_tag.first = route1_first;
    route1_nci_tag.last = route1_last;
  end

  mrs_nci u_nci (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .route0_nci_valid      (route0_valid),
      .route0_nci_ready      (route0_ready),
      .route0_nci_sample     (route0_nci_sample),
      .route0_nci_tag        (route0_nci_tag),
      .route1_nci_valid      (route1_valid),
      .route1_nci_ready      (route1_ready),
      .route1_nci_sample     (route1_nci_sample),
      .route1_nci_tag        (route1_nci_tag),
      .seq_frames            (seq_frames),
      .seq_nci_frame         (post_frame),
      .cfar_nci_read_valid   (read_valid),
      .cfar_nci_read_k       (read_k),
      .cfar_nci_read_d       (read_d),
      .nci_cfar_read_value   (read_value),
      .nci_cfar_read_rotation(read_rotation),
      .nci_seq_map_writes    (nci_seq_map_writes)
  );

  // Count events
  assign route_held = {route1_valid && !route1_ready, route0_valid && !route0_ready};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
      map_write_count <= '0;
      held_count <= '0;
    end else begin
      cycle_count <= cycle_count + 32'd1;
      map_write_count <= map_write_count + 32'($countones(nci_seq_map_writes));
      held_count <= held_count + 32'($countones(route_held));
    end
  end

endmodule
