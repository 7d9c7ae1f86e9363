// Host table memories and unit read ports

module mrs_host_tables
  import mrs_pkg::*;
#(
    parameter int unsigned TableIndexWidth = 11
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       ing_host_window_valid,
    input  logic                       ing_host_window_bank,
    input  logic [               10:0] ing_host_window_index,
    output logic [WindowCoefWidth-1:0] host_ing_window_coef,
    input  logic                       dr_host_window_valid,
    input  logic [                1:0] dr_host_window_bank,
    input  logic [                7:0] dr_host_window_index,
    output logic [WindowCoefWidth-1:0] host_dr_window_coef,
    input  logic                       ang_host_table_valid,
    input  logic                       ang_host_table_map,
    input  logic [                1:0] ang_host_table_bank,
    input  logic [                7:0] ang_host_table_channel,
    output logic [   ApbDataWidth-1:0] host_ang_calibration,
    output logic [   ApbDataWidth-1:0] host_ang_array_map,
    input  logic                       apb_table_read,
    input  logic                       apb_table_write,
    input  logic [                1:0] apb_table_select,
    input  logic [                1:0] apb_table_bank,
    input  logic [TableIndexWidth-1:0] apb_table_index,
    input  logic [   ApbDataWidth-1:0] apb_table_wdata,
    output logic                       table_apb_read_issued,
    output logic [   ApbDataWidth-1:0] table_apb_rdata
);

  // Table codes, also the order of the windows in the address map
  localparam logic [1:0] TableRangeWindow = 2'd0;
  localparam logic [1:0] TableDopplerWindow = 2'd1;
  localparam logic [1:0] TableCalibration = 2'd2;
  localparam logic [1:0] TableArrayMap = 2'd3;

  // Doppler, calibration and array-map words hold two entries, k or v = 2p
  // low and 2p + 1 high
  localparam int unsigned RangeBanks = 2;
  localparam int unsigned RangeDepth = 2048;
  localparam int unsigned DopplerBanks = 4;
  localparam int unsigned DopplerPairs = 128;
  localparam int unsigned AngleBanks = 4;
  localparam int unsigned AngleDepth = MaxChannels;
  localparam int unsigned AnglePairs = AngleDepth / 2;
  localparam int unsigned RangeAddrWidth = $clog2(RangeDepth);
  localparam int unsigned DopplerPairWidth = $clog2(DopplerPairs);
  localparam int unsigned AngleAddrWidth = $clog2(AngleDepth);
  localparam int unsigned AnglePairWidth = $clog2(AnglePairs);
  localparam int unsigned CoefPairWidth = 2 * WindowCoefWidth;
  localparam int unsigned EntryPairWidth = 2 * ApbDataWidth;

  // Azimuth position [7:0], elevation row [12:8] and ENABLE [31]
  localparam logic [ApbDataWidth-1:0] ArrayMapMask = 32'h8000_1FFF;

  logic [WindowCoefWidth-1:0] range_rdata[RangeBanks];
  logic [CoefPairWidth-1:0] doppler_rdata[DopplerBanks];
  logic [EntryPairWidth-1:0] calibration_rdata[AngleBanks];
  logic [EntryPairWidth-1:0] array_map_rdata[AngleBanks];
  logic [RangeBanks-1:0] range_unit_hit;
  logic [DopplerBanks-1:0] doppler_unit_hit;
  logic [AngleBanks-1:0] calibration_unit_hit;
  logic [AngleBanks-1:0] map_unit_hit;
  logic dr_from_pair;
  logic ang_from_pair;
  logic apb_blocked;
  logic apb_high;
  logic [AngleBanks-1:0][AngleDepth-1:0] map_written_q;

  logic ing_read_s1;
  logic ing_bank_s1;
  logic dr_read_s1;
  logic dr_pair_s1;
  logic [1:0] dr_bank_s1;
  logic [DopplerPairWidth:0] dr_index_s1;
  logic [CoefPairWidth-1:0] dr_pair_q;
  logic [CoefPairWidth-1:0] dr_pair_rdata;
  logic ang_read_s1;
  logic ang_pair_s1;
  logic ang_map_s1;
  logic [1:0] ang_bank_s1;
  logic [AngleAddrWidth-1:0] ang_channel_s1;
  logic [EntryPairWidth-1:0] ang_pair_q;
  logic [EntryPairWidth-1:0] ang_memory_rdata;
  logic [EntryPairWidth-1:0] ang_pair_rdata;
  logic [ApbDataWidth-1:0] ang_entry;
  logic [1:0] apb_table_s1;
  logic [1:0] apb_bank_s1;
  logic [AngleAddrWidth-1:0] apb_index_s1;
  logic [CoefPairWidth-1:0] doppler_apb_pair;
  logic [EntryPairWidth-1:0] calibration_apb_pair;
  logic [EntryPairWidth-1:0] array_map_apb_pair;
  logic [ApbDataWidth-1:0] map_apb_rdata;

  // Serve the second entry of a pair from the word read a cycle before
  assign dr_from_pair = dr_host_window_valid && dr_host_window_index[0] && dr_read_s1 &&
      !dr_index_s1[0] && dr_bank_s1 == dr_host_window_bank &&
      dr_index_s1[DopplerPairWidth:1] == dr_host_window_index[DopplerPairWidth:1];
  assign ang_from_pair = ang_host_table_valid && ang_host_table_channel[0] && ang_read_s1 &&
      !ang_channel_s1[0] && ang_map_s1 == ang_host_table_map && ang_bank_s1 == ang_host_table_bank &&
      ang_channel_s1[AngleAddrWidth-1:1] == ang_host_table_channel[AngleAddrWidth-1:1];

  // Find the banks that units read from memory this cycle. The angle unit
  // names its table, because its calibration and array-map banks of one
  // number are separate and the other one may be free for the host.
  always_comb begin
    range_unit_hit = '0;
    doppler_unit_hit = '0;
    calibration_unit_hit = '0;
    map_unit_hit = '0;
    range_unit_hit[ing_host_window_bank] = ing_host_window_valid;
    doppler_unit_hit[dr_host_window_bank] = dr_host_window_valid && !dr_from_pair;
    calibration_unit_hit[ang_host_table_bank] = ang_host_table_valid && !ang_host_table_map &&
        !ang_from_pair;
    map_unit_hit[ang_host_table_bank] = ang_host_table_valid && ang_host_table_map &&
        !ang_from_pair;
  end

  // Let a unit read go ahead of the host read of its bank. A unit reads a
  // bank memory in no two cycles running, so the host waits at most a cycle.
  always_comb begin
    case (apb_table_select)
      TableRangeWindow: apb_blocked = range_unit_hit[apb_table_bank[0]];
      TableDopplerWindow: apb_blocked = doppler_unit_hit[apb_table_bank];
      TableCalibration: apb_blocked = calibration_unit_hit[apb_table_bank];
      default: apb_blocked = map_unit_hit[apb_table_bank];
    endcase
  end

  assign table_apb_read_issued = apb_table_read && !apb_blocked;
  assign apb_high = apb_table_index[0];

  // Range window banks
  for (genvar bank = 0; bank < RangeBanks; bank++) begin : g_range
    logic apb_hit;
    logic en;
    logic [RangeAddrWidth-1:0] addr;
    assign apb_hit = (apb_table_select == TableRangeWindow) &&
        (apb_table_bank[0] == 1'(bank)) && (table_apb_read_issued || apb_table_write);
    assign en = range_unit_hit[bank] || apb_hit;
    assign addr = range_unit_hit[bank] ? ing_host_window_index :
        apb_table_index[RangeAddrWidth-1:0];
    mrs_ram_sp #(
        .Depth(RangeDepth),
        .Width(WindowCoefWidth)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (apb_table_write && !range_unit_hit[bank]),
        .addr (addr),
        .wdata(apb_table_wdata[WindowCoefWidth-1:0]),
        .rdata(range_rdata[bank])
    );
  end

  // Doppler window banks. A write keeps the other entry of its pair, read in
  // the setup cycle of the access.
  for (genvar bank = 0; bank < DopplerBanks; bank++) begin : g_doppler
    logic apb_hit;
    logic en;
    logic [DopplerPairWidth-1:0] addr;
    logic [CoefPairWidth-1:0] wdata;
    assign apb_hit = (apb_table_select == TableDopplerWindow) &&
        (apb_table_bank == 2'(bank)) && (table_apb_read_issued || apb_table_write);
    assign en = doppler_unit_hit[bank] || apb_hit;
    assign addr = doppler_unit_hit[bank] ? dr_host_window_index[DopplerPairWidth:1] :
        apb_table_index[DopplerPairWidth:1];
    assign wdata = apb_high ?
        {apb_table_wdata[WindowCoefWidth-1:0], doppler_rdata[bank][WindowCoefWidth-1:0]} :
        {doppler_rdata[bank][CoefPairWidth-1:WindowCoefWidth], apb_table_wdata[WindowCoefWidth-1:0]};
    mrs_ram_sp #(
        .Depth(DopplerPairs),
        .Width(CoefPairWidth)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (apb_table_write && !doppler_unit_hit[bank]),
        .addr (addr),
        .wdata(wdata),
        .rdata(doppler_rdata[bank])
    );
  end

  // Calibration and array-map banks, each read alone by the angle unit
  for (genvar bank = 0; bank < AngleBanks; bank++) begin : g_angle
    logic calibration_apb_hit;
    logic array_map_apb_hit;
    logic [AnglePairWidth-1:0] calibration_addr;
    logic [AnglePairWidth-1:0] array_map_addr;
    logic [ApbDataWidth-1:0] map_wdata;
    logic [EntryPairWidth-1:0] calibration_wdata;
    logic [EntryPairWidth-1:0] array_map_wdata;
    assign calibration_apb_hit = (apb_table_select == TableCalibration) &&
        (apb_table_bank == 2'(bank)) && (table_apb_read_issued || apb_table_write);
    assign array_map_apb_hit = (apb_table_select == TableArrayMap) &&
        (apb_table_bank == 2'(bank)) && (table_apb_read_issued || apb_table_write);
    assign calibration_addr = calibration_unit_hit[bank] ?
        ang_host_table_channel[AngleAddrWidth-1:1] : apb_table_index[AngleAddrWidth-1:1];
    assign array_map_addr = map_unit_hit[bank] ? ang_host_table_channel[AngleAddrWidth-1:1] :
        apb_table_index[AngleAddrWidth-1:1];
    assign map_wdata = apb_table_wdata & ArrayMapMask;
    assign calibration_wdata = apb_high ?
        {apb_table_wdata, calibration_rdata[bank][ApbDataWidth-1:0]} :
        {calibration_rdata[bank][EntryPairWidth-1:ApbDataWidth], apb_table_wdata};
    assign array_map_wdata = apb_high ?
        {map_wdata, array_map_rdata[bank][ApbDataWidth-1:0]} :
        {array_map_rdata[bank][EntryPairWidth-1:ApbDataWidth], map_wdata};
    mrs_ram_sp #(
        .Depth(AnglePairs),
        .Width(EntryPairWidth)
    ) u_calibration_ram (
        .clk  (clk),
        .en   (calibration_unit_hit[bank] || calibration_apb_hit),
        .we   (apb_table_write && !calibration_unit_hit[bank]),
        .addr (calibration_addr),
        .wdata(calibration_wdata),
        .rdata(calibration_rdata[bank])
    );
    mrs_ram_sp #(
        .Depth(AnglePairs),
        .Width(EntryPairWidth)
    ) u_array_map_ram (
        .clk  (clk),
        .en   (map_unit_hit[bank] || array_map_apb_hit),
        .we   (apb_table_write && !map_unit_hit[bank]),
        .addr (array_map_addr),
        .wdata(array_map_wdata),
        .rdata(array_map_rdata[bank])
    );
  end

  // Mark array-map entries written since reset, the others read as 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_written_q <= '0;
    end else if (apb_table_write && apb_table_select == TableArrayMap) begin
      map_written_q[apb_table_bank][apb_table_index[AngleAddrWidth-1:0]] <= 1'b1;
    end
  end

  // Track unit reads for one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_read_s1 <= 1'b0;
      dr_read_s1  <= 1'b0;
      ang_read_s1 <= 1'b0;
    end else begin
      ing_read_s1 <= ing_host_window_valid;
      dr_read_s1  <= dr_host_window_valid;
      ang_read_s1 <= ang_host_table_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ing_host_window_valid) begin
      ing_bank_s1 <= ing_host_window_bank;
    end
    if (dr_host_window_valid) begin
      dr_bank_s1  <= dr_host_window_bank;
      dr_index_s1 <= dr_host_window_index[DopplerPairWidth:0];
      dr_pair_s1  <= dr_from_pair;
    end
    if (ang_host_table_valid) begin
      ang_map_s1 <= ang_host_table_map;
      ang_bank_s1 <= ang_host_table_bank;
      ang_channel_s1 <= ang_host_table_channel;
      ang_pair_s1 <= ang_from_pair;
    end
  end

  // Keep the pair of the last unit read from memory
  assign dr_pair_rdata = dr_pair_s1 ? dr_pair_q : doppler_rdata[dr_bank_s1];
  assign ang_memory_rdata = ang_map_s1 ? array_map_rdata[ang_bank_s1] :
      calibration_rdata[ang_bank_s1];
  assign ang_pair_rdata = ang_pair_s1 ? ang_pair_q : ang_memory_rdata;

  always_ff @(posedge clk) begin
    if (dr_read_s1 && !dr_pair_s1) begin
      dr_pair_q <= doppler_rdata[dr_bank_s1];
    end
    if (ang_read_s1 && !ang_pair_s1) begin
      ang_pair_q <= ang_memory_rdata;
    end
  end

  // Read 0 from an array-map entry never written
  assign ang_entry = ang_map_s1 && !map_written_q[ang_bank_s1][ang_channel_s1] ? '0 :
      ang_channel_s1[0] ? ang_pair_rdata[EntryPairWidth-1:ApbDataWidth] :
      ang_pair_rdata[ApbDataWidth-1:0];

  // Register the unit read data, two cycles after the request. The registers
  // are reset so that the ports are known before the first read, because no
  // port marks the data valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ing_window_coef <= '0;
      host_dr_window_coef  <= '0;
      host_ang_calibration <= '0;
      host_ang_array_map   <= '0;
    end else begin
      if (ing_read_s1) begin
        host_ing_window_coef <= range_rdata[ing_bank_s1];
      end
      if (dr_read_s1) begin
        host_dr_window_coef <= dr_index_s1[0] ? dr_pair_rdata[CoefPairWidth-1:WindowCoefWidth] :
            dr_pair_rdata[WindowCoefWidth-1:0];
      end
      if (ang_read_s1 && !ang_map_s1) begin
        host_ang_calibration <= ang_entry;
      end
      if (ang_read_s1 && ang_map_s1) begin
        host_ang_array_map <= ang_entry;
      end
    end
  end

  // Select the host read data of the entry read last
  always_ff @(posedge clk) begin
    if (table_apb_read_issued) begin
      apb_table_s1 <= apb_table_select;
      apb_bank_s1  <= apb_table_bank;
      apb_index_s1 <= apb_table_index[AngleAddrWidth-1:0];
    end
  end

  assign doppler_apb_pair = doppler_rdata[apb_bank_s1];
  assign calibration_apb_pair = calibration_rdata[apb_bank_s1];
  assign array_map_apb_pair = array_map_rdata[apb_bank_s1];
  assign map_apb_rdata = !map_written_q[apb_bank_s1][apb_index_s1] ? '0 :
      apb_index_s1[0] ? array_map_apb_pair[EntryPairWidth-1:ApbDataWidth] :
      array_map_apb_pair[ApbDataWidth-1:0];

  always_comb begin
    case (apb_table_s1)
      TableRangeWindow: table_apb_rdata = ApbDataWidth'(range_rdata[apb_bank_s1[0]]);
      TableDopplerWindow:
      table_apb_rdata = ApbDataWidth'(apb_index_s1[0] ?
          doppler_apb_pair[CoefPairWidth-1:WindowCoefWidth] :
          doppler_apb_pair[WindowCoefWidth-1:0]);
      TableCalibration:
      table_apb_rdata = apb_index_s1[0] ? calibration_apb_pair[EntryPairWidth-1:ApbDataWidth] :
          calibration_apb_pair[ApbDataWidth-1:0];
      default: table_apb_rdata = map_apb_rdata;
    endcase
  end

endmodule
