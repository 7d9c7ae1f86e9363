// FFT sample flow checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_fft_flow_chk
  import mrs_pkg::*;
#(
    parameter int unsigned Latency = FftLatency,
    parameter int unsigned LogMaxSize = LogMaxFftSize,
    parameter int unsigned FillWidth = $clog2(FftLatency),
    parameter int unsigned DescEntries = DescFifoEntries,
    parameter int unsigned DescLevelWidth = $clog2(DescEntries + 1),
    parameter int unsigned DescAddrWidth = $clog2(DescEntries),
    parameter int unsigned DescWidth = $bits(xform_desc_t),
    parameter int unsigned StageDepth = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ro_fft_advance,
    // The overflow flag is the pipeline's own and is not followed
    /* verilator lint_off UNUSEDSIGNAL */
    input fft_tag_t                         seq_fft_tag,
    input fft_tag_t                         fft_ro_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input xform_desc_t                      seq_fft_desc,
    input xform_desc_t                      fft_ro_desc,
    input logic        [     FillWidth-1:0] fill_count,
    input logic                             desc_push,
    input logic                             desc_pop,
    input logic                             desc_out_valid,
    input logic        [DescLevelWidth-1:0] desc_level,
    // Descriptor FIFO state that the proof relates to the first samples
    input logic        [DescLevelWidth-1:0] desc_ram_count,
    input logic                             desc_ram_empty,
    input logic                             desc_full,
    input logic        [ DescAddrWidth-1:0] desc_write_addr,
    input logic        [ DescAddrWidth-1:0] desc_read_addr,
    input logic                             desc_read_pending,
    input logic        [               1:0] desc_stage_level,
    input logic                             desc_stage_empty,
    input logic                             desc_stage_full,
    input logic                             desc_stage_write_ptr,
    input logic                             desc_stage_read_ptr,
    input logic        [     DescWidth-1:0] desc_stage_mem      [ StageDepth],
    input logic        [     DescWidth-1:0] desc_ram_mem        [DescEntries],
    input logic        [     DescWidth-1:0] desc_ram_rdata,
    input xform_desc_t                      desc_in_s0,
    input xform_desc_t                      desc_out_q
);

  // Count the first clock edges
  bit [1:0] edge_count = 2'd0;
  logic checks_off;
  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end
  assign checks_off = edge_count != 2'd2;

  localparam int unsigned AgeWidth = FillWidth + 1;
  localparam int unsigned MinSize = 1 << LogMinFftSize;
  localparam int unsigned StagedAges = 4;
  localparam int unsigned SettleAges = 3;
  localparam int unsigned ShadowLast = Latency + SettleAges - 1;
  localparam logic [AgeWidth-1:0] AgeLast = AgeWidth'(Latency);
  localparam logic [FillWidth-1:0] FillLast = FillWidth'(Latency - 1);

  // Framing fields of a tag, which the pipeline must not change
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    size_code_t size;
    fft_schedule_t schedule;
  } slot_tag_t;

  logic checking_q;
  logic track_pick;
  logic track_start;
  logic track_busy_q;
  logic [AgeWidth-1:0] track_age_q;
  slot_tag_t track_tag_q;
  xform_desc_t track_desc_q;
  slot_tag_t in_slot;
  slot_tag_t out_slot;
  xform_desc_t expected_desc;
  logic track_leave;
  logic tag_kept;
  logic desc_kept;
  logic fill_ahead;
  logic in_first;
  logic [ShadowLast:1] first_age_q;
  logic desc_popped;
  logic desc_settled;
  logic [31:0] desc_addr_gap;
  logic desc_fifo_ok;
  logic [31:0] mark_place;
  logic [31:0] mark_ram_place;
  logic [DescWidth-1:0] mark_entry;
  logic mark_kept;
  logic [Latency-1:0] older_mask;
  logic [DescLevelWidth-1:0] held_count;
  logic [DescLevelWidth-1:0] older_count;
  logic track_first;
  logic [DescLevelWidth-1:0] track_ahead_q;
  logic first_close;

  // Check from the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

`ifdef FORMAL
  // Let the prover pick the followed slot
  (* anyseq *) logic free_pick;
  assign track_pick = free_pick;
`else
  logic [15:0] pick_lfsr_q;

  // Pick about one slot in four by a fixed LFSR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_lfsr_q <= 16'hace1;
    end else if (ro_fft_advance) begin
      pick_lfsr_q <= {
        pick_lfsr_q[14:0], pick_lfsr_q[15] ^ pick_lfsr_q[13] ^ pick_lfsr_q[12] ^ pick_lfsr_q[10]
      };
    end
  end

  assign track_pick = pick_lfsr_q[0] && pick_lfsr_q[1];
`endif

  assign in_slot = '{
          valid: seq_fft_tag.valid,
          first: seq_fft_tag.first,
          last: seq_fft_tag.last,
          size: seq_fft_tag.size,
          schedule: seq_fft_tag.schedule
      };

  assign out_slot = '{
          valid: fft_ro_tag.valid,
          first: fft_ro_tag.first,
          last: fft_ro_tag.last,
          size: fft_ro_tag.size,
          schedule: fft_ro_tag.schedule
      };

  // Follow one input slot, valid or not, for exactly Latency advancing cycles
  assign track_start = checking_q && ro_fft_advance && !track_busy_q && track_pick;
  assign track_leave = track_busy_q && ro_fft_advance && (track_age_q == AgeLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_busy_q <= 1'b0;
      track_age_q  <= '0;
    end else if (track_start) begin
      track_busy_q <= 1'b1;
      track_age_q  <= AgeWidth'(1);
    end else if (track_leave) begin
      track_busy_q <= 1'b0;
      track_age_q  <= '0;
    end else if (track_busy_q && ro_fft_advance) begin
      track_age_q <= track_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      track_tag_q  <= in_slot;
      track_desc_q <= seq_fft_desc;
    end
  end

  // Mark the valid first samples by their age in advancing cycles
  assign in_first = seq_fft_tag.valid && seq_fft_tag.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_age_q <= '0;
    end else if (ro_fft_advance) begin
      first_age_q <= {first_age_q[ShadowLast-1:1], in_first};
    end
  end

  // The samples of a transform enter in consecutive advancing cycles, so two
  // first samples are at least the smallest size apart
  always_comb begin
    first_close = 1'b0;
    for (int unsigned gap = 1; gap < MinSize; gap++) begin
      first_close = first_close || ((first_age_q & (first_age_q >> gap)) != '0);
    end
  end

  // Count the descriptors held and those ahead of the followed one
  assign held_count = DescLevelWidth'($countones(first_age_q[Latency-1:2]));
  assign older_mask = {Latency{1'b1}} << (track_age_q + 1'b1);
  assign older_count = DescLevelWidth'($countones({first_age_q[Latency-1:1], 1'b0} & older_mask));
  assign track_first = track_busy_q && track_tag_q.valid && track_tag_q.first &&
      (track_age_q != AgeLast);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_ahead_q <= '0;
    end else if (track_start) begin
      track_ahead_q <= DescLevelWidth'($countones(first_age_q[Latency-2:1]));
    end else if (track_first && desc_pop && track_ahead_q != '0) begin
      track_ahead_q <= track_ahead_q - 1'b1;
    end
  end

  // The pipeline fills in the shift field from the size and schedule
  always_comb begin
    expected_desc = track_desc_q;
    expected_desc.fft_shift = fft_shift_total(track_tag_q.size, track_tag_q.schedule, LogMaxSize);
  end

  assign tag_kept = out_slot == track_tag_q;
  assign desc_kept = !(track_tag_q.valid && track_tag_q.first) || (fft_ro_desc == expected_desc);

  // The fill count runs from reset, so it is never behind the followed slot
  assign fill_ahead = !track_busy_q || (fill_count == FillLast) || ({1'b0, fill_count} >= track_age_q);

  // Check the FIFO's own counts, its RAM wraps at DescEntries
  always_comb begin
    desc_addr_gap = 32'(desc_write_addr) - 32'(desc_read_addr);
    if (desc_write_addr < desc_read_addr) begin
      desc_addr_gap = desc_addr_gap + DescEntries;
    end
    desc_fifo_ok = (32'(desc_level) ==
        32'(desc_ram_count) + 32'(desc_read_pending) + 32'(desc_stage_level)) &&
        (desc_full == (32'(desc_level) == DescEntries)) &&
        (desc_ram_empty == (desc_ram_count == '0)) &&
        ((32'(desc_ram_count) == desc_addr_gap) ||
         (32'(desc_ram_count) == DescEntries && desc_addr_gap == 0)) &&
        (desc_stage_empty == (desc_stage_level == 2'd0)) &&
        (desc_stage_full == (32'(desc_stage_level) == StageDepth)) &&
        ((desc_stage_write_ptr ^ desc_stage_read_ptr) == desc_stage_level[0]) &&
        (32'(desc_stage_level) + 32'(desc_read_pending) <= StageDepth);
  end

  // Find the followed descriptor by its place from the FIFO head, first in
  // the output stage, then in the RAM read in flight, then in the RAM
  always_comb begin
    mark_place = 32'(track_ahead_q);
    mark_ram_place = 32'(desc_read_addr) + mark_place - 32'(desc_stage_level) -
        32'(desc_read_pending);
    if (mark_ram_place >= DescEntries) begin
      mark_ram_place = mark_ram_place - DescEntries;
    end
    if (mark_place < 32'(desc_stage_level)) begin
      mark_entry = desc_stage_mem[1'(32'(desc_stage_read_ptr)+mark_place)];
    end else if (mark_place == 32'(desc_stage_level) && desc_read_pending) begin
      mark_entry = desc_ram_rdata;
    end else begin
      mark_entry = desc_ram_mem[DescAddrWidth'(mark_ram_place)];
    end
    mark_kept = 1'b1;
    if (track_busy_q && track_tag_q.valid && track_tag_q.first) begin
      if (track_age_q == AgeWidth'(1)) begin
        mark_kept = desc_in_s0 == expected_desc;
      end else if (track_age_q == AgeLast) begin
        mark_kept = desc_out_q == expected_desc;
      end else begin
        mark_kept = mark_entry == expected_desc;
      end
    end
  end

  // A pop leaves a gap in the output stage that a RAM read fills within
  // three cycles, one more when a push takes the RAM port
  assign desc_popped = first_age_q[ShadowLast:Latency] != '0;
  assign desc_settled = !desc_read_pending && (32'(desc_stage_level) ==
      ((32'(desc_level) < StageDepth) ? 32'(desc_level) : StageDepth));

  // Proof forms, one expression each
  a_flow_slot_tag :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && track_leave && !tag_kept));

  a_flow_slot_desc :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && track_leave && !desc_kept));

  a_flow_fill_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && !fill_ahead));

  a_flow_first_in :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && desc_push != (ro_fft_advance && first_age_q[1])));

  a_flow_first_out :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && desc_pop != (ro_fft_advance && first_age_q[Latency-1])));

  a_flow_first_apart :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && first_close));

  a_flow_desc_count :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && desc_level != held_count));

  a_flow_desc_ready :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && desc_pop && !desc_out_valid));

  a_flow_desc_staged :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && (first_age_q[Latency-1:Latency-StagedAges] != '0) && !desc_out_valid));

  a_flow_desc_settled :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && !desc_popped && !desc_settled));

  a_flow_track_age :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && track_busy_q && (track_age_q == '0 || track_age_q > AgeLast)));

  a_flow_first_own :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && track_first && (track_age_q == '0 || !first_age_q[track_age_q])));

  a_flow_desc_mark :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && !mark_kept));

  a_flow_desc_fifo :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && !desc_fifo_ok));

  a_flow_desc_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && track_first && track_ahead_q != older_count));

`ifndef FORMAL
  // Simulation forms
  a_flow_slot_tag_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_leave |-> tag_kept)
  else
    $error(
        "mrs_fft_flow_chk: slot left as %b, entered as %b %0d cycles before",
        out_slot,
        track_tag_q,
        Latency
    );

  a_flow_slot_desc_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_leave && track_tag_q.valid && track_tag_q.first |->
      fft_ro_desc == expected_desc)
  else $error("mrs_fft_flow_chk: transform left with another descriptor");

  a_flow_fill_ahead_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_busy_q && fill_count != FillLast |->
      {1'b0, fill_count} >= track_age_q)
  else $error("mrs_fft_flow_chk: fill count %0d behind slot age %0d", fill_count, track_age_q);

  a_flow_first_in_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q |-> desc_push == (ro_fft_advance && first_age_q[1]))
  else $error("mrs_fft_flow_chk: descriptor push without a first sample one slot in");

  a_flow_first_out_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q |-> desc_pop == (ro_fft_advance && first_age_q[Latency-1]))
  else $error("mrs_fft_flow_chk: descriptor pop without a first sample %0d slots in", Latency - 1);

  a_flow_first_apart_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q |-> !first_close)
  else $error("mrs_fft_flow_chk: two first samples less than %0d slots apart", MinSize);

  a_flow_desc_count_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q |-> desc_level == held_count)
  else $error("mrs_fft_flow_chk: %0d descriptors held for %0d transforms", desc_level, held_count);

  a_flow_desc_ready_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && desc_pop |-> desc_out_valid)
  else $error("mrs_fft_flow_chk: descriptor pop from an empty output");

  a_flow_desc_staged_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && (first_age_q[Latency-1:Latency-StagedAges] != '0) |-> desc_out_valid)
  else $error("mrs_fft_flow_chk: no descriptor at the output %0d slots before a pop", StagedAges);

  a_flow_desc_settled_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && !desc_popped |-> desc_settled)
  else
    $error(
        "mrs_fft_flow_chk: descriptor output stage not refilled %0d slots after a pop", SettleAges
    );

  a_flow_track_age_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_busy_q |-> track_age_q != '0 && track_age_q <= AgeLast)
  else $error("mrs_fft_flow_chk: followed slot age %0d", track_age_q);

  a_flow_first_own_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_first |-> track_age_q != '0 && first_age_q[track_age_q])
  else $error("mrs_fft_flow_chk: followed first sample not marked at age %0d", track_age_q);

  a_flow_desc_mark_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q |-> mark_kept)
  else $error("mrs_fft_flow_chk: followed descriptor not at place %0d of the FIFO", mark_place);

  a_flow_desc_fifo_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q |-> desc_fifo_ok)
  else $error("mrs_fft_flow_chk: descriptor FIFO counts disagree");

  a_flow_desc_ahead_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_first |-> track_ahead_q == older_count)
  else
    $error(
        "mrs_fft_flow_chk: %0d descriptors ahead of the followed one for %0d transforms",
        track_ahead_q,
        older_count
    );

  // Cover a followed valid sample and a followed first sample
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) track_leave && track_tag_q.valid);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) track_leave && track_tag_q.first);
`endif

endmodule
