// Cube writer burst issue

// A burst is taken only when its AW and W registers are both free or leaving
// in this cycle, so W follows AW order and the data of the second beat can be
// loaded behind the last beat of the previous burst.
module mrs_cube_writer_issue (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               live,
    input  logic                               arbiter_issue_valid,
    output logic                               arbiter_issue_ready,
    input  logic [  mrs_pkg::AxiAddrWidth-1:0] arbiter_issue_addr,
    input  logic [  mrs_pkg::FrameIdWidth-1:0] arbiter_issue_slot,
    input  logic [2*mrs_pkg::AxiDataWidth-1:0] arbiter_issue_data,
    input  logic                               arbiter_issue_single,
    input  logic                               arbiter_issue_half,
    input  logic                               arbiter_issue_record,
    input  logic                               arbiter_issue_header,
    input  logic                               track_issue_ready,
    input  logic                               track_issue_hold,
    output logic                               issue_track_push,
    output logic [  mrs_pkg::AxiAddrWidth-1:0] issue_track_addr,
    output logic [  mrs_pkg::FrameIdWidth-1:0] issue_track_slot,
    output logic                               issue_track_record,
    output logic                               issue_track_header,
    output logic [    mrs_pkg::AxiIdWidth-1:0] axi_awid,
    output logic [  mrs_pkg::AxiAddrWidth-1:0] axi_awaddr,
    output logic [   mrs_pkg::AxiLenWidth-1:0] axi_awlen,
    output logic [                        2:0] axi_awsize,
    output logic [                        1:0] axi_awburst,
    output logic                               axi_awlock,
    output logic [                        3:0] axi_awcache,
    output logic [                        2:0] axi_awprot,
    output logic [                        3:0] axi_awqos,
    output logic                               axi_awvalid,
    input  logic                               axi_awready,
    output logic [  mrs_pkg::AxiDataWidth-1:0] axi_wdata,
    output logic [  mrs_pkg::AxiStrbWidth-1:0] axi_wstrb,
    output logic                               axi_wlast,
    output logic                               axi_wvalid,
    input  logic                               axi_wready
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::AxiLenWidth;

  localparam logic [AxiLenWidth-1:0] TileBurstLen = AxiLenWidth'(1);
  localparam logic [AxiLenWidth-1:0] SingleBurstLen = AxiLenWidth'(0);
  localparam logic [2:0] BeatSize32 = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  logic aw_valid_q;
  logic [AxiAddrWidth-1:0] aw_addr_q;
  logic [AxiLenWidth-1:0] aw_len_q;
  logic w_valid_q;
  logic w_last_q;
  logic [2*AxiDataWidth-1:0] w_data_q;
  logic aw_free;
  logic w_free;
  logic w_fire;
  logic accept;

  // Take a burst when both channels can load it
  assign aw_free = !aw_valid_q || axi_awready;
  assign w_free = !w_valid_q || (axi_wready && w_last_q);
  assign arbiter_issue_ready = live && aw_free && w_free && track_issue_ready && !track_issue_hold;
  assign accept = arbiter_issue_valid && arbiter_issue_ready;
  assign w_fire = w_valid_q && axi_wready;

  assign issue_track_push = accept;
  assign issue_track_addr = arbiter_issue_addr;
  assign issue_track_slot = arbiter_issue_slot;
  assign issue_track_record = arbiter_issue_record;
  assign issue_track_header = arbiter_issue_header;

  // Hold the address until AW takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (aw_free) begin
      aw_valid_q <= accept;
      if (accept) begin
        aw_addr_q <= arbiter_issue_addr;
        aw_len_q  <= arbiter_issue_single ? SingleBurstLen : TileBurstLen;
      end
    end
  end

  // Send the low half, then shift the high half down for the last beat of a
  // tile. A half tile loads zeros in place of its high half, which is the same
  // gate per bit as the zeros shifted in behind the last beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
      w_data_q  <= '0;
    end else if (accept) begin
      w_valid_q <= 1'b1;
      w_last_q <= arbiter_issue_single;
      w_data_q <= {
        arbiter_issue_half ? AxiDataWidth'(0) : arbiter_issue_data[2*AxiDataWidth-1:AxiDataWidth],
        arbiter_issue_data[AxiDataWidth-1:0]
      };
    end else if (w_fire) begin
      w_valid_q <= !w_last_q;
      w_last_q  <= !w_last_q;
      w_data_q  <= {AxiDataWidth'(0), w_data_q[2*AxiDataWidth-1:AxiDataWidth]};
    end
  end

  // Drive the channels, fixed fields read 0 in reset
  assign axi_awid = '0;
  assign axi_awaddr = aw_addr_q;
  assign axi_awlen = aw_len_q;
  assign axi_awsize = live ? BeatSize32 : '0;
  assign axi_awburst = live ? BurstIncr : '0;
  assign axi_awlock = 1'b0;
  assign axi_awcache = live ? CacheBufferable : '0;
  assign axi_awprot = '0;
  assign axi_awqos = '0;
  assign axi_awvalid = aw_valid_q;

  assign axi_wdata = w_data_q[AxiDataWidth-1:0];
  assign axi_wstrb = live ? '1 : '0;
  assign axi_wlast = w_last_q;
  assign axi_wvalid = w_valid_q;

endmodule
