// Detection path testbench harness

module mrs_detect_tb
  import mrs_pkg::*;
#(
    parameter int unsigned CfarMaxTrain = 32
) (
    input logic clk,
    input logic rst_n,

    // Descriptor fields, one entry per slot
    input logic [NumFrameSlots-1:0][4:0] frame_rx_count,
    input logic [NumFrameSlots-1:0][TxSlotWidth-1:0] frame_tx_slots,
    input logic [NumFrameSlots-1:0][ChannelWidth-1:0] frame_channel_count,
    input logic [NumFrameSlots-1:0][3:0] frame_log_loops,
    input logic [NumFrameSlots-1:0][BinWidth-1:0] frame_bin_start,
    input logic [NumFrameSlots-1:0][BinCountWidth-1:0] frame_bin_count,
    input logic [NumFrameSlots-1:0] frame_cfar_mode,
    input logic [NumFrameSlots-1:0] frame_cfar_doppler_enable,
    input logic [NumFrameSlots-1:0][$bits(cfar_window_t)-1:0] frame_cfar_range,
    input logic [NumFrameSlots-1:0][$bits(cfar_window_t)-1:0] frame_cfar_doppler,
    input logic [NumFrameSlots-1:0] frame_ddm_enable,
    input logic [NumFrameSlots-1:0][DdmLogBandsWidth-1:0] frame_ddm_log_bands,
    input logic [NumFrameSlots-1:0][DdmTxWidth-1:0] frame_ddm_tx_count,
    input logic [NumFrameSlots-1:0][DdmMaxTx*DdmBandWidth-1:0] frame_ddm_bands,

    // Map written by the testbench, read by the CFAR in place of the NCI map
    input logic map_inject,
    input logic map_load_valid,
    input logic [$clog2(MapCells)-1:0] map_load_addr,
    input logic [MapValueWidth-1:0] map_load_value,
    input logic [RotationWidth-1:0] map_load_rotation,

    // Sequencer commands
    input logic [FrameIdWidth-1:0] post_frame,
    input logic [FrameIdWidth-1:0] peak_frame,
    input logic cfar_start,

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

    // Cells from the CFAR to the peak grouping
    output logic cell_valid,
    output logic cell_ready,
    output logic [MapKeyWidth-1:0] cell_k,
    output logic [DopplerBinWidth-1:0] cell_d,
    output logic [MapValueWidth-1:0] cell_value,
    output logic [MapValueWidth-1:0] cell_statistic,
    output logic [RotationWidth-1:0] cell_rotation,
    output logic cell_detected,
    output logic cell_last,

    // Records
    output logic record_valid,
    input logic record_ready,
    output logic [AxiDataWidth-1:0] record_data,
    output logic [FrameIdWidth-1:0] record_frame,

    // Completion
    output logic cfar_done,
    output logic peak_done,
    output logic [31:0] peak_count,
    output logic [31:0] peak_overflow,

    // Counters
    output logic [31:0] cycle_count,
    output logic [31:0] map_write_count,
    output logic [31:0] cfar_done_count,
    output logic [31:0] peak_done_count,

    // Build
    output logic [31:0] cfar_max_train
);

  frame_desc_t [NumFrameSlots-1:0] seq_frames;
  sample_t route0_nci_sample;
  sample_t route1_nci_sample;
  xform_tag_t route0_nci_tag;
  xform_tag_t route1_nci_tag;
  logic cfar_nci_read_valid;
  logic [MapKeyWidth-1:0] cfar_nci_read_k;
  logic [DopplerBinWidth-1:0] cfar_nci_read_d;
  logic [MapValueWidth-1:0] nci_cfar_read_value;
  logic [RotationWidth-1:0] nci_cfar_read_rotation;
  logic [MapValueWidth-1:0] nci_map_value;
  logic [RotationWidth-1:0] nci_map_rotation;
  logic [MapValueWidth+RotationWidth-1:0] loaded_map[MapCells];
  logic [3:0] loaded_log_doppler;
  logic [$clog2(MapCells)-1:0] loaded_addr_s1;
  logic [MapValueWidth-1:0] loaded_value_s2;
  logic [RotationWidth-1:0] loaded_rotation_s2;
  logic [1:0] nci_seq_map_writes;
  cfar_cell_t cfar_pk_cell;
  logic [$clog2(MaxDetections+1)-1:0] pk_seq_count;
  logic [31:0] pk_seq_overflow;

  // Build the descriptor slots
  always_comb begin
    seq_frames = '0;
    for (int slot = 0; slot < NumFrameSlots; slot++) begin
      seq_frames[slot].lane_mask = NumLanes'((32'd1 << frame_rx_count[slot]) - 32'd1);
      seq_frames[slot].rx_count = frame_rx_count[slot];
      seq_frames[slot].tx_slots = frame_tx_slots[slot];
      seq_frames[slot].channel_count = frame_channel_count[slot];
      seq_frames[slot].log_loops = frame_log_loops[slot];
      seq_frames[slot].bin_start = frame_bin_start[slot];
      seq_frames[slot].bin_count = frame_bin_count[slot];
      seq_frames[slot].doppler_window_enable = 1'b1;
      seq_frames[slot].post_enable = 1'b1;
      seq_frames[slot].cfar_mode = cfar_mode_t'(frame_cfar_mode[slot]);
      seq_frames[slot].cfar_doppler_enable = frame_cfar_doppler_enable[slot];
      seq_frames[slot].cfar_range = cfar_window_t'(frame_cfar_range[slot]);
      seq_frames[slot].cfar_doppler = cfar_window_t'(frame_cfar_doppler[slot]);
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
      .clk(clk),
      .rst_n(rst_n),
      .route0_nci_valid(route0_valid),
      .route0_nci_ready(route0_ready),
      .route0_nci_sample(route0_nci_sample),
      .route0_nci_tag(route0_nci_tag),
      .route1_nci_valid(route1_valid),
      .route1_nci_ready(route1_ready),
      .route1_nci_sample(route1_nci_sample),
      .route1_nci_tag(route1_nci_tag),
      .seq_frames(seq_frames),
      .seq_nci_frame(post_frame),
      .cfar_nci_read_valid(cfar_nci_read_valid),
      .cfar_nci_read_k(cfar_nci_read_k),
      .cfar_nci_read_d(cfar_nci_read_d),
      .nci_cfar_read_value(nci_map_value),
      .nci_cfar_read_rotation(nci_map_rotation),
      .nci_seq_map_writes(nci_seq_map_writes)
  );

  // Keep the loaded map at k x Ld + d and answer a read two cycles later, as the NCI does
  assign loaded_log_doppler = seq_frames[post_frame].log_loops -
      (seq_frames[post_frame].ddm.enable ? 4'(seq_frames[post_frame].ddm.log_bands) : 4'd0);

  always_ff @(posedge clk) begin
    if (map_load_valid) begin
      loaded_map[map_load_addr] <= {map_load_rotation, map_load_value};
    end
    loaded_addr_s1 <= ($clog2(MapCells))'((32'(cfar_nci_read_k) << loaded_log_doppler) + 32'(cfar_nci_read_d));
    {loaded_rotation_s2, loaded_value_s2} <= loaded_map[loaded_addr_s1];
  end

  assign nci_cfar_read_value = map_inject ? loaded_value_s2 : nci_map_value;
  assign nci_cfar_read_rotation = map_inject ? loaded_rotation_s2 : nci_map_rotation;

  mrs_cfar #(
      .MaxTrain(CfarMaxTrain)
  ) u_cfar (
      .clk(clk),
      .rst_n(rst_n),
      .seq_cfar_start(cfar_start),
      .seq_cfar_frame(post_frame),
      .seq_frames(seq_frames),
      .cfar_nci_read_valid(cfar_nci_read_valid),
      .cfar_nci_read_k(cfar_nci_read_k),
      .cfar_nci_read_d(cfar_nci_read_d),
      .nci_cfar_read_value(nci_cfar_read_value),
      .nci_cfar_read_rotation(nci_cfar_read_rotation),
      .cfar_pk_valid(cell_valid),
      .cfar_pk_ready(cell_ready),
      .cfar_pk_cell(cfar_pk_cell),
      .cfar_seq_done(cfar_done)
  );

  mrs_peak u_peak (
      .clk(clk),
      .rst_n(rst_n),
      .cfar_pk_valid(cell_valid),
      .cfar_pk_ready(cell_ready),
      .cfar_pk_cell(cfar_pk_cell),
      .seq_frames(seq_frames),
      .seq_pk_frame(peak_frame),
      .pk_ang_valid(record_valid),
      .pk_ang_ready(record_ready),
      .pk_ang_record(record_data),
      .pk_ang_frame(record_frame),
      .pk_seq_done(peak_done),
      .pk_seq_count(pk_seq_count),
      .pk_seq_overflow(pk_seq_overflow)
  );

  // Break out the cell stream
  assign cell_k = cfar_pk_cell.k;
  assign cell_d = cfar_pk_cell.d;
  assign cell_value = cfar_pk_cell.value;
  assign cell_statistic = cfar_pk_cell.statistic;
  assign cell_rotation = cfar_pk_cell.rotation;
  assign cell_detected = cfar_pk_cell.detected;
  assign cell_last = cfar_pk_cell.last;
  assign peak_count = 32'(pk_seq_count);
  assign peak_overflow = 32'(pk_seq_overflow);
  assign cfar_max_train = CfarMaxTrain;

  // Count events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
      map_write_count <= '0;
      cfar_done_count <= '0;
      peak_done_count <= '0;
    end else begin
      cycle_count <= cycle_count + 32'd1;
      map_write_count <= map_write_count + 32'($countones(nci_seq_map_writes));
      if (cfar_done) cfar_done_count <= cfar_done_count + 32'd1;
      if (peak_done) peak_done_count <= peak_done_count + 32'd1;
    end
  end

endmodule
