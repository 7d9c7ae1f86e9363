// Cube writer checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_cube_writer_chk #(
    parameter int unsigned NumPipes = 2
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                 [               NumPipes-1:0]      route_valid,
    input logic                 [               NumPipes-1:0]      route_ready,
    input mrs_pkg::sample_t     [               NumPipes-1:0]      route_sample,
    input mrs_pkg::xform_tag_t  [               NumPipes-1:0]      route_tag,
    input mrs_pkg::frame_desc_t [ mrs_pkg::NumFrameSlots-1:0]      seq_frames,
    input logic                 [               NumPipes-1:0][3:0] tile_position,
    input logic                 [               NumPipes-1:0]      tile_push,
    input logic                 [               NumPipes-1:0]      tile_address_busy,
    input logic                                                    issue_accept,
    input logic                 [  mrs_pkg::AxiAddrWidth-1:0]      issue_addr,
    input logic                 [  mrs_pkg::FrameIdWidth-1:0]      issue_slot,
    input logic                 [2*mrs_pkg::AxiDataWidth-1:0]      issue_data,
    input logic                 [    mrs_pkg::AxiIdWidth-1:0]      axi_awid,
    input logic                 [  mrs_pkg::AxiAddrWidth-1:0]      axi_awaddr,
    input logic                 [   mrs_pkg::AxiLenWidth-1:0]      axi_awlen,
    input logic                 [                        2:0]      axi_awsize,
    input logic                 [                        1:0]      axi_awburst,
    input logic                                                    axi_awlock,
    input logic                 [                        3:0]      axi_awcache,
    input logic                 [                        2:0]      axi_awprot,
    input logic                 [                        3:0]      axi_awqos,
    input logic                                                    axi_awvalid,
    input logic                                                    axi_awready,
    input logic                 [  mrs_pkg::AxiDataWidth-1:0]      axi_wdata,
    input logic                 [  mrs_pkg::AxiStrbWidth-1:0]      axi_wstrb,
    input logic                                                    axi_wlast,
    input logic                                                    axi_wvalid,
    input logic                                                    axi_wready,
    input logic                 [                        1:0]      axi_bresp,
    input logic                                                    axi_bvalid,
    input logic                                                    axi_bready,
    input logic                 [ mrs_pkg::NumFrameSlots-1:0]      cw_seq_pending,
    input logic                                                    cw_seq_error_valid,
    input logic                 [  mrs_pkg::FrameIdWidth-1:0]      cw_seq_error_frame,
    input mrs_pkg::host_event_t                                    cw_host_event
);

  // Count the first clock edges
  bit [1:0] edge_count = 2'd0;
  logic checks_off;
  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end
  assign checks_off = edge_count != 2'd2;

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::AxiLenWidth;
  import mrs_pkg::BaseAlignBits;
  import mrs_pkg::BinWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::JobRange;
  import mrs_pkg::MaxWriteBursts;
  import mrs_pkg::NumFrameSlots;

  localparam logic [AxiLenWidth-1:0] TileBurstLen = AxiLenWidth'(1);
  localparam logic [2:0] BeatSize32 = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned PageBytes = 1 << BaseAlignBits;
  localparam int unsigned TileElements = 16;
  localparam int unsigned QuietCycles = 4;

  typedef struct {
    logic [AxiAddrWidth-1:0]   addr;
    logic [FrameIdWidth-1:0]   slot;
    logic [2*AxiDataWidth-1:0] data;
  } burst_t;

  burst_t aw_expected[$];
  burst_t w_expected[$];
  burst_t b_expected[$];
  burst_t error_expected[$];
  int unsigned outstanding;
  logic w_second_beat;
  int samples_inside[NumFrameSlots];
  logic [NumFrameSlots-1:0] quiet_history[QuietCycles];
  mrs_pkg::host_event_t event_rest;
  logic [NumFrameSlots-1:0] pending_before;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = axi_awvalid && axi_awready;
  assign w_fire  = axi_wvalid && axi_wready;
  assign b_fire  = axi_bvalid && axi_bready;

  // Check the input streams
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    logic [BinWidth-1:0] kept_bin;

    assign kept_bin = route_tag[pipe].bin - seq_frames[route_tag[pipe].frame].bin_start;

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown(
        route_valid[pipe]
    ))
    else $error("mrs_cube_writer_chk: route%0d valid unknown", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] && !route_ready[pipe]
        |=> route_valid[pipe] && $stable(
        route_sample[pipe]
    ) && $stable(
        route_tag[pipe]
    ))
    else $error("mrs_cube_writer_chk: route%0d input changed before it was accepted", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] |->
        route_tag[pipe].job == JobRange)
    else $error("mrs_cube_writer_chk: route%0d sample of a job other than range", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] |->
        tile_position[pipe] == kept_bin[3:0])
    else
      $error("mrs_cube_writer_chk: route%0d bin %0d out of tile order", pipe, route_tag[pipe].bin);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] |->
        route_tag[pipe].bin >= seq_frames[route_tag[pipe].frame].bin_start &&
        (BinWidth + 1)'(kept_bin) < seq_frames[route_tag[pipe].frame].bin_count)
    else
      $error("mrs_cube_writer_chk: route%0d bin %0d outside the window", pipe, route_tag[pipe].bin);

    // Check that a tile leaves with its address computed
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) tile_push[pipe] |->
        !tile_address_busy[pipe])
    else $error("mrs_cube_writer_chk: route%0d tile finished before its address", pipe);

    cover property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] && !route_ready[pipe]);
  end

  // Check that AW and W hold until accepted
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_awvalid && !axi_awready |=>
      axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}
  ) && $stable(
      {axi_awlock, axi_awcache, axi_awprot, axi_awqos}
  ))
  else $error("mrs_cube_writer_chk: AW changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_wvalid && !axi_wready |=>
      axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else $error("mrs_cube_writer_chk: W changed before it was accepted");

  // Check the fixed burst fields and the 4 KiB rule
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_awvalid |->
      axi_awid == '0 && axi_awlen == TileBurstLen && axi_awsize == BeatSize32 &&
      axi_awburst == BurstIncr && !axi_awlock && axi_awcache == CacheBufferable &&
      axi_awprot == '0 && axi_awqos == '0)
  else $error("mrs_cube_writer_chk: AW field differs from the tile burst");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_awvalid |->
      int'(axi_awaddr[BaseAlignBits-1:0]) + ((int'(axi_awlen) + 1) << axi_awsize) <= PageBytes)
  else $error("mrs_cube_writer_chk: burst at %h crosses 4 KiB", axi_awaddr);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_wvalid |-> axi_wstrb == '1)
  else $error("mrs_cube_writer_chk: W beat without every strobe");

  // Check WLAST on the second beat of every burst
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_wvalid |-> axi_wlast == w_second_beat)
  else $error("mrs_cube_writer_chk: WLAST on beat %0d", w_second_beat);

  // Check the response channel and the reset values
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $past(rst_n) |-> axi_bready)
  else $error("mrs_cube_writer_chk: bready low outside reset");

  assert property (@(posedge clk) disable iff (checks_off) !rst_n |-> !axi_awvalid && !axi_wvalid && !axi_bready &&
      axi_awaddr == '0 && axi_wdata == '0)
  else $error("mrs_cube_writer_chk: AXI output set in reset");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) outstanding <= MaxWriteBursts)
  else $error("mrs_cube_writer_chk: %0d bursts outstanding", outstanding);

  // Check that the host event carries nothing but the write error
  always_comb begin
    event_rest = cw_host_event;
    event_rest.axi_write_error = 1'b0;
    event_rest.axi_write_error_addr = '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) event_rest == '0)
  else $error("mrs_cube_writer_chk: host event field other than the write error");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) cw_seq_error_valid ==
      cw_host_event.axi_write_error)
  else $error("mrs_cube_writer_chk: sequencer and host error pulses differ");

  // Check that a slot stays pending until its error is out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_before <= '0;
    end else begin
      pending_before <= cw_seq_pending;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) cw_seq_error_valid |->
      pending_before[cw_seq_error_frame])
  else
    $error("mrs_cube_writer_chk: slot %0d error after its pending flag fell", cw_seq_error_frame);

  // Follow every burst from issue to response, and count what each slot holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_expected.delete();
      w_expected.delete();
      b_expected.delete();
      error_expected.delete();
      outstanding   <= 0;
      w_second_beat <= 1'b0;
      for (int slot = 0; slot < NumFrameSlots; slot++) begin
        samples_inside[slot] <= 0;
      end
      for (int age = 0; age < QuietCycles; age++) begin
        quiet_history[age] <= '0;
      end
    end else begin
      // Model the pending flags from the samples taken and the responses
      for (int slot = 0; slot < NumFrameSlots; slot++) begin
        int change;
        change = 0;
        for (int pipe = 0; pipe < NumPipes; pipe++) begin
          if (route_valid[pipe] && route_ready[pipe] && route_tag[pipe].job == JobRange &&
              int'(route_tag[pipe].frame) == slot) begin
            change = change + 1;
          end
        end
        if (b_fire && b_expected.size() != 0 && int'(b_expected[0].slot) == slot) begin
          change = change - TileElements;
        end
        samples_inside[slot]   <= samples_inside[slot] + change;
        quiet_history[0][slot] <= (samples_inside[slot] + change == 0);
      end
      for (int age = 1; age < QuietCycles; age++) begin
        quiet_history[age] <= quiet_history[age-1];
      end

      if (aw_fire) begin
        assert (aw_expected.size() != 0)
        else $error("mrs_cube_writer_chk: AW with no burst issued");
        if (aw_expected.size() != 0) begin
          assert (axi_awaddr == aw_expected[0].addr)
          else
            $error(
                "mrs_cube_writer_chk: AW %h out of order, expected %h",
                axi_awaddr,
                aw_expected[0].addr
            );
          b_expected.push_back(aw_expected.pop_front());
        end
      end

      if (w_fire) begin
        assert (w_expected.size() != 0)
        else $error("mrs_cube_writer_chk: W with no burst issued");
        if (w_expected.size() != 0) begin
          assert (axi_wdata == w_expected[0].data[w_second_beat*AxiDataWidth+:AxiDataWidth])
          else $error("mrs_cube_writer_chk: W beat out of AW order for %h", w_expected[0].addr);
          if (w_second_beat) begin
            void'(w_expected.pop_front());
          end
        end
        w_second_beat <= !w_second_beat;
      end

      if (b_fire) begin
        assert (b_expected.size() != 0)
        else $error("mrs_cube_writer_chk: response with no burst outstanding");
        if (b_expected.size() != 0) begin
          if (axi_bresp != RespOkay) begin
            error_expected.push_back(b_expected[0]);
          end
          void'(b_expected.pop_front());
        end
      end

      if (cw_seq_error_valid) begin
        assert (error_expected.size() != 0)
        else $error("mrs_cube_writer_chk: error reported with no failing response");
        if (error_expected.size() != 0) begin
          assert (cw_host_event.axi_write_error_addr == error_expected[0].addr &&
                  cw_seq_error_frame == error_expected[0].slot)
          else
            $error(
                "mrs_cube_writer_chk: error at %h slot %0d, expected %h slot %0d",
                cw_host_event.axi_write_error_addr,
                cw_seq_error_frame,
                error_expected[0].addr,
                error_expected[0].slot
            );
          void'(error_expected.pop_front());
        end
      end

      if (issue_accept) begin
        aw_expected.push_back('{addr: issue_addr, slot: issue_slot, data: issue_data});
        w_expected.push_back('{addr: issue_addr, slot: issue_slot, data: issue_data});
      end

      outstanding <= outstanding + int'(aw_fire) - int'(b_fire);
    end
  end

  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) samples_inside[slot] != 0 |->
        cw_seq_pending[slot])
    else $error("mrs_cube_writer_chk: slot %0d not pending with work inside", slot);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) quiet_history[QuietCycles-1][slot] &&
        quiet_history[QuietCycles-2][slot] && quiet_history[1][slot] && quiet_history[0][slot]
        |-> !cw_seq_pending[slot])
    else $error("mrs_cube_writer_chk: slot %0d pending with nothing inside", slot);
  end

  // Cover a failing response and a full response window
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) b_fire && axi_bresp != RespOkay);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) outstanding == MaxWriteBursts);

endmodule
