// Doppler reader burst issue

module mrs_doppler_reader_issue #(
    parameter int unsigned BurstWidth = 6,
    parameter int unsigned RowWidth = 8,
    parameter int unsigned BufferBursts = 128,
    parameter int unsigned MaxReadBursts = 32
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    reader_issue_start,
    input  logic                                                    reader_issue_abort,
    input  logic [                       mrs_pkg::FrameIdWidth-1:0] reader_issue_frame,
    input  logic [mrs_pkg::AxiAddrWidth-mrs_pkg::BaseAlignBits-1:0] reader_issue_base,
    input  logic [                                  BurstWidth-1:0] reader_issue_burst_last,
    input  logic [                       mrs_pkg::ChannelWidth-1:0] reader_issue_channel_last,
    input  logic [                                    RowWidth-1:0] reader_issue_row_last,
    input  logic                                                    reader_issue_release,
    input  logic [                                    BurstWidth:0] reader_issue_release_bursts,
    input  logic                                                    gather_issue_valid,
    output logic                                                    issue_gather_take,
    input  logic [                       mrs_pkg::AxiAddrWidth-1:0] gather_issue_addr,
    input  logic [                                             4:0] gather_issue_beats,
    input  logic                                                    gather_issue_last,
    input  logic [                                             2:0] gather_issue_lane,
    input  logic [                       mrs_pkg::FrameIdWidth-1:0] gather_issue_frame,
    input  logic [                     mrs_pkg::GatherTagWidth-1:0] gather_issue_tag,
    input  logic                                                    axi_rvalid,
    input  logic                                                    axi_rready,
    input  logic                                                    axi_rlast,
    input  logic                                                    return_issue_doppler_done,
    output logic                                                    issue_return_push,
    output logic                                                    issue_return_doppler,
    output logic                                                    issue_return_last,
    output logic [                                             2:0] issue_return_lane,
    output logic [                       mrs_pkg::FrameIdWidth-1:0] issue_return_frame,
    output logic [                     mrs_pkg::GatherTagWidth-1:0] issue_return_tag,
    output logic [                       mrs_pkg::AxiAddrWidth-1:0] issue_return_addr,
    output logic [                         mrs_pkg::AxiIdWidth-1:0] axi_arid,
    output logic [                       mrs_pkg::AxiAddrWidth-1:0] axi_araddr,
    output logic [                        mrs_pkg::AxiLenWidth-1:0] axi_arlen,
    output logic [                                             2:0] axi_arsize,
    output logic [                                             1:0] axi_arburst,
    output logic                                                    axi_arlock,
    output logic [                                             3:0] axi_arcache,
    output logic [                                             2:0] axi_arprot,
    output logic [                                             3:0] axi_arqos,
    output logic                                                    axi_arvalid,
    input  logic                                                    axi_arready,
    output logic                                                    issue_reader_idle,
    output logic                                                    issue_reader_doppler_idle
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::AxiLenWidth;
  import mrs_pkg::BaseAlignBits;
  import mrs_pkg::ChannelWidth;

  localparam int unsigned BurstBeats = 16;
  localparam int unsigned BurstAddrLow = 9;
  localparam int unsigned AddrSplit = 32;
  localparam int unsigned LowWidth = AddrSplit - BurstAddrLow;
  localparam int unsigned HighWidth = AxiAddrWidth - AddrSplit;
  localparam int unsigned BaseLowBits = AddrSplit - BaseAlignBits;
  localparam int unsigned OutstandingWidth = $clog2(MaxReadBursts + 1);
  localparam int unsigned ReservedWidth = $clog2(BufferBursts + 1);
  localparam logic [AxiLenWidth-1:0] BurstLen = AxiLenWidth'(BurstBeats - 1);
  localparam logic [2:0] BeatSize32 = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;
  localparam logic [LowWidth-1:0] LowCarryNext = {{(LowWidth - 1) {1'b1}}, 1'b0};

  logic issuing_q;
  logic [BurstWidth-1:0] burst_q;
  logic [ChannelWidth-1:0] channel_q;
  logic [RowWidth-1:0] row_q;
  logic [HighWidth-1:0] addr_high_q;
  logic [LowWidth-1:0] addr_low_q;
  logic addr_carry_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic [OutstandingWidth-1:0] doppler_outstanding_q;
  logic [ReservedWidth-1:0] reserved_q;
  logic gather_turn_q;
  logic ar_valid_q;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic ar_doppler_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AxiAddrWidth-1:0] ar_addr_q;
  logic [AxiLenWidth-1:0] ar_len_q;
  logic ar_free;
  logic room;
  logic doppler_want;
  logic issue;
  logic ar_issue;
  logic burst_end;
  logic pass_end;
  logic burst_done;

  // Issue while a burst is free, a Doppler burst also needs unreserved buffer space
  assign ar_free = !ar_valid_q || axi_arready;
  assign room = ar_free && (outstanding_q != OutstandingWidth'(MaxReadBursts));
  assign doppler_want = issuing_q && !reader_issue_abort &&
      (reserved_q != ReservedWidth'(BufferBursts));

  // Alternate when both kinds wait, so neither starves the other
  assign issue = room && doppler_want && !(gather_issue_valid && gather_turn_q);
  assign issue_gather_take = room && gather_issue_valid && !issue;
  assign ar_issue = issue || issue_gather_take;

  assign burst_end = (burst_q == reader_issue_burst_last);
  assign pass_end = burst_end && (channel_q == reader_issue_channel_last) &&
      (row_q == reader_issue_row_last);
  assign burst_done = axi_rvalid && axi_rready && axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_turn_q <= 1'b0;
    end else if (ar_issue) begin
      gather_turn_q <= issue;
    end
  end

  // Walk the bursts of each block, channel by channel, then block by block
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      burst_q   <= '0;
      channel_q <= '0;
      row_q     <= '0;
    end else if (reader_issue_start) begin
      issuing_q <= 1'b1;
      burst_q   <= '0;
      channel_q <= '0;
      row_q     <= '0;
    end else if (reader_issue_abort) begin
      issuing_q <= 1'b0;
    end else if (issue) begin
      burst_q <= burst_end ? '0 : burst_q + 1'b1;
      if (burst_end) begin
        if (channel_q == reader_issue_channel_last) begin
          channel_q <= '0;
          row_q <= row_q + 1'b1;
        end else begin
          channel_q <= channel_q + 1'b1;
        end
      end
      if (pass_end) begin
        issuing_q <= 1'b0;
      end
    end
  end

  // Step the address by one burst, the high word takes the carry a burst early
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_high_q  <= '0;
      addr_low_q   <= '0;
      addr_carry_q <= 1'b0;
    end else if (reader_issue_start) begin
      addr_high_q  <= reader_issue_base[AxiAddrWidth-BaseAlignBits-1:BaseLowBits];
      addr_low_q   <= {reader_issue_base[BaseLowBits-1:0], (BaseAlignBits - BurstAddrLow)'(0)};
      addr_carry_q <= 1'b0;
    end else if (issue) begin
      addr_low_q   <= addr_low_q + 1'b1;
      addr_high_q  <= addr_high_q + HighWidth'(addr_carry_q);
      addr_carry_q <= (addr_low_q == LowCarryNext);
    end
  end

  // Hold the burst until AR takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q   <= 1'b0;
      ar_doppler_q <= 1'b0;
      ar_addr_q    <= '0;
      ar_len_q     <= '0;
    end else if (ar_free) begin
      ar_valid_q <= ar_issue;
      if (ar_issue) begin
        ar_doppler_q <= issue;
        ar_addr_q    <= issue ? {addr_high_q, addr_low_q, BurstAddrLow'(0)} : gather_issue_addr;
        ar_len_q     <= issue ? BurstLen : AxiLenWidth'(gather_issue_beats - 1'b1);
      end
    end
  end

  // Queue the burst for its data, in issue order
  assign issue_return_push = ar_issue;
  assign issue_return_doppler = issue;
  assign issue_return_last = gather_issue_last;
  assign issue_return_lane = gather_issue_lane;
  assign issue_return_frame = issue ? reader_issue_frame : gather_issue_frame;
  assign issue_return_tag = gather_issue_tag;
  assign issue_return_addr = issue ? {addr_high_q, addr_low_q, BurstAddrLow'(0)} :
      gather_issue_addr;

  // Count bursts in flight and buffer space reserved
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (ar_issue != burst_done) begin
      outstanding_q <= ar_issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doppler_outstanding_q <= '0;
    end else if (issue != return_issue_doppler_done) begin
      doppler_outstanding_q <= issue ? doppler_outstanding_q + 1'b1 : doppler_outstanding_q - 1'b1;
    end
  end

  // An aborted pass leaves space reserved, so a new pass starts from none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (reader_issue_start) begin
      reserved_q <= '0;
    end else if (issue || reader_issue_release) begin
      reserved_q <= reserved_q + ReservedWidth'(issue) -
          (reader_issue_release ? ReservedWidth'(reader_issue_release_bursts) : '0);
    end
  end

  assign issue_reader_idle = !issuing_q && (outstanding_q == '0);
  assign issue_reader_doppler_idle = !issuing_q && (doppler_outstanding_q == '0);

  // Drive the channel, fixed fields read 0 in reset
  assign axi_arid = '0;
  assign axi_araddr = ar_addr_q;
  assign axi_arlen = ar_valid_q ? ar_len_q : '0;
  assign axi_arsize = ar_valid_q ? BeatSize32 : '0;
  assign axi_arburst = ar_valid_q ? BurstIncr : '0;
  assign axi_arlock = 1'b0;
  assign axi_arcache = ar_valid_q ? CacheBufferable : '0;
  assign axi_arprot = '0;
  assign axi_arqos = '0;
  assign axi_arvalid = ar_valid_q;

endmodule
