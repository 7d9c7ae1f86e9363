// FFT pipeline

module mrs_fft
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxSize  = LogMaxFftSize,
    parameter int unsigned DescEntries = DescFifoEntries
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        ro_fft_advance,
    input  fft_cplx_t   seq_fft_data,
    input  fft_tag_t    seq_fft_tag,
    input  xform_desc_t seq_fft_desc,
    output fft_cplx_t   fft_ro_data,
    output fft_tag_t    fft_ro_tag,
    output xform_desc_t fft_ro_desc
);

  localparam int unsigned PairWidth = FftWidth + 1;
  localparam int unsigned TagWidth = $bits(fft_tag_t);
  localparam int unsigned DescWidth = $bits(xform_desc_t);
  localparam int unsigned MaxSize = 1 << LogMaxSize;
  localparam int unsigned StageCount = LogMaxSize / 2 + 1;
  localparam int unsigned LastPosition = StageCount - 1;
  localparam int unsigned LastPair = StageCount - 2;
  localparam int unsigned RamMinDelay = 128;
  localparam int unsigned DescLevelWidth = $clog2(DescEntries + 1);

  localparam int unsigned RegisterLatency = 1;
  localparam int unsigned ExactLatency = 1;
  localparam int unsigned RoundLatency = 2;

  // Count the registers from input port to output port
  function automatic int unsigned chain_latency();
    int unsigned total;
    total = RegisterLatency + MaxSize / 2 + RoundLatency + RegisterLatency + CmulLatency;
    for (int unsigned position = 1; position <= LastPair; position++) begin
      total += (MaxSize >> (2 * position)) + ExactLatency + RegisterLatency;
      total += (MaxSize >> (2 * position + 1)) + RoundLatency + RegisterLatency;
      total += (position < LastPair) ? CmulLatency : W8Latency;
    end
    total += 1 + RoundLatency + RegisterLatency;
    return total;
  endfunction

  localparam int unsigned Latency = chain_latency();
  localparam int unsigned FillWidth = $clog2(Latency);
  localparam logic [FillWidth-1:0] FillLast = FillWidth'(Latency - 1);

  // Reduced sizes are for the formal proofs, the full size keeps FftLatency
  if (LogMaxSize % 2 != 0 || LogMaxSize < 4 || LogMaxSize > LogMaxFftSize) begin : g_size_check
    $error("mrs_fft: LogMaxSize %0d is not an even value from 4 to %0d", LogMaxSize, LogMaxFftSize);
  end

  if (LogMaxSize == LogMaxFftSize && Latency != FftLatency) begin : g_latency_check
    $error("mrs_fft: chain latency %0d differs from FftLatency %0d", Latency, FftLatency);
  end

  fft_cplx_t in_data_s0;
  fft_tag_t in_tag_s0;
  logic in_valid_s0;
  xform_desc_t in_desc_s0;

  fft_cplx_t position_data[StageCount];
  fft_tag_t position_tag[StageCount];

  fft_word_t entry_re;
  fft_word_t entry_im;
  fft_tag_t entry_tag;
  fft_cplx_t entry_twiddle_data;
  fft_tag_t entry_twiddle_tag;
  logic [LogMaxSize-1:0] entry_exponent;
  fft_tag_t entry_cmul_tag;
  logic entry_cmul_overflow;

  fft_word_t final_re;
  fft_word_t final_im;
  fft_tag_t final_tag;
  logic final_valid;

  logic [FillWidth-1:0] fill_q;
  logic filled;
  fft_cplx_t out_data_q;
  fft_tag_t out_tag_q;
  xform_desc_t out_desc_q;

  logic desc_push;
  logic desc_pop;
  xform_desc_t desc_in;
  xform_desc_t desc_out;
  // The descriptor FIFO handshakes and level are watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic desc_in_ready;
  logic desc_out_valid;
  logic [DescLevelWidth-1:0] desc_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the input, the descriptor only with a first sample
  always_ff @(posedge clk) begin
    if (ro_fft_advance) begin
      in_data_s0 <= seq_fft_data;
      in_tag_s0 <= seq_fft_tag;
      in_tag_s0.overflow <= 1'b0;
    end
    if (ro_fft_advance && seq_fft_tag.valid && seq_fft_tag.first) begin
      in_desc_s0 <= seq_fft_desc;
      in_desc_s0.fft_shift <= fft_shift_total(seq_fft_tag.size, seq_fft_tag.schedule, LogMaxSize);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_s0 <= 1'b0;
    end else if (ro_fft_advance) begin
      in_valid_s0 <= seq_fft_tag.valid;
    end
  end

  always_comb begin
    position_data[0] = in_data_s0;
    position_tag[0] = in_tag_s0;
    position_tag[0].valid = in_valid_s0;
  end

  // Queue the descriptor beside the samples
  assign desc_push = ro_fft_advance && in_valid_s0 && in_tag_s0.first;
  assign desc_in   = in_desc_s0;

  mrs_fifo_ram #(
      .Width(DescWidth),
      .Depth(DescEntries)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_push),
      .in_ready (desc_in_ready),
      .in_data  (desc_in),
      .out_valid(desc_out_valid),
      .out_ready(desc_pop),
      .out_data (desc_out),
      .level    (desc_level)
  );

  // S0, radix-2 for the largest size
  mrs_fft_bf #(
      .Delay     (MaxSize / 2),
      .InWidth   (FftWidth),
      .Exact     (1'b0),
      .EntrySize (LogMaxSize),
      .ShiftIndex(0),
      .UseRam    (1'b1)
  ) u_entry_bf (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(ro_fft_advance),
      .in_re  (position_data[0].re),
      .in_im  (position_data[0].im),
      .in_tag (position_tag[0]),
      .out_re (entry_re),
      .out_im (entry_im),
      .out_tag(entry_tag)
  );

  mrs_fft_exponent #(
      .LogResolution(LogMaxSize),
      .PairSize     (LogMaxSize + 1),
      .Radix2Size   (LogMaxSize)
  ) u_entry_exponent (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (ro_fft_advance),
      .in_data     ('{im: entry_im, re: entry_re}),
      .in_tag      (entry_tag),
      .out_data    (entry_twiddle_data),
      .out_tag     (entry_twiddle_tag),
      .out_exponent(entry_exponent)
  );

  mrs_fft_cmul #(
      .LogResolution(LogMaxSize),
      .SideWidth    (TagWidth)
  ) u_entry_cmul (
      .clk         (clk),
      .rst_n       (rst_n),
      .advance     (ro_fft_advance),
      .in_data     (entry_twiddle_data),
      .in_exponent (entry_exponent),
      .in_side     (entry_twiddle_tag),
      .out_data    (position_data[1]),
      .out_overflow(entry_cmul_overflow),
      .out_side    (entry_cmul_tag)
  );

  always_comb begin
    position_tag[1] = entry_cmul_tag;
    position_tag[1].overflow = entry_cmul_tag.overflow || entry_cmul_overflow;
  end

  // S1 to S5 at full size, R2^2 pairs
  for (genvar position = 1; position <= LastPair; position++) begin : g_pair
    localparam int unsigned LogBlock = LogMaxSize + 1 - 2 * position;
    localparam int unsigned FirstDelay = 1 << (LogBlock - 1);
    localparam int unsigned SecondDelay = 1 << (LogBlock - 2);

    logic signed [PairWidth-1:0] half_re;
    logic signed [PairWidth-1:0] half_im;
    fft_tag_t half_tag;
    logic signed [PairWidth-1:0] turned_re;
    logic signed [PairWidth-1:0] turned_im;
    fft_tag_t turned_tag;
    fft_word_t pair_re;
    fft_word_t pair_im;
    fft_tag_t pair_tag;
    fft_cplx_t twiddle_data;
    fft_tag_t twiddle_tag;
    // The eighth-turn rotator takes the two low bits, the top bit is zero there
    /* verilator lint_off UNUSEDSIGNAL */
    logic [LogBlock-1:0] twiddle_exponent;
    /* verilator lint_on UNUSEDSIGNAL */
    fft_tag_t rotated_tag;
    logic rotated_overflow;

    // First butterfly, exact
    mrs_fft_bf #(
        .Delay     (FirstDelay),
        .InWidth   (FftWidth),
        .Exact     (1'b1),
        .EntrySize (LogBlock),
        .ShiftIndex(position),
        .UseRam    (FirstDelay >= RamMinDelay)
    ) u_first_bf (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance(ro_fft_advance),
        .in_re  (position_data[position].re),
        .in_im  (position_data[position].im),
        .in_tag (position_tag[position]),
        .out_re (half_re),
        .out_im (half_im),
        .out_tag(half_tag)
    );

    mrs_fft_rotate #(
        .Width    (PairWidth),
        .LogBlock (LogBlock),
        .EntrySize(LogBlock)
    ) u_rotate (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance(ro_fft_advance),
        .in_re  (half_re),
        .in_im  (half_im),
        .in_tag (half_tag),
        .out_re (turned_re),
        .out_im (turned_im),
        .out_tag(turned_tag)
    );

    // Second butterfly, also the radix-2 entry for even sizes
    mrs_fft_bf #(
        .Delay     (SecondDelay),
        .InWidth   (PairWidth),
        .Exact     (1'b0),
        .EntrySize (LogBlock - 1),
        .ShiftIndex(position),
        .UseRam    (SecondDelay >= RamMinDelay)
    ) u_second_bf (
        .clk    (clk),
        .rst_n  (rst_n),
        .advance(ro_fft_advance),
        .in_re  (turned_re),
        .in_im  (turned_im),
        .in_tag (turned_tag),
        .out_re (pair_re),
        .out_im (pair_im),
        .out_tag(pair_tag)
    );

    mrs_fft_exponent #(
        .LogResolution(LogBlock),
        .PairSize     (LogBlock),
        .Radix2Size   (LogBlock - 1)
    ) u_exponent (
        .clk         (clk),
        .rst_n       (rst_n),
        .advance     (ro_fft_advance),
        .in_data     ('{im: pair_im, re: pair_re}),
        .in_tag      (pair_tag),
        .out_data    (twiddle_data),
        .out_tag     (twiddle_tag),
        .out_exponent(twiddle_exponent)
    );

    if (position < LastPair) begin : g_cmul
      mrs_fft_cmul #(
          .LogResolution(LogBlock),
          .SideWidth    (TagWidth)
      ) u_cmul (
          .clk         (clk),
          .rst_n       (rst_n),
          .advance     (ro_fft_advance),
          .in_data     (twiddle_data),
          .in_exponent (twiddle_exponent),
          .in_side     (twiddle_tag),
          .out_data    (position_data[position+1]),
          .out_overflow(rotated_overflow),
          .out_side    (rotated_tag)
      );
    end else begin : g_w8
      mrs_fft_w8 #(
          .SideWidth(TagWidth)
      ) u_w8 (
          .clk         (clk),
          .rst_n       (rst_n),
          .advance     (ro_fft_advance),
          .in_data     (twiddle_data),
          .in_exponent (twiddle_exponent[1:0]),
          .in_side     (twiddle_tag),
          .out_data    (position_data[position+1]),
          .out_overflow(rotated_overflow),
          .out_side    (rotated_tag)
      );
    end

    always_comb begin
      position_tag[position+1] = rotated_tag;
      position_tag[position+1].overflow = rotated_tag.overflow || rotated_overflow;
    end
  end

  // S6 at full size, radix-2 of adjacent samples
  mrs_fft_bf #(
      .Delay     (1),
      .InWidth   (FftWidth),
      .Exact     (1'b0),
      .EntrySize (1),
      .ShiftIndex(LastPosition),
      .UseRam    (1'b0)
  ) u_final_bf (
      .clk    (clk),
      .rst_n  (rst_n),
      .advance(ro_fft_advance),
      .in_re  (position_data[LastPosition].re),
      .in_im  (position_data[LastPosition].im),
      .in_tag (position_tag[LastPosition]),
      .out_re (final_re),
      .out_im (final_im),
      .out_tag(final_tag)
  );

  // Count advancing cycles after reset until real input reaches the output
  // register. Delay-line memories are not reset and may hold valid-looking tags.
  assign filled = (fill_q == FillLast);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (ro_fft_advance && !filled) begin
      fill_q <= fill_q + 1'b1;
    end
  end

  assign final_valid = final_tag.valid && filled;

  // Register the output and take the descriptor with a first sample
  assign desc_pop = ro_fft_advance && final_valid && final_tag.first;

  always_ff @(posedge clk) begin
    if (ro_fft_advance) begin
      out_data_q.re <= final_re;
      out_data_q.im <= final_im;
    end
    if (desc_pop) begin
      out_desc_q <= desc_out;
    end
  end

  // Reset the output tag so that the port is known from reset. Until the
  // pipeline has filled, the fields other than valid still come from delay
  // lines that are not reset. Do not clear the tag of invalid samples,
  // because the flow checker follows invalid slots to the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tag_q <= '0;
    end else if (ro_fft_advance) begin
      out_tag_q <= final_tag;
      out_tag_q.valid <= final_valid;
    end
  end

  assign fft_ro_tag  = out_tag_q;
  assign fft_ro_data = out_data_q;
  assign fft_ro_desc = out_desc_q;

endmodule
