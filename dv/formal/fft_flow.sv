// FFT sample flow proof harness

module mrs_fft_flow_fv
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxSize  = 4,
    parameter int unsigned DescEntries = 8
) (
    input logic      clk,
    input logic      rst_n,
    input logic      ro_fft_advance,
    input fft_cplx_t seq_fft_data,
    input fft_tag_t  seq_fft_tag
);

  localparam int unsigned CountWidth = LogMaxSize + 1;
  localparam size_code_t SizeMin = SizeCodeWidth'(LogMinFftSize);
  localparam size_code_t SizeMax = SizeCodeWidth'(LogMaxSize);
  localparam xform_desc_t Marker = '1;

  // The outputs are watched by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  fft_cplx_t   fft_ro_data;
  fft_tag_t    fft_ro_tag;
  xform_desc_t fft_ro_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  logic started_q = 1'b0;
  logic in_take;
  logic in_busy_q;
  size_code_t in_size_q;
  fft_schedule_t in_schedule_q;
  logic [CountWidth-1:0] in_count_q;
  logic [CountWidth-1:0] in_position;
  logic [CountWidth-1:0] in_final;
  logic followed_start;
  xform_desc_t seq_fft_desc;

  mrs_fft #(
      .LogMaxSize (LogMaxSize),
      .DescEntries(DescEntries)
  ) u_fft (
      .clk           (clk),
      .rst_n         (rst_n),
      .ro_fft_advance(ro_fft_advance),
      .seq_fft_data  (seq_fft_data),
      .seq_fft_tag   (seq_fft_tag),
      .seq_fft_desc  (seq_fft_desc),
      .fft_ro_data   (fft_ro_data),
      .fft_ro_tag    (fft_ro_tag),
      .fft_ro_desc   (fft_ro_desc)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Mark only the descriptor of the followed slot. The FFT stores and
  // forwards descriptors without looking at them, so other values add nothing.
  assign followed_start = u_fft.u_fft_flow_chk.track_start;
  assign seq_fft_desc = followed_start ? Marker : '0;

  // Follow the input transform
  assign in_take = ro_fft_advance && seq_fft_tag.valid;
  assign in_position = seq_fft_tag.first ? '0 : in_count_q;
  assign in_final = (CountWidth'(1) << seq_fft_tag.size) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_busy_q <= 1'b0;
      in_count_q <= '0;
      in_size_q <= '0;
      in_schedule_q <= '0;
    end else if (in_take) begin
      in_busy_q <= !seq_fft_tag.last;
      in_count_q <= in_position + 1'b1;
      in_size_q <= seq_fft_tag.size;
      in_schedule_q <= seq_fft_tag.schedule;
    end
  end

  // Keep to the input protocol of the pipeline
  always_comb begin
    if (rst_n && in_take && seq_fft_tag.first) begin
      assume (seq_fft_tag.size >= SizeMin && seq_fft_tag.size <= SizeMax);
    end
    if (rst_n && ro_fft_advance && in_busy_q) begin
      assume (seq_fft_tag.valid && !seq_fft_tag.first);
      assume (seq_fft_tag.size == in_size_q && seq_fft_tag.schedule == in_schedule_q);
    end
    if (rst_n && in_take && !in_busy_q) begin
      assume (seq_fft_tag.first);
    end
    if (rst_n && in_take) begin
      assume (seq_fft_tag.last == (in_position == in_final));
    end
  end

endmodule
