// Reorder proof harness set-up

  localparam int unsigned CountWidth = LogMaxSize + 1;
  localparam int unsigned WindowWidth = BinCountWidth + 1;
  localparam size_code_t SizeMin = SizeCodeWidth'(LogMinFftSize);
  localparam size_code_t SizeMax = SizeCodeWidth'(LogMaxSize);

  // The outputs are watched by the bound checker and the harness
  /* verilator lint_off UNUSEDSIGNAL */
  logic ro_fft_advance;
  logic ro_sink_valid;
  sample_t ro_sink_sample;
  xform_tag_t ro_sink_tag;
  logic ro_host_saturate;
  logic ro_host_ecc_single;
  logic ro_host_ecc_double;
  /* verilator lint_on UNUSEDSIGNAL */

  logic started_q = 1'b0;
  logic in_take;
  logic in_busy_q;
  size_code_t in_size_q;
  logic [CountWidth-1:0] in_count_q;
  logic [CountWidth-1:0] in_position;
  logic [CountWidth-1:0] in_final;
  logic window_ok;

  mrs_reorder #(
      .LogMaxSize(LogMaxSize),
      .Entries   (Entries)
  ) u_reorder (
      .clk               (clk),
      .rst_n             (rst_n),
      .ro_fft_advance    (ro_fft_advance),
      .fft_ro_data       (fft_ro_data),
      .fft_ro_tag        (fft_ro_tag),
      .fft_ro_desc       (fft_ro_desc),
      .ro_sink_valid     (ro_sink_valid),
      .ro_sink_ready     (ro_sink_ready),
      .ro_sink_sample    (ro_sink_sample),
      .ro_sink_tag       (ro_sink_tag),
      .host_ro_inject    (host_ro_inject),
      .ro_host_saturate  (ro_host_saturate),
      .ro_host_ecc_single(ro_host_ecc_single),
      .ro_host_ecc_double(ro_host_ecc_double)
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

  // Follow the FFT output transform
  assign in_take = ro_fft_advance && fft_ro_tag.valid;
  assign in_position = fft_ro_tag.first ? '0 : in_count_q;
  assign in_final = (CountWidth'(1) << fft_ro_tag.size) - 1'b1;
  assign window_ok = (fft_ro_desc.job != JobRange) || ((fft_ro_desc.bin_count != '0) &&
      (WindowWidth'(fft_ro_desc.bin_start) + WindowWidth'(fft_ro_desc.bin_count) <=
       (WindowWidth'(1) << fft_ro_tag.size)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_busy_q <= 1'b0;
      in_count_q <= '0;
      in_size_q <= '0;
    end else if (in_take) begin
      in_busy_q <= !fft_ro_tag.last;
      in_count_q <= in_position + 1'b1;
      in_size_q <= fft_ro_tag.size;
    end
  end

  // Keep to the output protocol of the FFT and the window rule
  always_comb begin
    assume (host_ro_inject == '0);
    if (rst_n && in_take && fft_ro_tag.first) begin
      assume (fft_ro_tag.size >= SizeMin && fft_ro_tag.size <= SizeMax);
      assume (window_ok);
    end
    if (rst_n && ro_fft_advance && in_busy_q) begin
      assume (fft_ro_tag.valid && !fft_ro_tag.first);
      assume (fft_ro_tag.size == in_size_q);
    end
    if (rst_n && in_take && !in_busy_q) begin
      assume (fft_ro_tag.first);
    end
    if (rst_n && in_take) begin
      assume (fft_ro_tag.last == (in_position == in_final));
    end
  end
