// Cube writer

module mrs_cube_writer (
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
    input  mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0]       seq_frames,
    input  logic                 [mrs_pkg::NumFrameSlots-1:0][31:0] seq_frame_numbers,
    input  logic                 [mrs_pkg::NumFrameSlots-1:0][ 1:0] seq_frame_cubes,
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
  localparam int unsigned NumSources = NumPipes;
  localparam int unsigned TileDepth = 2;
  localparam int unsigned TileBits = 2 * AxiDataWidth;
  localparam int unsigned RequestWidth = FrameIdWidth + AxiAddrWidth + TileBits;

  logic live_q;
  logic [NumPipes-1:0] route_cw_valid;
  logic [NumPipes-1:0] route_cw_ready;
  sample_t [NumPipes-1:0] route_cw_sample;
  xform_tag_t [NumPipes-1:0] route_cw_tag;
  logic [NumSources-1:0] tile_track_start;
  logic [NumSources-1:0][FrameIdWidth-1:0] tile_track_slot;
  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_ready;
  logic [RequestWidth-1:0] source_request[NumSources];
  logic arbiter_issue_valid;
  logic arbiter_issue_ready;
  logic [RequestWidth-1:0] arbiter_request;
  logic [AxiAddrWidth-1:0] arbiter_issue_addr;
  logic [FrameIdWidth-1:0] arbiter_issue_slot;
  logic [TileBits-1:0] arbiter_issue_data;
  logic issue_track_push;
  logic [AxiAddrWidth-1:0] issue_track_addr;
  logic [FrameIdWidth-1:0] issue_track_slot;
  logic track_issue_ready;
  logic track_issue_hold;

  // The writer addresses by slot and cube, the frame number is for later sources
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

  // Pack range tiles per pipeline
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    logic [AxiAddrWidth-1:0] tile_issue_addr;
    logic [FrameIdWidth-1:0] tile_issue_slot;
    logic [TileBits-1:0] tile_issue_data;

    mrs_cube_writer_tile #(
        .TileDepth(TileDepth)
    ) u_tile (
        .clk             (clk),
        .rst_n           (rst_n),
        .live            (live_q),
        .route_cw_valid  (route_cw_valid[pipe]),
        .route_cw_ready  (route_cw_ready[pipe]),
        .route_cw_sample (route_cw_sample[pipe]),
        .route_cw_tag    (route_cw_tag[pipe]),
        .seq_frames      (seq_frames),
        .seq_frame_cubes (seq_frame_cubes),
        .tile_track_start(tile_track_start[pipe]),
        .tile_track_slot (tile_track_slot[pipe]),
        .tile_issue_valid(source_valid[pipe]),
        .tile_issue_ready(source_ready[pipe]),
        .tile_issue_addr (tile_issue_addr),
        .tile_issue_slot (tile_issue_slot),
        .tile_issue_data (tile_issue_data)
    );

    assign source_request[pipe] = {tile_issue_slot, tile_issue_addr, tile_issue_data};
  end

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

  assign {arbiter_issue_slot, arbiter_issue_addr, arbiter_issue_data} = arbiter_request;

  // Issue the bursts
  mrs_cube_writer_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .live               (live_q),
      .arbiter_issue_valid(arbiter_issue_valid),
      .arbiter_issue_ready(arbiter_issue_ready),
      .arbiter_issue_addr (arbiter_issue_addr),
      .arbiter_issue_slot (arbiter_issue_slot),
      .arbiter_issue_data (arbiter_issue_data),
      .track_issue_ready  (track_issue_ready),
      .track_issue_hold   (track_issue_hold),
      .issue_track_push   (issue_track_push),
      .issue_track_addr   (issue_track_addr),
      .issue_track_slot   (issue_track_slot),
      .axi_awid           (axi_awid),
      .axi_awaddr         (axi_awaddr),
      .axi_awlen          (axi_awlen),
      .axi_awsize         (axi_awsize),
      .axi_awburst        (axi_awburst),
      .axi_awlock         (axi_awlock),
      .axi_awcache        (axi_awcache),
      .axi_awprot         (axi_awprot),
      .axi_awqos          (axi_awqos),
      .axi_awvalid        (axi_awvalid),
      .axi_awready        (axi_awready),
      .axi_wdata          (axi_wdata),
      .axi_wstrb          (axi_wstrb),
      .axi_wlast          (axi_wlast),
      .axi_wvalid         (axi_wvalid),
      .axi_wready         (axi_wready)
  );

  // Match the responses and count what each slot has inside
  mrs_cube_writer_track #(
      .NumSources(NumSources)
  ) u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .live              (live_q),
      .tile_track_start  (tile_track_start),
      .tile_track_slot   (tile_track_slot),
      .issue_track_push  (issue_track_push),
      .issue_track_addr  (issue_track_addr),
      .issue_track_slot  (issue_track_slot),
      .track_issue_ready (track_issue_ready),
      .track_issue_hold  (track_issue_hold),
      .axi_bid           (axi_bid),
      .axi_bresp         (axi_bresp),
      .axi_bvalid        (axi_bvalid),
      .axi_bready        (axi_bready),
      .cw_seq_pending    (cw_seq_pending),
      .cw_seq_error_valid(cw_seq_error_valid),
      .cw_seq_error_frame(cw_seq_error_frame),
      .cw_host_event     (cw_host_event)
  );

endmodule
