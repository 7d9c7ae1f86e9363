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

  localparam int unsigned RangeBanks = 2;
  localparam int unsigned RangeDepth = 2048;
  localparam int unsigned DopplerBanks = 4;
  localparam int unsigned DopplerDepth = 256;
  localparam int unsigned AngleBanks = 4;
  localparam int unsigned AngleDepth = MaxChannels;
  localparam int unsigned RangeAddrWidth = $clog2(RangeDepth);
  localparam int unsigned DopplerAddrWidth = $clog2(DopplerDepth);
  localparam int unsigned AngleAddrWidth = $clog2(AngleDepth);

  // Azimuth position [7:0], elevation row [12:8] and ENABLE [31]
  localparam logic [ApbDataWidth-1:0] ArrayMapMask = 32'h8000_1FFF;

  logic [WindowCoefWidth-1:0] range_rdata[RangeBanks];
  logic [WindowCoefWidth-1:0] doppler_rdata[DopplerBanks];
  logic [ApbDataWidth-1:0] calibration_rdata[AngleBanks];
  logic [ApbDataWidth-1:0] array_map_rdata[AngleBanks];
  logic [RangeBanks-1:0] range_unit_hit;
  logic [DopplerBanks-1:0] doppler_unit_hit;
  logic [AngleBanks-1:0] angle_unit_hit;
  logic apb_blocked;

  logic ing_read_s1;
  logic ing_bank_s1;
  logic dr_read_s1;
  logic [1:0] dr_bank_s1;
  logic ang_read_s1;
  logic [1:0] ang_bank_s1;
  logic [1:0] apb_table_s1;
  logic [1:0] apb_bank_s1;

  // Find the banks that units read this cycle
  always_comb begin
    range_unit_hit = '0;
    doppler_unit_hit = '0;
    angle_unit_hit = '0;
    range_unit_hit[ing_host_window_bank] = ing_host_window_valid;
    doppler_unit_hit[dr_host_window_bank] = dr_host_window_valid;
    angle_unit_hit[ang_host_table_bank] = ang_host_table_valid;
  end

  // Let a unit read go ahead of the host read of its bank
  always_comb begin
    case (apb_table_select)
      TableRangeWindow: apb_blocked = range_unit_hit[apb_table_bank[0]];
      TableDopplerWindow: apb_blocked = doppler_unit_hit[apb_table_bank];
      default: apb_blocked = angle_unit_hit[apb_table_bank];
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

  // Doppler window banks
  for (genvar bank = 0; bank < DopplerBanks; bank++) begin : g_doppler
    logic apb_hit;
    logic en;
    logic [DopplerAddrWidth-1:0] addr;
    assign apb_hit = (apb_table_select == TableDopplerWindow) &&
        (apb_table_bank == 2'(bank)) && (table_apb_read_issued || apb_table_write);
    assign en = doppler_unit_hit[bank] || apb_hit;
    assign addr = doppler_unit_hit[bank] ? dr_host_window_index :
        apb_table_index[DopplerAddrWidth-1:0];
    mrs_ram_sp #(
        .Depth(DopplerDepth),
        .Width(WindowCoefWidth)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (apb_table_write && !doppler_unit_hit[bank]),
        .addr (addr),
        .wdata(apb_table_wdata[WindowCoefWidth-1:0]),
        .rdata(doppler_rdata[bank])
    );
  end

  // Calibration and array map banks, read together by the angle unit
  for (genvar bank = 0; bank < AngleBanks; bank++) begin : g_angle
    logic calibration_apb_hit;
    logic array_map_apb_hit;
    logic [AngleAddrWidth-1:0] addr;
    assign calibration_apb_hit = (apb_table_select == TableCalibration) &&
        (apb_table_bank == 2'(bank)) && (table_apb_read_issued || apb_table_write);
    assign array_map_apb_hit = (apb_table_select == TableArrayMap) &&
        (apb_table_bank == 2'(bank)) && (table_apb_read_issued || apb_table_write);
    assign addr = angle_unit_hit[bank] ? ang_host_table_channel :
        apb_table_index[AngleAddrWidth-1:0];
    mrs_ram_sp #(
        .Depth(AngleDepth),
        .Width(ApbDataWidth)
    ) u_calibration_ram (
        .clk  (clk),
        .en   (angle_unit_hit[bank] || calibration_apb_hit),
        .we   (apb_table_write && !angle_unit_hit[bank]),
        .addr (addr),
        .wdata(apb_table_wdata),
        .rdata(calibration_rdata[bank])
    );
    mrs_ram_sp #(
        .Depth(AngleDepth),
        .Width(ApbDataWidth)
    ) u_array_map_ram (
        .clk  (clk),
        .en   (angle_unit_hit[bank] || array_map_apb_hit),
        .we   (apb_table_write && !angle_unit_hit[bank]),
        .addr (addr),
        .wdata(apb_table_wdata & ArrayMapMask),
        .rdata(array_map_rdata[bank])
    );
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
    end
    if (ang_host_table_valid) begin
      ang_bank_s1 <= ang_host_table_bank;
    end
  end

  // Register the unit read data, two cycles after the request
  always_ff @(posedge clk) begin
    if (ing_read_s1) begin
      host_ing_window_coef <= range_rdata[ing_bank_s1];
    end
    if (dr_read_s1) begin
      host_dr_window_coef <= doppler_rdata[dr_bank_s1];
    end
    if (ang_read_s1) begin
      host_ang_calibration <= calibration_rdata[ang_bank_s1];
      host_ang_array_map   <= array_map_rdata[ang_bank_s1];
    end
  end

  // Select the host read data of the bank read last
  always_ff @(posedge clk) begin
    if (table_apb_read_issued) begin
      apb_table_s1 <= apb_table_select;
      apb_bank_s1  <= apb_table_bank;
    end
  end

  always_comb begin
    case (apb_table_s1)
      TableRangeWindow: table_apb_rdata = ApbDataWidth'(range_rdata[apb_bank_s1[0]]);
      TableDopplerWindow: table_apb_rdata = ApbDataWidth'(doppler_rdata[apb_bank_s1]);
      TableCalibration: table_apb_rdata = calibration_rdata[apb_bank_s1];
      default: table_apb_rdata = array_map_rdata[apb_bank_s1];
    endcase
  end

endmodule
