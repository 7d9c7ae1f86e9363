// FFT rounding and saturation

module mrs_fft_round #(
    parameter int unsigned InWidth = 26
) (
    input  logic signed           [InWidth-1:0] in_value,
    input  mrs_pkg::stage_shift_t               in_shift,
    output mrs_pkg::fft_word_t                  out_value,
    output logic                                out_overflow
);

  import mrs_pkg::FftWidth;
  import mrs_pkg::fft_word_t;
  import mrs_pkg::stage_shift_t;

  localparam stage_shift_t ShiftNone = 2'd0;
  localparam stage_shift_t ShiftOne = 2'd1;
  localparam fft_word_t WordMax = {1'b0, {(FftWidth - 1) {1'b1}}};
  localparam fft_word_t WordMin = {1'b1, {(FftWidth - 1) {1'b0}}};

  logic signed [InWidth-1:0] value_floor;
  logic half_bit;
  logic sticky_bit;
  logic round_up;
  logic signed [InWidth-1:0] value_rounded;
  logic [InWidth-FftWidth:0] value_top;
  logic value_fits;

  if (InWidth < FftWidth) begin : g_width_check
    $error("mrs_fft_round: InWidth must be at least FftWidth");
  end

  // Split off the half and sticky bits, reserved code 3 shifts by two
  always_comb begin
    case (in_shift)
      ShiftNone: begin
        value_floor = in_value;
        half_bit = 1'b0;
        sticky_bit = 1'b0;
      end
      ShiftOne: begin
        value_floor = in_value >>> 1;
        half_bit = in_value[0];
        sticky_bit = 1'b0;
      end
      default: begin
        value_floor = in_value >>> 2;
        half_bit = in_value[1];
        sticky_bit = in_value[0];
      end
    endcase
  end

  // Round half to even
  assign round_up = half_bit & (sticky_bit | value_floor[0]);
  assign value_rounded = value_floor + InWidth'(round_up);

  // Clamp to the word range
  assign value_top = value_rounded[InWidth-1:FftWidth-1];
  assign value_fits = (value_top == '0) || (value_top == '1);
  assign out_overflow = ~value_fits;
  always_comb begin
    if (value_fits) begin
      out_value = value_rounded[FftWidth-1:0];
    end else if (value_rounded[InWidth-1]) begin
      out_value = WordMin;
    end else begin
      out_value = WordMax;
    end
  end

endmodule
