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

  // Doppler and angle banks are split by index parity into two halves
  localparam int unsigned Halves = 2;
  localparam int unsigned RangeBanks = 2;
  localparam int unsigned RangeDepth = 2048;
  localparam int unsigned DopplerBanks = 4;
  localparam int unsigned DopplerDepth = 256;
  localparam int unsigned AngleBanks = 4;
  localparam int unsigned AngleDepth = MaxChannels;
  localparam int unsigned DopplerHalfDepth = DopplerDepth / Halves;
  localparam int unsigned AngleHalfDepth = AngleDepth / Halves;
  localparam int unsigned RangeAddrWidth = $clog2(RangeDepth);
  localparam int unsigned DopplerAddrWidth = $clog2(DopplerDepth);
  localparam int unsigned AngleAddrWidth = $clog2(AngleDepth);
  localparam int unsigned DopplerHalfAddrWidth = $clog2(DopplerHalfDepth);
  localparam int unsigned AngleHalfAddrWidth = $clog2(AngleHalfDepth);

  // Azimuth position [7:0], elevation row [12:8] and ENABLE [31]
  localparam logic [ApbDataWidth-1:0] ArrayMapMask = 32'h8000_1FFF;

  logic [WindowCoefWidth-1:0] range_rdata[RangeBanks];
  logic [WindowCoefWidth-1:0] doppler_rdata[DopplerBanks][Halves];
  logic [ApbDataWidth-1:0] calibration_rdata[AngleBanks][Halves];
  logic [ApbDataWidth-1:0] array_map_rdata[AngleBanks][Halves];
  logic [RangeBanks-1:0] range_unit_hit;
  logic [DopplerBanks-1:0][Halves-1:0] doppler_unit_hit;
  logic [AngleBanks-1:0][Halves-1:0] angle_unit_hit;
  logic apb_half;
  logic apb_blocked;
  logic [AngleBanks-1:0][AngleDepth-1:0] map_written_q;

  logic ing_read_s1;
  logic ing_bank_s1;
  logic dr_read_s1;
  logic [1:0] dr_bank_s1;
  logic dr_half_s1;
  logic ang_read_s1;
  logic [1:0] ang_bank_s1;
  logic [AngleAddrWidth-1:0] ang_channel_s1;
  logic [1:0] apb_table_s1;
  logic [1:0] apb_bank_s1;
  logic [AngleAddrWidth-1:0] apb_index_s1;
  logic [ApbDataWidth-1:0] map_unit_rdata;
  logic [ApbDataWidth-1:0] map_apb_rdata;

  // Find the bank halves that units read this cycle
  always_comb begin
    range_unit_hit = '0;
    doppler_unit_hit = '0;
    angle_unit_hit = '0;
    range_unit_hit[ing_host_window_bank] = ing_host_window_valid;
    doppler_unit_hit[dr_host_window_bank][dr_host_window_index[0]] = dr_host_window_valid;
    angle_unit_hit[ang_host_table_bank][ang_host_table_channel[0]] = ang_host_table_valid;
  end

  // Let a unit read go ahead of the host read of its bank half. A unit never
  // reads one half in two cycles running, so the host waits at most a cycle.
  assign apb_half = apb_table_index[0];

  always_comb begin
    case (apb_table_select)
      TableRangeWindow: apb_blocked = range_unit_hit[apb_table_bank[0]];
      TableDopplerWindow: apb_blocked = doppler_unit_hit[apb_table_bank][apb_half];
      default: apb_blocked = angle_unit_hit[apb_table_bank][apb_half];
    endcase
  end

  assign table_apb_read_issued = apb_table_read && !apb_blocked;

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

  // Doppler window bank halves
  for (genvar bank = 0; bank < DopplerBanks; bank++) begin : g_doppler
    for (genvar half = 0; half < Halves; half++) begin : g_half
      logic apb_hit;
      logic en;
      logic [DopplerHalfAddrWidth-1:0] addr;
      assign apb_hit = (apb_table_select == TableDopplerWindow) &&
          (apb_table_bank == 2'(bank)) && (apb_half == 1'(half)) &&
          (table_apb_read_issued || apb_table_write);
      assign en = doppler_unit_hit[bank][half] || apb_hit;
      assign addr = doppler_unit_hit[bank][half] ?
          dr_host_window_index[DopplerAddrWidth-1:1] :
          apb_table_index[DopplerAddrWidth-1:1];
      mrs_ram_sp #(
          .Depth(DopplerHalfDepth),
          .Width(WindowCoefWidth)
      ) u_ram (
          .clk  (clk),
          .en   (en),
          .we   (apb_table_write && !doppler_unit_hit[bank][half]),
          .addr (addr),
          .wdata(apb_table_wdata[WindowCoefWidth-1:0]),
          .rdata(doppler_rdata[bank][half])
      );
    end
  end

  // Calibration and array-map bank halves, read together by the angle unit
  for (genvar bank = 0; bank < AngleBanks; bank++) begin : g_angle
    for (genvar half = 0; half < Halves; half++) begin : g_half
      logic apb_match;
      logic calibration_apb_hit;
      logic array_map_apb_hit;
      logic [AngleHalfAddrWidth-1:0] addr;
      assign apb_match = (apb_table_bank == 2'(bank)) && (apb_half == 1'(half)) &&
          (table_apb_read_issued || apb_table_write);
      assign calibration_apb_hit = apb_match && (apb_table_select == TableCalibration);
      assign array_map_apb_hit = apb_match && (apb_table_select == TableArrayMap);
      assign addr = angle_unit_hit[bank][half] ?
          ang_host_table_channel[AngleAddrWidth-1:1] :
          apb_table_index[AngleAddrWidth-1:1];
      mrs_ram_sp #(
          .Depth(AngleHalfDepth),
          .Width(ApbDataWidth)
      ) u_calibration_ram (
          .clk  (clk),
          .en   (angle_unit_hit[bank][half] || calibration_apb_hit),
          .we   (apb_table_write && !angle_unit_hit[bank][half]),
          .addr (addr),
          .wdata(apb_table_wdata),
          .rdata(calibration_rdata[bank][half])
      );
      mrs_ram_sp #(
          .Depth(AngleHalfDepth),
          .Width(ApbDataWidth)
      ) u_array_map_ram (
          .clk  (clk),
          .en   (angle_unit_hit[bank][half] || array_map_apb_hit),
          .we   (apb_table_write && !angle_unit_hit[bank][half]),
          .addr (addr),
          .wdata(apb_table_wdata & ArrayMapMask),
          .rdata(array_map_rdata[bank][half])
      );
    end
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
      dr_bank_s1 <= dr_host_window_bank;
      dr_half_s1 <= dr_host_window_index[0];
    end
    if (ang_host_table_valid) begin
      ang_bank_s1 <= ang_host_table_bank;
      ang_channel_s1 <= ang_host_table_channel;
    end
  end

  // Register the unit read data, two cycles after the request
  assign map_unit_rdata = map_written_q[ang_bank_s1][ang_channel_s1] ?
      array_map_rdata[ang_bank_s1][ang_channel_s1[0]] : '0;

  always_ff @(posedge clk) begin
    if (ing_read_s1) begin
      host_ing_window_coef <= range_rdata[ing_bank_s1];
    end
    if (dr_read_s1) begin
      host_dr_window_coef <= doppler_rdata[dr_bank_s1][dr_half_s1];
    end
    if (ang_read_s1) begin
      host_ang_calibration <= calibration_rdata[ang_bank_s1][ang_channel_s1[0]];
      host_ang_array_map   <= map_unit_rdata;
    end
  end

  // Select the host read data of the bank read last
  always_ff @(posedge clk) begin
    if (table_apb_read_issued) begin
      apb_table_s1 <= apb_table_select;
      apb_bank_s1  <= apb_table_bank;
      apb_index_s1 <= apb_table_index[AngleAddrWidth-1:0];
    end
  end

  assign map_apb_rdata = map_written_q[apb_bank_s1][apb_index_s1] ?
      array_map_rdata[apb_bank_s1][apb_index_s1[0]] : '0;

  always_comb begin
    case (apb_table_s1)
      TableRangeWindow: table_apb_rdata = ApbDataWidth'(range_rdata[apb_bank_s1[0]]);
      TableDopplerWindow:
      table_apb_rdata = ApbDataWidth'(doppler_rdata[apb_bank_s1][apb_index_s1[0]]);
      TableCalibration: table_apb_rdata = calibration_rdata[apb_bank_s1][apb_index_s1[0]];
      default: table_apb_rdata = map_apb_rdata;
    endcase
  end

endmodule
