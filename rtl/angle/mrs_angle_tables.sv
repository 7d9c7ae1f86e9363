// Angle tables of one pass

module mrs_angle_tables
  import mrs_pkg::*;
(
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  logic                                                           pass_start,
    input  logic       [                       1:0]                        pass_calibration_bank,
    input  logic       [                       1:0]                        pass_array_map_bank,
    input  size_code_t                                                     pass_log_azimuth,
    input  logic       [          ChannelWidth-1:0]                        pass_channels,
    output logic                                                           ang_host_table_valid,
    output logic                                                           ang_host_table_map,
    output logic       [                       1:0]                        ang_host_table_bank,
    output logic       [          ChannelWidth-1:0]                        ang_host_table_channel,
    input  logic       [          ApbDataWidth-1:0]                        host_ang_calibration,
    input  logic       [          ApbDataWidth-1:0]                        host_ang_array_map,
    output logic                                                           calibration_write,
    output logic       [          ChannelWidth-1:0]                        calibration_channel,
    output sample_t                                                        calibration_value,
    output logic                                                           grid_write,
    output logic       [      ReorderAddrWidth-2:0]                        grid_addr,
    output logic       [            ChannelWidth:0]                        grid_data,
    output logic       [(1<<ElevationRowWidth)-1:0]                        rows_populated,
    output logic       [       ElevationRowWidth:0]                        rows_count,
    output logic       [     ElevationRowWidth-1:0]                        rows_first,
    output logic       [     ElevationRowWidth-1:0]                        rows_last,
    output logic       [(1<<ElevationRowWidth)-1:0][ElevationRowWidth-1:0] rows_rank,
    output logic       [(1<<ElevationRowWidth)-1:0][ElevationRowWidth-1:0] rows_number,
    output logic                                                           tables_ready
);

  localparam int unsigned NumRows = 1 << ElevationRowWidth;
  localparam int unsigned GridAddrWidth = ReorderAddrWidth - 1;
  localparam int unsigned MapEntryWidth = 1 + ElevationRowWidth + AzimuthPosWidth;
  localparam int unsigned MapEnableBit = 31;
  localparam int unsigned MapRowLow = 8;
  localparam logic [ChannelWidth-1:0] ChannelLast = ChannelWidth'(MaxChannels - 1);

  typedef enum logic [2:0] {
    BuildIdle = 3'd0,
    BuildCalibration = 3'd1,
    BuildMap = 3'd2,
    BuildRank = 3'd3,
    BuildClear = 3'd4,
    BuildPlace = 3'd5,
    BuildReady = 3'd6
  } build_state_t;

  // Array-map entry as kept here
  typedef struct packed {
    logic enable;
    logic [ElevationRowWidth-1:0] row;
    logic [AzimuthPosWidth-1:0] position;
  } map_entry_t;

  build_state_t state_q;
  logic [ChannelWidth-1:0] channel_q;
  logic issued_q;
  logic [ElevationRowWidth:0] rank_q;
  logic [GridAddrWidth:0] clear_q;
  logic [GridAddrWidth:0] grid_size;
  logic read_s1;
  logic read_s2;
  logic map_s1;
  logic map_s2;
  logic [ChannelWidth-1:0] channel_s1;
  logic [ChannelWidth-1:0] channel_s2;
  logic last_s1;
  logic last_s2;
  map_entry_t host_entry;
  logic map_write;
  logic map_read;
  logic [ChannelWidth-1:0] map_addr;
  map_entry_t map_rdata;
  logic place_s1;
  logic place_last_s1;
  logic [ChannelWidth-1:0] place_channel_s1;
  logic [AzimuthPosWidth:0] azimuth_size;

  assign azimuth_size = (AzimuthPosWidth + 1)'(1) << pass_log_azimuth;
  assign grid_size = (GridAddrWidth + 1)'(rows_count) << pass_log_azimuth;

  // Step through the build
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BuildIdle;
      issued_q <= 1'b0;
      channel_q <= '0;
      rank_q <= '0;
      clear_q <= '0;
    end else if (pass_start) begin
      state_q <= BuildCalibration;
      issued_q <= 1'b0;
      channel_q <= '0;
      rank_q <= '0;
      clear_q <= '0;
    end else begin
      case (state_q)
        BuildCalibration: begin
          channel_q <= (channel_q == ChannelLast) ? '0 : channel_q + 1'b1;
          if (channel_q == ChannelLast) begin
            state_q <= BuildMap;
          end
        end
        BuildMap: begin
          if (!issued_q) begin
            channel_q <= channel_q + 1'b1;
            issued_q  <= channel_q == ChannelLast;
          end
          if (read_s2 && map_s2 && last_s2) begin
            state_q  <= BuildRank;
            issued_q <= 1'b0;
          end
        end
        BuildRank: begin
          rank_q <= rank_q + 1'b1;
          if (rank_q == (ElevationRowWidth + 1)'(NumRows - 1)) begin
            state_q <= BuildClear;
          end
        end
        BuildClear: begin
          clear_q <= clear_q + 1'b1;
          if (clear_q + 1'b1 >= grid_size) begin
            state_q   <= BuildPlace;
            channel_q <= '0;
          end
        end
        BuildPlace: begin
          if (!issued_q) begin
            channel_q <= channel_q + 1'b1;
            issued_q  <= channel_q == ChannelLast;
          end
          if (place_s1 && place_last_s1) begin
            state_q <= BuildReady;
          end
        end
        default: ;
      endcase
    end
  end


  // Read the host banks, calibration first and then the array map
  assign ang_host_table_valid = state_q == BuildCalibration || (state_q == BuildMap && !issued_q);
  assign ang_host_table_map = state_q == BuildMap;
  assign ang_host_table_bank = (state_q == BuildCalibration) ? pass_calibration_bank :
      pass_array_map_bank;
  assign ang_host_table_channel = channel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_s2 <= 1'b0;
    end else begin
      read_s1 <= ang_host_table_valid;
      read_s2 <= read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ang_host_table_valid) begin
      map_s1 <= state_q == BuildMap;
      channel_s1 <= channel_q;
      last_s1 <= channel_q == ChannelLast;
    end
    if (read_s1) begin
      map_s2 <= map_s1;
      channel_s2 <= channel_s1;
      last_s2 <= last_s1;
    end
  end

  // Copy the calibration
  assign calibration_write = read_s2 && !map_s2;
  assign calibration_channel = channel_s2;
  assign calibration_value = host_ang_calibration;

  // Copy the array map and collect the populated rows
  assign host_entry = '{
          enable: host_ang_array_map[MapEnableBit],
          row: host_ang_array_map[MapRowLow+:ElevationRowWidth],
          position: host_ang_array_map[AzimuthPosWidth-1:0]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_populated <= '0;
    end else if (pass_start) begin
      rows_populated <= '0;
    end else if (read_s2 && map_s2 && host_entry.enable) begin
      rows_populated[host_entry.row] <= 1'b1;
    end
  end

  assign map_write = read_s2 && map_s2;
  assign map_read  = state_q == BuildPlace && !issued_q;
  assign map_addr  = map_write ? channel_s2 : channel_q;

  mrs_ram_sp #(
      .Depth(MaxChannels),
      .Width(MapEntryWidth)
  ) u_map (
      .clk  (clk),
      .en   (map_write || map_read),
      .we   (map_write),
      .addr (map_addr),
      .wdata(host_entry),
      .rdata(map_rdata)
  );

  // Rank the rows in increasing order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_count <= '0;
      rows_first <= '0;
      rows_last  <= '0;
    end else if (pass_start) begin
      rows_count <= '0;
      rows_first <= '0;
      rows_last  <= '0;
    end else if (state_q == BuildRank && rows_populated[rank_q[ElevationRowWidth-1:0]]) begin
      rows_count <= rows_count + 1'b1;
      rows_last  <= rank_q[ElevationRowWidth-1:0];
      if (rows_count == '0) begin
        rows_first <= rank_q[ElevationRowWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == BuildRank) begin
      rows_rank[rank_q[ElevationRowWidth-1:0]] <= rows_count[ElevationRowWidth-1:0];
      if (rows_populated[rank_q[ElevationRowWidth-1:0]]) begin
        rows_number[rows_count[ElevationRowWidth-1:0]] <= rank_q[ElevationRowWidth-1:0];
      end
    end
  end

  // Clear the grid, then place the channels in order, so the highest v wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_s1 <= 1'b0;
    end else begin
      place_s1 <= map_read;
    end
  end

  always_ff @(posedge clk) begin
    if (map_read) begin
      place_channel_s1 <= channel_q;
      place_last_s1 <= channel_q == ChannelLast;
    end
  end

  logic place_write;
  logic [GridAddrWidth-1:0] place_addr;
  logic [ChannelWidth:0] place_data;

  always_comb begin
    place_write = 1'b0;
    place_addr  = clear_q[GridAddrWidth-1:0];
    place_data  = '0;
    if (state_q == BuildClear && grid_size != '0) begin
      place_write = 1'b1;
    end else if (place_s1 && map_rdata.enable && place_channel_s1 < pass_channels &&
                 (AzimuthPosWidth + 1)'(map_rdata.position) < azimuth_size) begin
      place_write = 1'b1;
      place_addr = GridAddrWidth'((GridAddrWidth + 1)'(rows_rank[map_rdata.row]) <<
          pass_log_azimuth) | GridAddrWidth'(map_rdata.position);
      place_data = {1'b1, place_channel_s1};
    end
  end

  // Register the grid write, it leaves the build one cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_write <= 1'b0;
    end else begin
      grid_write <= place_write;
    end
  end

  always_ff @(posedge clk) begin
    if (place_write) begin
      grid_addr <= place_addr;
      grid_data <= place_data;
    end
  end

  assign tables_ready = state_q == BuildReady && !grid_write;

endmodule
