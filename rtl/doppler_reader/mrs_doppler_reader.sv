// Doppler reader

module mrs_doppler_reader #(
    parameter int unsigned MaxReadBursts = mrs_pkg::MaxReadBursts
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      seq_dr_start,
    input  logic                  [   mrs_pkg::FrameIdWidth-1:0]      seq_dr_frame,
    input  logic                                                      seq_dr_abort,
    input  logic                                                      seq_dr_open,
    input  logic                  [   mrs_pkg::FrameIdWidth-1:0]      seq_dr_open_frame,
    input  logic                                                      ing_dr_chirp_stored,
    input  logic                  [   mrs_pkg::FrameIdWidth-1:0]      ing_dr_chirp_frame,
    input  logic                  [      mrs_pkg::LoopWidth-1:0]      ing_dr_chirp_loop,
    input  logic                  [    mrs_pkg::TxSlotWidth-1:0]      ing_dr_chirp_tx,
    input  mrs_pkg::frame_desc_t  [  mrs_pkg::NumFrameSlots-1:0]      seq_frames,
    input  logic                  [  mrs_pkg::NumFrameSlots-1:0][1:0] seq_frame_cubes,
    output logic                                                      dr_seq0_valid,
    input  logic                                                      dr_seq0_ready,
    output mrs_pkg::sample_t                                          dr_seq0_data,
    output logic                                                      dr_seq0_first,
    output logic                                                      dr_seq0_last,
    output mrs_pkg::xform_desc_t                                      dr_seq0_desc,
    output logic                                                      dr_seq1_valid,
    input  logic                                                      dr_seq1_ready,
    output mrs_pkg::sample_t                                          dr_seq1_data,
    output logic                                                      dr_seq1_first,
    output logic                                                      dr_seq1_last,
    output mrs_pkg::xform_desc_t                                      dr_seq1_desc,
    output logic                                                      dr_seq_done,
    input  logic                                                      ang_dr_gather_valid,
    output logic                                                      ang_dr_gather_ready,
    input  mrs_pkg::gather_req_t                                      ang_dr_gather,
    output logic                                                      dr_ang_gather_valid,
    output mrs_pkg::gather_beat_t                                     dr_ang_gather,
    output logic                                                      dr_host_window_valid,
    output logic                  [                         1:0]      dr_host_window_bank,
    output logic                  [                         7:0]      dr_host_window_index,
    input  logic                  [mrs_pkg::WindowCoefWidth-1:0]      host_dr_window_coef,
    output logic                  [     mrs_pkg::AxiIdWidth-1:0]      axi_arid,
    output logic                  [   mrs_pkg::AxiAddrWidth-1:0]      axi_araddr,
    output logic                  [    mrs_pkg::AxiLenWidth-1:0]      axi_arlen,
    output logic                  [                         2:0]      axi_arsize,
    output logic                  [                         1:0]      axi_arburst,
    output logic                                                      axi_arlock,
    output logic                  [                         3:0]      axi_arcache,
    output logic                  [                         2:0]      axi_arprot,
    output logic                  [                         3:0]      axi_arqos,
    output logic                                                      axi_arvalid,
    input  logic                                                      axi_arready,
    input  logic                  [     mrs_pkg::AxiIdWidth-1:0]      axi_rid,
    input  logic                  [   mrs_pkg::AxiDataWidth-1:0]      axi_rdata,
    input  logic                  [                         1:0]      axi_rresp,
    input  logic                                                      axi_rlast,
    input  logic                                                      axi_rvalid,
    output logic                                                      axi_rready,
    output logic                                                      dr_seq_error_valid,
    output logic                  [   mrs_pkg::FrameIdWidth-1:0]      dr_seq_error_frame,
    output mrs_pkg::host_event_t                                      dr_host_event
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::BaseAlignBits;
  import mrs_pkg::BinCountWidth;
  import mrs_pkg::ChannelWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::LoopWidth;
  import mrs_pkg::NumFrameSlots;
  import mrs_pkg::OutShiftWidth;
  import mrs_pkg::WindowCoefWidth;
  import mrs_pkg::frame_desc_t;
  import mrs_pkg::sample_t;
  import mrs_pkg::xform_desc_t;

  // Doppler buffer, 16 bins of a block by two loops per word
  localparam int unsigned BufferElements = 16384;
  localparam int unsigned BlockBins = 16;
  localparam int unsigned LoopsPerWord = 2;
  localparam int unsigned WordWidth = LoopsPerWord * $bits(sample_t);
  localparam int unsigned NumLanes = 2;
  localparam int unsigned LaneBanks = BlockBins / NumLanes;
  localparam int unsigned GroupBanks = LaneBanks / 2;
  localparam int unsigned BankDepth = BufferElements / (BlockBins * LoopsPerWord);
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned OutputDepth = 12;

  // Loop counts, L from 16 to 512
  localparam int unsigned MaxLoops = 1 << LoopWidth;
  localparam int unsigned PairWidth = LoopWidth - 1;
  localparam int unsigned CoefDepth = MaxLoops / 4;
  localparam int unsigned CoefAddrWidth = $clog2(CoefDepth);
  localparam int unsigned CoefPairWidth = 2 * WindowCoefWidth;
  localparam int unsigned BeatWidth = LoopWidth + 1;
  localparam int unsigned LoopsPerBurst = 8;
  localparam int unsigned BurstWidth = LoopWidth - $clog2(LoopsPerBurst);
  localparam int unsigned BufferBursts = BufferElements / (BlockBins * LoopsPerBurst);

  // Blocks of 16 kept bins, K up to 4,096, the last block holds 8 when K mod 16 is 8
  localparam int unsigned RowWidth = BinCountWidth - 1 - $clog2(BlockBins);
  localparam int unsigned BlockCountWidth = 8;
  localparam int unsigned PendingWidth = $clog2(BankDepth) - 1;

  // Chirp map words of 64 loops
  localparam int unsigned MapBitWidth = 6;
  localparam int unsigned MapGroupWidth = LoopWidth - MapBitWidth;

  // Pass settings, taken at start
  logic start_q;
  logic active_q;
  logic abort_q;
  logic pass_abort;
  logic drained;
  logic [FrameIdWidth-1:0] frame_q;
  logic [PairWidth-1:0] pair_last_q;
  logic [PairWidth-1:0] pair_half_q;
  logic [BankAddrWidth-1:0] block_words_q;
  logic [BeatWidth-1:0] beat_last_q;
  logic [BurstWidth-1:0] burst_last_q;
  logic [BurstWidth:0] block_bursts_q;
  logic [RowWidth-1:0] row_last_q;
  logic row_half_q;
  logic [ChannelWidth-1:0] channel_last_q;
  logic [4:0] rx_last_q;
  logic [OutShiftWidth-1:0] out_shift_q;
  logic [BinCountWidth-1:0] loops_q;
  logic window_enable_q;
  logic [1:0] window_bank_q;
  logic [AxiAddrWidth-BaseAlignBits-1:0] base_q;
  // Only the Doppler fields of the descriptor are read here
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t start_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AxiAddrWidth-BaseAlignBits-1:0] start_base;
  logic [LoopWidth:0] start_loops;

  // Slot phase, reads in one cycle and writes in the next
  logic write_slot_q;
  logic read_slot;

  // Window load
  logic window_loading_q;
  logic window_ready_q;
  logic [PairWidth-1:0] window_index_q;
  logic [1:0] window_wait_q;
  logic [1:0][PairWidth-1:0] window_wait_index_q;
  logic [WindowCoefWidth-1:0] window_even_q;
  logic coef_write;
  logic [CoefAddrWidth-1:0] coef_addr;
  logic [CoefPairWidth-1:0] coef_data;
  logic window_last;

  // Unit links
  logic [BlockCountWidth-1:0] fill_lane_blocks_written;
  logic [NumLanes-1:0][1:0] fill_lane_write_valid;
  logic [NumLanes-1:0][1:0][BankAddrWidth-1:0] fill_lane_write_addr;
  logic [NumLanes-1:0][1:0][GroupBanks-1:0][WordWidth-1:0] fill_lane_write_data;
  logic fill_map_lookup;
  logic [mrs_pkg::TxSlotWidth-1:0] fill_map_tx;
  logic [MapGroupWidth-1:0] fill_map_group;
  logic [(1<<MapBitWidth)-1:0] map_fill_word;
  logic fill_reader_idle;
  logic [NumLanes-1:0] lane_reader_block_done;
  logic [NumLanes-1:0] lane_reader_pass_done;
  logic [NumLanes-1:0] lane_reader_idle;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] lane_ready;
  sample_t [NumLanes-1:0] lane_data;
  logic [NumLanes-1:0] lane_first;
  logic [NumLanes-1:0] lane_last;
  xform_desc_t [NumLanes-1:0] lane_desc;
  logic issue_reader_doppler_idle;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic map_reader_busy;
  logic issue_reader_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  // Gather and return links
  logic gather_issue_valid;
  logic issue_gather_take;
  logic [AxiAddrWidth-1:0] gather_issue_addr;
  logic [4:0] gather_issue_beats;
  logic gather_issue_last;
  logic [2:0] gather_issue_lane;
  logic [FrameIdWidth-1:0] gather_issue_frame;
  logic [mrs_pkg::GatherTagWidth-1:0] gather_issue_tag;
  logic issue_return_push;
  logic issue_return_doppler;
  logic issue_return_last;
  logic [2:0] issue_return_lane;
  logic [FrameIdWidth-1:0] issue_return_frame;
  logic [mrs_pkg::GatherTagWidth-1:0] issue_return_tag;
  logic [AxiAddrWidth-1:0] issue_return_addr;
  logic return_fill_beat;
  logic return_issue_doppler_done;
  logic return_reader_error;
  logic [FrameIdWidth-1:0] return_reader_error_frame;
  logic [AxiAddrWidth-1:0] return_reader_error_addr;

  // Block release
  logic [NumLanes-1:0][PendingWidth-1:0] pending_q;
  logic release_block;
  logic done_q;

  // The ID is always 0, so beats come back in issue order
  /* verilator lint_off UNUSEDSIGNAL */
  logic [mrs_pkg::AxiIdWidth-1:0] unused_rid;
  assign unused_rid  = axi_rid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Take the pass settings of the frame
  assign start_desc  = seq_frames[seq_dr_frame];
  assign start_loops = (LoopWidth + 1)'(1) << start_desc.log_loops;

  always_comb begin
    case (seq_frame_cubes[seq_dr_frame])
      2'd1: start_base = start_desc.range_cube_base_1;
      2'd2: start_base = start_desc.range_cube_base_2;
      default: start_base = start_desc.range_cube_base_0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (seq_dr_start) begin
      frame_q <= seq_dr_frame;
      pair_last_q <= PairWidth'((start_loops >> 1) - 1'b1);
      pair_half_q <= PairWidth'(start_loops >> 2);
      block_words_q <= BankAddrWidth'(start_loops >> 1);
      beat_last_q <= BeatWidth'({start_loops, 1'b0} - 1'b1);
      burst_last_q <= BurstWidth'((start_loops >> $clog2(LoopsPerBurst)) - 1'b1);
      block_bursts_q <= (BurstWidth + 1)'(start_loops >> $clog2(LoopsPerBurst));
      row_last_q <= RowWidth'((start_desc.bin_count - 1'b1) >> $clog2(BlockBins));
      row_half_q <= start_desc.bin_count[$clog2(BlockBins)-1];
      channel_last_q <= start_desc.channel_count - 1'b1;
      rx_last_q <= start_desc.rx_count - 1'b1;
      out_shift_q <= start_desc.doppler_out_shift;
      loops_q <= BinCountWidth'(start_loops);
      window_enable_q <= start_desc.doppler_window_enable;
      window_bank_q <= start_desc.doppler_window_bank;
      base_q <= start_base;
    end
  end

  // Hold the abort for the rest of the pass, a new start clears it
  assign pass_abort = seq_dr_abort || abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_dr_abort || (abort_q && !seq_dr_start);
    end
  end

  // An aborted pass ends once its bursts, buffer writes, window load and
  // started transforms have drained
  assign drained = pass_abort && issue_reader_doppler_idle && fill_reader_idle &&
      (&lane_reader_idle) && !window_loading_q && (window_wait_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q  <= 1'b0;
      active_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      start_q <= seq_dr_start;
      done_q  <= active_q && ((&lane_reader_pass_done) || drained) && !done_q;
      if (start_q) begin
        active_q <= 1'b1;
      end else if (done_q) begin
        active_q <= 1'b0;
      end
    end
  end

  assign dr_seq_done = done_q;

  // Alternate read and write slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= 1'b0;
    end else begin
      write_slot_q <= !write_slot_q;
    end
  end

  assign read_slot   = active_q && window_ready_q && !write_slot_q;

  // Load the window into both lanes as pairs of coefficients
  assign window_last = (window_index_q == pair_last_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_loading_q <= 1'b0;
      window_index_q   <= '0;
    end else if (start_q) begin
      window_loading_q <= window_enable_q;
      window_index_q   <= '0;
    end else if (window_loading_q) begin
      window_index_q <= window_index_q + 1'b1;
      if (window_last) begin
        window_loading_q <= 1'b0;
      end
    end
  end

  assign dr_host_window_valid = window_loading_q;
  assign dr_host_window_bank  = window_bank_q;
  assign dr_host_window_index = window_index_q;

  // Take the coefficient two cycles after its request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_wait_q <= '0;
    end else begin
      window_wait_q <= {window_wait_q[0], window_loading_q};
    end
  end

  always_ff @(posedge clk) begin
    if (window_loading_q) begin
      window_wait_index_q[0] <= window_index_q;
    end
    if (window_wait_q[0]) begin
      window_wait_index_q[1] <= window_wait_index_q[0];
    end
    if (window_wait_q[1] && !window_wait_index_q[1][0]) begin
      window_even_q <= host_dr_window_coef;
    end
  end

  assign coef_write = window_wait_q[1] && window_wait_index_q[1][0];
  assign coef_addr  = CoefAddrWidth'(window_wait_index_q[1] >> 1);
  assign coef_data  = {host_dr_window_coef, window_even_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_ready_q <= 1'b0;
    end else if (start_q) begin
      window_ready_q <= !window_enable_q;
    end else if (coef_write && (window_wait_index_q[1] == pair_last_q)) begin
      window_ready_q <= 1'b1;
    end
  end

  // Issue the bursts
  mrs_doppler_reader_issue #(
      .BurstWidth   (BurstWidth),
      .RowWidth     (RowWidth),
      .BufferBursts (BufferBursts),
      .MaxReadBursts(MaxReadBursts)
  ) u_issue (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .reader_issue_start         (start_q),
      .reader_issue_abort         (pass_abort),
      .reader_issue_frame         (frame_q),
      .reader_issue_base          (base_q),
      .reader_issue_burst_last    (burst_last_q),
      .reader_issue_channel_last  (channel_last_q),
      .reader_issue_row_last      (row_last_q),
      .reader_issue_release       (release_block),
      .reader_issue_release_bursts(block_bursts_q),
      .gather_issue_valid         (gather_issue_valid),
      .issue_gather_take          (issue_gather_take),
      .gather_issue_addr          (gather_issue_addr),
      .gather_issue_beats         (gather_issue_beats),
      .gather_issue_last          (gather_issue_last),
      .gather_issue_lane          (gather_issue_lane),
      .gather_issue_frame         (gather_issue_frame),
      .gather_issue_tag           (gather_issue_tag),
      .axi_rvalid                 (axi_rvalid),
      .axi_rready                 (axi_rready),
      .axi_rlast                  (axi_rlast),
      .return_issue_doppler_done  (return_issue_doppler_done),
      .issue_return_push          (issue_return_push),
      .issue_return_doppler       (issue_return_doppler),
      .issue_return_last          (issue_return_last),
      .issue_return_lane          (issue_return_lane),
      .issue_return_frame         (issue_return_frame),
      .issue_return_tag           (issue_return_tag),
      .issue_return_addr          (issue_return_addr),
      .axi_arid                   (axi_arid),
      .axi_araddr                 (axi_araddr),
      .axi_arlen                  (axi_arlen),
      .axi_arsize                 (axi_arsize),
      .axi_arburst                (axi_arburst),
      .axi_arlock                 (axi_arlock),
      .axi_arcache                (axi_arcache),
      .axi_arprot                 (axi_arprot),
      .axi_arqos                  (axi_arqos),
      .axi_arvalid                (axi_arvalid),
      .axi_arready                (axi_arready),
      .issue_reader_idle          (issue_reader_idle),
      .issue_reader_doppler_idle  (issue_reader_doppler_idle)
  );

  // Split the angle gathers into bursts
  mrs_doppler_reader_gather u_gather (
      .clk                (clk),
      .rst_n              (rst_n),
      .ang_dr_gather_valid(ang_dr_gather_valid),
      .ang_dr_gather_ready(ang_dr_gather_ready),
      .ang_dr_gather      (ang_dr_gather),
      .gather_issue_valid (gather_issue_valid),
      .issue_gather_take  (issue_gather_take),
      .gather_issue_addr  (gather_issue_addr),
      .gather_issue_beats (gather_issue_beats),
      .gather_issue_last  (gather_issue_last),
      .gather_issue_lane  (gather_issue_lane),
      .gather_issue_frame (gather_issue_frame),
      .gather_issue_tag   (gather_issue_tag)
  );

  // Sort the returning beats into Doppler fill and gathered elements
  mrs_doppler_reader_return #(
      .MaxReadBursts(MaxReadBursts)
  ) u_return (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .issue_return_push        (issue_return_push),
      .issue_return_doppler     (issue_return_doppler),
      .issue_return_last        (issue_return_last),
      .issue_return_lane        (issue_return_lane),
      .issue_return_frame       (issue_return_frame),
      .issue_return_tag         (issue_return_tag),
      .issue_return_addr        (issue_return_addr),
      .axi_rdata                (axi_rdata),
      .axi_rresp                (axi_rresp),
      .axi_rlast                (axi_rlast),
      .axi_rvalid               (axi_rvalid),
      .axi_rready               (axi_rready),
      .return_fill_beat         (return_fill_beat),
      .return_issue_doppler_done(return_issue_doppler_done),
      .dr_ang_gather_valid      (dr_ang_gather_valid),
      .dr_ang_gather            (dr_ang_gather),
      .return_reader_error      (return_reader_error),
      .return_reader_error_frame(return_reader_error_frame),
      .return_reader_error_addr (return_reader_error_addr)
  );

  // Fill the buffer from the read data
  mrs_doppler_reader_fill #(
      .BankDepth      (BankDepth),
      .GroupBanks     (GroupBanks),
      .WordWidth      (WordWidth),
      .BeatWidth      (BeatWidth),
      .BlockCountWidth(BlockCountWidth),
      .MapGroupWidth  (MapGroupWidth),
      .MapBitWidth    (MapBitWidth)
  ) u_fill (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .reader_fill_start       (start_q),
      .reader_fill_write_slot  (write_slot_q),
      .reader_fill_beat_last   (beat_last_q),
      .reader_fill_block_words (block_words_q),
      .reader_fill_channel_last(channel_last_q),
      .reader_fill_rx_last     (rx_last_q),
      .return_fill_beat        (return_fill_beat),
      .axi_rdata               (axi_rdata),
      .axi_rresp               (axi_rresp),
      .fill_map_lookup         (fill_map_lookup),
      .fill_map_tx             (fill_map_tx),
      .fill_map_group          (fill_map_group),
      .map_fill_word           (map_fill_word),
      .fill_lane_blocks_written(fill_lane_blocks_written),
      .fill_lane_write_valid   (fill_lane_write_valid),
      .fill_lane_write_addr    (fill_lane_write_addr),
      .fill_lane_write_data    (fill_lane_write_data),
      .fill_reader_idle        (fill_reader_idle)
  );

  // Keep the chirp map of every slot
  mrs_doppler_reader_map #(
      .MapGroupWidth(MapGroupWidth),
      .MapBitWidth  (MapBitWidth)
  ) u_map (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_dr_open        (seq_dr_open),
      .seq_dr_open_frame  (seq_dr_open_frame),
      .ing_dr_chirp_stored(ing_dr_chirp_stored),
      .ing_dr_chirp_frame (ing_dr_chirp_frame),
      .ing_dr_chirp_loop  (ing_dr_chirp_loop),
      .ing_dr_chirp_tx    (ing_dr_chirp_tx),
      .fill_map_lookup    (fill_map_lookup),
      .reader_map_frame   (frame_q),
      .fill_map_tx        (fill_map_tx),
      .fill_map_group     (fill_map_group),
      .map_fill_word      (map_fill_word),
      .map_reader_busy    (map_reader_busy)
  );

  // Run one lane per pipeline, bin k goes to pipeline k mod 2
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    mrs_doppler_reader_lane #(
        .Pipe           (lane),
        .LaneBanks      (LaneBanks),
        .GroupBanks     (GroupBanks),
        .BankDepth      (BankDepth),
        .WordWidth      (WordWidth),
        .CoefDepth      (CoefDepth),
        .PairWidth      (PairWidth),
        .RowWidth       (RowWidth),
        .BlockCountWidth(BlockCountWidth),
        .OutputDepth    (OutputDepth)
    ) u_lane (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .reader_lane_start        (start_q),
        .reader_lane_read_slot    (read_slot),
        .reader_lane_abort        (pass_abort),
        .reader_lane_window_enable(window_enable_q),
        .reader_lane_pair_last    (pair_last_q),
        .reader_lane_pair_half    (pair_half_q),
        .reader_lane_block_words  (block_words_q),
        .reader_lane_row_last     (row_last_q),
        .reader_lane_row_half     (row_half_q),
        .reader_lane_channel_last (channel_last_q),
        .reader_lane_frame        (frame_q),
        .reader_lane_out_shift    (out_shift_q),
        .reader_lane_bin_count    (loops_q),
        .fill_lane_blocks_written (fill_lane_blocks_written),
        .fill_lane_write_valid    (fill_lane_write_valid[lane]),
        .fill_lane_write_addr     (fill_lane_write_addr[lane]),
        .fill_lane_write_data     (fill_lane_write_data[lane]),
        .reader_lane_coef_write   (coef_write),
        .reader_lane_coef_addr    (coef_addr),
        .reader_lane_coef_data    (coef_data),
        .dr_seq_valid             (lane_valid[lane]),
        .dr_seq_ready             (lane_ready[lane]),
        .dr_seq_data              (lane_data[lane]),
        .dr_seq_first             (lane_first[lane]),
        .dr_seq_last              (lane_last[lane]),
        .dr_seq_desc              (lane_desc[lane]),
        .lane_reader_block_done   (lane_reader_block_done[lane]),
        .lane_reader_pass_done    (lane_reader_pass_done[lane]),
        .lane_reader_idle         (lane_reader_idle[lane])
    );
  end

  assign dr_seq0_valid = lane_valid[0];
  assign dr_seq0_data  = lane_data[0];
  assign dr_seq0_first = lane_first[0];
  assign dr_seq0_last  = lane_last[0];
  assign dr_seq0_desc  = lane_desc[0];
  assign dr_seq1_valid = lane_valid[1];
  assign dr_seq1_data  = lane_data[1];
  assign dr_seq1_first = lane_first[1];
  assign dr_seq1_last  = lane_last[1];
  assign dr_seq1_desc  = lane_desc[1];
  assign lane_ready    = {dr_seq1_ready, dr_seq0_ready};

  // Free a block once both lanes have read it
  assign release_block = (pending_q[0] != '0) && (pending_q[1] != '0);

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[lane] <= '0;
      end else if (start_q) begin
        pending_q[lane] <= '0;
      end else if (lane_reader_block_done[lane] != release_block) begin
        pending_q[lane] <= release_block ? pending_q[lane] - 1'b1 : pending_q[lane] + 1'b1;
      end
    end
  end

  // Report read errors against the frame of their burst
  assign dr_seq_error_valid = return_reader_error;
  assign dr_seq_error_frame = return_reader_error_frame;

  always_comb begin
    dr_host_event = '0;
    dr_host_event.axi_read_error = return_reader_error;
    dr_host_event.axi_read_error_addr = return_reader_error_addr;
  end

endmodule
