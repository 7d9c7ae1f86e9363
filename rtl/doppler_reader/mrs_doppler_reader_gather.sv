// Doppler reader gather split

// A gather is cut into bursts that end on 512-byte boundaries, so only the
// first burst can start inside a block and every later one starts at beat 0.
module mrs_doppler_reader_gather #(
    parameter  int unsigned RequestDepth = 2,
    localparam int unsigned BurstBeats   = 16,
    localparam int unsigned BeatsWidth   = $clog2(BurstBeats + 1)
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               ang_dr_gather_valid,
    output logic                                               ang_dr_gather_ready,
    input  mrs_pkg::gather_req_t                               ang_dr_gather,
    output logic                                               gather_issue_valid,
    input  logic                                               issue_gather_take,
    output logic                 [  mrs_pkg::AxiAddrWidth-1:0] gather_issue_addr,
    output logic                 [             BeatsWidth-1:0] gather_issue_beats,
    output logic                                               gather_issue_last,
    output logic                 [                        2:0] gather_issue_lane,
    output logic                 [  mrs_pkg::FrameIdWidth-1:0] gather_issue_frame,
    output logic                 [mrs_pkg::GatherTagWidth-1:0] gather_issue_tag
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::ChannelWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::GatherTagWidth;
  import mrs_pkg::gather_req_t;

  localparam int unsigned BeatAddrLow = 5;
  localparam int unsigned BurstAddrLow = 9;
  localparam int unsigned AddrSplit = 32;
  localparam int unsigned BeatAddrWidth = BurstAddrLow - BeatAddrLow;
  localparam int unsigned LowWidth = AddrSplit - BurstAddrLow;
  localparam int unsigned HighWidth = AxiAddrWidth - AddrSplit;
  localparam logic [LowWidth-1:0] LowCarryNext = {{(LowWidth - 1) {1'b1}}, 1'b0};
  localparam logic [BeatsWidth-1:0] BlockBeats = BeatsWidth'(BurstBeats);

  // Request queue
  logic request_valid;
  gather_req_t request;
  logic request_take;
  // The checker reads the queue level
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(RequestDepth+1)-1:0] request_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gather being split
  logic split_valid_q;
  logic [HighWidth-1:0] high_q;
  logic [LowWidth-1:0] low_q;
  logic carry_q;
  logic [BeatAddrWidth-1:0] beat_q;
  logic [ChannelWidth-1:0] left_q;
  logic [2:0] lane_q;
  logic [FrameIdWidth-1:0] frame_q;
  logic [GatherTagWidth-1:0] tag_q;
  logic [BeatsWidth-1:0] to_boundary;
  logic burst_last;
  logic [BeatsWidth-1:0] burst_beats;
  logic step;

  // Queue requests so a new one is ready when the last burst leaves
  mrs_fifo #(
      .Width($bits(gather_req_t)),
      .Depth(RequestDepth)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ang_dr_gather_valid),
      .in_ready (ang_dr_gather_ready),
      .in_data  (ang_dr_gather),
      .out_valid(request_valid),
      .out_ready(request_take),
      .out_data (request),
      .level    (request_level)
  );

  // Size the next burst, up to the block end or the last beat
  assign to_boundary = BlockBeats - BeatsWidth'(beat_q);
  assign burst_last = (left_q <= ChannelWidth'(to_boundary));
  assign burst_beats = burst_last ? BeatsWidth'(left_q) : to_boundary;
  assign step = issue_gather_take && !burst_last;
  assign request_take = request_valid && (!split_valid_q || (issue_gather_take && burst_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (request_take) begin
      split_valid_q <= 1'b1;
    end else if (issue_gather_take && burst_last) begin
      split_valid_q <= 1'b0;
    end
  end

  // Load a request or step to the next block, the carry into the high word is decided a step early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_q  <= '0;
      low_q   <= '0;
      carry_q <= 1'b0;
      beat_q  <= '0;
      left_q  <= '0;
      lane_q  <= '0;
      frame_q <= '0;
      tag_q   <= '0;
    end else if (request_take) begin
      high_q  <= request.addr[AxiAddrWidth-1:AddrSplit];
      low_q   <= request.addr[AddrSplit-1:BurstAddrLow];
      carry_q <= (request.addr[AddrSplit-1:BurstAddrLow] == '1);
      beat_q  <= request.addr[BurstAddrLow-1:BeatAddrLow];
      left_q  <= request.beats;
      lane_q  <= request.lane;
      frame_q <= request.frame;
      tag_q   <= request.tag;
    end else if (step) begin
      high_q  <= high_q + HighWidth'(carry_q);
      low_q   <= low_q + 1'b1;
      carry_q <= (low_q == LowCarryNext);
      beat_q  <= '0;
      left_q  <= left_q - ChannelWidth'(burst_beats);
    end
  end

  assign gather_issue_valid = split_valid_q;
  assign gather_issue_addr  = {high_q, low_q, beat_q, BeatAddrLow'(0)};
  assign gather_issue_beats = burst_beats;
  assign gather_issue_last  = burst_last;
  assign gather_issue_lane  = lane_q;
  assign gather_issue_frame = frame_q;
  assign gather_issue_tag   = tag_q;

endmodule
