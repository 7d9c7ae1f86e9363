// Cube writer range-Doppler beat packer

// Doppler bins of a transform arrive in natural order, so a local count gives
// the element position and the tag is read only at the first element of a beat.
module mrs_cube_writer_beat #(
    parameter int unsigned BeatDepth = 2
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              live,
    output logic                                              beat_route_ready,
    input  mrs_pkg::sample_t                                  route_cw_sample,
    input  mrs_pkg::xform_tag_t                               route_cw_tag,
    input  mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input  logic                                              route_cw_fire,
    output logic                                              beat_track_start,
    output logic                 [ mrs_pkg::FrameIdWidth-1:0] beat_track_slot,
    output logic                                              beat_issue_valid,
    input  logic                                              beat_issue_ready,
    output logic                 [ mrs_pkg::AxiAddrWidth-1:0] beat_issue_addr,
    output logic                 [ mrs_pkg::FrameIdWidth-1:0] beat_issue_slot,
    output logic                 [ mrs_pkg::AxiDataWidth-1:0] beat_issue_data
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::BaseAlignBits;
  import mrs_pkg::BinWidth;
  import mrs_pkg::ChannelWidth;
  import mrs_pkg::DopplerBinWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::IndexWidth;
  import mrs_pkg::JobDoppler;
  import mrs_pkg::sample_t;

  localparam int unsigned BeatElements = 8;
  localparam int unsigned PositionWidth = $clog2(BeatElements);
  localparam logic [PositionWidth-1:0] PositionLast = PositionWidth'(BeatElements - 1);
  localparam int unsigned SampleBits = $bits(sample_t);
  localparam int unsigned HeldBits = AxiDataWidth - SampleBits;
  localparam int unsigned ColumnWidth = DopplerBinWidth - PositionWidth;
  // K x L is at most 65,536, so k x L / 8 + d / 8 fits in 13 bits
  localparam int unsigned RowWidth = 13;
  localparam int unsigned BeatNumberWidth = RowWidth + ChannelWidth;
  localparam int unsigned BeatBytesLog = 5;
  localparam int unsigned EntryWidth = FrameIdWidth + AxiAddrWidth + AxiDataWidth;
  localparam int unsigned ShiftWidth = 3;

  logic doppler_fire;
  logic [PositionWidth-1:0] position_q;
  logic beat_first;
  logic beat_last;
  logic [HeldBits-1:0] held_q;
  logic push_ready;
  logic push_valid;
  logic [EntryWidth-1:0] push_entry;
  logic [EntryWidth-1:0] pop_entry;

  // The checker reads the queue level and the address stages, the tile packer
  // reads the other tag fields
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(BeatDepth+1)-1:0] beat_level;
  logic address_busy;
  mrs_pkg::xform_tag_t unused_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  logic valid_s1;
  logic [IndexWidth-1:0] index_s1;
  logic [ColumnWidth-1:0] column_s1;
  logic [ChannelWidth-1:0] channel_s1;
  logic [FrameIdWidth-1:0] slot_s1;
  logic [ShiftWidth-1:0] column_shift_s1;
  logic valid_s2;
  logic [RowWidth-1:0] row_s2;
  logic [ChannelWidth-1:0] channel_s2;
  logic [FrameIdWidth-1:0] slot_s2;
  logic address_pending;
  logic [AxiAddrWidth-1:0] addr_q;
  logic [FrameIdWidth-1:0] slot_q;

  assign unused_tag = route_cw_tag;

  // Count the elements of the open beat
  assign doppler_fire = route_cw_fire && (route_cw_tag.job == JobDoppler);
  assign beat_first = (position_q == '0);
  assign beat_last = (position_q == PositionLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (doppler_fire) begin
      position_q <= position_q + 1'b1;
    end
  end

  // Hold the last element only while the beat queue is full
  assign beat_route_ready = live && (!beat_last || push_ready);

  // Shift the first seven elements in, element 0 ends at the bottom
  always_ff @(posedge clk) begin
    if (doppler_fire) begin
      held_q <= {route_cw_sample, held_q[HeldBits-1:SampleBits]};
    end
  end

  // Announce a new beat for the pending count
  assign beat_track_start = doppler_fire && beat_first;
  assign beat_track_slot  = route_cw_tag.frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= beat_track_start;
      valid_s2 <= valid_s1;
    end
  end

  // Take the range bin, channel and beat column of the first element
  always_ff @(posedge clk) begin
    if (beat_track_start) begin
      index_s1 <= route_cw_tag.index;
      column_s1 <= route_cw_tag.bin[DopplerBinWidth-1:PositionWidth];
      channel_s1 <= route_cw_tag.channel;
      slot_s1 <= route_cw_tag.frame;
    end
  end

  // Place the column after the range bin, L / 8 columns per bin
  assign column_shift_s1 = ShiftWidth'(seq_frames[slot_s1].log_loops - 4'(PositionWidth));

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      row_s2 <= (RowWidth'(index_s1) << column_shift_s1) | RowWidth'(column_s1);
      channel_s2 <= channel_s1;
      slot_s2 <= slot_s1;
    end
  end

  // Beat number (row x channel count) + channel
  mrs_cube_writer_address #(
      .FactorWidth (RowWidth),
      .NumberWidth (BeatNumberWidth),
      .ShiftWidth  (1),
      .UnitBytesLog(BeatBytesLog)
  ) u_address (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2),
      .in_factor(row_s2),
      .in_scale (seq_frames[slot_s2].channel_count),
      .in_shift (1'b0),
      .in_offset(BeatNumberWidth'(channel_s2)),
      .in_base  (seq_frames[slot_s2].doppler_cube_base),
      .in_slot  (slot_s2),
      .out_busy (address_pending),
      .out_addr (addr_q),
      .out_slot (slot_q)
  );

  // Queue the finished beat, the address settled before its last element
  assign address_busy = valid_s1 || valid_s2 || address_pending;
  assign push_valid   = doppler_fire && beat_last;
  assign push_entry   = {slot_q, addr_q, route_cw_sample, held_q};

  mrs_fifo #(
      .Width(EntryWidth),
      .Depth(BeatDepth)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_entry),
      .out_valid(beat_issue_valid),
      .out_ready(beat_issue_ready),
      .out_data (pop_entry),
      .level    (beat_level)
  );

  assign {beat_issue_slot, beat_issue_addr, beat_issue_data} = pop_entry;

endmodule
