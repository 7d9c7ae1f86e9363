// Cube writer range tile packer

// Samples of a transform arrive in order of kept bin, so a local count gives
// the element position. The tag is read at the first element, and its last
// flag closes a tile early: when K mod 16 is 8 a transform ends half way
// through its last tile, which then leaves with a zero second beat.
module mrs_cube_writer_tile #(
    parameter int unsigned TileDepth = 2
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    live,
    output logic                                                    tile_route_ready,
    input  mrs_pkg::sample_t                                        route_cw_sample,
    input  mrs_pkg::xform_tag_t                                     route_cw_tag,
    input  logic                                                    route_cw_fire,
    input  mrs_pkg::frame_desc_t [ mrs_pkg::NumFrameSlots-1:0]      seq_frames,
    input  logic                 [ mrs_pkg::NumFrameSlots-1:0][1:0] seq_frame_cubes,
    output logic                                                    tile_track_start,
    output logic                 [  mrs_pkg::FrameIdWidth-1:0]      tile_track_slot,
    output logic                                                    tile_issue_valid,
    input  logic                                                    tile_issue_ready,
    output logic                 [  mrs_pkg::AxiAddrWidth-1:0]      tile_issue_addr,
    output logic                 [  mrs_pkg::FrameIdWidth-1:0]      tile_issue_slot,
    output logic                 [2*mrs_pkg::AxiDataWidth-1:0]      tile_issue_data
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::BaseAlignBits;
  import mrs_pkg::BinWidth;
  import mrs_pkg::ChannelWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::JobRange;
  import mrs_pkg::LoopWidth;
  import mrs_pkg::sample_t;

  localparam int unsigned TileElements = 16;
  localparam int unsigned PositionWidth = $clog2(TileElements);
  localparam logic [PositionWidth-1:0] PositionLast = PositionWidth'(TileElements - 1);
  localparam logic [PositionWidth-1:0] PositionHalf = PositionWidth'(TileElements / 2 - 1);
  localparam int unsigned SampleBits = $bits(sample_t);
  localparam int unsigned TileBits = 2 * AxiDataWidth;
  localparam int unsigned HeldBits = TileBits - SampleBits;
  localparam int unsigned HalfBits = TileBits / 2;
  localparam int unsigned HalfHeldBits = HalfBits - SampleBits;
  localparam int unsigned TileIndexWidth = BinWidth - PositionWidth;
  localparam int unsigned RowWidth = TileIndexWidth + ChannelWidth;
  localparam int unsigned TileNumberWidth = RowWidth + LoopWidth;
  localparam int unsigned TileBytesLog = 6;
  localparam int unsigned BaseWidth = AxiAddrWidth - BaseAlignBits;
  localparam int unsigned LogLoopsWidth = 4;
  localparam int unsigned EntryWidth = FrameIdWidth + AxiAddrWidth + TileBits;

  logic range_fire;
  logic [PositionWidth-1:0] position_q;
  logic tile_first;
  logic tile_last;
  logic tile_half_end;
  logic tile_end;
  logic [TileBits-1:0] tile_data;
  logic [HeldBits-1:0] held_q;
  logic push_ready;
  logic push_valid;
  logic [EntryWidth-1:0] push_entry;
  logic [EntryWidth-1:0] pop_entry;

  // The checker reads the queue level, the address stages and the element bits
  // of the kept bin, and later sources read the other tag fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(TileDepth+1)-1:0] tile_level;
  logic address_busy;
  mrs_pkg::xform_tag_t unused_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  logic [BinWidth-1:0] kept_bin_s0;
  /* verilator lint_on UNUSEDSIGNAL */
  logic valid_s1;
  logic [TileIndexWidth-1:0] tile_index_s1;
  logic [ChannelWidth-1:0] channel_s1;
  logic [LoopWidth-1:0] loop_s1;
  logic [FrameIdWidth-1:0] slot_s1;
  logic [1:0] cube_s1;
  logic valid_s2;
  logic [TileIndexWidth-1:0] tile_index_s2;
  logic [LogLoopsWidth-1:0] log_loops_s2;
  logic [TileNumberWidth-1:0] offset_s2;
  logic [BaseWidth-1:0] base_s2;
  logic [FrameIdWidth-1:0] slot_s2;
  logic address_pending;
  logic [AxiAddrWidth-1:0] addr_q;
  logic [FrameIdWidth-1:0] slot_q;

  assign unused_tag = route_cw_tag;

  // Count the elements of the open tile, the end of a transform closes it
  assign range_fire = route_cw_fire && (route_cw_tag.job == JobRange);
  assign tile_first = (position_q == '0);
  assign tile_last = (position_q == PositionLast);
  assign tile_half_end = (position_q == PositionHalf) && route_cw_tag.last;
  assign tile_end = tile_last || tile_half_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (range_fire) begin
      position_q <= route_cw_tag.last ? '0 : position_q + 1'b1;
    end
  end

  // Hold the closing element only while the tile queue is full. A Doppler
  // sample finds the packer at its first element, so its last flag never
  // holds it.
  assign tile_route_ready = live && (!tile_end || push_ready);

  // Shift the first fifteen elements in, element 0 ends at the bottom
  always_ff @(posedge clk) begin
    if (range_fire) begin
      held_q <= {route_cw_sample, held_q[HeldBits-1:SampleBits]};
    end
  end

  // Announce a new tile for the pending count
  assign tile_track_start = range_fire && tile_first;
  assign tile_track_slot = route_cw_tag.frame;

  // Find the tile of the first element
  assign kept_bin_s0 = route_cw_tag.bin - seq_frames[route_cw_tag.frame].bin_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= tile_track_start;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (tile_track_start) begin
      tile_index_s1 <= kept_bin_s0[BinWidth-1:PositionWidth];
      channel_s1 <= route_cw_tag.channel;
      loop_s1 <= route_cw_tag.index[LoopWidth-1:0];
      slot_s1 <= route_cw_tag.frame;
    end
  end

  // Place the loop below the channel and pick the cube base
  assign cube_s1 = seq_frame_cubes[slot_s1];

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      tile_index_s2 <= tile_index_s1;
      log_loops_s2 <= seq_frames[slot_s1].log_loops;
      offset_s2 <= (TileNumberWidth'(channel_s1) << seq_frames[slot_s1].log_loops) |
          TileNumberWidth'(loop_s1);
      slot_s2 <= slot_s1;
      case (cube_s1)
        2'd0: base_s2 <= seq_frames[slot_s1].range_cube_base_0;
        2'd1: base_s2 <= seq_frames[slot_s1].range_cube_base_1;
        default: base_s2 <= seq_frames[slot_s1].range_cube_base_2;
      endcase
    end
  end

  // Tile number (tile index x channel count) x L + channel x L + loop
  mrs_cube_writer_address #(
      .FactorWidth (TileIndexWidth),
      .NumberWidth (TileNumberWidth),
      .ShiftWidth  (LogLoopsWidth),
      .UnitBytesLog(TileBytesLog)
  ) u_address (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2),
      .in_factor(tile_index_s2),
      .in_scale (seq_frames[slot_s2].channel_count),
      .in_shift (log_loops_s2),
      .in_offset(offset_s2),
      .in_base  (base_s2),
      .in_slot  (slot_s2),
      .out_busy (address_pending),
      .out_addr (addr_q),
      .out_slot (slot_q)
  );

  // Fill the second beat of a half tile with zeros
  assign tile_data = tile_last ? {route_cw_sample, held_q} :
      {HalfBits'(0), route_cw_sample, held_q[HeldBits-1-:HalfHeldBits]};

  // Queue the finished tile, the address settled long before its last element
  assign address_busy = valid_s1 || valid_s2 || address_pending;
  assign push_valid = range_fire && tile_end;
  assign push_entry = {slot_q, addr_q, tile_data};

  mrs_fifo #(
      .Width(EntryWidth),
      .Depth(TileDepth)
  ) u_tiles (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(tile_issue_valid),
      .out_ready(tile_issue_ready),
      .out_data (pop_entry),
      .level    (tile_level)
  );

  assign {tile_issue_slot, tile_issue_addr, tile_issue_data} = pop_entry;

endmodule
