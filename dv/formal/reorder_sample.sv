// Reorder sample order proof harness

module mrs_reorder_sample_fv
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxSize = 3,
    parameter int unsigned Entries    = 16
) (
    input logic              clk,
    input logic              rst_n,
    input fft_cplx_t         fft_ro_data,
    input fft_tag_t          fft_ro_tag,
    input xform_desc_t       fft_ro_desc,
    input logic              ro_sink_ready,
    input logic        [1:0] host_ro_inject
);

  localparam int unsigned Points = 1 << LogMaxSize;
  localparam int unsigned OffsetWidth = LogMaxSize;
  localparam int unsigned PtrWidth = $clog2(Entries) + 1;
  localparam int unsigned AheadWidth = 8;
  localparam int unsigned DescDepth = 8;
  localparam int unsigned DescOutDepth = 4;
  localparam int unsigned PrepDepth = 4;
  localparam int unsigned RowDepth = 8;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [AheadWidth-1:0] ahead_t;
  typedef logic [OffsetWidth-1:0] offset_t;

  // Copies of the reorder's internal records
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
    ptr_t region_end;
    offset_t last_offset;
    logic start_odd;
    logic last_even;
    logic empty;
  } region_t;

  typedef struct packed {
    region_t region;
    ptr_t first_row;
    offset_t first_offset;
  } prep_t;

  typedef struct packed {
    region_tag_t tag;
    logic [BinWidth-1:0] bin;
    logic [1:0] keep;
    logic [1:0] first;
    logic [1:0] last;
  } meta_t;

  typedef struct packed {
    meta_t meta;
    sample_t [1:0] sample;
    logic [1:0] ecc_single;
    logic [1:0] ecc_double;
  } row_t;

  typedef struct packed {
    xform_desc_t desc;
    size_code_t size;
    logic overflow;
  } record_t;

`include "reorder_harness.svh"

  logic followed_start;
  logic followed_busy;
  ahead_t followed_ahead;
  logic followed_out;
  logic followed_tag_kept;
  logic followed_in_q;
  logic followed_sample;
  xform_desc_t followed_desc_q;
  logic followed_overflow_q;
  logic [WindowWidth-1:0] followed_first_bin;
  logic [WindowWidth-1:0] followed_last_bin;
  logic [WindowWidth-1:0] followed_last_index;
  logic [ShiftTotalWidth-1:0] followed_shift;
  region_tag_t followed_tag;
  offset_t followed_first_offset;
  offset_t followed_last_offset;
  logic followed_start_odd;
  logic followed_last_even;
  logic [WindowWidth-1:0] out_index_q;
  logic out_first;
  logic out_last;
  logic [WindowWidth-1:0] out_bin;

  // Keep output shifts within the limit
  always_comb begin
    if (rst_n && in_take && fft_ro_tag.first) begin
      assume (fft_ro_desc.out_shift <= OutShiftWidth'(MaxOutShift));
    end
  end

  // Take the followed transform and sample from the checker
  assign followed_start = u_reorder.u_reorder_flow_chk.track_start;
  assign followed_busy = u_reorder.u_reorder_flow_chk.track_busy_q;
  assign followed_ahead = u_reorder.u_reorder_flow_chk.track_ahead_q;
  assign followed_out = u_reorder.u_reorder_flow_chk.track_mine;
  assign followed_tag_kept = u_reorder.u_reorder_flow_chk.tag_kept;

  // Record the descriptor and overflow of the followed transform
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      followed_in_q <= 1'b0;
    end else if (followed_start) begin
      followed_in_q <= !fft_ro_tag.last;
    end else if (in_take && fft_ro_tag.last) begin
      followed_in_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (followed_start) begin
      followed_desc_q <= fft_ro_desc;
      followed_overflow_q <= fft_ro_tag.overflow;
    end else if (followed_in_q && in_take) begin
      followed_overflow_q <= followed_overflow_q || fft_ro_tag.overflow;
    end
  end

  // Give every other transform zero data, overflow and passenger fields.
  // Only job, size and window steer the reorder, so the followed transform's
  // free values stand for all.
  assign followed_sample = followed_start || (followed_in_q && in_take);

  always_comb begin
    if (rst_n && in_take && !followed_sample) begin
      assume (fft_ro_data == '0 && !fft_ro_tag.overflow);
    end
    if (rst_n && in_take && fft_ro_tag.first && !followed_start) begin
      assume (fft_ro_desc.frame == '0 && fft_ro_desc.channel == '0 && fft_ro_desc.index == '0 &&
              fft_ro_desc.aux == '0 && fft_ro_desc.fft_shift == '0 &&
              fft_ro_desc.out_shift == '0);
    end
  end

  // Derive the window and tag of the followed transform
  assign followed_first_bin = (followed_desc_q.job == JobRange) ?
      WindowWidth'(followed_desc_q.bin_start) : '0;
  assign followed_last_bin = (followed_desc_q.job == JobRange) ?
      WindowWidth'(followed_desc_q.bin_start) + WindowWidth'(followed_desc_q.bin_count) - 1'b1 :
      WindowWidth'(Points - 1);
  assign followed_last_index = followed_last_bin - followed_first_bin;
  assign followed_shift = ShiftTotalWidth'(followed_desc_q.fft_shift) +
      ShiftTotalWidth'(followed_desc_q.out_shift);
  assign followed_first_offset = {followed_first_bin[OffsetWidth-1:1], 1'b0};
  assign followed_last_offset = {followed_last_bin[OffsetWidth-1:1], 1'b0};
  assign followed_start_odd = followed_first_bin[0];
  assign followed_last_even = !followed_last_bin[0];
  assign followed_tag = '{
          job: followed_desc_q.job,
          frame: followed_desc_q.frame,
          channel: followed_desc_q.channel,
          index: followed_desc_q.index,
          aux: followed_desc_q.aux,
          size: SizeMax,
          shift_total: followed_shift,
          overflow: followed_overflow_q
      };

  // Count the output samples of the followed transform
  always_ff @(posedge clk) begin
    if (followed_start) begin
      out_index_q <= '0;
    end else if (followed_out) begin
      out_index_q <= out_index_q + 1'b1;
    end
  end

  assign out_bin = WindowWidth'(ro_sink_tag.bin);
  assign out_first = out_index_q == '0;
  assign out_last = out_index_q == followed_last_index;

  // Proof forms, one expression each
  a_ro_sample_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(followed_out && out_bin != followed_first_bin + out_index_q));

  a_ro_sample_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(followed_out && ro_sink_tag.first != out_first));

  a_ro_sample_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(followed_out && ro_sink_tag.last != out_last));

  a_ro_sample_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(followed_out && !followed_tag_kept));

  a_ro_sample_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(followed_out && ro_sink_tag.shift_total != followed_shift));

  a_ro_sample_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(followed_out && ro_sink_tag.overflow != followed_overflow_q));

`ifndef FORMAL
  // Simulation forms
  a_ro_sample_bin_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      followed_out |-> out_bin == followed_first_bin + out_index_q);

  a_ro_sample_first_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      followed_out |-> ro_sink_tag.first == out_first);

  a_ro_sample_last_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      followed_out |-> ro_sink_tag.last == out_last);

  a_ro_sample_origin_sva :
  assert property (@(posedge clk) disable iff (!rst_n) followed_out |-> followed_tag_kept);

  a_ro_sample_shift_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      followed_out |-> ro_sink_tag.shift_total == followed_shift);

  a_ro_sample_overflow_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      followed_out |-> ro_sink_tag.overflow == followed_overflow_q);
`endif

  // Helper invariants over the reorder state
  logic [OffsetWidth-1:0] write_position;
  ptr_t write_base;
  ptr_t read_base;
  ptr_t free_ptr;
  logic s0_last;
  logic desc_handed;
  logic [3:0] desc_count;
  logic desc_pending;
  logic [3:0] desc_stored;
  logic [2:0] desc_write_ptr;
  logic [2:0] desc_read_ptr;
  logic desc_read_s1;
  logic desc_read_s2;
  logic desc_ram_write;
  logic [2:0] desc_ram_addr;
  logic [2:0] desc_out_level;
  logic p1_valid;
  logic p2_valid;
  logic [2:0] prep_level;
  logic cur_valid;
  region_t cur_region;
  ptr_t cur_row;
  offset_t cur_offset;
  logic cur_first;
  ptr_t cur_base;
  ptr_t next_region_base;
  logic [3:0] outstanding;
  logic [3:0] row_level;
  logic half;
  logic pipe_valid[4];
  meta_t pipe_meta[4];

  logic [DescDepth-1:0][$bits(record_t)-1:0] desc_ram;
  logic [DescOutDepth-1:0][$bits(record_t)-1:0] desc_out_entry;
  logic [DescOutDepth-1:0][2:0] desc_out_age;
  logic [DescOutDepth-1:0] desc_out_valid;
  logic [PrepDepth-1:0][$bits(prep_t)-1:0] prep_entry;
  logic [PrepDepth-1:0][2:0] prep_age;
  logic [PrepDepth-1:0] prep_valid;
  logic [RowDepth-1:0][$bits(row_t)-1:0] row_entry;
  logic [RowDepth-1:0][3:0] row_age;
  logic [RowDepth-1:0] row_valid;

  assign write_position = u_reorder.u_write.position_q;
  assign write_base = u_reorder.u_write.base_q;
  assign s0_last = u_reorder.u_write.valid_s0 && u_reorder.u_write.last_s0;
  assign desc_handed = u_reorder.u_write.write_desc_valid;
  assign desc_count = u_reorder.u_desc.count_q;
  assign desc_pending = u_reorder.u_desc.pending_valid_q;
  assign desc_stored = u_reorder.u_desc.stored_q;
  assign desc_write_ptr = u_reorder.u_desc.write_ptr_q;
  assign desc_read_ptr = u_reorder.u_desc.read_ptr_q;
  assign desc_read_s1 = u_reorder.u_desc.read_s1;
  assign desc_read_s2 = u_reorder.u_desc.read_s2;
  assign desc_ram_write = u_reorder.u_desc.ram_en_q && u_reorder.u_desc.ram_we_q;
  assign desc_ram_addr = u_reorder.u_desc.ram_addr_q;
  assign desc_out_level = u_reorder.u_desc.u_out.level_q;
  assign read_base = u_reorder.u_read.next_base_q;
  assign free_ptr = u_reorder.u_read.read_write_free_ptr;
  assign p1_valid = u_reorder.u_read.p1_valid;
  assign p2_valid = u_reorder.u_read.p2_valid;
  assign prep_level = u_reorder.u_read.u_prep.level_q;
  assign cur_valid = u_reorder.u_read.cur_valid_q;
  assign cur_region = u_reorder.u_read.cur_region_q;
  assign cur_row = u_reorder.u_read.cur_row_q;
  assign cur_offset = u_reorder.u_read.cur_offset_q;
  assign cur_first = u_reorder.u_read.cur_first_q;
  assign outstanding = u_reorder.u_read.outstanding_q;
  assign row_level = u_reorder.u_read.u_out.level_q;
  assign half = u_reorder.u_read.half_q;
  assign pipe_valid[0] = u_reorder.u_read.valid_s4;
  assign pipe_valid[1] = u_reorder.u_read.valid_s3;
  assign pipe_valid[2] = u_reorder.u_read.valid_s2;
  assign pipe_valid[3] = u_reorder.u_read.valid_s1;
  assign pipe_meta[0] = u_reorder.u_read.row_s4.meta;
  assign pipe_meta[1] = u_reorder.u_read.meta_s3;
  assign pipe_meta[2] = u_reorder.u_read.meta_s2;
  assign pipe_meta[3] = u_reorder.u_read.meta_s1;

  for (genvar place = 0; place < DescDepth; place++) begin : g_desc_ram
    assign desc_ram[place] = u_reorder.u_desc.u_ram.g_flop.mem[place];
  end
  assign desc_out_entry = u_reorder.u_desc.u_out.u_view.entry;
  assign desc_out_age = u_reorder.u_desc.u_out.u_view.entry_age;
  assign desc_out_valid = u_reorder.u_desc.u_out.u_view.entry_valid;
  assign prep_entry = u_reorder.u_read.u_prep.u_view.entry;
  assign prep_age = u_reorder.u_read.u_prep.u_view.entry_age;
  assign prep_valid = u_reorder.u_read.u_prep.u_view.entry_valid;
  assign row_entry = u_reorder.u_read.u_out.u_view.entry;
  assign row_age = u_reorder.u_read.u_out.u_view.entry_age;
  assign row_valid = u_reorder.u_read.u_out.u_view.entry_valid;

  // Check a stored descriptor record
  function automatic logic record_legal(record_t record);
    return record.size == SizeMax && ((record.desc.job != JobRange) ||
        ((record.desc.bin_count != '0) && (WindowWidth'(record.desc.bin_start) +
         WindowWidth'(record.desc.bin_count) <= WindowWidth'(Points))));
  endfunction

  function automatic logic record_followed(record_t record);
    return record.desc.job == followed_desc_q.job && record.desc.frame == followed_desc_q.frame &&
        record.desc.channel == followed_desc_q.channel &&
        record.desc.index == followed_desc_q.index && record.desc.aux == followed_desc_q.aux &&
        record.desc.fft_shift == followed_desc_q.fft_shift &&
        record.desc.out_shift == followed_desc_q.out_shift &&
        ((record.desc.job != JobRange) || (record.desc.bin_start == followed_desc_q.bin_start &&
         record.desc.bin_count == followed_desc_q.bin_count)) &&
        record.overflow == followed_overflow_q;
  endfunction

  function automatic logic record_checked(record_t record, ahead_t place);
    return record_legal(record) && (!(followed_busy && followed_ahead == place) ||
                                    record_followed(record));
  endfunction

  // Check a prepared region
  function automatic logic region_legal(region_t region);
    return region.tag.size == SizeMax && !region.empty && !region.last_offset[0] &&
        region.region_end[OffsetWidth-1:0] == '0;
  endfunction

  function automatic logic region_followed(region_t region);
    return region.tag == followed_tag && region.last_offset == followed_last_offset &&
        region.start_odd == followed_start_odd && region.last_even == followed_last_even;
  endfunction

  // Check an output row
  function automatic logic row_legal(meta_t meta);
    return meta.tag.size == SizeMax && meta.keep != '0 && !meta.bin[0] &&
        meta.bin < BinWidth'(Points) && meta.last != 2'b11 && meta.first != 2'b11 &&
        (!meta.last[0] || (meta.keep == 2'b01)) && (!meta.last[1] || meta.keep[1]) &&
        (!meta.first[0] || meta.keep[0]) && (!meta.first[1] || (meta.keep == 2'b10));
  endfunction

  function automatic logic row_followed(meta_t meta);
    logic [OffsetWidth-1:0] bin;
    logic at_first;
    logic at_last;
    bin = meta.bin[OffsetWidth-1:0];
    at_first = bin == followed_first_offset;
    at_last = bin == followed_last_offset;
    return meta.tag == followed_tag && bin >= followed_first_offset &&
        bin <= followed_last_offset &&
        meta.keep == {!(at_last && followed_last_even), !(at_first && followed_start_odd)} &&
        meta.first == {at_first && followed_start_odd, at_first && !followed_start_odd} &&
        meta.last == {at_last && !followed_last_even, at_last && followed_last_even};
  endfunction

  // Count the transforms inside, oldest first
  logic sink_last;
  ahead_t row_lasts;
  ahead_t row_older[RowDepth];
  ahead_t pipe_older[4];
  ahead_t rows_ahead;
  ahead_t cur_ahead;
  ahead_t prep_ahead;
  ahead_t desc_out_ahead;
  ahead_t desc_ram_ahead;
  ahead_t transforms_inside;
  logic sink_followed;
  logic row_is_followed[RowDepth];
  logic pipe_is_followed[4];
  logic [WindowWidth-1:0] followed_in_flight;
  logic [WindowWidth-1:0] next_bin;
  logic youngest_last;

  assign sink_last = ro_sink_valid && ro_sink_tag.last;

  always_comb begin
    row_lasts = '0;
    for (int place = 0; place < RowDepth; place++) begin
      meta_t meta;
      meta = row_t'(row_entry[place]).meta;
      row_older[place] = ahead_t'(sink_last);
      for (int other = 0; other < RowDepth; other++) begin
        meta_t other_meta;
        other_meta = row_t'(row_entry[other]).meta;
        if (row_valid[other] && row_age[other] < row_age[place] && other_meta.last != '0) begin
          row_older[place] = row_older[place] + 1'b1;
        end
      end
      if (row_valid[place] && meta.last != '0) begin
        row_lasts = row_lasts + 1'b1;
      end
    end
    pipe_older[0] = ahead_t'(sink_last) + row_lasts;
    for (int stage = 1; stage < 4; stage++) begin
      pipe_older[stage] = pipe_older[stage-1] +
          ahead_t'(pipe_valid[stage-1] && pipe_meta[stage-1].last != '0);
    end
    rows_ahead = pipe_older[3] + ahead_t'(pipe_valid[3] && pipe_meta[3].last != '0);
    cur_ahead = rows_ahead + ahead_t'(cur_valid);
    prep_ahead = cur_ahead + ahead_t'(prep_level) + ahead_t'(p2_valid) + ahead_t'(p1_valid);
    desc_out_ahead = prep_ahead + ahead_t'(desc_out_level) + ahead_t'(desc_read_s2) +
        ahead_t'(desc_read_s1);
    desc_ram_ahead = desc_out_ahead + ahead_t'(desc_stored);
    transforms_inside = desc_ram_ahead + ahead_t'(desc_pending) + ahead_t'(desc_handed) +
        ahead_t'(s0_last) + ahead_t'(in_busy_q);
  end

  // Count the followed samples between the read and the output
  assign sink_followed = followed_busy && followed_ahead == '0 && ro_sink_valid;

  always_comb begin
    followed_in_flight = WindowWidth'(sink_followed);
    for (int place = 0; place < RowDepth; place++) begin
      meta_t meta;
      meta = row_t'(row_entry[place]).meta;
      row_is_followed[place] = followed_busy && row_valid[place] &&
          row_older[place] == followed_ahead;
      if (row_is_followed[place]) begin
        followed_in_flight = followed_in_flight + WindowWidth'(meta.keep[0]) +
            WindowWidth'(meta.keep[1]) - WindowWidth'(row_age[place] == '0 && half);
      end
    end
    for (int stage = 0; stage < 4; stage++) begin
      pipe_is_followed[stage] = followed_busy && pipe_valid[stage] &&
          pipe_older[stage] == followed_ahead;
      if (pipe_is_followed[stage]) begin
        followed_in_flight = followed_in_flight + WindowWidth'(pipe_meta[stage].keep[0]) +
            WindowWidth'(pipe_meta[stage].keep[1]);
      end
    end
  end

  assign next_bin = followed_first_bin + out_index_q + WindowWidth'(sink_followed);

  // Find whether the youngest row inside closes its transform
  always_comb begin
    youngest_last = !ro_sink_valid || ro_sink_tag.last;
    for (int place = 0; place < RowDepth; place++) begin
      if (row_valid[place] && row_age[place] + 1'b1 == row_level) begin
        youngest_last = row_t'(row_entry[place]).meta.last != '0;
      end
    end
    for (int stage = 0; stage < 4; stage++) begin
      if (pipe_valid[stage]) begin
        youngest_last = pipe_meta[stage].last != '0;
      end
    end
  end

  assign cur_base = cur_region.region_end - ptr_t'(Points);
  assign next_region_base = cur_valid ? cur_region.region_end : free_ptr;

  always_comb begin
    if (rst_n) begin
      // Input stream
      a_inv_position : assert (u_reorder.u_reorder_flow_chk.position_q == write_position);
      a_inv_busy : assert (in_busy_q == (write_position != '0));
      a_inv_count : assert (!in_busy_q || (in_count_q == CountWidth'(write_position) &&
                                           in_size_q == SizeMax));
      a_inv_write_desc : assert (!(in_busy_q || s0_last) ||
                                 record_legal('{desc: u_reorder.u_write.desc_q, size: SizeMax,
                                                overflow: 1'b0}));
      a_inv_followed_in : assert (followed_in_q == (followed_busy && in_busy_q &&
                                                    followed_ahead == transforms_inside - 1'b1));
      a_inv_followed_write : assert (!followed_in_q ||
          (record_followed('{desc: u_reorder.u_write.desc_q, size: SizeMax,
                             overflow: u_reorder.u_write.overflow_q})));

      // Descriptor store
      a_inv_desc_count : assert (desc_count == 4'(desc_pending) + desc_stored + 4'(desc_read_s1) +
                                 4'(desc_read_s2) + 4'(desc_out_level));
      a_inv_desc_handed : assert (!(desc_handed && desc_pending));
      a_inv_desc_stored : assert (desc_stored <= 4'd4 &&
                                  desc_write_ptr - desc_read_ptr == desc_stored[2:0]);
      a_inv_desc_read_s1 : assert (!desc_read_s1 || record_checked(record_t'(desc_ram[desc_ram_addr]),
                                                                    desc_out_ahead - 1'b1));
      a_inv_desc_read_s2 : assert (!desc_read_s2 ||
          record_checked(record_t'(u_reorder.u_desc.ram_rdata), prep_ahead + ahead_t'(desc_out_level)));
      a_inv_desc_ram_write : assert (!desc_ram_write ||
          record_checked(record_t'(u_reorder.u_desc.ram_wdata_q), desc_ram_ahead - 1'b1));
      a_inv_desc_pending : assert (!desc_pending ||
          record_checked(record_t'(u_reorder.u_desc.pending_q), desc_ram_ahead));
      a_inv_desc_handed_record : assert (!desc_handed ||
          record_checked('{desc: u_reorder.u_write.write_desc_desc,
                           size: u_reorder.u_write.write_desc_size,
                           overflow: u_reorder.u_write.write_desc_overflow},
                         desc_ram_ahead + ahead_t'(desc_pending)));
      a_inv_desc_room : assert (5'(desc_count) + 5'(s0_last) + 5'(desc_handed) <= 5'd4);

      // Ring pointers
      a_inv_write_base : assert (write_base[OffsetWidth-1:0] == '0);
      a_inv_read_base : assert (read_base[OffsetWidth-1:0] == '0);
      a_inv_bases : assert (write_base - read_base ==
                            ptr_t'((desc_count + 4'(desc_handed)) << LogMaxSize));
      a_inv_prepared : assert (read_base == next_region_base +
                               ptr_t'((3'(p1_valid) + 3'(p2_valid) + prep_level) << LogMaxSize));
      a_inv_prep_credit : assert (3'(p1_valid) + 3'(p2_valid) + prep_level <= 3'd4);
      a_inv_desc_credit : assert (3'(desc_read_s1) + 3'(desc_read_s2) + desc_out_level <= 3'd4);

      // Region being read
      a_inv_cur : assert (!cur_valid || (region_legal(cur_region) && !cur_offset[0] &&
                                         cur_offset <= cur_region.last_offset &&
                                         !(cur_first && cur_offset == cur_region.last_offset &&
                                           cur_region.start_odd && cur_region.last_even) &&
                                         cur_row == cur_base + ptr_t'(cur_offset) &&
                                         free_ptr == (cur_first ? cur_base : cur_row)));
      a_inv_free : assert (cur_valid || free_ptr[OffsetWidth-1:0] == '0);
      a_inv_outstanding : assert (outstanding == 4'(pipe_valid[0]) + 4'(pipe_valid[1]) +
                                  4'(pipe_valid[2]) + 4'(pipe_valid[3]) + row_level);
      a_inv_half : assert (!half || (row_level != '0 &&
                                     row_t'(row_entry[u_reorder.u_read.u_out.read_ptr]).meta.keep == 2'b11 &&
                                     !row_t'(row_entry[u_reorder.u_read.u_out.read_ptr]).meta.last[0]));
      a_inv_youngest : assert (cur_valid || youngest_last);

      // Followed transform
      a_inv_open : assert (u_reorder.u_reorder_flow_chk.open_q == transforms_inside);
      a_inv_followed_ahead : assert (!followed_busy || followed_ahead < transforms_inside);
      a_inv_followed_desc : assert (!followed_busy ||
          (record_legal('{desc: followed_desc_q, size: SizeMax, overflow: 1'b0}) &&
           followed_desc_q.out_shift <= OutShiftWidth'(MaxOutShift) &&
           u_reorder.u_reorder_flow_chk.track_origin_q == {followed_desc_q.job,
               followed_desc_q.frame, followed_desc_q.channel, followed_desc_q.index,
               followed_desc_q.aux, SizeMax} &&
           u_reorder.u_reorder_flow_chk.track_job_q == followed_desc_q.job &&
           u_reorder.u_reorder_flow_chk.track_start_bin_q == followed_desc_q.bin_start &&
           u_reorder.u_reorder_flow_chk.track_count_q == followed_desc_q.bin_count));
      a_inv_seen : assert (!followed_busy || (u_reorder.u_reorder_flow_chk.track_seen_q ==
          (u_reorder.u_reorder_flow_chk.track_window &&
           out_index_q > WindowWidth'(u_reorder.u_reorder_flow_chk.track_bin) - followed_first_bin)));
      a_inv_out_index : assert (!followed_busy || out_index_q <= followed_last_index);
      a_inv_not_read : assert (!followed_busy || followed_ahead < cur_ahead || out_index_q == '0);
      a_inv_read_done : assert (!followed_busy || followed_ahead >= rows_ahead ||
                                out_index_q + followed_in_flight == followed_last_index + 1'b1);
      a_inv_cur_followed : assert (!(followed_busy && cur_valid && followed_ahead == rows_ahead) ||
          (region_followed(cur_region) &&
           (cur_first ? (cur_offset == followed_first_offset && out_index_q == '0 &&
                         followed_in_flight == '0) :
                        (cur_offset != followed_first_offset &&
                         WindowWidth'(cur_offset) == followed_first_bin + out_index_q +
                         followed_in_flight))));
      a_inv_sink : assert (!sink_followed ||
          (out_bin == followed_first_bin + out_index_q && ro_sink_tag.first == out_first &&
           ro_sink_tag.last == out_last && followed_tag_kept &&
           ro_sink_tag.shift_total == followed_shift && ro_sink_tag.overflow == followed_overflow_q));
    end
  end

  // Check every stored record, region and row
  for (genvar place = 0; place < DescDepth; place++) begin : g_desc_ram_inv
    logic occupied;
    logic [2:0] age;
    assign age = 3'(place) - desc_read_ptr;
    assign occupied = 4'(age) < desc_stored &&
        !(desc_ram_write && desc_ram_addr == 3'(place));
    always_comb begin
      if (rst_n && occupied) begin
        a_inv_desc_ram : assert (record_legal(record_t'(desc_ram[place])) &&
            (!(followed_busy && followed_ahead == desc_ram_ahead - desc_stored + ahead_t'(age)) ||
             record_followed(record_t'(desc_ram[place]))));
      end
    end
  end

  for (genvar place = 0; place < DescOutDepth; place++) begin : g_desc_out_inv
    always_comb begin
      if (rst_n && desc_out_valid[place]) begin
        a_inv_desc_out : assert (record_legal(record_t'(desc_out_entry[place])) &&
            (!(followed_busy && followed_ahead == prep_ahead + ahead_t'(desc_out_age[place])) ||
             record_followed(record_t'(desc_out_entry[place]))));
      end
    end
  end

  for (genvar place = 0; place < PrepDepth; place++) begin : g_prep_inv
    prep_t prep;
    assign prep = prep_t'(prep_entry[place]);
    always_comb begin
      if (rst_n && prep_valid[place]) begin
        a_inv_prep : assert (region_legal(prep.region) && !prep.first_offset[0] &&
            prep.first_offset <= prep.region.last_offset &&
            !(prep.first_offset == prep.region.last_offset && prep.region.start_odd &&
              prep.region.last_even) &&
            prep.region.region_end == next_region_base +
                ptr_t'((prep_age[place] + 1'b1) << LogMaxSize) &&
            prep.first_row == prep.region.region_end - ptr_t'(Points) + ptr_t'(prep.first_offset) &&
            (!(followed_busy && followed_ahead == cur_ahead + ahead_t'(prep_age[place])) ||
             (region_followed(prep.region) && prep.first_offset == followed_first_offset)));
      end
    end
  end

  for (genvar place = 0; place < RowDepth; place++) begin : g_row_inv
    meta_t meta;
    meta_t prior;
    logic [OffsetWidth-1:0] shown;
    assign meta = row_t'(row_entry[place]).meta;
    assign prior = row_t'(row_entry[(place + RowDepth - 1) % RowDepth]).meta;
    assign shown = meta.bin[OffsetWidth-1:0] |
        OffsetWidth'((row_age[place] == '0 && half) || !meta.keep[0]);
    always_comb begin
      if (rst_n && row_valid[place]) begin
        a_inv_row : assert (row_legal(meta) &&
            (!row_is_followed[place] || (row_followed(meta) &&
             ((row_age[place] != '0 && row_is_followed[(place + RowDepth - 1) % RowDepth]) ?
              meta.bin == prior.bin + 2'd2 : WindowWidth'(shown) == next_bin))));
      end
    end
  end


  // Follow the written side of the ring
  localparam int unsigned SkidDepth = 8;
  localparam int unsigned PairWidth = 2 * EccWordWidth + 2 * PtrWidth + 2;

  typedef struct packed {
    logic [EccWordWidth-1:0] code_high;
    logic [EccWordWidth-1:0] code_low;
    ptr_t addr_high;
    ptr_t addr_low;
    logic bank_low;
    logic last;
  } pair_t;

  logic [1:0] head_pair_q;
  logic followed_s4_q;
  logic [3:0] ready_regions;
  logic [3:0] skid_level;
  logic write_fire;
  logic [3:0] write_lasts;
  ptr_t write_front;
  ptr_t stream_next;
  ptr_t stream_back;
  logic stage_valid[5];
  ptr_t stage_stream[5];
  ptr_t stage_base[5];
  offset_t stage_offset[5];
  ptr_t stage_addr[5];
  logic stage_last[5];
  logic [3:0] stage_highs;
  ptr_t hold_stream;
  logic hold_pending;
  logic [SkidDepth-1:0][PairWidth-1:0] skid_entry;
  logic [SkidDepth-1:0][3:0] skid_age;
  logic [SkidDepth-1:0] skid_valid;
  logic [3:0] skid_lasts;
  logic [EccWordWidth-1:0] followed_code;
  offset_t followed_position;
  offset_t followed_bin;
  ptr_t followed_base;
  ptr_t followed_addr;
  logic followed_region_known;
  logic followed_loaded;
  logic signed [9:0] followed_distance;
  logic followed_written;
  logic followed_unread;
  logic followed_in_hold;
  logic followed_past_s4;
  logic signed [9:0] skid_distance;
  logic [EccWordWidth-1:0] ring_word[2][2][4];
  logic ring_writing;
  logic [OffsetWidth-1:0] ring_command_row[2];
  logic [EccWordWidth-1:0] ring_command_code[2];
  logic followed_bank;

  // Map a stream pointer to its ring address
  function automatic ptr_t stream_addr(ptr_t stream);
    return {stream[PtrWidth-1:OffsetWidth], stream[0], stream[1], stream[2]};
  endfunction

  assign ready_regions = u_reorder.u_read.regions_ready_q;
  assign skid_level = u_reorder.u_write.u_skid.level_q;
  assign write_fire = u_reorder.u_write.write_fire;
  assign write_lasts = 4'(u_reorder.u_write.valid_s1 && u_reorder.u_write.last_s1) +
      4'(u_reorder.u_write.valid_s2 && u_reorder.u_write.last_s2) +
      4'(u_reorder.u_write.scaled_valid_s3 && u_reorder.u_write.last_s3) +
      4'(u_reorder.u_write.valid_s4 && u_reorder.u_write.last_s4);
  assign skid_entry = u_reorder.u_write.u_skid.u_view.entry;
  assign skid_age = u_reorder.u_write.u_skid.u_view.entry_age;
  assign skid_valid = u_reorder.u_write.u_skid.u_view.entry_valid;

  for (genvar bank = 0; bank < 2; bank++) begin : g_ring_bank
    for (genvar half_index = 0; half_index < 2; half_index++) begin : g_ring_half
      for (genvar row = 0; row < 4; row++) begin : g_ring_row
        assign ring_word[bank][half_index][row] =
            u_reorder.u_ring.g_bank[bank].g_half[half_index].u_ram.g_flop.mem[row];
      end
    end
  end

  assign ring_writing = u_reorder.u_ring.cmd_en_q && u_reorder.u_ring.cmd_we_q;
  assign ring_command_row[0] = u_reorder.u_ring.cmd_row_q[0];
  assign ring_command_row[1] = u_reorder.u_ring.cmd_row_q[1];
  assign ring_command_code[0] = u_reorder.u_ring.cmd_code_q[0];
  assign ring_command_code[1] = u_reorder.u_ring.cmd_code_q[1];
  assign followed_bank = followed_addr[0] ^ followed_addr[2];

  // Count the pairs of the oldest unwritten region that are in the ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_pair_q <= '0;
      followed_s4_q <= 1'b0;
    end else begin
      if (write_fire) begin
        head_pair_q <= head_pair_q + 1'b1;
      end
      followed_s4_q <= u_reorder.u_reorder_flow_chk.track_delay_q[3];
    end
  end

  assign write_front = next_region_base + ptr_t'(ready_regions << LogMaxSize) +
      ptr_t'({head_pair_q, 1'b0});
  assign stream_next = write_base + ptr_t'(write_position) + ptr_t'({s0_last, 3'b000});
  assign stream_back = stream_next - ptr_t'(u_reorder.u_write.valid_s0) -
      ptr_t'(u_reorder.u_write.valid_s1) - ptr_t'(u_reorder.u_write.valid_s2) -
      ptr_t'(u_reorder.u_write.scaled_valid_s3) - ptr_t'(u_reorder.u_write.valid_s4);
  // Place every sample in the write stages by its stream pointer
  always_comb begin
    ptr_t stream;
    stream = stream_next;
    for (int stage = 0; stage < 5; stage++) begin
      stream = stream - 1'b1;
      stage_stream[stage] = stream;
      stage_base[stage] = {stream[PtrWidth-1:OffsetWidth], OffsetWidth'(0)};
      stage_offset[stage] = {stream[0], stream[1], stream[2]};
      stage_addr[stage] = stage_base[stage] | ptr_t'(stage_offset[stage]);
      stage_last[stage] = stream[OffsetWidth-1:0] == OffsetWidth'(Points - 1);
      if (!stage_valid[stage]) begin
        stream = stream + 1'b1;
      end
    end
  end

  always_comb begin
    stage_highs = '0;
    for (int stage = 0; stage < 5; stage++) begin
      stage_highs = stage_highs + 4'(stage_valid[stage] && stage_stream[stage][0]);
    end
  end

  assign stage_valid[0] = u_reorder.u_write.valid_s0;
  assign stage_valid[1] = u_reorder.u_write.valid_s1;
  assign stage_valid[2] = u_reorder.u_write.valid_s2;
  assign stage_valid[3] = u_reorder.u_write.scaled_valid_s3;
  assign stage_valid[4] = u_reorder.u_write.valid_s4;

  assign hold_stream = write_front + ptr_t'({skid_level, 1'b0});
  assign hold_pending = stream_back != hold_stream;

  always_comb begin
    skid_lasts = '0;
    for (int place = 0; place < SkidDepth; place++) begin
      if (skid_valid[place] && pair_t'(skid_entry[place]).last) begin
        skid_lasts = skid_lasts + 1'b1;
      end
    end
  end

  // Place the followed sample
  mrs_secded_enc u_followed_enc (
      .in_data (u_reorder.u_reorder_flow_chk.track_scaled_q),
      .out_code(followed_code)
  );

  assign followed_position = u_reorder.u_reorder_flow_chk.track_position_q;
  assign followed_bin = u_reorder.u_reorder_flow_chk.track_bin;
  assign followed_loaded = followed_ahead < cur_ahead;
  assign followed_region_known = followed_busy && !followed_loaded;
  assign followed_base = next_region_base + ptr_t'((followed_ahead - cur_ahead) << LogMaxSize);
  assign followed_addr = (followed_loaded ? cur_base : followed_base) + ptr_t'(followed_bin);
  assign followed_distance = 10'($signed({2'b0, followed_ahead - cur_ahead} << LogMaxSize)) +
      10'($signed({7'b0, followed_position[OffsetWidth-1:1], 1'b0})) -
      10'($signed({6'b0, ready_regions} << LogMaxSize)) -
      10'($signed({7'b0, head_pair_q, 1'b0}));
  assign followed_written = followed_loaded || followed_distance < 0;
  assign followed_unread = !followed_loaded || (followed_ahead == rows_ahead && cur_valid &&
      (cur_first || followed_bin >= cur_offset));
  assign followed_past_s4 = u_reorder.u_reorder_flow_chk.track_scaled_valid_q && !followed_s4_q;
  assign skid_distance = 10'($signed({5'b0, skid_level} << 1));
  assign followed_in_hold = followed_region_known && followed_past_s4 &&
      followed_distance == skid_distance;

  always_comb begin
    if (rst_n) begin
      // Write side
      a_inv_inject : assert (u_reorder.u_write.inject_q == '0 &&
                             !u_reorder.u_reorder_flow_chk.inject_seen_q);
      a_inv_ready : assert (ready_regions + skid_lasts + write_lasts ==
                            4'(p1_valid) + 4'(p2_valid) + 4'(prep_level) + desc_count +
                            4'(desc_handed));
      a_inv_front : assert (write_front - free_ptr <= ptr_t'(2 * Points) &&
                            5'(cur_valid) + 5'(ready_regions) <= 5'd2);
      a_inv_stream : assert (stream_back - write_front - ptr_t'({skid_level, 1'b0}) <= ptr_t'(1));
      a_inv_hold : assert (!hold_pending ||
                           (u_reorder.u_write.hold_addr_low_q == stream_addr(hold_stream) &&
                            u_reorder.u_write.hold_addr_high_q ==
                            stream_addr(hold_stream) + ptr_t'(Points / 2) &&
                            u_reorder.u_write.hold_bank_low_q == stream_addr(hold_stream)[0]));

      a_inv_skid_room : assert (skid_level + stage_highs <= 4'd8 &&
                                (!ro_fft_advance || skid_level + stage_highs <= 4'd7));
      a_inv_stage_valid : assert (u_reorder.u_write.u_scale.valid_s1 == u_reorder.u_write.valid_s1 &&
                                  u_reorder.u_write.u_scale.valid_s2 == u_reorder.u_write.valid_s2);
      a_inv_stage_s0 : assert (!u_reorder.u_write.valid_s0 ||
                               (u_reorder.u_write.size_s0 == SizeMax &&
                                u_reorder.u_write.position_s0 == stage_stream[0][OffsetWidth-1:0] &&
                                u_reorder.u_write.last_s0 == stage_last[0] &&
                                write_base == stage_base[0]));
      a_inv_stage_s1 : assert (!u_reorder.u_write.valid_s1 ||
                               (u_reorder.u_write.offset_s1 == stage_offset[1] &&
                                u_reorder.u_write.half_s1 == OffsetWidth'(Points / 2) &&
                                u_reorder.u_write.base_s1 == stage_base[1] &&
                                u_reorder.u_write.low_s1 == !stage_stream[1][0] &&
                                u_reorder.u_write.last_s1 == stage_last[1]));
      a_inv_stage_s2 : assert (!u_reorder.u_write.valid_s2 ||
                               (u_reorder.u_write.addr_low_s2 == stage_addr[2] &&
                                u_reorder.u_write.addr_high_s2 == (stage_addr[2] | ptr_t'(Points / 2)) &&
                                u_reorder.u_write.bank_low_s2 == stage_addr[2][0] &&
                                u_reorder.u_write.low_s2 == !stage_stream[2][0] &&
                                u_reorder.u_write.last_s2 == stage_last[2]));
      a_inv_stage_s3 : assert (!u_reorder.u_write.scaled_valid_s3 ||
                               (u_reorder.u_write.addr_low_s3 == stage_addr[3] &&
                                u_reorder.u_write.addr_high_s3 == (stage_addr[3] | ptr_t'(Points / 2)) &&
                                u_reorder.u_write.bank_low_s3 == stage_addr[3][0] &&
                                u_reorder.u_write.low_s3 == !stage_stream[3][0] &&
                                u_reorder.u_write.last_s3 == stage_last[3]));
      a_inv_stage_s4 : assert (!u_reorder.u_write.valid_s4 ||
                               (u_reorder.u_write.addr_low_s4 == stage_addr[4] &&
                                u_reorder.u_write.addr_high_s4 == (stage_addr[4] | ptr_t'(Points / 2)) &&
                                u_reorder.u_write.bank_low_s4 == stage_addr[4][0] &&
                                u_reorder.u_write.low_s4 == !stage_stream[4][0] &&
                                u_reorder.u_write.last_s4 == stage_last[4]));
      a_inv_followed_s4 : assert (!(followed_busy && followed_s4_q) ||
                                  (u_reorder.u_write.valid_s4 &&
                                   u_reorder.u_write.code_s4 == followed_code));

      // Followed sample
      a_inv_taken : assert (!followed_busy || (u_reorder.u_reorder_flow_chk.track_taken_q ==
                            (!followed_in_q || followed_position < write_position)));
      a_inv_scaled : assert (!followed_busy || (u_reorder.u_reorder_flow_chk.track_scaled_valid_q ==
                             (u_reorder.u_reorder_flow_chk.track_taken_q &&
                              u_reorder.u_reorder_flow_chk.track_delay_q == '0)));
      a_inv_followed_order : assert (!followed_busy ||
          (followed_written ? followed_past_s4 :
           (followed_past_s4 ? (followed_distance < skid_distance ||
                                (followed_distance == skid_distance && !followed_position[0])) :
                               followed_distance >= skid_distance)));
      a_inv_followed_hold : assert (!followed_in_hold ||
                                    (u_reorder.u_write.hold_code_q == followed_code &&
                                     u_reorder.u_write.hold_addr_low_q == followed_addr));
      a_inv_followed_ring : assert (!(followed_busy && followed_written && followed_unread &&
                                      u_reorder.u_reorder_flow_chk.track_scaled_valid_q) ||
          ((ring_writing && ring_command_row[followed_bank] == followed_addr[3:1]) ?
           ring_command_code[followed_bank] == followed_code :
           ring_word[followed_bank][followed_addr[3]][followed_addr[2:1]] == followed_code));
      a_inv_followed_sink : assert (!(sink_followed && ro_sink_tag.bin == BinWidth'(followed_bin)) ||
                                    (ro_sink_sample == u_reorder.u_reorder_flow_chk.track_scaled_q &&
                                     !ro_sink_tag.ecc_error));
    end
  end

  for (genvar place = 0; place < SkidDepth; place++) begin : g_skid_inv
    pair_t pair;
    ptr_t stream;
    assign pair = pair_t'(skid_entry[place]);
    assign stream = write_front + ptr_t'({skid_age[place], 1'b0});
    always_comb begin
      if (rst_n && skid_valid[place]) begin
        a_inv_skid : assert (pair.addr_low == stream_addr(stream) &&
                             pair.addr_high == stream_addr(stream) + ptr_t'(Points / 2) &&
                             pair.bank_low == stream_addr(stream)[0] &&
                             pair.last == (stream[OffsetWidth-1:0] == OffsetWidth'(Points - 2)));
        a_inv_followed_skid : assert (!(followed_region_known &&
            u_reorder.u_reorder_flow_chk.track_scaled_valid_q &&
            followed_distance == 10'($signed({5'b0, skid_age[place]} << 1))) ||
            (followed_position[0] ? pair.code_high : pair.code_low) == followed_code);
      end
    end
  end

  for (genvar place = 0; place < RowDepth; place++) begin : g_row_data_inv
    row_t row;
    assign row = row_t'(row_entry[place]);
    always_comb begin
      if (rst_n && row_is_followed[place] &&
          row.meta.bin[OffsetWidth-1:1] == followed_bin[OffsetWidth-1:1] &&
          row.meta.keep[followed_bin[0]]) begin
        a_inv_followed_row : assert (row.sample[followed_bin[0]] ==
                                     u_reorder.u_reorder_flow_chk.track_scaled_q &&
                                     !row.ecc_single[followed_bin[0]] &&
                                     !row.ecc_double[followed_bin[0]]);
      end
    end
  end

endmodule
