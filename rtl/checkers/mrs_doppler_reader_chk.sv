// Doppler reader checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_doppler_reader_chk #(
    parameter int unsigned NumLanes = 2,
    parameter int unsigned PairWidth = 8,
    parameter int unsigned BurstWidth = 6,
    parameter int unsigned ReservedWidth = 8,
    parameter int unsigned BufferBursts = 128,
    parameter int unsigned MaxReadBursts = 32
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               seq_dr_start,
    input logic                  [ mrs_pkg::FrameIdWidth-1:0] seq_dr_frame,
    // Only the sizes of the pass are read
    /* verilator lint_off UNUSEDSIGNAL */
    input mrs_pkg::frame_desc_t  [mrs_pkg::NumFrameSlots-1:0] seq_frames,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                               seq_dr_abort,
    input logic                                               ing_dr_chirp_stored,
    input logic                  [              NumLanes-1:0] dr_seq_valid,
    input logic                  [              NumLanes-1:0] dr_seq_ready,
    input mrs_pkg::sample_t      [              NumLanes-1:0] dr_seq_data,
    input logic                  [              NumLanes-1:0] dr_seq_first,
    input logic                  [              NumLanes-1:0] dr_seq_last,
    input mrs_pkg::xform_desc_t  [              NumLanes-1:0] dr_seq_desc,
    input logic                                               dr_seq_done,
    input logic                                               ang_dr_gather_valid,
    input logic                                               ang_dr_gather_ready,
    // Lane, frame and data are checked by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input mrs_pkg::gather_req_t                               ang_dr_gather,
    input logic                                               dr_ang_gather_valid,
    input mrs_pkg::gather_beat_t                              dr_ang_gather,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                               dr_host_window_valid,
    input logic                  [                       7:0] dr_host_window_index,
    input logic                  [   mrs_pkg::AxiIdWidth-1:0] axi_arid,
    input logic                  [ mrs_pkg::AxiAddrWidth-1:0] axi_araddr,
    input logic                  [  mrs_pkg::AxiLenWidth-1:0] axi_arlen,
    input logic                  [                       2:0] axi_arsize,
    input logic                  [                       1:0] axi_arburst,
    input logic                                               axi_arlock,
    input logic                  [                       3:0] axi_arcache,
    input logic                  [                       2:0] axi_arprot,
    input logic                  [                       3:0] axi_arqos,
    input logic                                               axi_arvalid,
    input logic                                               axi_arready,
    input logic                  [   mrs_pkg::AxiIdWidth-1:0] axi_rid,
    input logic                                               axi_rlast,
    input logic                                               axi_rvalid,
    input logic                                               axi_rready,
    input logic                                               dr_seq_error_valid,
    input mrs_pkg::host_event_t                               dr_host_event,
    input logic                                               active,
    input logic                                               pass_abort,
    input logic                                               ar_doppler,
    input logic                                               burst_push,
    input logic                                               burst_push_ready,
    input logic                                               burst_head_valid,
    input logic                  [             PairWidth-1:0] pair_last,
    input logic                  [              BurstWidth:0] block_bursts,
    input logic                  [         ReservedWidth-1:0] reserved,
    input logic                                               release_block,
    input logic                  [              NumLanes-1:0] lane_pass_done,
    input logic                  [              NumLanes-1:0] lane_read,
    input logic                  [              NumLanes-1:0] lane_write,
    input logic                  [              NumLanes-1:0] lane_push,
    input logic                  [              NumLanes-1:0] lane_push_ready,
    input logic                  [                       1:0] group_load,
    input logic                  [                       1:0] group_valid,
    input logic                  [                       1:0] group_write,
    input logic                                               map_busy,
    input logic                                               map_lookup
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

  import mrs_pkg::AxiLenWidth;
  import mrs_pkg::BinCountWidth;
  import mrs_pkg::JobDoppler;

  import mrs_pkg::MaxChannels;
  import mrs_pkg::GatherTagWidth;

  localparam int unsigned BurstBeats = 16;
  localparam logic [AxiLenWidth-1:0] BurstLen = AxiLenWidth'(BurstBeats - 1);
  localparam logic [2:0] BeatSize32 = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam int unsigned BeatAddrLow = 5;
  localparam int unsigned BurstAddrLow = 9;
  localparam int unsigned AbortIssueCycles = 2;
  localparam int unsigned GatherSlots = 64;

  int unsigned outstanding;
  int unsigned burst_beat;
  logic ar_fire;
  logic r_fire;
  logic [NumLanes-1:0][BinCountWidth-1:0] sample_count;
  mrs_pkg::host_event_t event_rest;

  // Lengths of the bursts in flight, in issue order
  logic [AxiLenWidth-1:0] burst_len[MaxReadBursts];
  int unsigned burst_write;
  int unsigned burst_read;
  logic [AxiLenWidth-1:0] head_len;

  // Gathers accepted and not yet delivered, in request order
  logic [GatherTagWidth-1:0] gather_tag[GatherSlots];
  logic [mrs_pkg::ChannelWidth-1:0] gather_beats[GatherSlots];
  int unsigned gather_write;
  int unsigned gather_read;
  int unsigned gather_element;
  logic gather_fire;

  // Abort age and new Doppler bursts on AR
  int unsigned abort_age;
  logic ar_waiting;
  logic doppler_offer;

  // Read error seen in the current pass
  logic error_seen_q;

  // Sizes of the pass, its transforms taken and its Doppler bursts
  localparam int unsigned BlockBins = 16;
  localparam int unsigned LoopsPerBurst = 8;
  int unsigned pass_bins;
  int unsigned pass_channels;
  int unsigned pass_loops;
  int unsigned pass_bursts;
  int unsigned lane_transforms[NumLanes];

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire = axi_rvalid && axi_rready;
  assign head_len = burst_len[burst_read];
  assign gather_fire = ang_dr_gather_valid && ang_dr_gather_ready;

  // Track bursts in flight and the beat of the current burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
      burst_beat  <= 0;
      burst_write <= 0;
      burst_read  <= 0;
    end else begin
      outstanding <= outstanding + (ar_fire ? 1 : 0) - ((r_fire && axi_rlast) ? 1 : 0);
      if (ar_fire) begin
        burst_len[burst_write] <= axi_arlen;
        burst_write <= (burst_write + 1) % MaxReadBursts;
      end
      if (r_fire) begin
        burst_beat <= axi_rlast ? 0 : burst_beat + 1;
        if (axi_rlast) begin
          burst_read <= (burst_read + 1) % MaxReadBursts;
        end
      end
    end
  end

  // Count the transforms and Doppler bursts of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_bins <= 0;
      pass_channels <= 0;
      pass_loops <= 0;
      pass_bursts <= 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_transforms[lane] <= 0;
      end
    end else if (seq_dr_start) begin
      pass_bins <= int'(seq_frames[seq_dr_frame].bin_count);
      pass_channels <= int'(seq_frames[seq_dr_frame].channel_count);
      pass_loops <= 1 << seq_frames[seq_dr_frame].log_loops;
      pass_bursts <= 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        lane_transforms[lane] <= 0;
      end
    end else begin
      if (ar_fire && ar_doppler) begin
        pass_bursts <= pass_bursts + 1;
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (dr_seq_valid[lane] && dr_seq_ready[lane] && dr_seq_last[lane]) begin
          lane_transforms[lane] <= lane_transforms[lane] + 1;
        end
      end
    end
  end

  // A whole pass reads every tile of its range cube whole, 16 bins of every
  // block, and takes one transform per kept bin and channel
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_done && !pass_abort |->
      pass_bursts == (pass_bins + BlockBins - 1) / BlockBins * pass_channels * pass_loops /
      LoopsPerBurst)
  else
    $error(
        "mrs_doppler_reader_chk: %0d Doppler bursts for K %0d, V %0d, L %0d",
        pass_bursts,
        pass_bins,
        pass_channels,
        pass_loops
    );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_pass_lane
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_done && !pass_abort |->
        lane_transforms[lane] == pass_bins / NumLanes * pass_channels)
    else
      $error(
          "mrs_doppler_reader_chk: pipeline %0d took %0d transforms for K %0d, V %0d",
          lane,
          lane_transforms[lane],
          pass_bins,
          pass_channels
      );

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_valid[lane] |->
        int'(dr_seq_desc[lane].index) < pass_bins)
    else
      $error(
          "mrs_doppler_reader_chk: pipeline %0d transform of bin %0d beyond K %0d",
          lane,
          dr_seq_desc[lane].index,
          pass_bins
      );
  end

  // Check the AR channel
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_arvalid && !axi_arready
      |=> axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ))
  else $error("mrs_doppler_reader_chk: AR changed before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_arvalid |->
      axi_arid == '0 && axi_arlen < AxiLenWidth'(BurstBeats) && axi_arsize == BeatSize32 &&
      axi_arburst == BurstIncr && !axi_arlock && axi_arcache == CacheBufferable &&
      axi_arprot == '0 && axi_arqos == '0)
  else $error("mrs_doppler_reader_chk: AR fixed field wrong");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_arvalid |->
      axi_araddr[BeatAddrLow-1:0] == '0 &&
      32'(axi_araddr[BurstAddrLow-1:BeatAddrLow]) + 32'(axi_arlen) < BurstBeats)
  else
    $error(
        "mrs_doppler_reader_chk: burst of %0d beats at 0x%0h crosses 512 bytes",
        axi_arlen + 1,
        axi_araddr
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) axi_arvalid && ar_doppler |->
      axi_araddr[BurstAddrLow-1:0] == '0 && axi_arlen == BurstLen)
  else $error("mrs_doppler_reader_chk: Doppler burst 0x%0h not a whole block", axi_araddr);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) outstanding <= MaxReadBursts)
  else $error("mrs_doppler_reader_chk: %0d read bursts outstanding", outstanding);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) burst_push |->
      burst_push_ready)
  else $error("mrs_doppler_reader_chk: burst queued into a full queue");

  // Check the R channel, ready stays up and every burst has its own length
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) outstanding != 0 |->
      axi_rready)
  else $error("mrs_doppler_reader_chk: rready low with a burst outstanding");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) r_fire |->
      (axi_rlast == (burst_beat == 32'(head_len))) && axi_rid == '0)
  else $error("mrs_doppler_reader_chk: beat %0d of a burst with rlast %0b", burst_beat, axi_rlast);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) r_fire |->
      outstanding != 0 && burst_head_valid)
  else $error("mrs_doppler_reader_chk: read beat with no burst outstanding");

  // Check the gathers, elements leave in request order with their tag and last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_write   <= 0;
      gather_read    <= 0;
      gather_element <= 0;
    end else begin
      if (gather_fire) begin
        gather_tag[gather_write] <= ang_dr_gather.tag;
        gather_beats[gather_write] <= ang_dr_gather.beats;
        gather_write <= (gather_write + 1) % GatherSlots;
      end
      if (dr_ang_gather_valid) begin
        gather_element <= dr_ang_gather.last ? 0 : gather_element + 1;
        if (dr_ang_gather.last) begin
          gather_read <= (gather_read + 1) % GatherSlots;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) gather_fire |->
      ang_dr_gather.beats != '0 && ang_dr_gather.beats <= mrs_pkg::ChannelWidth'(MaxChannels) &&
      ang_dr_gather.addr[BeatAddrLow-1:0] == '0)
  else
    $error(
        "mrs_doppler_reader_chk: gather of %0d beats at 0x%0h",
        ang_dr_gather.beats,
        ang_dr_gather.addr
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown(
      dr_ang_gather_valid
  ))
  else $error("mrs_doppler_reader_chk: gather valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_ang_gather_valid |->
      gather_read != gather_write && dr_ang_gather.tag == gather_tag[gather_read] &&
      dr_ang_gather.last == (gather_element == 32'(gather_beats[gather_read]) - 1))
  else
    $error(
        "mrs_doppler_reader_chk: gather element %0d with tag %0d and last %0b out of order",
        gather_element,
        dr_ang_gather.tag,
        dr_ang_gather.last
    );

  cover property (@(posedge clk) disable iff (!rst_n || checks_off) dr_ang_gather_valid &&
      dr_ang_gather.error);

  // No burst of an aborted pass is offered later than two cycles after the abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_age  <= 0;
      ar_waiting <= 1'b0;
    end else begin
      ar_waiting <= axi_arvalid && !axi_arready;
      if (seq_dr_start) begin
        abort_age <= 0;
      end else if ((seq_dr_abort || abort_age != 0) && abort_age <= AbortIssueCycles) begin
        abort_age <= abort_age + 1;
      end
    end
  end

  assign doppler_offer = axi_arvalid && ar_doppler && !ar_waiting;

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) doppler_offer |->
      abort_age <= AbortIssueCycles)
  else $error("mrs_doppler_reader_chk: Doppler burst 0x%0h offered after the abort", axi_araddr);

  cover property (@(posedge clk) disable iff (!rst_n || checks_off) active && seq_dr_abort &&
      outstanding != 0);

  // Check both transform streams
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sample_count[lane] <= '0;
      end else if (dr_seq_valid[lane] && dr_seq_ready[lane]) begin
        sample_count[lane] <= dr_seq_last[lane] ? '0 : sample_count[lane] + 1'b1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown(
        dr_seq_valid[lane]
    ))
    else $error("mrs_doppler_reader_chk: pipeline %0d valid unknown", lane);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_valid[lane] &&
        !dr_seq_ready[lane] |=> dr_seq_valid[lane] && $stable(
        dr_seq_data[lane]
    ) && $stable(
        dr_seq_first[lane]
    ) && $stable(
        dr_seq_last[lane]
    ) && $stable(
        dr_seq_desc[lane]
    ))
    else $error("mrs_doppler_reader_chk: pipeline %0d sample changed before it was taken", lane);

    // A transform, once started, gives one sample in every cycle
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_valid[lane] &&
        dr_seq_ready[lane] && !dr_seq_last[lane] |=> dr_seq_valid[lane])
    else $error("mrs_doppler_reader_chk: pipeline %0d gap inside a transform", lane);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_valid[lane] |->
        dr_seq_first[lane] == (sample_count[lane] == '0) &&
        dr_seq_last[lane] == (sample_count[lane] == dr_seq_desc[lane].bin_count - 1'b1))
    else
      $error(
          "mrs_doppler_reader_chk: pipeline %0d first or last at sample %0d",
          lane,
          sample_count[lane]
      );

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_valid[lane] |->
        dr_seq_desc[lane].job == JobDoppler && dr_seq_desc[lane].index[0] == 1'(lane) &&
        dr_seq_desc[lane].aux == '0 && dr_seq_desc[lane].fft_shift == '0 &&
        dr_seq_desc[lane].bin_start == '0)
    else $error("mrs_doppler_reader_chk: pipeline %0d descriptor field wrong", lane);

    // The credit count keeps the output queue from overflowing
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) lane_push[lane] |->
        lane_push_ready[lane])
    else $error("mrs_doppler_reader_chk: lane %0d pushed into a full output queue", lane);

    // Banks are read and written in different slots
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(lane_read[lane] &&
        lane_write[lane]))
    else $error("mrs_doppler_reader_chk: lane %0d read and write in one cycle", lane);

    cover property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_valid[lane] &&
        !dr_seq_ready[lane] ##1 dr_seq_valid[lane] && dr_seq_ready[lane] && dr_seq_last[lane]);
  end

  // Check the fill groups and the buffer reservation
  for (genvar half = 0; half < 2; half++) begin : g_half
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) group_load[half] |->
        !group_valid[half] || group_write[half])
    else $error("mrs_doppler_reader_chk: group %0d loaded before it was written", half);
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) reserved <=
      ReservedWidth'(BufferBursts))
  else $error("mrs_doppler_reader_chk: %0d bursts reserved", reserved);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) release_block |->
      reserved >= ReservedWidth'(block_bursts))
  else $error("mrs_doppler_reader_chk: block released with %0d bursts reserved", reserved);

  // Check the window reads and the pass control
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_host_window_valid |->
      active && dr_host_window_index <= pair_last)
  else $error("mrs_doppler_reader_chk: window index %0d out of range", dr_host_window_index);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) seq_dr_start |-> !active || dr_seq_done)
  else $error("mrs_doppler_reader_chk: pass started while one runs");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_done |->
      (&lane_pass_done || pass_abort) && dr_seq_valid == '0)
  else $error("mrs_doppler_reader_chk: done before every transform was taken");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_done |=> !dr_seq_done)
  else $error("mrs_doppler_reader_chk: done longer than one cycle");

  // The chirp map takes one event at a time
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) ing_dr_chirp_stored |->
      !map_busy)
  else $error("mrs_doppler_reader_chk: chirp event while the map is busy");

  cover property (@(posedge clk) disable iff (!rst_n || checks_off) map_busy && map_lookup);

  // Check the events
  always_comb begin
    event_rest = dr_host_event;
    event_rest.axi_read_error = 1'b0;
    event_rest.axi_read_error_addr = '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) event_rest == '0 &&
      dr_seq_error_valid == dr_host_event.axi_read_error)
  else $error("mrs_doppler_reader_chk: event other than a read error");

  cover property (@(posedge clk) disable iff (!rst_n || checks_off) dr_seq_error_valid);

  // Follow a read error until the next pass starts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_seen_q <= 1'b0;
    end else if (seq_dr_start) begin
      error_seen_q <= 1'b0;
    end else if (dr_host_event.axi_read_error) begin
      error_seen_q <= 1'b1;
    end
  end

  // Cover a chirp stored after a read error of the same pass
  c_read_error_with_chirps :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) error_seen_q && ing_dr_chirp_stored);

endmodule
