// FFT and reorder testbench harness

module mrs_fft_tb
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxSize = LogMaxFftSize,
    parameter int unsigned DescEntries = DescFifoEntries,
    parameter int unsigned RingLogMaxSize = LogMaxSize,
    parameter int unsigned RingEntries = ReorderEntries
) (
    input logic clk,
    input logic rst_n,

    // FFT input
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input size_code_t in_size,
    input logic [$bits(fft_schedule_t)-1:0] in_schedule,
    input fft_word_t in_re,
    input fft_word_t in_im,

    // Transform descriptor
    input logic [$bits(job_t)-1:0] desc_job,
    input logic [FrameIdWidth-1:0] desc_frame,
    input logic [ChannelWidth-1:0] desc_channel,
    input logic [IndexWidth-1:0] desc_index,
    input logic [AuxWidth-1:0] desc_aux,
    input logic [OutShiftWidth-1:0] desc_out_shift,
    input logic [BinWidth-1:0] desc_bin_start,
    input logic [BinCountWidth-1:0] desc_bin_count,

    // Consumer and host
    input logic sink_ready,
    input logic [1:0] host_ro_inject,

    output logic advance,

    // FFT output observation
    output logic fft_out_valid,
    output logic fft_out_first,
    output logic fft_out_last,
    output logic fft_out_overflow,
    output size_code_t fft_out_size,
    output fft_word_t fft_out_re,
    output fft_word_t fft_out_im,
    output logic [FftShiftWidth-1:0] fft_out_shift,
    output logic [FftShiftWidth+$bits(fft_tag_t)+$bits(fft_cplx_t)-1:0] fft_out_word,

    // Reorder output
    output logic sink_valid,
    output sample_word_t sink_i,
    output sample_word_t sink_q,
    output logic [$bits(job_t)-1:0] sink_job,
    output logic [FrameIdWidth-1:0] sink_frame,
    output logic [ChannelWidth-1:0] sink_channel,
    output logic [IndexWidth-1:0] sink_index,
    output logic [AuxWidth-1:0] sink_aux,
    output logic [BinWidth-1:0] sink_bin,
    output size_code_t sink_size,
    output logic [ShiftTotalWidth-1:0] sink_shift_total,
    output logic sink_overflow,
    output logic sink_ecc_error,
    output logic sink_first,
    output logic sink_last,
    output logic [$bits(xform_tag_t)+$bits(sample_t)-1:0] sink_word,

    // Host status pulses
    output logic saturate,
    output logic ecc_single,
    output logic ecc_double,

    // Build sizes
    output logic [31:0] log_max_size,
    output logic [31:0] ring_log_max_size,
    output logic [31:0] ring_entries,

    // Counters
    output logic [31:0] cycle_count,
    output logic [31:0] advance_low_count,
    output logic [31:0] in_taken_count,
    output logic [31:0] sink_accept_count,
    output logic [31:0] saturate_count,
    output logic [31:0] ecc_single_count,
    output logic [31:0] ecc_double_count
);

  fft_cplx_t seq_fft_data;
  fft_tag_t seq_fft_tag;
  xform_desc_t seq_fft_desc;
  fft_cplx_t fft_ro_data;
  fft_tag_t fft_ro_tag;
  xform_desc_t fft_ro_desc;
  logic ro_fft_advance;
  sample_t ro_sink_sample;
  xform_tag_t ro_sink_tag;

  // Pack the input
  always_comb begin
    seq_fft_data.re = in_re;
    seq_fft_data.im = in_im;
    seq_fft_tag.valid = in_valid;
    seq_fft_tag.first = in_first;
    seq_fft_tag.last = in_last;
    seq_fft_tag.size = in_size;
    seq_fft_tag.schedule = fft_schedule_t'(in_schedule);
    seq_fft_tag.overflow = 1'b0;
    seq_fft_desc.job = job_t'(desc_job);
    seq_fft_desc.frame = desc_frame;
    seq_fft_desc.channel = desc_channel;
    seq_fft_desc.index = desc_index;
    seq_fft_desc.aux = desc_aux;
    seq_fft_desc.fft_shift = '0;
    seq_fft_desc.out_shift = desc_out_shift;
    seq_fft_desc.bin_start = desc_bin_start;
    seq_fft_desc.bin_count = desc_bin_count;
  end

  mrs_fft #(
      .LogMaxSize (LogMaxSize),
      .DescEntries(DescEntries)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .ro_fft_advance(ro_fft_advance),
      .seq_fft_data(seq_fft_data),
      .seq_fft_tag(seq_fft_tag),
      .seq_fft_desc(seq_fft_desc),
      .fft_ro_data(fft_ro_data),
      .fft_ro_tag(fft_ro_tag),
      .fft_ro_desc(fft_ro_desc)
  );

  mrs_reorder #(
      .LogMaxSize(RingLogMaxSize),
      .Entries   (RingEntries)
  ) u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .ro_fft_advance(ro_fft_advance),
      .fft_ro_data(fft_ro_data),
      .fft_ro_tag(fft_ro_tag),
      .fft_ro_desc(fft_ro_desc),
      .ro_sink_valid(sink_valid),
      .ro_sink_ready(sink_ready),
      .ro_sink_sample(ro_sink_sample),
      .ro_sink_tag(ro_sink_tag),
      .host_ro_inject(host_ro_inject),
      .ro_host_saturate(saturate),
      .ro_host_ecc_single(ecc_single),
      .ro_host_ecc_double(ecc_double)
  );

  assign log_max_size = LogMaxSize;
  assign ring_log_max_size = RingLogMaxSize;
  assign ring_entries = RingEntries;

  // Break out the FFT output
  assign advance = ro_fft_advance;
  assign fft_out_valid = fft_ro_tag.valid;
  assign fft_out_first = fft_ro_tag.first;
  assign fft_out_last = fft_ro_tag.last;
  assign fft_out_overflow = fft_ro_tag.overflow;
  assign fft_out_size = fft_ro_tag.size;
  assign fft_out_re = fft_ro_data.re;
  assign fft_out_im = fft_ro_data.im;
  assign fft_out_shift = fft_ro_desc.fft_shift;
  assign fft_out_word = {fft_ro_desc.fft_shift, fft_ro_tag, fft_ro_data};

  // Break out the reorder output
  assign sink_i = ro_sink_sample.i;
  assign sink_q = ro_sink_sample.q;
  assign sink_job = ro_sink_tag.job;
  assign sink_frame = ro_sink_tag.frame;
  assign sink_channel = ro_sink_tag.channel;
  assign sink_index = ro_sink_tag.index;
  assign sink_aux = ro_sink_tag.aux;
  assign sink_bin = ro_sink_tag.bin;
  assign sink_size = ro_sink_tag.size;
  assign sink_shift_total = ro_sink_tag.shift_total;
  assign sink_overflow = ro_sink_tag.overflow;
  assign sink_ecc_error = ro_sink_tag.ecc_error;
  assign sink_first = ro_sink_tag.first;
  assign sink_last = ro_sink_tag.last;
  assign sink_word = {ro_sink_tag, ro_sink_sample};

  // Count events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
      advance_low_count <= '0;
      in_taken_count <= '0;
      sink_accept_count <= '0;
      saturate_count <= '0;
      ecc_single_count <= '0;
      ecc_double_count <= '0;
    end else begin
      cycle_count <= cycle_count + 32'd1;
      if (!ro_fft_advance) advance_low_count <= advance_low_count + 32'd1;
      if (ro_fft_advance && in_valid) in_taken_count <= in_taken_count + 32'd1;
      if (sink_valid && sink_ready) sink_accept_count <= sink_accept_count + 32'd1;
      if (saturate) saturate_count <= saturate_count + 32'd1;
      if (ecc_single) ecc_single_count <= ecc_single_count + 32'd1;
      if (ecc_double) ecc_double_count <= ecc_double_count + 32'd1;
    end
  end

endmodule
