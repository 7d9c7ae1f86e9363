// Reorder read side

module mrs_reorder_read #(
    parameter int unsigned LogMaxSize = mrs_pkg::LogMaxFftSize,
    parameter int unsigned NumBanks = 2,
    parameter int unsigned RowWidth = 12,
    parameter int unsigned RingPtrWidth = 14,
    parameter int unsigned RegionDepth = 1024
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             sched_read_load,
    input  logic                                             desc_read_valid,
    output logic                                             desc_read_ready,
    input  mrs_pkg::xform_desc_t                             desc_read_desc,
    input  mrs_pkg::size_code_t                              desc_read_size,
    input  logic                                             desc_read_overflow,
    input  logic                                             write_read_region_done,
    output logic                 [         RingPtrWidth-1:0] read_write_free_ptr,
    output logic                                             read_ring_valid,
    output logic                 [             RowWidth-1:0] read_ring_row,
    input  logic                 [mrs_pkg::EccWordWidth-1:0] ring_read_code        [NumBanks],
    output logic                                             ro_sink_valid,
    input  logic                                             ro_sink_ready,
    output mrs_pkg::sample_t                                 ro_sink_sample,
    output mrs_pkg::xform_tag_t                              ro_sink_tag,
    output logic                                             ro_host_ecc_single,
    output logic                                             ro_host_ecc_double
);

  import mrs_pkg::BinWidth;
  import mrs_pkg::AuxWidth;
  import mrs_pkg::ChannelWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::IndexWidth;
  import mrs_pkg::job_t;
  import mrs_pkg::EccDataWidth;
  import mrs_pkg::EccWordWidth;
  import mrs_pkg::JobRange;
  import mrs_pkg::ShiftTotalWidth;
  import mrs_pkg::sample_t;
  import mrs_pkg::size_code_t;
  import mrs_pkg::xform_desc_t;
  import mrs_pkg::xform_tag_t;

  localparam int unsigned OffsetWidth = LogMaxSize;
  localparam int unsigned RegionCountWidth = $clog2(RegionDepth) + 1;
  localparam int unsigned PrepDepth = 4;
  localparam int unsigned PrepLevelWidth = $clog2(PrepDepth + 1);
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);
  localparam int unsigned Even = 0;
  localparam int unsigned Odd = 1;
  localparam int unsigned NumHalves = 2;

  typedef struct packed {
    job_t job;
    logic [FrameIdWidth-1:0] frame;
    logic [ChannelWidth-1:0] channel;
    logic [IndexWidth-1:0] index;
    logic [AuxWidth-1:0] aux;
    size_code_t size;
    logic [ShiftTotalWidth-1:0] shift_total;
    logic overflow;
  } region_tag_t;

  typedef struct packed {
    region_tag_t tag;
    logic [RingPtrWidth-1:0] region_end;
    logic [OffsetWidth-1:0] last_offset;
    logic start_odd;
    logic last_even;
    logic empty;
  } region_t;

  typedef struct packed {
    region_t region;
    logic [RingPtrWidth-1:0] first_row;
    logic [OffsetWidth-1:0] first_offset;
  } prep_t;

  typedef struct packed {
    region_tag_t tag;
    logic [BinWidth-1:0] bin;
    logic [NumHalves-1:0] keep;
    logic [NumHalves-1:0] first;
    logic [NumHalves-1:0] last;
  } meta_t;

  typedef struct packed {
    meta_t meta;
    sample_t [NumHalves-1:0] sample;
    logic [NumHalves-1:0] ecc_single;
    logic [NumHalves-1:0] ecc_double;
  } row_t;

  // Region preparation
  logic [RingPtrWidth-1:0] next_base_q;
  logic desc_pop;
  logic p1_valid;
  xform_desc_t p1_desc;
  size_code_t p1_size;
  logic p1_overflow;
  logic [RingPtrWidth-1:0] p1_base;
  logic [RingPtrWidth-1:0] p1_points;
  logic p1_range;
  logic [OffsetWidth-1:0] p1_start;
  logic [RingPtrWidth-1:0] p1_count;

  logic p2_valid;
  region_tag_t p2_tag;
  logic [RingPtrWidth-1:0] p2_points;
  logic [RingPtrWidth-1:0] p2_first_row;
  logic [RingPtrWidth-1:0] p2_region_end;
  logic [OffsetWidth-1:0] p2_start;
  logic [RingPtrWidth-1:0] p2_last_bin;
  logic p2_count_zero;
  logic [OffsetWidth-1:0] p2_last_clamped;
  logic p2_empty;
  prep_t p2_prep;

  // The credit counts keep room in both queues, the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic prep_in_ready;
  logic out_in_ready;
  logic [OutLevelWidth-1:0] out_level;
  /* verilator lint_on UNUSEDSIGNAL */
  logic prep_out_valid;
  logic prep_out_ready;
  prep_t prep_out;
  logic [PrepLevelWidth-1:0] prep_level;

  // Row issue
  logic [RegionCountWidth-1:0] regions_ready_q;
  logic cur_valid_q;
  region_t cur_region_q;
  logic [RingPtrWidth-1:0] cur_row_q;
  logic [OffsetWidth-1:0] cur_offset_q;
  logic cur_first_q;
  logic cur_last;
  logic cur_bank_even;
  logic issue;
  logic retire;
  logic cur_done;
  logic cur_load;
  logic [OutLevelWidth-1:0] outstanding_q;
  logic out_pop;

  // Read pipeline
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  meta_t meta_s0;
  meta_t meta_s1;
  meta_t meta_s2;
  meta_t meta_s3;
  logic bank_even_s1;
  logic bank_even_s2;
  logic [EccWordWidth-1:0] code_s3[NumHalves];
  row_t row_s3;
  row_t row_s4;

  // Output
  logic out_valid;
  row_t out_row;
  logic half_q;
  logic present_odd;
  logic final_half;
  logic sink_load;
  xform_tag_t sink_tag;

  // Fetch a descriptor while the preparation queue has room
  assign desc_pop = desc_read_valid &&
      ((32'(prep_level) + 32'(p1_valid) + 32'(p2_valid)) < PrepDepth);
  assign desc_read_ready = desc_pop;

  // Give every region its base in transform order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_base_q <= '0;
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
    end else begin
      if (desc_pop) begin
        next_base_q <= next_base_q + (RingPtrWidth'(1) << desc_read_size);
      end
      p1_valid <= desc_pop;
      p2_valid <= p1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_pop) begin
      p1_desc <= desc_read_desc;
      p1_size <= desc_read_size;
      p1_overflow <= desc_read_overflow;
      p1_base <= next_base_q;
    end
  end

  // Choose the window
  assign p1_points = RingPtrWidth'(1) << p1_size;
  assign p1_range  = p1_desc.job == JobRange;
  assign p1_start  = p1_range ? p1_desc.bin_start[OffsetWidth-1:0] : '0;
  assign p1_count  = p1_range ? RingPtrWidth'(p1_desc.bin_count) : p1_points;

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_tag <= '{
          job: p1_desc.job,
          frame: p1_desc.frame,
          channel: p1_desc.channel,
          index: p1_desc.index,
          aux: p1_desc.aux,
          size: p1_size,
          shift_total: ShiftTotalWidth'(p1_desc.fft_shift) + ShiftTotalWidth'(p1_desc.out_shift),
          overflow: p1_overflow
      };
      p2_points <= p1_points;
      p2_first_row <= p1_base + RingPtrWidth'({p1_start[OffsetWidth-1:1], 1'b0});
      p2_region_end <= p1_base + p1_points;
      p2_start <= p1_start;
      p2_last_bin <= RingPtrWidth'(p1_start) + p1_count - 1'b1;
      p2_count_zero <= p1_count == '0;
    end
  end

  // Drop bins past the transform and skip empty windows
  assign p2_empty = p2_count_zero || (RingPtrWidth'(p2_start) >= p2_points);
  assign p2_last_clamped = (p2_last_bin >= p2_points) ?
      OffsetWidth'(p2_points - 1'b1) : OffsetWidth'(p2_last_bin);
  assign p2_prep = '{
          region: '{
              tag: p2_tag,
              region_end: p2_region_end,
              last_offset: {p2_last_clamped[OffsetWidth-1:1], 1'b0},
              start_odd: p2_start[0],
              last_even: !p2_last_clamped[0],
              empty: p2_empty
          },
          first_row: p2_first_row,
          first_offset: {p2_start[OffsetWidth-1:1], 1'b0}
      };

  mrs_fifo #(
      .Width($bits(prep_t)),
      .Depth(PrepDepth)
  ) u_prep (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (p2_valid),
      .in_ready (prep_in_ready),
      .in_data  (p2_prep),
      .out_valid(prep_out_valid),
      .out_ready(prep_out_ready),
      .out_data (prep_out),
      .level    (prep_level)
  );

  // Issue one row per read slot while the output queue has room
  assign cur_last = cur_offset_q == cur_region_q.last_offset;
  assign issue = sched_read_load && cur_valid_q && !cur_region_q.empty &&
      (outstanding_q < OutLevelWidth'(OutDepth));
  assign retire = sched_read_load && cur_valid_q && cur_region_q.empty;
  assign cur_done = (issue && cur_last) || retire;

  // Start a region only once all its entries are written
  assign cur_load = prep_out_valid && (regions_ready_q != '0) && (!cur_valid_q || cur_done);
  assign prep_out_ready = cur_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regions_ready_q <= '0;
    end else if (write_read_region_done && !cur_load) begin
      regions_ready_q <= regions_ready_q + 1'b1;
    end else if (!write_read_region_done && cur_load) begin
      regions_ready_q <= regions_ready_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else if (cur_load) begin
      cur_valid_q <= 1'b1;
    end else if (cur_done) begin
      cur_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cur_load) begin
      cur_region_q <= prep_out.region;
      cur_row_q <= prep_out.first_row;
      cur_offset_q <= prep_out.first_offset;
      cur_first_q <= 1'b1;
    end else if (issue) begin
      cur_row_q <= cur_row_q + RingPtrWidth'(2);
      cur_offset_q <= cur_offset_q + OffsetWidth'(2);
      cur_first_q <= 1'b0;
    end
  end

  // Free the entries up to the next row, or the whole region at its end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_write_free_ptr <= '0;
    end else if (cur_done) begin
      read_write_free_ptr <= cur_region_q.region_end;
    end else if (issue) begin
      read_write_free_ptr <= cur_row_q + RingPtrWidth'(2);
    end
  end

  // Count rows from issue until they leave the output queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (issue && !out_pop) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (!issue && out_pop) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  // The even entry of a row sits in the bank named by the offset's msb
  assign cur_bank_even = cur_offset_q[cur_region_q.tag.size-1'b1];

  assign read_ring_valid = issue;
  assign read_ring_row = cur_row_q[RowWidth:1];

  assign meta_s0 = '{
          tag: cur_region_q.tag,
          bin: cur_offset_q,
          keep: {!(cur_last && cur_region_q.last_even), !(cur_first_q && cur_region_q.start_odd)},
          first: {cur_first_q && cur_region_q.start_odd, cur_first_q && !cur_region_q.start_odd},
          last: {cur_last && !cur_region_q.last_even, cur_last && cur_region_q.last_even}
      };

  // Follow the ring access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      meta_s1 <= meta_s0;
      bank_even_s1 <= cur_bank_even;
    end
    if (valid_s1) begin
      meta_s2 <= meta_s1;
      bank_even_s2 <= bank_even_s1;
    end
    if (valid_s2) begin
      meta_s3 <= meta_s2;
      code_s3[Even] <= ring_read_code[bank_even_s2];
      code_s3[Odd] <= ring_read_code[!bank_even_s2];
    end
    if (valid_s3) begin
      row_s4 <= row_s3;
    end
  end

  // Correct and check both entries
  for (genvar half = 0; half < NumHalves; half++) begin : g_decode
    logic [EccDataWidth-1:0] data_s3;

    mrs_secded_dec u_dec (
        .in_code   (code_s3[half]),
        .out_data  (data_s3),
        .out_single(row_s3.ecc_single[half]),
        .out_double(row_s3.ecc_double[half])
    );

    assign row_s3.sample[half] = data_s3;
  end

  assign row_s3.meta = meta_s3;

  mrs_fifo #(
      .Width($bits(row_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s4),
      .in_ready (out_in_ready),
      .in_data  (row_s4),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_row),
      .level    (out_level)
  );

  // Send the kept entries of each row, even one first
  assign present_odd = half_q || !out_row.meta.keep[Even];
  assign final_half = present_odd || !out_row.meta.keep[Odd];
  assign sink_load = out_valid && (!ro_sink_valid || ro_sink_ready);
  assign out_pop = sink_load && final_half;

  assign sink_tag = '{
          job: out_row.meta.tag.job,
          frame: out_row.meta.tag.frame,
          channel: out_row.meta.tag.channel,
          index: out_row.meta.tag.index,
          aux: out_row.meta.tag.aux,
          bin: out_row.meta.bin | BinWidth'(present_odd),
          size: out_row.meta.tag.size,
          shift_total: out_row.meta.tag.shift_total,
          overflow: out_row.meta.tag.overflow,
          ecc_error: out_row.ecc_double[present_odd],
          first: out_row.meta.first[present_odd],
          last: out_row.meta.last[present_odd]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
      ro_sink_valid <= 1'b0;
      ro_host_ecc_single <= 1'b0;
      ro_host_ecc_double <= 1'b0;
    end else begin
      if (sink_load) begin
        half_q <= !final_half;
      end
      if (sink_load) begin
        ro_sink_valid <= 1'b1;
      end else if (ro_sink_ready) begin
        ro_sink_valid <= 1'b0;
      end
      ro_host_ecc_single <= sink_load && out_row.ecc_single[present_odd];
      ro_host_ecc_double <= sink_load && out_row.ecc_double[present_odd];
    end
  end

  always_ff @(posedge clk) begin
    if (sink_load) begin
      ro_sink_sample <= out_row.sample[present_odd];
      ro_sink_tag <= sink_tag;
    end
  end

endmodule
