// FFT minus-j rotation between the butterflies of a pair

module mrs_fft_rotate
  import mrs_pkg::*;
#(
    parameter int unsigned Width = FftWidth + 1,
    parameter int unsigned LogBlock = 3,
    parameter int unsigned EntrySize = 3
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    advance,
    input  logic signed [Width-1:0] in_re,
    input  logic signed [Width-1:0] in_im,
    input  fft_tag_t                in_tag,
    output logic signed [Width-1:0] out_re,
    output logic signed [Width-1:0] out_im,
    output fft_tag_t                out_tag
);

  localparam size_code_t EntryCode = SizeCodeWidth'(EntrySize);

  logic [LogBlock-1:0] position_q;
  logic [LogBlock-1:0] in_position;
  logic in_rotate;
  logic signed [Width-1:0] out_re_s1;
  logic signed [Width-1:0] out_im_s1;
  fft_tag_t out_tag_s1;

  // Count stream positions from the first sample
  assign in_position = in_tag.first ? '0 : position_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (advance && in_tag.valid) begin
      position_q <= in_position + 1'b1;
    end
  end

  // Rotate the last quarter of every block
  assign in_rotate = in_tag.valid && (in_tag.size >= EntryCode) &&
      (in_position[LogBlock-1-:2] == 2'b11);

  // Register the rotated sample
  always_ff @(posedge clk) begin
    if (advance) begin
      if (in_rotate) begin
        out_re_s1 <= in_im;
        out_im_s1 <= -in_re;
      end else begin
        out_re_s1 <= in_re;
        out_im_s1 <= in_im;
      end
      out_tag_s1 <= in_tag;
    end
  end

  assign out_re  = out_re_s1;
  assign out_im  = out_im_s1;
  assign out_tag = out_tag_s1;

endmodule
