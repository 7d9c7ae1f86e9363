// Doppler reader fill from the R channel

// Doppler beats come back in issue order because every burst has ID 0, so
// the beat count alone gives the loop, half and block of every beat.
module mrs_doppler_reader_fill #(
    parameter int unsigned BankDepth = 512,
    parameter int unsigned GroupBanks = 4,
    parameter int unsigned WordWidth = 64,
    parameter int unsigned BeatWidth = 10,
    parameter int unsigned BlockCountWidth = 8,
    parameter int unsigned MapGroupWidth = 3,
    parameter int unsigned MapBitWidth = 6,
    localparam int unsigned BankAddrWidth = $clog2(BankDepth),
    localparam int unsigned NumLanes = 2,
    localparam int unsigned MapWordWidth = 1 << MapBitWidth
) (
    input logic clk,
    input logic rst_n,
    input logic reader_fill_start,
    input logic reader_fill_write_slot,
    input logic [BeatWidth-1:0] reader_fill_beat_last,
    input logic [BankAddrWidth-1:0] reader_fill_block_words,
    input logic [mrs_pkg::ChannelWidth-1:0] reader_fill_channel_last,
    input logic [4:0] reader_fill_rx_last,
    input logic return_fill_beat,
    input logic [mrs_pkg::AxiDataWidth-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    output logic fill_map_lookup,
    output logic [mrs_pkg::TxSlotWidth-1:0] fill_map_tx,
    output logic [MapGroupWidth-1:0] fill_map_group,
    input logic [MapWordWidth-1:0] map_fill_word,
    output logic [BlockCountWidth-1:0] fill_lane_blocks_written,
    output logic [NumLanes-1:0][1:0] fill_lane_write_valid,
    output logic [NumLanes-1:0][1:0][BankAddrWidth-1:0] fill_lane_write_addr,
    output logic [NumLanes-1:0][1:0][GroupBanks-1:0][WordWidth-1:0] fill_lane_write_data,
    output logic fill_reader_idle
);

  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::ChannelWidth;
  import mrs_pkg::LoopWidth;
  import mrs_pkg::TxSlotWidth;

  localparam int unsigned NumHalves = 2;
  localparam int unsigned ElementWidth = WordWidth / 2;
  localparam int unsigned BeatElements = AxiDataWidth / ElementWidth;
  localparam logic [1:0] RespOkay = 2'b00;

  // Beat position
  logic beat_fire;
  logic [BeatWidth-1:0] beat_q;
  logic [BankAddrWidth-1:0] block_base_q;
  logic [4:0] rx_q;
  logic [TxSlotWidth-1:0] tx_q;
  logic [ChannelWidth-1:0] channel_q;
  logic block_end;
  logic [LoopWidth-1:0] beat_loop;

  // Beat stages
  logic valid_s1;
  logic [AxiDataWidth-1:0] data_s1;
  logic error_s1;
  logic [LoopWidth-1:0] loop_s1;
  logic half_s1;
  logic block_end_s1;
  logic [BankAddrWidth-1:0] block_base_s1;
  logic [TxSlotWidth-1:0] tx_s1;
  logic valid_s2;
  logic [AxiDataWidth-1:0] data_s2;
  logic error_s2;
  logic [LoopWidth-1:0] loop_s2;
  logic half_s2;
  logic block_end_s2;
  logic [BankAddrWidth-1:0] block_base_s2;
  logic lookup_s2;
  logic [MapWordWidth-1:0] mask_q;
  logic [MapWordWidth-1:0] mask_s2;
  logic keep_s2;
  logic valid_s3;
  logic [AxiDataWidth-1:0] data_s3;
  logic keep_s3;
  logic odd_s3;
  logic half_s3;
  logic block_end_s3;
  logic [BankAddrWidth-1:0] pair_addr_s3;
  logic [AxiDataWidth-1:0] masked_s3;

  // Loop pair assembly
  logic [NumHalves-1:0][AxiDataWidth-1:0] even_q;
  logic [NumHalves-1:0] group_valid_q;
  logic group_block_end_q;
  logic [NumHalves-1:0][BankAddrWidth-1:0] group_addr_q;
  logic [NumHalves-1:0][BeatElements-1:0][WordWidth-1:0] group_data_q;
  logic [NumHalves-1:0] group_write;
  logic [BlockCountWidth-1:0] blocks_written_q;

  assign beat_fire = return_fill_beat;
  assign block_end = (beat_q == reader_fill_beat_last);
  assign beat_loop = LoopWidth'(beat_q >> 1);

  // Step the beat, block and channel counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      block_base_q <= '0;
      rx_q         <= '0;
      tx_q         <= '0;
      channel_q    <= '0;
    end else if (reader_fill_start) begin
      beat_q       <= '0;
      block_base_q <= '0;
      rx_q         <= '0;
      tx_q         <= '0;
      channel_q    <= '0;
    end else if (beat_fire) begin
      beat_q <= block_end ? '0 : beat_q + 1'b1;
      if (block_end) begin
        block_base_q <= block_base_q + reader_fill_block_words;
        if (channel_q == reader_fill_channel_last) begin
          channel_q <= '0;
          rx_q <= '0;
          tx_q <= '0;
        end else begin
          channel_q <= channel_q + 1'b1;
          if (rx_q == reader_fill_rx_last) begin
            rx_q <= '0;
            tx_q <= tx_q + 1'b1;
          end else begin
            rx_q <= rx_q + 1'b1;
          end
        end
      end
    end
  end

  // Register the beat with its position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= beat_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      data_s1 <= axi_rdata;
      error_s1 <= (axi_rresp != RespOkay);
      loop_s1 <= beat_loop;
      half_s1 <= beat_q[0];
      block_end_s1 <= block_end;
      block_base_s1 <= block_base_q;
      tx_s1 <= tx_q;
    end
  end

  // Look up the chirp map at the first beat of every 64 loops
  assign fill_map_lookup = valid_s1 && !half_s1 && (loop_s1[MapBitWidth-1:0] == '0);
  assign fill_map_tx = tx_s1;
  assign fill_map_group = MapGroupWidth'(loop_s1 >> MapBitWidth);

  // Zero the beat when its chirp is missing or its response failed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      data_s2 <= data_s1;
      error_s2 <= error_s1;
      loop_s2 <= loop_s1;
      half_s2 <= half_s1;
      block_end_s2 <= block_end_s1;
      block_base_s2 <= block_base_s1;
      lookup_s2 <= fill_map_lookup;
    end
  end

  assign mask_s2 = lookup_s2 ? map_fill_word : mask_q;
  assign keep_s2 = mask_s2[loop_s2[MapBitWidth-1:0]] && !error_s2;

  always_ff @(posedge clk) begin
    if (valid_s2 && lookup_s2) begin
      mask_q <= map_fill_word;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      data_s3 <= data_s2;
      keep_s3 <= keep_s2;
      odd_s3 <= loop_s2[0];
      half_s3 <= half_s2;
      block_end_s3 <= block_end_s2;
      pair_addr_s3 <= block_base_s2 + BankAddrWidth'(loop_s2[LoopWidth-1:1]);
    end
  end

  assign masked_s3 = keep_s3 ? data_s3 : '0;

  // Hold the even loop and pair it with the odd loop of the same half
  always_ff @(posedge clk) begin
    if (valid_s3 && !odd_s3) begin
      even_q[half_s3] <= masked_s3;
    end
  end

  assign group_write = reader_fill_write_slot ? group_valid_q : '0;

  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    logic group_load;

    assign group_load = valid_s3 && odd_s3 && (half_s3 == 1'(half));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_valid_q[half] <= 1'b0;
      end else if (group_load) begin
        group_valid_q[half] <= 1'b1;
      end else if (group_write[half]) begin
        group_valid_q[half] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (group_load) begin
        group_addr_q[half] <= pair_addr_s3;
        for (int unsigned element = 0; element < BeatElements; element++) begin
          group_data_q[half][element] <= {
            masked_s3[element*ElementWidth+:ElementWidth],
            even_q[half][element*ElementWidth+:ElementWidth]
          };
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && odd_s3 && half_s3) begin
      group_block_end_q <= block_end_s3;
    end
  end

  // Count the blocks whose last pair is in the banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_written_q <= '0;
    end else if (reader_fill_start) begin
      blocks_written_q <= '0;
    end else if (group_write[1] && group_block_end_q) begin
      blocks_written_q <= blocks_written_q + 1'b1;
    end
  end

  assign fill_lane_blocks_written = blocks_written_q;
  assign fill_reader_idle = !valid_s1 && !valid_s2 && !valid_s3 && (group_valid_q == '0);

  // Send even bins to lane 0 and odd bins to lane 1
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    for (genvar half = 0; half < NumHalves; half++) begin : g_group
      assign fill_lane_write_valid[lane][half] = group_write[half];
      assign fill_lane_write_addr[lane][half]  = group_addr_q[half];
      for (genvar member = 0; member < GroupBanks; member++) begin : g_member
        assign fill_lane_write_data[lane][half][member] = group_data_q[half][2*member+lane];
      end
    end
  end

endmodule
