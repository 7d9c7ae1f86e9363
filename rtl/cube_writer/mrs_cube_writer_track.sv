// Cube writer response tracking

// Every burst gets a sequence number when it is issued. Its frame slot and
// kind stay in flops because every response needs them, and its address goes
// to a RAM that is read only for a failing response. The issue holds off for
// one cycle when the RAM is being read, so the port never sees a read and a
// write together.
module mrs_cube_writer_track #(
    parameter int unsigned NumSources = 2
) (
    input logic clk,
    input logic rst_n,
    input logic live,
    input logic [NumSources-1:0] source_track_start,
    input logic [NumSources-1:0][mrs_pkg::FrameIdWidth-1:0] source_track_slot,
    input logic record_track_start,
    input logic [mrs_pkg::FrameIdWidth-1:0] record_track_slot,
    input logic issue_track_push,
    input logic [mrs_pkg::AxiAddrWidth-1:0] issue_track_addr,
    input logic [mrs_pkg::FrameIdWidth-1:0] issue_track_slot,
    input logic issue_track_record,
    input logic issue_track_header,
    output logic track_issue_ready,
    output logic track_issue_hold,
    input logic [mrs_pkg::AxiIdWidth-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready,
    output logic [mrs_pkg::NumFrameSlots-1:0] cw_seq_pending,
    output logic [mrs_pkg::NumFrameSlots-1:0] track_list_idle,
    output logic cw_seq_header_done,
    output logic [mrs_pkg::FrameIdWidth-1:0] cw_seq_header_done_frame,
    output logic cw_seq_error_valid,
    output logic [mrs_pkg::FrameIdWidth-1:0] cw_seq_error_frame,
    output mrs_pkg::host_event_t cw_host_event
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::MaxWriteBursts;
  import mrs_pkg::NumFrameSlots;

  localparam int unsigned SeqWidth = $clog2(MaxWriteBursts);
  localparam int unsigned LevelWidth = $clog2(MaxWriteBursts + 1);
  localparam int unsigned CountWidth = $clog2(MaxWriteBursts + 1) + 1;
  localparam int unsigned IncWidth = $clog2(NumSources + 1);
  localparam logic [1:0] RespOkay = 2'b00;

  logic response_s1;
  logic error_s1;
  logic [FrameIdWidth-1:0] slot_s1;
  logic record_s1;
  logic header_s1;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic slot_valid_s1;
  logic [LevelWidth-1:0] slot_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SeqWidth-1:0] issue_seq_q;
  logic [SeqWidth-1:0] response_seq_q;
  logic ram_read_s1;
  logic [AxiAddrWidth-1:0] ram_rdata_s2;
  logic response_s2;
  logic error_s2;
  logic [FrameIdWidth-1:0] slot_s2;
  logic record_s2;
  logic header_s2;
  logic header_done_q;
  logic [FrameIdWidth-1:0] header_done_slot_q;
  logic [NumFrameSlots-1:0][CountWidth-1:0] record_count_q;
  logic [NumFrameSlots-1:0] list_idle_q;
  logic error_q;
  logic [FrameIdWidth-1:0] error_slot_q;
  logic [AxiAddrWidth-1:0] error_addr_q;
  logic [NumFrameSlots-1:0][CountWidth-1:0] count_q;

  // The ID is always 0, so responses come back in issue order
  /* verilator lint_off UNUSEDSIGNAL */
  logic [mrs_pkg::AxiIdWidth-1:0] unused_bid;
  assign unused_bid = axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the response channel
  assign axi_bready = live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_s1 <= 1'b0;
      error_s1 <= 1'b0;
    end else begin
      response_s1 <= axi_bvalid && axi_bready;
      error_s1 <= axi_bvalid && axi_bready && (axi_bresp != RespOkay);
    end
  end

  // Keep the frame slot and kind of every burst in issue order
  mrs_fifo #(
      .Width(FrameIdWidth + 2),
      .Depth(MaxWriteBursts)
  ) u_slots (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_track_push),
      .in_ready (track_issue_ready),
      .in_data  ({issue_track_header, issue_track_record, issue_track_slot}),
      .out_valid(slot_valid_s1),
      .out_ready(response_s1),
      .out_data ({header_s1, record_s1, slot_s1}),
      .level    (slot_level)
  );

  // Number the bursts for the address RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_seq_q <= '0;
      response_seq_q <= '0;
    end else begin
      if (issue_track_push) begin
        issue_seq_q <= issue_seq_q + 1'b1;
      end
      if (response_s1) begin
        response_seq_q <= response_seq_q + 1'b1;
      end
    end
  end

  // Store every address and read back the failing ones
  assign ram_read_s1 = error_s1;
  assign track_issue_hold = ram_read_s1;

  mrs_ram_sp #(
      .Depth(MaxWriteBursts),
      .Width(AxiAddrWidth)
  ) u_addresses (
      .clk  (clk),
      .en   (issue_track_push || ram_read_s1),
      .we   (issue_track_push),
      .addr (issue_track_push ? issue_seq_q : response_seq_q),
      .wdata(issue_track_addr),
      .rdata(ram_rdata_s2)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_s2 <= 1'b0;
      error_s2 <= 1'b0;
    end else begin
      response_s2 <= response_s1;
      error_s2 <= error_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (response_s1) begin
      slot_s2   <= slot_s1;
      record_s2 <= record_s1;
      header_s2 <= header_s1;
    end
  end

  // Report a failing burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= 1'b0;
      error_slot_q <= '0;
      error_addr_q <= '0;
    end else begin
      error_q <= error_s2;
      if (error_s2) begin
        error_slot_q <= slot_s2;
        error_addr_q <= ram_rdata_s2;
      end
    end
  end

  assign cw_seq_error_valid = error_q;
  assign cw_seq_error_frame = error_slot_q;

  always_comb begin
    cw_host_event = '0;
    cw_host_event.axi_write_error = error_q;
    cw_host_event.axi_write_error_addr = error_addr_q;
  end

  // Report the header's response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_done_q <= 1'b0;
      header_done_slot_q <= '0;
    end else begin
      header_done_q <= response_s2 && header_s2;
      if (response_s2 && header_s2) begin
        header_done_slot_q <= slot_s2;
      end
    end
  end

  assign cw_seq_header_done = header_done_q;
  assign cw_seq_header_done_frame = header_done_slot_q;

  // Count the writes of each slot from the first element or request to response
  for (genvar slot = 0; slot < NumFrameSlots; slot++) begin : g_slot
    logic [IncWidth-1:0] started;
    logic finished;
    logic record_started;
    logic record_finished;

    always_comb begin
      started = '0;
      for (int unsigned source = 0; source < NumSources; source++) begin
        if (source_track_start[source] && (source_track_slot[source] == FrameIdWidth'(slot))) begin
          started = started + 1'b1;
        end
      end
    end

    assign finished = response_s2 && (slot_s2 == FrameIdWidth'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[slot] <= '0;
      end else if ((started != '0) || finished) begin
        count_q[slot] <= count_q[slot] + CountWidth'(started) - CountWidth'(finished);
      end
    end

    assign cw_seq_pending[slot] = (count_q[slot] != '0);

    // Count the records of the slot from request to response
    assign record_started = record_track_start && (record_track_slot == FrameIdWidth'(slot));
    assign record_finished = response_s2 && record_s2 && (slot_s2 == FrameIdWidth'(slot));

    // Keep the idle flag in a flop, it feeds the header's request
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        record_count_q[slot] <= '0;
        list_idle_q[slot] <= 1'b1;
      end else if (record_started != record_finished) begin
        record_count_q[slot] <= record_started ? record_count_q[slot] + 1'b1 :
            record_count_q[slot] - 1'b1;
        list_idle_q[slot] <= !record_started && (record_count_q[slot] == CountWidth'(1));
      end
    end

    assign track_list_idle[slot] = list_idle_q[slot];
  end

endmodule
