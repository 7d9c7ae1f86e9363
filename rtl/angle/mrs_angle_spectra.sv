// Angle transform outputs of one pipeline

module mrs_angle_spectra
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxAzimuth = mrs_pkg::LogMaxAzimuthSize,
    localparam int unsigned NumContexts = 32,
    localparam int unsigned ContextWidth = $clog2(NumContexts),
    localparam int unsigned NumRows = 1 << ElevationRowWidth,
    localparam int unsigned PowerWidth = 37
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      pass_start,
    input  logic                                                      pass_active,
    input  logic                                                      pass_abort,
    input  logic       [     FrameIdWidth-1:0]                        pass_frame,
    input  size_code_t                                                pass_log_azimuth,
    input  logic       [ElevationRowWidth-1:0]                        rows_first,
    input  logic       [ElevationRowWidth-1:0]                        rows_last,
    input  logic       [          NumRows-1:0][ElevationRowWidth-1:0] rows_rank,
    input  logic       [      NumContexts-1:0][ ReorderAddrWidth-1:0] context_pool_base,
    input  logic                                                      route_ang_valid,
    input  sample_t                                                   route_ang_sample,
    // Only the job, frame, context, row, bin and ends of a sample are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  xform_tag_t                                                route_ang_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                      pool_write,
    output logic       [ ReorderAddrWidth-1:0]                        pool_write_addr,
    output sample_t                                                   pool_write_data,
    output logic                                                      pick_valid,
    output logic       [     ContextWidth-1:0]                        pick_context,
    output logic       [  AzimuthPosWidth-1:0]                        pick_first_bin,
    output logic       [  AzimuthPosWidth-1:0]                        pick_second_bin,
    output logic                                                      pick_first_valid,
    output logic                                                      pick_second_valid,
    output logic                                                      elevation_valid,
    output logic       [     ContextWidth-1:0]                        elevation_context,
    output logic                                                      elevation_second,
    output logic       [ElevationRowWidth-1:0]                        elevation_bin,
    output logic       [   PeakPowerWidth-1:0]                        elevation_power
);

  localparam int unsigned LineBankBits = 2;
  localparam int unsigned LineBanks = 1 << LineBankBits;
  localparam int unsigned LineDepth = (1 << LogMaxAzimuth) / LineBanks;
  localparam int unsigned SquareWidth = 2 * SampleWidth;

  // Output sample fields that follow the power
  typedef struct packed {
    logic azimuth;
    logic [ContextWidth-1:0] context_id;
    logic [AzimuthPosWidth-1:0] bin;
    logic row_first;
    logic row_last;
    logic first;
    logic last;
    logic second;
  } spectrum_info_t;

  logic take;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  spectrum_info_t info_s1;
  spectrum_info_t info_s2;
  spectrum_info_t info_s3;
  sample_t sample_s1;
  logic [ReorderAddrWidth-1:0] addr_s1;
  logic signed [SquareWidth-1:0] real_square_s2;
  logic signed [SquareWidth-1:0] imag_square_s2;
  logic [PeakPowerWidth-1:0] power_s3;
  logic line_read;
  logic line_write;
  logic [PowerWidth-1:0] line_rdata[LineBanks];
  // The line stages need no elevation fields
  /* verilator lint_off UNUSEDSIGNAL */
  spectrum_info_t line_info_s4;
  spectrum_info_t line_info_s5;
  spectrum_info_t pick_info_s6;
  /* verilator lint_on UNUSEDSIGNAL */
  logic line_valid_s4;
  logic line_valid_s5;
  logic pick_valid_s6;
  logic [PeakPowerWidth-1:0] line_power_s4;
  logic [PeakPowerWidth-1:0] line_power_s5;
  logic [PowerWidth-1:0] line_rdata_s5;
  logic [PowerWidth-1:0] line_sum_s5;
  logic [PowerWidth-1:0] pick_power_s6;
  logic [PeakPowerWidth-1:0] max_power_q;
  logic [ElevationRowWidth-1:0] max_bin_q;
  logic beats_max;
  logic [ElevationRowWidth-1:0] row;

  // Take the outputs of this pass, drop the rest
  assign take = route_ang_valid && pass_active && !pass_abort && route_ang_tag.frame == pass_frame &&
      (route_ang_tag.job == JobAzimuth || route_ang_tag.job == JobElevation);
  assign row = route_ang_tag.channel[ElevationRowWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= take;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      info_s1 <= '{
          azimuth: route_ang_tag.job == JobAzimuth,
          context_id: route_ang_tag.aux[ContextWidth-1:0],
          bin: route_ang_tag.bin[AzimuthPosWidth-1:0],
          row_first: row == rows_first,
          row_last: row == rows_last,
          first: route_ang_tag.first,
          last: route_ang_tag.last,
          second: route_ang_tag.channel[0]
      };
      sample_s1 <= route_ang_sample;
      addr_s1 <= (ReorderAddrWidth'(rows_rank[row]) << pass_log_azimuth) |
          ReorderAddrWidth'(route_ang_tag.bin[AzimuthPosWidth-1:0]);
    end
  end

  // Store the azimuth spectrum in the detection's pool region
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_write <= 1'b0;
    end else begin
      pool_write <= valid_s1 && info_s1.azimuth;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1 && info_s1.azimuth) begin
      pool_write_addr <= context_pool_base[info_s1.context_id] + addr_s1;
      pool_write_data <= sample_s1;
    end
  end

  // Square both parts
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      info_s2 <= info_s1;
      real_square_s2 <= sample_s1.i * sample_s1.i;
      imag_square_s2 <= sample_s1.q * sample_s1.q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      info_s3  <= info_s2;
      power_s3 <= $unsigned(real_square_s2) + $unsigned(imag_square_s2);
    end
  end

  // Add the row into the power line. The line is split in four banks by the
  // low bin bits, because the read of one bin meets the write of the bin one
  // or two samples before it, and those never share their low two bits.
  assign line_read  = valid_s3 && info_s3.azimuth && !info_s3.row_first;
  assign line_write = valid_s3 && info_s3.azimuth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_s4 <= 1'b0;
      line_valid_s5 <= 1'b0;
      pick_valid_s6 <= 1'b0;
    end else begin
      line_valid_s4 <= line_write;
      line_valid_s5 <= line_valid_s4;
      pick_valid_s6 <= line_valid_s5 && line_info_s5.row_last;
    end
  end

  always_ff @(posedge clk) begin
    if (line_write) begin
      line_info_s4  <= info_s3;
      line_power_s4 <= power_s3;
    end
    if (line_valid_s4) begin
      line_info_s5  <= line_info_s4;
      line_power_s5 <= line_power_s4;
      line_rdata_s5 <= line_rdata[line_info_s4.bin[LineBankBits-1:0]];
    end
  end

  assign line_sum_s5 = (line_info_s5.row_first ? '0 : line_rdata_s5) + PowerWidth'(line_power_s5);

  for (genvar bank = 0; bank < LineBanks; bank++) begin : g_line
    logic read_here;
    logic write_here;
    assign read_here  = line_read && info_s3.bin[LineBankBits-1:0] == LineBankBits'(bank);
    assign write_here = line_valid_s5 && line_info_s5.bin[LineBankBits-1:0] == LineBankBits'(bank);
    mrs_ram_sp #(
        .Depth(LineDepth),
        .Width(PowerWidth)
    ) u_line (
        .clk(clk),
        .en(read_here || write_here),
        .we(write_here),
        .addr (write_here ? line_info_s5.bin[LogMaxAzimuth-1:LineBankBits] :
            info_s3.bin[LogMaxAzimuth-1:LineBankBits]),
        .wdata(line_sum_s5),
        .rdata(line_rdata[bank])
    );
  end

  // Pick the peaks from the last row
  always_ff @(posedge clk) begin
    if (line_valid_s5 && line_info_s5.row_last) begin
      pick_power_s6 <= line_sum_s5;
      pick_info_s6  <= line_info_s5;
    end
  end

  mrs_angle_pick u_pick (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_start      (pass_start),
      .in_valid        (pick_valid_s6),
      .in_power        (pick_power_s6),
      .in_bin          (pick_info_s6.bin),
      .in_last         (pick_info_s6.last),
      .in_context      (pick_info_s6.context_id),
      .out_valid       (pick_valid),
      .out_context     (pick_context),
      .out_first_bin   (pick_first_bin),
      .out_second_bin  (pick_second_bin),
      .out_first_valid (pick_first_valid),
      .out_second_valid(pick_second_valid)
  );

  // Find the strongest elevation bin, ties to the smaller bin
  assign beats_max = info_s3.first || power_s3 > max_power_q;

  always_ff @(posedge clk) begin
    if (valid_s3 && !info_s3.azimuth && beats_max) begin
      max_power_q <= power_s3;
      max_bin_q   <= info_s3.bin[ElevationRowWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elevation_valid <= 1'b0;
    end else begin
      elevation_valid <= valid_s3 && !info_s3.azimuth && info_s3.last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3 && !info_s3.azimuth && info_s3.last) begin
      elevation_context <= info_s3.context_id;
      elevation_second  <= info_s3.second;
    end
  end

  assign elevation_bin   = max_bin_q;
  assign elevation_power = max_power_q;

endmodule
