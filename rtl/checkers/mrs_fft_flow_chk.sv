// FFT sample flow checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_fft_flow_chk
  import mrs_pkg::*;
#(
    parameter int unsigned Latency = FftLatency,
    parameter int unsigned LogMaxSize = LogMaxFftSize,
    parameter int unsigned FillWidth = $clog2(FftLatency)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ro_fft_advance,
    // The overflow flag is the pipeline's own and is not followed
    /* verilator lint_off UNUSEDSIGNAL */
    input fft_tag_t                    seq_fft_tag,
    input fft_tag_t                    fft_ro_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input xform_desc_t                 seq_fft_desc,
    input xform_desc_t                 fft_ro_desc,
    input logic        [FillWidth-1:0] fill_count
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

  // Cover a followed valid sample and a followed first sample
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) track_leave && track_tag_q.valid);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) track_leave && track_tag_q.first);
`endif

endmodule
