// FFT radix-2 SDF butterfly

// Samples of transforms smaller than EntrySize pass through the delay line
// unchanged, so every size sees the same latency.
module mrs_fft_bf
  import mrs_pkg::*;
#(
    parameter int unsigned Delay = 1,
    parameter int unsigned InWidth = FftWidth,
    parameter bit Exact = 1'b0,
    parameter int unsigned EntrySize = LogMaxFftSize,
    parameter int unsigned ShiftIndex = 0,
    parameter bit UseRam = 1'b0,
    parameter int unsigned OutWidth = Exact ? InWidth + 1 : FftWidth
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       advance,
    input  logic signed [ InWidth-1:0] in_re,
    input  logic signed [ InWidth-1:0] in_im,
    input  fft_tag_t                   in_tag,
    output logic signed [OutWidth-1:0] out_re,
    output logic signed [OutWidth-1:0] out_im,
    output fft_tag_t                   out_tag
);

  localparam int unsigned LineWidth = Exact ? InWidth + 1 : InWidth;
  localparam int unsigned SumWidth = LineWidth + 1;
  localparam int unsigned PositionWidth = $clog2(Delay) + 1;
  localparam size_code_t EntryCode = SizeCodeWidth'(EntrySize);

  // One place of the delay line
  typedef struct packed {
    logic signed [LineWidth-1:0] im;
    logic signed [LineWidth-1:0] re;
    fft_tag_t tag;
  } line_entry_t;

  logic [PositionWidth-1:0] position_q;
  logic [PositionWidth-1:0] in_position;
  logic in_active;
  line_entry_t in_entry;

  if (!Exact && OutWidth != FftWidth) begin : g_width_check
    $error("mrs_fft_bf: a rounding butterfly must give FftWidth words");
  end

  // Count stream positions from the first sample
  assign in_position = in_tag.first ? '0 : position_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (advance && in_tag.valid) begin
      position_q <= in_position + 1'b1;
    end
  end

  // Combine in the second half of every block
  assign in_active = in_tag.valid && (in_tag.size >= EntryCode) && in_position[PositionWidth-1];

  // Widen the input to the line format
  if (LineWidth > InWidth) begin : g_widen
    assign in_entry.re = LineWidth'(in_re);
    assign in_entry.im = LineWidth'(in_im);
  end else begin : g_same
    assign in_entry.re = in_re;
    assign in_entry.im = in_im;
  end
  assign in_entry.tag = in_tag;

  if (Exact) begin : g_exact

    line_entry_t line_out;
    line_entry_t out_entry_s1;
    line_entry_t feed_entry_s1;

    if (Delay < 1) begin : g_delay_check
      $error("mrs_fft_bf: Delay must be at least 1");
    end

    // Add and subtract without rounding, or pass both sides on
    always_ff @(posedge clk) begin
      if (advance) begin
        if (in_active) begin
          out_entry_s1.re  <= line_out.re + in_entry.re;
          out_entry_s1.im  <= line_out.im + in_entry.im;
          feed_entry_s1.re <= line_out.re - in_entry.re;
          feed_entry_s1.im <= line_out.im - in_entry.im;
        end else begin
          out_entry_s1.re  <= line_out.re;
          out_entry_s1.im  <= line_out.im;
          feed_entry_s1.re <= in_entry.re;
          feed_entry_s1.im <= in_entry.im;
        end
        out_entry_s1.tag <= line_out.tag;
        out_entry_s1.tag.overflow <= line_out.tag.overflow || (in_active && in_entry.tag.overflow);
        feed_entry_s1.tag <= in_entry.tag;
        feed_entry_s1.tag.overflow <= in_entry.tag.overflow || (in_active && line_out.tag.overflow);
      end
    end

    // Close the loop, the register above is one place of it
    mrs_fft_delay #(
        .Depth (Delay - 1),
        .Width ($bits(line_entry_t)),
        .UseRam(UseRam)
    ) u_line (
        .clk     (clk),
        .rst_n   (rst_n),
        .advance (advance),
        .in_data (feed_entry_s1),
        .out_data(line_out)
    );

    assign out_re  = out_entry_s1.re;
    assign out_im  = out_entry_s1.im;
    assign out_tag = out_entry_s1.tag;

  end else begin : g_round

    line_entry_t line_out;
    logic signed [SumWidth-1:0] sum_re_s1;
    logic signed [SumWidth-1:0] sum_im_s1;
    logic signed [SumWidth-1:0] diff_re_s1;
    logic signed [SumWidth-1:0] diff_im_s1;
    fft_tag_t out_tag_s1;
    // The feed-forward form uses only the overflow flag of the feed side
    /* verilator lint_off UNUSEDSIGNAL */
    fft_tag_t feed_tag_s1;
    /* verilator lint_on UNUSEDSIGNAL */
    logic active_s1;
    stage_shift_t shift_s1;
    fft_word_t sum_re_rounded;
    fft_word_t sum_im_rounded;
    fft_word_t diff_re_rounded;
    fft_word_t diff_im_rounded;
    logic sum_re_clamped;
    logic sum_im_clamped;
    logic diff_re_clamped;
    logic diff_im_clamped;
    logic sum_clamped;
    logic diff_clamped;
    fft_word_t out_re_s2;
    fft_word_t out_im_s2;
    fft_tag_t out_tag_s2;

    // Add and subtract, or pass both sides on
    always_ff @(posedge clk) begin
      if (advance) begin
        if (in_active) begin
          sum_re_s1  <= SumWidth'(line_out.re) + SumWidth'(in_entry.re);
          sum_im_s1  <= SumWidth'(line_out.im) + SumWidth'(in_entry.im);
          diff_re_s1 <= SumWidth'(line_out.re) - SumWidth'(in_entry.re);
          diff_im_s1 <= SumWidth'(line_out.im) - SumWidth'(in_entry.im);
        end else begin
          sum_re_s1  <= SumWidth'(line_out.re);
          sum_im_s1  <= SumWidth'(line_out.im);
          diff_re_s1 <= SumWidth'(in_entry.re);
          diff_im_s1 <= SumWidth'(in_entry.im);
        end
        out_tag_s1 <= line_out.tag;
        out_tag_s1.overflow <= line_out.tag.overflow || (in_active && in_entry.tag.overflow);
        feed_tag_s1 <= in_entry.tag;
        feed_tag_s1.overflow <= in_entry.tag.overflow || (in_active && line_out.tag.overflow);
        shift_s1 <= in_tag.schedule[ShiftIndex];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        active_s1 <= 1'b0;
      end else if (advance) begin
        active_s1 <= in_active;
      end
    end

    // Round and saturate both results
    mrs_fft_round #(
        .InWidth(SumWidth)
    ) u_sum_re_round (
        .in_value    (sum_re_s1),
        .in_shift    (shift_s1),
        .out_value   (sum_re_rounded),
        .out_overflow(sum_re_clamped)
    );

    mrs_fft_round #(
        .InWidth(SumWidth)
    ) u_sum_im_round (
        .in_value    (sum_im_s1),
        .in_shift    (shift_s1),
        .out_value   (sum_im_rounded),
        .out_overflow(sum_im_clamped)
    );

    mrs_fft_round #(
        .InWidth(SumWidth)
    ) u_diff_re_round (
        .in_value    (diff_re_s1),
        .in_shift    (shift_s1),
        .out_value   (diff_re_rounded),
        .out_overflow(diff_re_clamped)
    );

    mrs_fft_round #(
        .InWidth(SumWidth)
    ) u_diff_im_round (
        .in_value    (diff_im_s1),
        .in_shift    (shift_s1),
        .out_value   (diff_im_rounded),
        .out_overflow(diff_im_clamped)
    );

    assign sum_clamped  = sum_re_clamped || sum_im_clamped;
    assign diff_clamped = diff_re_clamped || diff_im_clamped;

    if (Delay >= 2) begin : g_feedback

      line_entry_t feed_entry_s2;

      // Pick the output and the line input
      always_ff @(posedge clk) begin
        if (advance) begin
          if (active_s1) begin
            out_re_s2 <= sum_re_rounded;
            out_im_s2 <= sum_im_rounded;
            feed_entry_s2.re <= LineWidth'(diff_re_rounded);
            feed_entry_s2.im <= LineWidth'(diff_im_rounded);
          end else begin
            out_re_s2 <= sum_re_s1[FftWidth-1:0];
            out_im_s2 <= sum_im_s1[FftWidth-1:0];
            feed_entry_s2.re <= diff_re_s1[LineWidth-1:0];
            feed_entry_s2.im <= diff_im_s1[LineWidth-1:0];
          end
          out_tag_s2 <= out_tag_s1;
          out_tag_s2.overflow <= out_tag_s1.overflow || (active_s1 && sum_clamped);
          feed_entry_s2.tag <= feed_tag_s1;
          feed_entry_s2.tag.overflow <= feed_tag_s1.overflow || (active_s1 && diff_clamped);
        end
      end

      // Close the loop, the two registers above are two places of it
      mrs_fft_delay #(
          .Depth (Delay - 2),
          .Width ($bits(line_entry_t)),
          .UseRam(UseRam)
      ) u_line (
          .clk     (clk),
          .rst_n   (rst_n),
          .advance (advance),
          .in_data (feed_entry_s2),
          .out_data(line_out)
      );

    end else begin : g_feedforward

      // A one-place loop is shorter than the arithmetic, so the difference
      // waits in its own register and takes the output slot after the sum.
      line_entry_t previous_q;
      fft_word_t diff_re_s2;
      fft_word_t diff_im_s2;
      logic diff_overflow_s2;
      logic active_s2;

      // Delay the input by one place
      always_ff @(posedge clk) begin
        if (advance) begin
          previous_q <= in_entry;
        end
      end

      assign line_out = previous_q;

      // Send the sum, then the held difference
      always_ff @(posedge clk) begin
        if (advance) begin
          if (active_s1) begin
            out_re_s2 <= sum_re_rounded;
            out_im_s2 <= sum_im_rounded;
          end else if (active_s2) begin
            out_re_s2 <= diff_re_s2;
            out_im_s2 <= diff_im_s2;
          end else begin
            out_re_s2 <= sum_re_s1[FftWidth-1:0];
            out_im_s2 <= sum_im_s1[FftWidth-1:0];
          end
          out_tag_s2 <= out_tag_s1;
          if (active_s1) begin
            out_tag_s2.overflow <= out_tag_s1.overflow || sum_clamped;
          end else if (active_s2) begin
            out_tag_s2.overflow <= diff_overflow_s2;
          end
          diff_re_s2 <= diff_re_rounded;
          diff_im_s2 <= diff_im_rounded;
          diff_overflow_s2 <= feed_tag_s1.overflow || diff_clamped;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_s2 <= 1'b0;
        end else if (advance) begin
          active_s2 <= active_s1;
        end
      end

    end

    assign out_re  = out_re_s2;
    assign out_im  = out_im_s2;
    assign out_tag = out_tag_s2;

  end

endmodule
