// Cube writer detection list

// A record enters its data queue when it is taken and its address follows
// three cycles later in a queue of its own. Both queues leave together, and
// the address queue never holds more than the data queue, so it cannot fill.
module mrs_cube_writer_list #(
    parameter int unsigned RecordDepth = 4
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              live,
    input  logic                                              ang_cw_valid,
    output logic                                              ang_cw_ready,
    input  logic                 [ mrs_pkg::AxiDataWidth-1:0] ang_cw_record,
    input  logic                 [ mrs_pkg::FrameIdWidth-1:0] ang_cw_frame,
    input  logic                                              seq_cw_header_valid,
    output logic                                              cw_seq_header_ready,
    input  logic                 [ mrs_pkg::AxiDataWidth-1:0] seq_cw_header,
    input  logic                 [ mrs_pkg::FrameIdWidth-1:0] seq_cw_header_frame,
    input  mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input  logic                 [mrs_pkg::NumFrameSlots-1:0] seq_frame_lists,
    input  logic                 [mrs_pkg::NumFrameSlots-1:0] track_list_idle,
    output logic                                              record_track_start,
    output logic                 [ mrs_pkg::FrameIdWidth-1:0] record_track_slot,
    output logic                                              header_track_start,
    output logic                 [ mrs_pkg::FrameIdWidth-1:0] header_track_slot,
    output logic                                              record_issue_valid,
    input  logic                                              record_issue_ready,
    output logic                 [ mrs_pkg::AxiAddrWidth-1:0] record_issue_addr,
    output logic                 [ mrs_pkg::FrameIdWidth-1:0] record_issue_slot,
    output logic                 [ mrs_pkg::AxiDataWidth-1:0] record_issue_data,
    output logic                                              header_issue_valid,
    input  logic                                              header_issue_ready,
    output logic                 [ mrs_pkg::AxiAddrWidth-1:0] header_issue_addr,
    output logic                 [ mrs_pkg::FrameIdWidth-1:0] header_issue_slot,
    output logic                 [ mrs_pkg::AxiDataWidth-1:0] header_issue_data
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::BaseAlignBits;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::MaxDetections;
  import mrs_pkg::NumFrameSlots;

  localparam int unsigned OffsetWidth = $clog2(MaxDetections + 1);
  localparam logic [OffsetWidth-1:0] FirstRecordOffset = OffsetWidth'(1);
  localparam int unsigned RecordBytesLog = 5;
  localparam int unsigned BaseWidth = AxiAddrWidth - BaseAlignBits;
  localparam int unsigned PageBitsInList = BaseAlignBits - RecordBytesLog;
  localparam int unsigned PageWidth = OffsetWidth - PageBitsInList;
  localparam int unsigned BaseLowWidth = 20;
  localparam int unsigned BaseHighWidth = BaseWidth - BaseLowWidth;
  localparam int unsigned AddressEntryWidth = FrameIdWidth + AxiAddrWidth;
  localparam int unsigned LevelWidth = $clog2(RecordDepth + 1);

  logic record_fire;
  logic data_ready;
  logic address_valid;
  logic record_issue_fire;
  logic [NumFrameSlots-1:0][OffsetWidth-1:0] offset_q;
  logic [NumFrameSlots-1:0][BaseWidth-1:0] list_base;
  logic header_fire;
  logic header_issue_fire;
  logic header_valid_q;
  logic [FrameIdWidth-1:0] header_slot_q;
  logic [BaseWidth-1:0] header_base_q;
  logic [AxiDataWidth-1:0] header_data_q;

  // The checker reads the queue flags, the levels are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic data_valid;
  logic [LevelWidth-1:0] data_level;
  logic [LevelWidth-1:0] address_level;
  logic address_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic valid_s1;
  logic [BaseWidth-1:0] base_s1;
  logic [OffsetWidth-1:0] offset_s1;
  logic [FrameIdWidth-1:0] slot_s1;
  logic valid_s2;
  logic [BaseLowWidth:0] base_low_s2;
  logic [BaseHighWidth-1:0] base_high_s2;
  logic [PageBitsInList-1:0] line_s2;
  logic [FrameIdWidth-1:0] slot_s2;
  logic valid_s3;
  logic [AxiAddrWidth-1:0] addr_s3;
  logic [FrameIdWidth-1:0] slot_s3;

  // Pick the list base of every slot
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_base
    assign list_base[slot] = seq_frame_lists[slot] ? seq_frames[slot].list_base_1 :
        seq_frames[slot].list_base_0;
  end

  // Take a record while its data queue has room
  assign ang_cw_ready = live && data_ready;
  assign record_fire = ang_cw_valid && ang_cw_ready;
  assign record_track_start = record_fire;
  assign record_track_slot = ang_cw_frame;

  // Number the records of each slot, record i sits at line 1 + i
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        offset_q[slot] <= FirstRecordOffset;
      end
    end else begin
      for (int unsigned slot = 0; slot < NumFrameSlots; slot++) begin
        if (header_issue_fire && (header_slot_q == FrameIdWidth'(slot))) begin
          offset_q[slot] <= FirstRecordOffset;
        end else if (record_fire && (ang_cw_frame == FrameIdWidth'(slot))) begin
          offset_q[slot] <= offset_q[slot] + 1'b1;
        end
      end
    end
  end

  mrs_fifo #(
      .Width(AxiDataWidth),
      .Depth(RecordDepth)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (record_fire),
      .in_ready (data_ready),
      .in_data  (ang_cw_record),
      .out_valid(data_valid),
      .out_ready(record_issue_fire),
      .out_data (record_issue_data),
      .level    (data_level)
  );

  // Read the base and the record line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= record_fire;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (record_fire) begin
      base_s1   <= list_base[ang_cw_frame];
      offset_s1 <= offset_q[ang_cw_frame];
      slot_s1   <= ang_cw_frame;
    end
  end

  // Add the page number to the low part of the base
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      base_low_s2 <= (BaseLowWidth + 1)'(base_s1[BaseLowWidth-1:0]) +
          (BaseLowWidth + 1)'(offset_s1[OffsetWidth-1-:PageWidth]);
      base_high_s2 <= base_s1[BaseWidth-1:BaseLowWidth];
      line_s2 <= offset_s1[PageBitsInList-1:0];
      slot_s2 <= slot_s1;
    end
  end

  // Carry into the high part
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      addr_s3 <= {
        base_high_s2 + BaseHighWidth'(base_low_s2[BaseLowWidth]),
        base_low_s2[BaseLowWidth-1:0],
        line_s2,
        RecordBytesLog'(0)
      };
      slot_s3 <= slot_s2;
    end
  end

  mrs_fifo #(
      .Width(AddressEntryWidth),
      .Depth(RecordDepth)
  ) u_addresses (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s3),
      .in_ready (address_ready),
      .in_data  ({slot_s3, addr_s3}),
      .out_valid(address_valid),
      .out_ready(record_issue_fire),
      .out_data ({record_issue_slot, record_issue_addr}),
      .level    (address_level)
  );

  // Offer a record once its address is known
  assign record_issue_valid = address_valid;
  assign record_issue_fire = record_issue_valid && record_issue_ready;

  // Hold the header until every record of its slot has its response
  assign cw_seq_header_ready = live && !header_valid_q;
  assign header_fire = seq_cw_header_valid && cw_seq_header_ready;
  assign header_track_start = header_fire;
  assign header_track_slot = seq_cw_header_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_q <= 1'b0;
    end else if (header_fire || header_issue_fire) begin
      header_valid_q <= header_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (header_fire) begin
      header_slot_q <= seq_cw_header_frame;
      header_base_q <= list_base[seq_cw_header_frame];
      header_data_q <= seq_cw_header;
    end
  end

  assign header_issue_valid = header_valid_q && track_list_idle[header_slot_q];
  assign header_issue_fire  = header_issue_valid && header_issue_ready;
  assign header_issue_addr  = {header_base_q, BaseAlignBits'(0)};
  assign header_issue_slot  = header_slot_q;
  assign header_issue_data  = header_data_q;

endmodule
