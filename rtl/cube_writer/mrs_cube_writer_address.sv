// Cube writer unit address pipeline

module mrs_cube_writer_address #(
    parameter int unsigned FactorWidth  = 13,
    parameter int unsigned NumberWidth  = 21,
    parameter int unsigned ShiftWidth   = 4,
    parameter int unsigned UnitBytesLog = 5
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    in_valid,
    input  logic [                                 FactorWidth-1:0] in_factor,
    input  logic [                       mrs_pkg::ChannelWidth-1:0] in_scale,
    input  logic [                                  ShiftWidth-1:0] in_shift,
    input  logic [                                 NumberWidth-1:0] in_offset,
    input  logic [mrs_pkg::AxiAddrWidth-mrs_pkg::BaseAlignBits-1:0] in_base,
    input  logic [                       mrs_pkg::FrameIdWidth-1:0] in_slot,
    output logic                                                    out_busy,
    output logic [                       mrs_pkg::AxiAddrWidth-1:0] out_addr,
    output logic [                       mrs_pkg::FrameIdWidth-1:0] out_slot
);

  import mrs_pkg::AxiAddrWidth;
  import mrs_pkg::BaseAlignBits;
  import mrs_pkg::ChannelWidth;
  import mrs_pkg::FrameIdWidth;

  localparam int unsigned ProductWidth = FactorWidth + ChannelWidth;
  localparam int unsigned BaseWidth = AxiAddrWidth - BaseAlignBits;
  localparam int unsigned PageBitsInUnit = BaseAlignBits - UnitBytesLog;
  localparam int unsigned BaseLowWidth = 20;
  localparam int unsigned BaseHighWidth = BaseWidth - BaseLowWidth;

  logic valid_s1;
  logic [NumberWidth-1:0] product_s1;
  logic [ShiftWidth-1:0] shift_s1;
  logic [NumberWidth-1:0] offset_s1;
  logic [BaseWidth-1:0] base_s1;
  logic [FrameIdWidth-1:0] slot_s1;
  logic valid_s2;
  logic [NumberWidth-1:0] number_s2;
  logic [BaseWidth-1:0] base_s2;
  logic [FrameIdWidth-1:0] slot_s2;
  logic valid_s3;
  logic [BaseLowWidth:0] base_low_s3;
  logic [BaseHighWidth-1:0] base_high_s3;
  logic [PageBitsInUnit-1:0] line_s3;
  logic [FrameIdWidth-1:0] slot_s3;

  if (NumberWidth < ProductWidth) begin : g_width_check
    $error("mrs_cube_writer_address: NumberWidth is narrower than the product");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  // Multiply by the channel count
  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_s1 <= NumberWidth'(in_factor) * NumberWidth'(in_scale);
      shift_s1 <= in_shift;
      offset_s1 <= in_offset;
      base_s1 <= in_base;
      slot_s1 <= in_slot;
    end
  end

  // Scale by the shift and add the offset
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      number_s2 <= (product_s1 << shift_s1) + offset_s1;
      base_s2   <= base_s1;
      slot_s2   <= slot_s1;
    end
  end

  // Add the page number to the low part of the base
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      base_low_s3 <= (BaseLowWidth + 1)'(base_s2[BaseLowWidth-1:0]) +
          (BaseLowWidth + 1)'(number_s2[NumberWidth-1:PageBitsInUnit]);
      base_high_s3 <= base_s2[BaseWidth-1:BaseLowWidth];
      line_s3 <= number_s2[PageBitsInUnit-1:0];
      slot_s3 <= slot_s2;
    end
  end

  // Carry into the high part
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      out_addr <= {
        base_high_s3 + BaseHighWidth'(base_low_s3[BaseLowWidth]),
        base_low_s3[BaseLowWidth-1:0],
        line_s3,
        UnitBytesLog'(0)
      };
      out_slot <= slot_s3;
    end
  end

  assign out_busy = valid_s1 || valid_s2 || valid_s3;

endmodule
