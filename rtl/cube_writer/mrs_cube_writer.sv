// Cube writer

module mrs_cube_writer #(
    parameter int unsigned PackerDepth = 2
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    route0_cw_valid,
    output logic                                                    route0_cw_ready,
    input  mrs_pkg::sample_t                                        route0_cw_sample,
    input  mrs_pkg::xform_tag_t                                     route0_cw_tag,
    input  logic                                                    route1_cw_valid,
    output logic                                                    route1_cw_ready,
    input  mrs_pkg::sample_t                                        route1_cw_sample,
    input  mrs_pkg::xform_tag_t                                     route1_cw_tag,
    input  logic                                                    ang_cw_valid,
    output logic                                                    ang_cw_ready,
    input  logic                 [ mrs_pkg::AxiDataWidth-1:0]       ang_cw_record,
    input  logic                 [ mrs_pkg::FrameIdWidth-1:0]       ang_cw_frame,
    input  logic                                                    seq_cw_header_valid,
    output logic                                                    cw_seq_header_ready,
    input  logic                 [ mrs_pkg::AxiDataWidth-1:0]       seq_cw_header,
    input  logic                 [ mrs_pkg::FrameIdWidth-1:0]       seq_cw_header_frame,
    output logic                                                    cw_seq_header_done,
    output logic                 [ mrs_pkg::FrameIdWidth-1:0]       cw_seq_header_done_frame,
    input  mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0]       seq_frames,
    input  logic                 [mrs_pkg::NumFrameSlots-1:0][31:0] seq_frame_numbers,
    input  logic                 [mrs_pkg::NumFrameSlots-1:0][ 1:0] seq_frame_cubes,
    input  logic                 [mrs_pkg::NumFrameSlots-1:0]       seq_frame_lists,
    output logic                 [   mrs_pkg::AxiIdWidth-1:0]       axi_awid,
    output logic                 [ mrs_pkg::AxiAddrWidth-1:0]       axi_awaddr,
    output logic                 [  mrs_pkg::AxiLenWidth-1:0]       axi_awlen,
    output logic                 [                       2:0]       axi_awsize,
    output logic                 [                       1:0]       axi_awburst,
    output logic                                                    axi_awlock,
    output logic                 [                       3:0]       axi_awcache,
    output logic                 [                       2:0]       axi_awprot,
    output logic                 [                       3:0]       axi_awqos,
    output logic                                                    axi_awvalid,
    input  logic                                                    axi_awready,
    output logic                 [ mrs_pkg::AxiDataWidth-1:0]       axi_wdata,
    output logic                 [ mrs_pkg::AxiStrbWidth-1:0]       axi_wstrb,
    output logic                                                    axi_wlast,
    output logic                                                    axi_wvalid,
    input  logic                                                    axi_wready,
    input  logic                 [   mrs_pkg::AxiIdWidth-1:0]       axi_bid,
    input  logic                 [                       1:0]       axi_bresp,
    input  logic                                                    axi_bvalid,
    output logic                                                    axi_bready,
    output logic                 [mrs_pkg::NumFrameSlots-1:0]       cw_seq_pending,
    output logic                                                    cw_seq_error_valid,
    output logic                 [ mrs_pkg::FrameIdWidth-1:0]       cw_seq_error_frame,
    output mrs_pkg::host_event_t                                    cw_host_event
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::NumFrameSlots;
  import mrs_pkg::sample_t;
  import mrs_pkg::xform_tag_t;

  localparam int unsigned NumPipes = 2;
  localparam int unsigned TileSource = 0;
  localparam int unsigned BeatSource = NumPipes;
  localparam int unsigned RecordSource = 2 * NumPipes;
  localparam int unsigned HeaderSource = RecordSource + 1;
  localparam int unsigned NumSources = HeaderSource + 1;
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned TileBits = 2 * AxiDataWidth;
  localparam int unsigned FlagWidth = 4;
  localparam int unsigned RequestWidth = FlagWidth + FrameIdWidth + AxiAddrWidth + TileBits;

  // Request flags: half tile, header, record, single beat
  localparam logic [FlagWidth-1:0] FlagsTile = 4'b0000;
  localparam logic [FlagWidth-1:0] FlagsHalfTile = 4'b1000;
  localparam logic [FlagWidth-1:0] FlagsBeat = 4'b0001;
  localparam logic [FlagWidth-1:0] FlagsRecord = 4'b0011;
  localparam logic [FlagWidth-1:0] FlagsHeader = 4'b0101;

  logic live_q;
  logic [NumPipes-1:0] route_cw_valid;
  logic [NumPipes-1:0] route_cw_ready;
  logic [NumPipes-1:0] route_cw_fire;
  logic [NumPipes-1:0] tile_route_ready;
  logic [NumPipes-1:0] beat_route_ready;
  sample_t [NumPipes-1:0] route_cw_sample;
  xform_tag_t [NumPipes-1:0] route_cw_tag;
  logic [NumSources-1:0] source_track_start;
  logic [NumSources-1:0][FrameIdWidth-1:0] source_track_slot;
  logic [NumFrameSlots-1:0] track_list_idle;
  logic [AxiAddrWidth-1:0] record_issue_addr;
  logic [FrameIdWidth-1:0] record_issue_slot;
  logic [AxiDataWidth-1:0] record_issue_data;
  logic [AxiAddrWidth-1:0] header_issue_addr;
  logic [FrameIdWidth-1:0] header_issue_slot;
  logic [AxiDataWidth-1:0] header_issue_data;
  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_ready;
  logic [RequestWidth-1:0] source_request[NumSources];
  logic arbiter_issue_valid;
  logic arbiter_issue_ready;
  logic [RequestWidth-1:0] arbiter_request;
  logic [AxiAddrWidth-1:0] arbiter_issue_addr;
  logic [FrameIdWidth-1:0] arbiter_issue_slot;
  logic [TileBits-1:0] arbiter_issue_data;
  logic arbiter_issue_single;
  logic arbiter_issue_half;
  logic arbiter_issue_record;
  logic arbiter_issue_header;
  logic issue_track_push;
  logic [AxiAddrWidth-1:0] issue_track_addr;
  logic [FrameIdWidth-1:0] issue_track_slot;
  logic issue_track_record;
  logic issue_track_header;
  logic track_issue_ready;
  logic track_issue_hold;

  // The writer addresses by slot, cube and list, the frame number is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumFrameSlots-1:0][31:0] unused_frame_numbers;
  assign unused_frame_numbers = seq_frame_numbers;
  /* verilator lint_on UNUSEDSIGNAL */

  // Open the ports one cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Gather the pipeline streams
  assign route_cw_valid = {route1_cw_valid, route0_cw_valid};
  assign route_cw_sample = {route1_cw_sample, route0_cw_sample};
  assign route_cw_tag = {route1_cw_tag, route0_cw_tag};
  assign route0_cw_ready = route_cw_ready[0];
  assign route1_cw_ready = route_cw_ready[1];

  // Pack range tiles and range-Doppler beats per pipeline
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    logic [AxiAddrWidth-1:0] tile_issue_addr;
    logic [FrameIdWidth-1:0] tile_issue_slot;
    logic [TileBits-1:0] tile_issue_data;
    logic tile_issue_half;
    logic [AxiAddrWidth-1:0] beat_issue_addr;
    logic [FrameIdWidth-1:0] beat_issue_slot;
    logic [AxiDataWidth-1:0] beat_issue_data;

    // Ready does not look at the job, because a packer that is not filling
    // sits at its first element and is always ready
    assign route_cw_ready[pipe] = tile_route_ready[pipe] && beat_route_ready[pipe];
    assign route_cw_fire[pipe]  = route_cw_valid[pipe] && route_cw_ready[pipe];

    mrs_cube_writer_tile #(
        .TileDepth(PackerDepth)
    ) u_tile (
        .clk             (clk),
        .rst_n           (rst_n),
        .live            (live_q),
        .tile_route_ready(tile_route_ready[pipe]),
        .route_cw_sample (route_cw_sample[pipe]),
        .route_cw_tag    (route_cw_tag[pipe]),
        .route_cw_fire   (route_cw_fire[pipe]),
        .seq_frames      (seq_frames),
        .seq_frame_cubes (seq_frame_cubes),
        .tile_track_start(source_track_start[TileSource+pipe]),
        .tile_track_slot (source_track_slot[TileSource+pipe]),
        .tile_issue_valid(source_valid[TileSource+pipe]),
        .tile_issue_ready(source_ready[TileSource+pipe]),
        .tile_issue_addr (tile_issue_addr),
        .tile_issue_slot (tile_issue_slot),
        .tile_issue_data (tile_issue_data),
        .tile_issue_half (tile_issue_half)
    );

    mrs_cube_writer_beat #(
        .BeatDepth(PackerDepth)
    ) u_beat (
        .clk             (clk),
        .rst_n           (rst_n),
        .live            (live_q),
        .beat_route_ready(beat_route_ready[pipe]),
        .route_cw_sample (route_cw_sample[pipe]),
        .route_cw_tag    (route_cw_tag[pipe]),
        .seq_frames      (seq_frames),
        .route_cw_fire   (route_cw_fire[pipe]),
        .beat_track_start(source_track_start[BeatSource+pipe]),
        .beat_track_slot (source_track_slot[BeatSource+pipe]),
        .beat_issue_valid(source_valid[BeatSource+pipe]),
        .beat_issue_ready(source_ready[BeatSource+pipe]),
        .beat_issue_addr (beat_issue_addr),
        .beat_issue_slot (beat_issue_slot),
        .beat_issue_data (beat_issue_data)
    );

    assign source_request[TileSource+pipe] = {
      tile_issue_half ? FlagsHalfTile : FlagsTile, tile_issue_slot, tile_issue_addr, tile_issue_data
    };
    assign source_request[BeatSource+pipe] = {
      FlagsBeat, beat_issue_slot, beat_issue_addr, AxiDataWidth'(0), beat_issue_data
    };
  end

  // Number the detection records and hold the list header
  mrs_cube_writer_list #(
      .RecordDepth(RecordDepth)
  ) u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .live               (live_q),
      .ang_cw_valid       (ang_cw_valid),
      .ang_cw_ready       (ang_cw_ready),
      .ang_cw_record      (ang_cw_record),
      .ang_cw_frame       (ang_cw_frame),
      .seq_cw_header_valid(seq_cw_header_valid),
      .cw_seq_header_ready(cw_seq_header_ready),
      .seq_cw_header      (seq_cw_header),
      .seq_cw_header_frame(seq_cw_header_frame),
      .seq_frames         (seq_frames),
      .seq_frame_lists    (seq_frame_lists),
      .track_list_idle    (track_list_idle),
      .record_track_start (source_track_start[RecordSource]),
      .record_track_slot  (source_track_slot[RecordSource]),
      .header_track_start (source_track_start[HeaderSource]),
      .header_track_slot  (source_track_slot[HeaderSource]),
      .record_issue_valid (source_valid[RecordSource]),
      .record_issue_ready (source_ready[RecordSource]),
      .record_issue_addr  (record_issue_addr),
      .record_issue_slot  (record_issue_slot),
      .record_issue_data  (record_issue_data),
      .header_issue_valid (source_valid[HeaderSource]),
      .header_issue_ready (source_ready[HeaderSource]),
      .header_issue_addr  (header_issue_addr),
      .header_issue_slot  (header_issue_slot),
      .header_issue_data  (header_issue_data)
  );

  assign source_request[RecordSource] = {
    FlagsRecord, record_issue_slot, record_issue_addr, AxiDataWidth'(0), record_issue_data
  };
  assign source_request[HeaderSource] = {
    FlagsHeader, header_issue_slot, header_issue_addr, AxiDataWidth'(0), header_issue_data
  };

  // Share the write channels between the sources
  mrs_cube_writer_arbiter #(
      .NumSources(NumSources),
      .Width     (RequestWidth)
  ) u_arbiter (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (source_valid),
      .source_ready (source_ready),
      .source_data  (source_request),
      .arbiter_valid(arbiter_issue_valid),
      .arbiter_ready(arbiter_issue_ready),
      .arbiter_data (arbiter_request)
  );

  assign {
    arbiter_issue_half,
    arbiter_issue_header,
    arbiter_issue_record,
    arbiter_issue_single,
    arbiter_issue_slot,
    arbiter_issue_addr,
    arbiter_issue_data
  } = arbiter_request;

  // Issue the bursts
  mrs_cube_writer_issue u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .live                (live_q),
      .arbiter_issue_valid (arbiter_issue_valid),
      .arbiter_issue_ready (arbiter_issue_ready),
      .arbiter_issue_addr  (arbiter_issue_addr),
      .arbiter_issue_slot  (arbiter_issue_slot),
      .arbiter_issue_data  (arbiter_issue_data),
      .arbiter_issue_single(arbiter_issue_single),
      .arbiter_issue_half  (arbiter_issue_half),
      .arbiter_issue_record(arbiter_issue_record),
      .arbiter_issue_header(arbiter_issue_header),
      .track_issue_ready   (track_issue_ready),
      .track_issue_hold    (track_issue_hold),
      .issue_track_push    (issue_track_push),
      .issue_track_addr    (issue_track_addr),
      .issue_track_slot    (issue_track_slot),
      .issue_track_record  (issue_track_record),
      .issue_track_header  (issue_track_header),
      .axi_awid            (axi_awid),
      .axi_awaddr          (axi_awaddr),
      .axi_awlen           (axi_awlen),
      .axi_awsize          (axi_awsize),
      .axi_awburst         (axi_awburst),
      .axi_awlock          (axi_awlock),
      .axi_awcache         (axi_awcache),
      .axi_awprot          (axi_awprot),
      .axi_awqos           (axi_awqos),
      .axi_awvalid         (axi_awvalid),
      .axi_awready         (axi_awready),
      .axi_wdata           (axi_wdata),
      .axi_wstrb           (axi_wstrb),
      .axi_wlast           (axi_wlast),
      .axi_wvalid          (axi_wvalid),
      .axi_wready          (axi_wready)
  );

  // Match the responses and count what each slot has inside
  mrs_cube_writer_track #(
      .NumSources(NumSources)
  ) u_track (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .live                    (live_q),
      .source_track_start      (source_track_start),
      .source_track_slot       (source_track_slot),
      .record_track_start      (source_track_start[RecordSource]),
      .record_track_slot       (source_track_slot[RecordSource]),
      .issue_track_push        (issue_track_push),
      .issue_track_addr        (issue_track_addr),
      .issue_track_slot        (issue_track_slot),
      .issue_track_record      (issue_track_record),
      .issue_track_header      (issue_track_header),
      .track_issue_ready       (track_issue_ready),
      .track_issue_hold        (track_issue_hold),
      .axi_bid                 (axi_bid),
      .axi_bresp               (axi_bresp),
      .axi_bvalid              (axi_bvalid),
      .axi_bready              (axi_bready),
      .cw_seq_pending          (cw_seq_pending),
      .track_list_idle         (track_list_idle),
      .cw_seq_header_done      (cw_seq_header_done),
      .cw_seq_header_done_frame(cw_seq_header_done_frame),
      .cw_seq_error_valid      (cw_seq_error_valid),
      .cw_seq_error_frame      (cw_seq_error_frame),
      .cw_host_event           (cw_host_event)
  );

endmodule
