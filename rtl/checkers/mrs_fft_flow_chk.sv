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
    parameter int unsigned DescLevelWidth = $clog2(DescEntries + 1)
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
    input logic        [DescLevelWidth-1:0] desc_level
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
  logic [Latency-1:1] first_age_q;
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
      first_age_q <= {first_age_q[Latency-2:1], in_first};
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
  assign older_count = DescLevelWidth'($countones({first_age_q, 1'b0} & older_mask));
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
