// Doppler reader testbench harness

module mrs_doppler_reader_tb
  import mrs_pkg::*;
#(
    parameter int unsigned ReadBursts = MaxReadBursts
) (
    input logic clk,
    input logic rst_n,

    // Descriptor fields, one entry per slot
    input logic [NumFrameSlots-1:0][                           4:0] frame_rx_count,
    input logic [NumFrameSlots-1:0][               TxSlotWidth-1:0] frame_tx_slots,
    input logic [NumFrameSlots-1:0][              ChannelWidth-1:0] frame_channel_count,
    input logic [NumFrameSlots-1:0][                           3:0] frame_log_loops,
    input logic [NumFrameSlots-1:0][             BinCountWidth-1:0] frame_bin_count,
    input logic [NumFrameSlots-1:0][             OutShiftWidth-1:0] frame_out_shift,
    input logic [NumFrameSlots-1:0]                                 frame_window_enable,
    input logic [NumFrameSlots-1:0][                           1:0] frame_window_bank,
    input logic [NumFrameSlots-1:0][AxiAddrWidth-BaseAlignBits-1:0] frame_cube_base,
    input logic [NumFrameSlots-1:0][                           1:0] frame_cube_select,

    // Sequencer commands and chirp events
    input logic                    seq_dr_start,
    input logic [FrameIdWidth-1:0] seq_dr_frame,
    input logic                    seq_dr_abort,
    input logic                    seq_dr_open,
    input logic [FrameIdWidth-1:0] seq_dr_open_frame,
    input logic                    ing_dr_chirp_stored,
    input logic [FrameIdWidth-1:0] ing_dr_chirp_frame,
    input logic [   LoopWidth-1:0] ing_dr_chirp_loop,
    input logic [ TxSlotWidth-1:0] ing_dr_chirp_tx,

    // Doppler transforms of pipeline 0 and 1
    output logic                           lane0_valid,
    input  logic                           lane0_ready,
    output logic [      2*SampleWidth-1:0] lane0_data,
    output logic                           lane0_first,
    output logic                           lane0_last,
    output logic [$bits(xform_desc_t)-1:0] lane0_desc,
    output logic                           lane1_valid,
    input  logic                           lane1_ready,
    output logic [      2*SampleWidth-1:0] lane1_data,
    output logic                           lane1_first,
    output logic                           lane1_last,
    output logic [$bits(xform_desc_t)-1:0] lane1_desc,
    output logic                           dr_seq_done,

    // Angle gathers
    input  logic                      gather_valid,
    output logic                      gather_ready,
    input  logic [  AxiAddrWidth-1:0] gather_addr,
    input  logic [  ChannelWidth-1:0] gather_beats,
    input  logic [               2:0] gather_lane,
    input  logic [  FrameIdWidth-1:0] gather_frame,
    input  logic [GatherTagWidth-1:0] gather_tag,
    output logic                      element_valid,
    output logic [ 2*SampleWidth-1:0] element_data,
    output logic                      element_error,
    output logic                      element_last,
    output logic [GatherTagWidth-1:0] element_tag,

    // Window table read port
    output logic                       dr_host_window_valid,
    output logic [                1:0] dr_host_window_bank,
    output logic [                7:0] dr_host_window_index,
    input  logic [WindowCoefWidth-1:0] host_dr_window_coef,

    // AXI read channels
    output logic [  AxiIdWidth-1:0] axi_arid,
    output logic [AxiAddrWidth-1:0] axi_araddr,
    output logic [ AxiLenWidth-1:0] axi_arlen,
    output logic [             2:0] axi_arsize,
    output logic [             1:0] axi_arburst,
    output logic                    axi_arlock,
    output logic [             3:0] axi_arcache,
    output logic [             2:0] axi_arprot,
    output logic [             3:0] axi_arqos,
    output logic                    axi_arvalid,
    input  logic                    axi_arready,
    input  logic [  AxiIdWidth-1:0] axi_rid,
    input  logic [AxiDataWidth-1:0] axi_rdata,
    input  logic [             1:0] axi_rresp,
    input  logic                    axi_rlast,
    input  logic                    axi_rvalid,
    output logic                    axi_rready,

    // Read errors
    output logic                    dr_seq_error_valid,
    output logic [FrameIdWidth-1:0] dr_seq_error_frame,
    output logic                    event_read_error,
    output logic [AxiAddrWidth-1:0] event_read_error_addr,
    output logic                    event_other,

    // Observation
    output logic [31:0] cycle_count,
    output logic [ 7:0] blocks_written,

    // Build
    output logic [31:0] max_read_bursts
);

  frame_desc_t [NumFrameSlots-1:0] seq_frames;
  sample_t lane0_sample;
  sample_t lane1_sample;
  xform_desc_t lane0_xform;
  xform_desc_t lane1_xform;
  gather_req_t gather_request;
  gather_beat_t gather_element;
  host_event_t dr_host_event;
  host_event_t event_rest;

  // Build the descriptor slots
  always_comb begin
    seq_frames = '0;
    for (int slot = 0; slot < NumFrameSlots; slot++) begin
      seq_frames[slot].rx_count = frame_rx_count[slot];
      seq_frames[slot].tx_slots = frame_tx_slots[slot];
      seq_frames[slot].channel_count = frame_channel_count[slot];
      seq_frames[slot].log_loops = frame_log_loops[slot];
      seq_frames[slot].bin_count = frame_bin_count[slot];
      seq_frames[slot].doppler_out_shift = frame_out_shift[slot];
      seq_frames[slot].doppler_window_enable = frame_window_enable[slot];
      seq_frames[slot].doppler_window_bank = frame_window_bank[slot];
      seq_frames[slot].range_cube_base_0 = frame_cube_base[slot];
      seq_frames[slot].range_cube_base_1 = frame_cube_base[slot];
      seq_frames[slot].range_cube_base_2 = frame_cube_base[slot];
      seq_frames[slot].post_enable = 1'b1;
    end
  end

  // Pack the gather request
  always_comb begin
    gather_request.addr  = gather_addr;
    gather_request.beats = gather_beats;
    gather_request.lane  = gather_lane;
    gather_request.frame = gather_frame;
    gather_request.tag   = gather_tag;
  end

  mrs_doppler_reader #(
      .MaxReadBursts(ReadBursts)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_dr_start        (seq_dr_start),
      .seq_dr_frame        (seq_dr_frame),
      .seq_dr_abort        (seq_dr_abort),
      .seq_dr_open         (seq_dr_open),
      .seq_dr_open_frame   (seq_dr_open_frame),
      .ing_dr_chirp_stored (ing_dr_chirp_stored),
      .ing_dr_chirp_frame  (ing_dr_chirp_frame),
      .ing_dr_chirp_loop   (ing_dr_chirp_loop),
      .ing_dr_chirp_tx     (ing_dr_chirp_tx),
      .seq_frames          (seq_frames),
      .seq_frame_cubes     (frame_cube_select),
      .dr_seq0_valid       (lane0_valid),
      .dr_seq0_ready       (lane0_ready),
      .dr_seq0_data        (lane0_sample),
      .dr_seq0_first       (lane0_first),
      .dr_seq0_last        (lane0_last),
      .dr_seq0_desc        (lane0_xform),
      .dr_seq1_valid       (lane1_valid),
      .dr_seq1_ready       (lane1_ready),
      .dr_seq1_data        (lane1_sample),
      .dr_seq1_first       (lane1_first),
      .dr_seq1_last        (lane1_last),
      .dr_seq1_desc        (lane1_xform),
      .dr_seq_done         (dr_seq_done),
      .ang_dr_gather_valid (gather_valid),
      .ang_dr_gather_ready (gather_ready),
      .ang_dr_gather       (gather_request),
      .dr_ang_gather_valid (element_valid),
      .dr_ang_gather       (gather_element),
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

  // Flatten the outputs
  assign max_read_bursts = ReadBursts;
  assign lane0_data = lane0_sample;
  assign lane1_data = lane1_sample;
  assign lane0_desc = lane0_xform;
  assign lane1_desc = lane1_xform;
  assign element_data = gather_element.data;
  assign element_error = gather_element.error;
  assign element_last = gather_element.last;
  assign element_tag = gather_element.tag;
  assign event_read_error = dr_host_event.axi_read_error;
  assign event_read_error_addr = dr_host_event.axi_read_error_addr;

  always_comb begin
    event_rest = dr_host_event;
    event_rest.axi_read_error = 1'b0;
    event_rest.axi_read_error_addr = '0;
  end

  assign event_other = (event_rest != '0);

  // Expose the blocks that are complete in the Doppler buffer
  assign blocks_written = u_dut.fill_lane_blocks_written;

  // Count cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

endmodule
