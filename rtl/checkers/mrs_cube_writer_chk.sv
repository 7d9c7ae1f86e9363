// Cube writer checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_cube_writer_chk #(
    parameter int unsigned NumPipes   = 2,
    parameter int unsigned NumSources = 6
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                 [               NumPipes-1:0]      route_valid,
    input logic                 [               NumPipes-1:0]      route_ready,
    input mrs_pkg::sample_t     [               NumPipes-1:0]      route_sample,
    input mrs_pkg::xform_tag_t  [               NumPipes-1:0]      route_tag,
    input logic                                                    ang_cw_valid,
    input logic                                                    ang_cw_ready,
    input logic                 [  mrs_pkg::AxiDataWidth-1:0]      ang_cw_record,
    input logic                 [  mrs_pkg::FrameIdWidth-1:0]      ang_cw_frame,
    input logic                                                    seq_cw_header_valid,
    input logic                                                    cw_seq_header_ready,
    input logic                 [  mrs_pkg::AxiDataWidth-1:0]      seq_cw_header,
    input logic                 [  mrs_pkg::FrameIdWidth-1:0]      seq_cw_header_frame,
    input logic                                                    cw_seq_header_done,
    input logic                 [  mrs_pkg::FrameIdWidth-1:0]      cw_seq_header_done_frame,
    input mrs_pkg::frame_desc_t [ mrs_pkg::NumFrameSlots-1:0]      seq_frames,
    input logic                 [ mrs_pkg::NumFrameSlots-1:0]      seq_frame_lists,
    input logic                 [               NumPipes-1:0][3:0] tile_position,
    input logic                 [               NumPipes-1:0]      tile_push,
    input logic                 [               NumPipes-1:0]      tile_address_busy,
    input logic                 [               NumPipes-1:0][2:0] beat_position,
    input logic                 [               NumPipes-1:0]      beat_push,
    input logic                 [               NumPipes-1:0]      beat_address_busy,
    input logic                 [             NumSources-1:0]      source_fire,
    input logic                                                    list_data_valid,
    input logic                                                    list_address_valid,
    input logic                                                    list_address_push,
    input logic                                                    list_address_ready,
    input logic                                                    issue_accept,
    input logic                 [  mrs_pkg::AxiAddrWidth-1:0]      issue_addr,
    input logic                 [  mrs_pkg::FrameIdWidth-1:0]      issue_slot,
    input logic                 [2*mrs_pkg::AxiDataWidth-1:0]      issue_data,
    input logic                                                    issue_single,
    input logic                                                    issue_record,
    input logic                                                    issue_header,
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
  import mrs_pkg::JobDoppler;
  import mrs_pkg::JobRange;
  import mrs_pkg::MaxWriteBursts;
  import mrs_pkg::NumFrameSlots;

  localparam logic [AxiLenWidth-1:0] TileBurstLen = AxiLenWidth'(1);
  localparam logic [AxiLenWidth-1:0] SingleBurstLen = AxiLenWidth'(0);
  localparam logic [2:0] BeatSize32 = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam int unsigned PageBytes = 1 << BaseAlignBits;
  localparam int unsigned QuietCycles = 4;
  localparam int unsigned BeatElements = 8;
  localparam int unsigned TileElements = 16;
  localparam int unsigned SampleBits = 32;
  localparam int unsigned RecordBytes = 32;
  localparam int unsigned BeatBytes = 32;
  localparam int unsigned TileSource = 0;
  localparam int unsigned BeatSource = NumPipes;
  localparam int unsigned RecordSource = 2 * NumPipes;
  localparam int unsigned HeaderSource = RecordSource + 1;

  // Pending weights, every burst is worth the same
  localparam int RangeSampleWeight = 1;
  localparam int DopplerSampleWeight = 2;
  localparam int BurstWeight = 16;

  typedef enum int {
    KindTile,
    KindBeat,
    KindRecord,
    KindHeader
  } kind_t;

  typedef struct {
    logic [AxiAddrWidth-1:0]   addr;
    logic [FrameIdWidth-1:0]   slot;
    logic [2*AxiDataWidth-1:0] data;
    kind_t                     kind;
  } burst_t;

  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    logic [FrameIdWidth-1:0] slot;
    logic [AxiDataWidth-1:0] data;
  } beat_t;

  burst_t aw_expected[$];
  burst_t w_expected[$];
  burst_t b_expected[$];
  burst_t error_expected[$];
  beat_t doppler_expected[NumPipes][$];
  logic [2*AxiDataWidth-1:0] tile_expected[NumPipes][$];
  logic [2*AxiDataWidth-1:0] tile_gather[NumPipes];
  beat_t record_expected[$];
  beat_t header_expected[$];
  logic [FrameIdWidth-1:0] header_done_expected[$];
  int unsigned outstanding;
  logic w_second_beat;
  int samples_inside[NumFrameSlots];
  int records_unanswered[NumFrameSlots];
  int record_index[NumFrameSlots];
  logic [NumFrameSlots-1:0] quiet_history[QuietCycles];
  mrs_pkg::host_event_t event_rest;
  logic [NumFrameSlots-1:0] pending_before;
  logic [AxiDataWidth-1:0] doppler_gather[NumPipes];
  int doppler_next_bin[NumPipes];
  mrs_pkg::xform_tag_t doppler_last_tag[NumPipes];

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic record_fire;
  logic header_fire;
  logic [NumPipes-1:0] route_fire;

  assign aw_fire = axi_awvalid && axi_awready;
  assign w_fire = axi_wvalid && axi_wready;
  assign b_fire = axi_bvalid && axi_bready;
  assign record_fire = ang_cw_valid && ang_cw_ready;
  assign header_fire = seq_cw_header_valid && cw_seq_header_ready;
  assign route_fire = route_valid & route_ready;

  function automatic logic [AxiAddrWidth-1:0] list_base(logic [FrameIdWidth-1:0] slot);
    return {
      seq_frame_lists[slot] ? seq_frames[slot].list_base_1 : seq_frames[slot].list_base_0,
      BaseAlignBits'(0)
    };
  endfunction

  function automatic logic [AxiAddrWidth-1:0] record_addr(logic [FrameIdWidth-1:0] slot, int index);
    longint unsigned offset;
    int line;
    line   = 1 + index;
    offset = longint'(RecordBytes) * longint'(line);
    return list_base(slot) + offset;
  endfunction

  // Range-Doppler cube address of the beat that holds Doppler bin d
  function automatic logic [AxiAddrWidth-1:0] doppler_addr(logic [FrameIdWidth-1:0] slot, int k,
                                                           int v, int d);
    longint unsigned columns;
    longint unsigned beat;
    int column;
    columns = longint'(1 << seq_frames[slot].log_loops) / longint'(BeatElements);
    column = d / int'(BeatElements);
    beat = (longint'(k) * columns + longint'(column)) *
        longint'(seq_frames[slot].channel_count) + longint'(v);
    return {seq_frames[slot].doppler_cube_base, BaseAlignBits'(0)} + beat * longint'(BeatBytes);
  endfunction

  // Check the input streams
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    logic [BinWidth-1:0] kept_bin;
    logic is_range;
    logic is_doppler;

    assign kept_bin   = route_tag[pipe].bin - seq_frames[route_tag[pipe].frame].bin_start;
    assign is_range   = route_tag[pipe].job == JobRange;
    assign is_doppler = route_tag[pipe].job == JobDoppler;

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
        is_range || is_doppler)
    else $error("mrs_cube_writer_chk: route%0d sample of an angle job", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] && is_range |->
        tile_position[pipe] == kept_bin[3:0] && beat_position[pipe] == '0)
    else
      $error("mrs_cube_writer_chk: route%0d bin %0d out of tile order", pipe, route_tag[pipe].bin);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] && is_range |->
        route_tag[pipe].bin >= seq_frames[route_tag[pipe].frame].bin_start &&
        (BinWidth + 1)'(kept_bin) < seq_frames[route_tag[pipe].frame].bin_count)
    else
      $error("mrs_cube_writer_chk: route%0d bin %0d outside the window", pipe, route_tag[pipe].bin);

    // A range transform ends at its kept bin K - 1, at the end of a tile or of
    // its first beat
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] && is_range |->
        route_tag[pipe].last == ((BinWidth + 1)'(kept_bin) + 1'b1 ==
        seq_frames[route_tag[pipe].frame].bin_count) &&
        (!route_tag[pipe].last || kept_bin[2:0] == 3'd7))
    else
      $error(
          "mrs_cube_writer_chk: route%0d range bin %0d with last %0b",
          pipe,
          route_tag[pipe].bin,
          route_tag[pipe].last
      );

    // Check that a tile closes after 16 elements or at the end of its transform
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) tile_push[pipe] |->
        route_fire[pipe] && is_range &&
        (tile_position[pipe] == 4'd15 || (tile_position[pipe] == 4'd7 && route_tag[pipe].last)))
    else
      $error("mrs_cube_writer_chk: route%0d tile closed at element %0d", pipe, tile_position[pipe]);

    cover property (@(posedge clk) disable iff (!rst_n || checks_off) tile_push[pipe] &&
        tile_position[pipe] == 4'd7);

    // Check the Doppler bins against the beat being filled
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] && is_doppler |->
        beat_position[pipe] == route_tag[pipe].bin[2:0] && tile_position[pipe] == '0)
    else
      $error(
          "mrs_cube_writer_chk: route%0d Doppler bin %0d out of beat order",
          pipe,
          route_tag[pipe].bin
      );

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] && is_doppler |->
        (BinWidth + 1)'(route_tag[pipe].index) < seq_frames[route_tag[pipe].frame].bin_count &&
        route_tag[pipe].channel < seq_frames[route_tag[pipe].frame].channel_count &&
        int'(route_tag[pipe].bin) < (1 << seq_frames[route_tag[pipe].frame].log_loops))
    else
      $error(
          "mrs_cube_writer_chk: route%0d Doppler sample k %0d v %0d d %0d outside the cube",
          pipe,
          route_tag[pipe].index,
          route_tag[pipe].channel,
          route_tag[pipe].bin
      );

    // Check that a tile or beat leaves with its address computed
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) tile_push[pipe] |->
        !tile_address_busy[pipe])
    else $error("mrs_cube_writer_chk: route%0d tile finished before its address", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) beat_push[pipe] |->
        !beat_address_busy[pipe])
    else $error("mrs_cube_writer_chk: route%0d beat finished before its address", pipe);

    cover property (@(posedge clk) disable iff (!rst_n || checks_off) route_valid[pipe] && !route_ready[pipe]);
    cover property (@(posedge clk) disable iff (!rst_n || checks_off) route_fire[pipe] && is_doppler &&
        route_tag[pipe].last);
  end

  // Check the record and header streams
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) ang_cw_valid && !ang_cw_ready |=>
      ang_cw_valid && $stable(
      {ang_cw_record, ang_cw_frame}
  ))
  else $error("mrs_cube_writer_chk: record changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) seq_cw_header_valid &&
      !cw_seq_header_ready |=> seq_cw_header_valid && $stable(
      {seq_cw_header, seq_cw_header_frame}
  ))
  else $error("mrs_cube_writer_chk: header changed before it was accepted");

  // Check that a record address always finds its data and room in its queue
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) list_address_push |->
      list_address_ready)
  else $error("mrs_cube_writer_chk: record address queue full");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) list_address_valid |->
      list_data_valid)
  else $error("mrs_cube_writer_chk: record address without its data");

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
      axi_awid == '0 && (axi_awlen == TileBurstLen || axi_awlen == SingleBurstLen) &&
      axi_awsize == BeatSize32 && axi_awburst == BurstIncr && !axi_awlock &&
      axi_awcache == CacheBufferable && axi_awprot == '0 && axi_awqos == '0)
  else $error("mrs_cube_writer_chk: AW field differs from the write bursts");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_awvalid |->
      int'(axi_awaddr[BaseAlignBits-1:0]) + ((int'(axi_awlen) + 1) << axi_awsize) <= PageBytes)
  else $error("mrs_cube_writer_chk: burst at %h crosses 4 KiB", axi_awaddr);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_wvalid |-> axi_wstrb == '1)
  else $error("mrs_cube_writer_chk: W beat without every strobe");

  // Check the response channel and the reset values
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $past(rst_n) |-> axi_bready)
  else $error("mrs_cube_writer_chk: bready low outside reset");

  assert property (@(posedge clk) disable iff (checks_off) !rst_n |-> !axi_awvalid && !axi_wvalid && !axi_bready &&
      !ang_cw_ready && !cw_seq_header_ready && axi_awaddr == '0 && axi_wdata == '0)
  else $error("mrs_cube_writer_chk: AXI or stream output set in reset");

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

  // Check that a slot stays pending until its error and header are out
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

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) cw_seq_header_done |->
      pending_before[cw_seq_header_done_frame])
  else
    $error(
        "mrs_cube_writer_chk: slot %0d header done after its pending flag fell",
        cw_seq_header_done_frame
    );

  // Follow every burst from request to response, and count what each slot holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_expected.delete();
      w_expected.delete();
      b_expected.delete();
      error_expected.delete();
      record_expected.delete();
      header_expected.delete();
      header_done_expected.delete();
      outstanding   <= 0;
      w_second_beat <= 1'b0;
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        doppler_expected[pipe].delete();
        doppler_next_bin[pipe] <= 0;
        tile_expected[pipe].delete();
      end
      for (int slot = 0; slot < NumFrameSlots; slot++) begin
        samples_inside[slot] <= 0;
        records_unanswered[slot] <= 0;
        record_index[slot] <= 0;
      end
      for (int age = 0; age < QuietCycles; age++) begin
        quiet_history[age] <= '0;
      end
    end else begin
      // Model the pending flags from the requests taken and the responses
      for (int slot = 0; slot < NumFrameSlots; slot++) begin
        int change;
        int answered;
        change   = 0;
        answered = 0;
        for (int pipe = 0; pipe < NumPipes; pipe++) begin
          if (route_fire[pipe] && int'(route_tag[pipe].frame) == slot) begin
            change = change + ((route_tag[pipe].job == JobRange) ? RangeSampleWeight :
                DopplerSampleWeight);

            // Weigh the zero elements of a half tile as samples
            if (route_tag[pipe].job == JobRange && route_tag[pipe].last &&
                tile_position[pipe] == 4'd7) begin
              change = change + int'(TileElements / 2) * RangeSampleWeight;
            end
          end
        end
        if (record_fire && int'(ang_cw_frame) == slot) begin
          change = change + BurstWeight;
        end
        if (header_fire && int'(seq_cw_header_frame) == slot) begin
          change = change + BurstWeight;
        end
        if (b_fire && b_expected.size() != 0 && int'(b_expected[0].slot) == slot) begin
          change = change - BurstWeight;
          if (b_expected[0].kind == KindRecord) begin
            answered = 1;
          end
        end
        samples_inside[slot] <= samples_inside[slot] + change;
        quiet_history[0][slot] <= (samples_inside[slot] + change == 0);
        records_unanswered[slot] <= records_unanswered[slot] +
            ((record_fire && int'(ang_cw_frame) == slot) ? 1 : 0) - answered;
      end
      for (int age = 1; age < QuietCycles; age++) begin
        quiet_history[age] <= quiet_history[age-1];
      end

      // Gather every range tile from the inputs, a half tile with a zero second beat
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (route_fire[pipe] && route_tag[pipe].job == JobRange) begin
          logic [2*AxiDataWidth-1:0] gathered;
          gathered = tile_gather[pipe];
          gathered[int'(tile_position[pipe])*SampleBits+:SampleBits] = route_sample[pipe];
          tile_gather[pipe] <= gathered;
          if (tile_position[pipe] == 4'd15) begin
            tile_expected[pipe].push_back(gathered);
          end else if (tile_position[pipe] == 4'd7 && route_tag[pipe].last) begin
            tile_expected[pipe].push_back({AxiDataWidth'(0), gathered[AxiDataWidth-1:0]});
          end
        end
      end

      // Gather every Doppler beat from the inputs and check the natural order
      for (int pipe = 0; pipe < NumPipes; pipe++) begin
        if (route_fire[pipe] && route_tag[pipe].job == JobDoppler) begin
          logic [AxiDataWidth-1:0] gathered;
          int loops;
          loops = 1 << seq_frames[route_tag[pipe].frame].log_loops;
          assert (int'(route_tag[pipe].bin) == doppler_next_bin[pipe])
          else
            $error(
                "mrs_cube_writer_chk: route%0d Doppler bin %0d, expected %0d",
                pipe,
                route_tag[pipe].bin,
                doppler_next_bin[pipe]
            );
          if (doppler_next_bin[pipe] != 0) begin
            assert (route_tag[pipe].index == doppler_last_tag[pipe].index &&
                    route_tag[pipe].channel == doppler_last_tag[pipe].channel &&
                    route_tag[pipe].frame == doppler_last_tag[pipe].frame)
            else $error("mrs_cube_writer_chk: route%0d Doppler transform changed inside", pipe);
          end
          gathered = doppler_gather[pipe];
          gathered[int'(route_tag[pipe].bin[2:0])*SampleBits+:SampleBits] = route_sample[pipe];
          doppler_gather[pipe] <= gathered;
          if (route_tag[pipe].bin[2:0] == 3'd7) begin
            doppler_expected[pipe].push_back('{
                                             addr:
                                             doppler_addr
                                             (
                                                 route_tag[pipe].frame,
                                                 int'(
                                                 route_tag[pipe].index
                                                 ),
                                                 int'(
                                                 route_tag[pipe].channel
                                                 ),
                                                 int'(
                                                 route_tag[pipe].bin)
                                             ),
                                             slot: route_tag[pipe].frame, data: gathered});
          end
          doppler_last_tag[pipe] <= route_tag[pipe];
          doppler_next_bin[pipe] <= (int'(route_tag[pipe].bin) + 1 == loops) ? 0 :
              int'(route_tag[pipe].bin) + 1;
        end
      end

      if (record_fire) begin
        record_expected.push_back('{addr: '0, slot: ang_cw_frame, data: ang_cw_record});
      end
      if (header_fire) begin
        header_expected.push_back('{addr: list_base(seq_cw_header_frame),
                                  slot: seq_cw_header_frame, data: seq_cw_header});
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
          assert (axi_awlen == ((aw_expected[0].kind == KindTile) ? TileBurstLen : SingleBurstLen))
          else
            $error(
                "mrs_cube_writer_chk: AW length %0d for burst kind %0d",
                axi_awlen,
                aw_expected[0].kind
            );
          b_expected.push_back(aw_expected.pop_front());
        end
      end

      if (w_fire) begin
        assert (w_expected.size() != 0)
        else $error("mrs_cube_writer_chk: W with no burst issued");
        if (w_expected.size() != 0) begin
          logic last_beat;
          last_beat = w_second_beat || w_expected[0].kind != KindTile;
          assert (axi_wdata == w_expected[0].data[w_second_beat*AxiDataWidth+:AxiDataWidth])
          else $error("mrs_cube_writer_chk: W beat out of AW order for %h", w_expected[0].addr);
          assert (axi_wlast == last_beat)
          else
            $error(
                "mrs_cube_writer_chk: WLAST %0d on beat %0d of %h",
                axi_wlast,
                w_second_beat,
                w_expected[0].addr
            );
          if (last_beat) begin
            void'(w_expected.pop_front());
          end
          w_second_beat <= !last_beat;
        end
      end

      if (b_fire) begin
        assert (b_expected.size() != 0)
        else $error("mrs_cube_writer_chk: response with no burst outstanding");
        if (b_expected.size() != 0) begin
          if (axi_bresp != RespOkay) begin
            error_expected.push_back(b_expected[0]);
          end
          if (b_expected[0].kind == KindHeader) begin
            header_done_expected.push_back(b_expected[0].slot);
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

      if (cw_seq_header_done) begin
        assert (header_done_expected.size() != 0)
        else $error("mrs_cube_writer_chk: header done with no header answered");
        if (header_done_expected.size() != 0) begin
          assert (cw_seq_header_done_frame == header_done_expected[0])
          else
            $error(
                "mrs_cube_writer_chk: header done for slot %0d, expected %0d",
                cw_seq_header_done_frame,
                header_done_expected[0]
            );
          void'(header_done_expected.pop_front());
        end
      end

      if (issue_accept) begin
        kind_t kind;
        kind = issue_header ? KindHeader : issue_record ? KindRecord :
            issue_single ? KindBeat : KindTile;
        aw_expected.push_back('{addr: issue_addr, slot: issue_slot, data: issue_data, kind: kind
                              });
        w_expected.push_back('{addr: issue_addr, slot: issue_slot, data: issue_data, kind: kind
                             });

        // Compare range tiles with the ones gathered from the inputs
        for (int pipe = 0; pipe < NumPipes; pipe++) begin
          if (source_fire[TileSource+pipe]) begin
            assert (kind == KindTile && tile_expected[pipe].size() != 0)
            else $error("mrs_cube_writer_chk: route%0d tile issued with no tile gathered", pipe);
            if (tile_expected[pipe].size() != 0) begin
              assert (issue_data == tile_expected[pipe][0])
              else
                $error(
                    "mrs_cube_writer_chk: route%0d tile at %h differs from its samples",
                    pipe,
                    issue_addr
                );
              void'(tile_expected[pipe].pop_front());
            end
          end
        end

        // Compare range-Doppler beats with the ones gathered from the inputs
        for (int pipe = 0; pipe < NumPipes; pipe++) begin
          if (source_fire[BeatSource+pipe]) begin
            assert (kind == KindBeat && doppler_expected[pipe].size() != 0)
            else $error("mrs_cube_writer_chk: route%0d beat issued with no beat gathered", pipe);
            if (doppler_expected[pipe].size() != 0) begin
              assert (issue_addr == doppler_expected[pipe][0].addr &&
                      issue_slot == doppler_expected[pipe][0].slot &&
                      issue_data == {AxiDataWidth'(0), doppler_expected[pipe][0].data})
              else
                $error(
                    "mrs_cube_writer_chk: route%0d beat at %h, expected %h",
                    pipe,
                    issue_addr,
                    doppler_expected[pipe][0].addr
                );
              void'(doppler_expected[pipe].pop_front());
            end
          end
        end

        // Check that records of a slot go to consecutive lines after the header
        if (source_fire[RecordSource]) begin
          assert (kind == KindRecord && record_expected.size() != 0)
          else $error("mrs_cube_writer_chk: record issued with none taken");
          if (record_expected.size() != 0) begin
            logic [FrameIdWidth-1:0] slot;
            slot = record_expected[0].slot;
            assert (issue_slot == slot && issue_data == {AxiDataWidth'(0), record_expected[0].data} &&
                    issue_addr == record_addr(
                slot, record_index[slot]
            ))
            else
              $error(
                  "mrs_cube_writer_chk: record %0d of slot %0d at %h, expected %h",
                  record_index[slot],
                  slot,
                  issue_addr,
                  record_addr(
                      slot, record_index[slot]
                  )
              );
            record_index[slot] <= record_index[slot] + 1;
            void'(record_expected.pop_front());
          end
        end

        // Check that the header waits for every record response of its slot
        if (source_fire[HeaderSource]) begin
          assert (kind == KindHeader && header_expected.size() != 0)
          else $error("mrs_cube_writer_chk: header issued with none taken");
          if (header_expected.size() != 0) begin
            logic [FrameIdWidth-1:0] slot;
            slot = header_expected[0].slot;
            assert (records_unanswered[slot] == 0)
            else
              $error(
                  "mrs_cube_writer_chk: slot %0d header with %0d records unanswered",
                  slot,
                  records_unanswered[slot]
              );
            assert (issue_slot == slot && issue_addr == header_expected[0].addr &&
                    issue_data == {AxiDataWidth'(0), header_expected[0].data})
            else
              $error(
                  "mrs_cube_writer_chk: slot %0d header at %h, expected %h",
                  slot,
                  issue_addr,
                  header_expected[0].addr
              );
            record_index[slot] <= 0;
            void'(header_expected.pop_front());
          end
        end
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

  // Cover a failing response, a full response window and a header that waited
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) b_fire && axi_bresp != RespOkay);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) outstanding == MaxWriteBursts);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) cw_seq_header_done);

  // Cover address and data backpressure
  c_address_held :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) axi_awvalid && !axi_awready);

  c_data_held :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) axi_wvalid && !axi_wready);

endmodule
