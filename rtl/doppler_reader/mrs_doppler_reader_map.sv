// Doppler reader chirp map

// Each word holds 64 loops of one TX slot of one frame slot. A word counts as
// zero until its first write after the slot was opened, so opening a slot
// clears it in one cycle.
module mrs_doppler_reader_map #(
    parameter  int unsigned MapGroupWidth = 3,
    parameter  int unsigned MapBitWidth   = 6,
    localparam int unsigned MapWordWidth  = 1 << MapBitWidth
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             seq_dr_open,
    input  logic [mrs_pkg::FrameIdWidth-1:0] seq_dr_open_frame,
    input  logic                             ing_dr_chirp_stored,
    input  logic [mrs_pkg::FrameIdWidth-1:0] ing_dr_chirp_frame,
    input  logic [   mrs_pkg::LoopWidth-1:0] ing_dr_chirp_loop,
    input  logic [ mrs_pkg::TxSlotWidth-1:0] ing_dr_chirp_tx,
    input  logic                             fill_map_lookup,
    input  logic [mrs_pkg::FrameIdWidth-1:0] reader_map_frame,
    input  logic [ mrs_pkg::TxSlotWidth-1:0] fill_map_tx,
    input  logic [        MapGroupWidth-1:0] fill_map_group,
    output logic [         MapWordWidth-1:0] map_fill_word,
    output logic                             map_reader_busy
);

  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::MaxTxSlots;
  import mrs_pkg::NumFrameSlots;
  import mrs_pkg::TxSlotWidth;

  localparam int unsigned NumGroups = 1 << MapGroupWidth;
  localparam int unsigned MapAddrWidth = FrameIdWidth + TxSlotWidth + MapGroupWidth;
  localparam int unsigned MapDepth = NumFrameSlots << (TxSlotWidth + MapGroupWidth);

  typedef enum logic [1:0] {
    SetIdle  = 2'd0,
    SetRead  = 2'd1,
    SetMerge = 2'd2,
    SetWrite = 2'd3
  } set_state_t;

  logic [NumFrameSlots-1:0][MaxTxSlots-1:0][NumGroups-1:0] written_q;
  set_state_t set_state_q;
  logic [FrameIdWidth-1:0] set_frame_q;
  logic [TxSlotWidth-1:0] set_tx_q;
  logic [MapGroupWidth-1:0] set_group_q;
  logic [MapBitWidth-1:0] set_bit_q;
  logic [MapWordWidth-1:0] set_word_q;
  logic set_read;
  logic set_write;
  logic lookup_written_s1;
  logic [MapAddrWidth-1:0] ram_addr;
  logic [MapWordWidth-1:0] ram_rdata;

  // Let lookups take the port, a set waits for a free cycle
  assign set_read  = (set_state_q == SetRead) && !fill_map_lookup;
  assign set_write = (set_state_q == SetWrite) && !fill_map_lookup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_state_q <= SetIdle;
    end else begin
      unique case (set_state_q)
        SetIdle: begin
          if (ing_dr_chirp_stored) begin
            set_state_q <= SetRead;
          end
        end
        SetRead: begin
          if (set_read) begin
            set_state_q <= SetMerge;
          end
        end
        SetMerge: begin
          set_state_q <= SetWrite;
        end
        SetWrite: begin
          if (set_write) begin
            set_state_q <= SetIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (set_state_q == SetIdle && ing_dr_chirp_stored) begin
      set_frame_q <= ing_dr_chirp_frame;
      set_tx_q    <= ing_dr_chirp_tx;
      set_group_q <= MapGroupWidth'(ing_dr_chirp_loop >> MapBitWidth);
      set_bit_q   <= ing_dr_chirp_loop[MapBitWidth-1:0];
    end
  end

  // Merge the chirp bit into the word just read
  always_ff @(posedge clk) begin
    if (set_state_q == SetMerge) begin
      set_word_q <= (written_q[set_frame_q][set_tx_q][set_group_q] ? ram_rdata : '0) |
          (MapWordWidth'(1) << set_bit_q);
    end
  end

  // Clear a slot on open, mark a word on its write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (set_write) begin
        written_q[set_frame_q][set_tx_q][set_group_q] <= 1'b1;
      end
      if (seq_dr_open) begin
        written_q[seq_dr_open_frame] <= '0;
      end
    end
  end

  assign ram_addr = fill_map_lookup ? {reader_map_frame, fill_map_tx, fill_map_group} :
      {set_frame_q, set_tx_q, set_group_q};

  mrs_ram_sp #(
      .Depth(MapDepth),
      .Width(MapWordWidth)
  ) u_map (
      .clk  (clk),
      .en   (fill_map_lookup || set_read || set_write),
      .we   (set_write),
      .addr (ram_addr),
      .wdata(set_word_q),
      .rdata(ram_rdata)
  );

  // Answer a lookup one cycle later
  always_ff @(posedge clk) begin
    if (fill_map_lookup) begin
      lookup_written_s1 <= written_q[reader_map_frame][fill_map_tx][fill_map_group];
    end
  end

  assign map_fill_word   = lookup_written_s1 ? ram_rdata : '0;
  assign map_reader_busy = (set_state_q != SetIdle);

endmodule
