// Doppler reader read return

// Every burst has ID 0, so beats come back in issue order and the oldest
// queued burst always owns the beat on the R channel.
module mrs_doppler_reader_return #(
    parameter int unsigned MaxReadBursts = 32
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                issue_return_push,
    input  logic                                                issue_return_doppler,
    input  logic                                                issue_return_last,
    input  logic                  [                        2:0] issue_return_lane,
    input  logic                  [  mrs_pkg::FrameIdWidth-1:0] issue_return_frame,
    input  logic                  [mrs_pkg::GatherTagWidth-1:0] issue_return_tag,
    input  logic                  [  mrs_pkg::AxiAddrWidth-1:0] issue_return_addr,
    input  logic                  [  mrs_pkg::AxiDataWidth-1:0] axi_rdata,
    input  logic                  [                        1:0] axi_rresp,
    input  logic                                                axi_rlast,
    input  logic                                                axi_rvalid,
    output logic                                                axi_rready,
    output logic                                                return_fill_beat,
    output logic                                                return_issue_doppler_done,
    output logic                                                dr_ang_gather_valid,
    output mrs_pkg::gather_beat_t                               dr_ang_gather,
    output logic                                                return_reader_error,
    output logic                  [  mrs_pkg::FrameIdWidth-1:0] return_reader_error_frame,
    output logic                  [  mrs_pkg::AxiAddrWidth-1:0] return_reader_error_addr
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::GatherTagWidth;
  import mrs_pkg::sample_t;

  localparam int unsigned BeatAddrLow = 5;
  localparam int unsigned ElementWidth = $bits(sample_t);
  localparam int unsigned BeatElements = AxiDataWidth / ElementWidth;
  localparam logic [1:0] RespOkay = 2'b00;

  typedef struct packed {
    logic doppler;
    logic last;
    logic [2:0] lane;
    logic [FrameIdWidth-1:0] frame;
    logic [GatherTagWidth-1:0] tag;
    logic [AxiAddrWidth-BeatAddrLow-1:0] addr;
  } burst_t;

  burst_t push_burst;
  burst_t head;
  // The checker reads the queue flags and level
  /* verilator lint_off UNUSEDSIGNAL */
  logic head_valid;
  logic push_ready;
  logic [$clog2(MaxReadBursts+1)-1:0] burst_level;
  logic [AxiAddrWidth-1:0] unused_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_fire;
  logic burst_end;
  logic beat_error;
  sample_t [BeatElements-1:0] beat_elements;

  // Take every beat, the space was reserved when its burst was issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rready <= 1'b0;
    end else begin
      axi_rready <= 1'b1;
    end
  end

  assign beat_fire   = axi_rvalid && axi_rready;
  assign burst_end   = beat_fire && axi_rlast;
  assign beat_error  = (axi_rresp != RespOkay);

  // Queue every issued burst until its last beat
  assign unused_addr = issue_return_addr;

  always_comb begin
    push_burst.doppler = issue_return_doppler;
    push_burst.last = issue_return_last;
    push_burst.lane = issue_return_lane;
    push_burst.frame = issue_return_frame;
    push_burst.tag = issue_return_tag;
    push_burst.addr = issue_return_addr[AxiAddrWidth-1:BeatAddrLow];
  end

  mrs_fifo #(
      .Width($bits(burst_t)),
      .Depth(MaxReadBursts)
  ) u_burst (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_return_push),
      .in_ready (push_ready),
      .in_data  (push_burst),
      .out_valid(head_valid),
      .out_ready(burst_end),
      .out_data (head),
      .level    (burst_level)
  );

  assign return_fill_beat = beat_fire && head.doppler;
  assign return_issue_doppler_done = burst_end && head.doppler;

  // Pick the gathered element of the beat, zero when the beat failed
  assign beat_elements = axi_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_ang_gather_valid <= 1'b0;
    end else begin
      dr_ang_gather_valid <= beat_fire && !head.doppler;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire && !head.doppler) begin
      dr_ang_gather.data  <= beat_error ? '0 : beat_elements[head.lane];
      dr_ang_gather.error <= beat_error;
      dr_ang_gather.last  <= axi_rlast && head.last;
      dr_ang_gather.tag   <= head.tag;
    end
  end

  // Report a failing beat of either kind with its burst address and frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_reader_error <= 1'b0;
    end else begin
      return_reader_error <= beat_fire && beat_error;
    end
  end

  // Reset the error frame and address, because they leave the unit in the
  // host event beside the error strobe, not behind a valid of their own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_reader_error_frame <= '0;
      return_reader_error_addr  <= '0;
    end else if (beat_fire && beat_error) begin
      return_reader_error_frame <= head.frame;
      return_reader_error_addr  <= {head.addr, BeatAddrLow'(0)};
    end
  end

endmodule
