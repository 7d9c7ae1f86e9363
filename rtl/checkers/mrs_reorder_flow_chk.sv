// Reorder sample flow checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_reorder_flow_chk
  import mrs_pkg::*;
#(
    parameter int unsigned LogMaxSize = LogMaxFftSize,
    parameter int unsigned OpenWidth  = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              ro_fft_advance,
    // Only the framing fields and the window are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input fft_tag_t          fft_ro_tag,
    input xform_desc_t       fft_ro_desc,
    input xform_tag_t        ro_sink_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              scaled_valid,
    input sample_t           scaled_sample,
    input logic              ro_sink_valid,
    input logic              ro_sink_ready,
    input sample_t           ro_sink_sample,
    input logic        [1:0] host_ro_inject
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

  localparam int unsigned PositionWidth = LogMaxSize;
  localparam int unsigned WindowWidth = BinCountWidth + 1;
  localparam int unsigned ScaleDelay = 4;

  // Fields of the output tag that come from the transform
  typedef struct packed {
    job_t job;
    logic [FrameIdWidth-1:0] frame;
    logic [ChannelWidth-1:0] channel;
    logic [IndexWidth-1:0] index;
    logic [AuxWidth-1:0] aux;
    size_code_t size;
  } origin_t;

  logic checking_q;
  logic take;
  logic first_take;
  logic out_accept;
  logic last_accept;
  logic [PositionWidth-1:0] position_q;
  logic [PositionWidth-1:0] in_position;
  xform_desc_t desc_q;
  // The shift fields of the descriptor are not followed
  /* verilator lint_off UNUSEDSIGNAL */
  xform_desc_t in_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic in_empty;
  logic open_take;
  logic [OpenWidth-1:0] open_q;
  logic inject_seen_q;

  logic track_pick;
  logic [PositionWidth-1:0] track_position_pick;
  logic track_start;
  logic track_take;
  logic track_busy_q;
  logic track_taken_q;
  logic [OpenWidth-1:0] track_ahead_q;
  logic [PositionWidth-1:0] track_position_q;
  logic [PositionWidth-1:0] track_reversed;
  logic [PositionWidth-1:0] track_bin;
  logic track_window;
  origin_t track_origin_q;
  origin_t out_origin;
  job_t track_job_q;
  logic [BinWidth-1:0] track_start_bin_q;
  logic [BinCountWidth-1:0] track_count_q;
  logic track_seen_q;
  logic [ScaleDelay-1:0] track_delay_q;
  logic track_scaled_valid_q;
  sample_t track_scaled_q;
  logic track_mine;
  logic track_match;
  logic track_done;
  logic tag_kept;
  logic [PositionWidth-1:0] position_mask;

  // Check from the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

`ifdef FORMAL
  // Let the prover pick the followed transform and its sample
  (* anyseq *) logic free_pick;
  (* anyseq *) logic [PositionWidth-1:0] free_position;
  assign track_pick = free_pick;
  assign track_position_pick = free_position;
`else
  logic [15:0] pick_lfsr_q;

  // Pick about one transform in four and its sample by a fixed LFSR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_lfsr_q <= 16'h5a3c;
    end else if (take) begin
      pick_lfsr_q <= {
        pick_lfsr_q[14:0], pick_lfsr_q[15] ^ pick_lfsr_q[13] ^ pick_lfsr_q[12] ^ pick_lfsr_q[10]
      };
    end
  end

  assign track_pick = pick_lfsr_q[0] && pick_lfsr_q[1];
  assign track_position_pick = pick_lfsr_q[PositionWidth+1:2];
`endif

  // Follow the input stream position and descriptor
  assign take = ro_fft_advance && fft_ro_tag.valid;
  assign first_take = take && fft_ro_tag.first;
  assign in_position = fft_ro_tag.first ? '0 : position_q;
  assign in_desc = fft_ro_tag.first ? fft_ro_desc : desc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
    end else if (take) begin
      position_q <= in_position + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      desc_q <= fft_ro_desc;
    end
  end

  // A window outside the transform sends nothing, so it opens no transform
  assign in_empty = (in_desc.job == JobRange) && ((in_desc.bin_count == '0) ||
      (WindowWidth'(in_desc.bin_start) >= (WindowWidth'(1) << fft_ro_tag.size)));

  assign position_mask = PositionWidth'((1 << fft_ro_tag.size) - 1);

  // Find the natural bin of the followed sample and whether the window keeps it
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < PositionWidth; bit_index++) begin
      track_reversed[bit_index] = track_position_q[PositionWidth-1-bit_index];
    end
    track_bin = track_reversed >> (PositionWidth - 32'(track_origin_q.size));
    track_window = (track_job_q != JobRange) ||
        ((WindowWidth'(track_bin) >= WindowWidth'(track_start_bin_q)) &&
         (WindowWidth'(track_bin) < WindowWidth'(track_start_bin_q) + WindowWidth'(track_count_q)));
  end

  // Count the transforms that entered and have not sent their last sample
  assign open_take   = first_take && !in_empty;
  assign out_accept  = ro_sink_valid && ro_sink_ready;
  assign last_accept = out_accept && ro_sink_tag.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (open_take != last_accept) begin
      open_q <= open_take ? open_q + 1'b1 : open_q - 1'b1;
    end
  end

  // Data of a double-bit error is undefined, so injection ends the data check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_seen_q <= 1'b0;
    end else if (host_ro_inject != '0) begin
      inject_seen_q <= 1'b1;
    end
  end

  // Follow one transform from its first input sample to its last output
  // sample, and one sample of it from input to output
  assign track_start = checking_q && first_take && !in_empty && !track_busy_q && track_pick;
  assign track_take = take && (track_start ? (track_position_pick & position_mask) == '0 :
      (track_busy_q && !track_taken_q && in_position == track_position_q));
  assign track_mine = track_busy_q && (track_ahead_q == '0) && out_accept;
  assign track_match = track_mine && (WindowWidth'(ro_sink_tag.bin) == WindowWidth'(track_bin));
  assign track_done = track_mine && ro_sink_tag.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_busy_q <= 1'b0;
      track_taken_q <= 1'b0;
      track_ahead_q <= '0;
      track_seen_q <= 1'b0;
      track_delay_q <= '0;
      track_scaled_valid_q <= 1'b0;
    end else begin
      track_delay_q <= {track_delay_q[ScaleDelay-2:0], track_take};
      if (track_delay_q[ScaleDelay-1]) begin
        track_scaled_valid_q <= 1'b1;
      end
      if (track_start) begin
        track_busy_q <= 1'b1;
        track_taken_q <= track_take;
        track_ahead_q <= open_q + OpenWidth'(open_take) - OpenWidth'(last_accept) - 1'b1;
        track_seen_q <= 1'b0;
        track_scaled_valid_q <= 1'b0;
      end else if (track_done) begin
        track_busy_q <= 1'b0;
      end else begin
        if (track_take) begin
          track_taken_q <= 1'b1;
        end
        if (track_busy_q && track_ahead_q != '0 && last_accept) begin
          track_ahead_q <= track_ahead_q - 1'b1;
        end
        if (track_match) begin
          track_seen_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      track_position_q <= track_position_pick & position_mask;
      track_job_q <= in_desc.job;
      track_start_bin_q <= in_desc.bin_start;
      track_count_q <= in_desc.bin_count;
      track_origin_q <= '{
          job: in_desc.job,
          frame: in_desc.frame,
          channel: in_desc.channel,
          index: in_desc.index,
          aux: in_desc.aux,
          size: fft_ro_tag.size
      };
    end
    if (track_delay_q[ScaleDelay-1]) begin
      track_scaled_q <= scaled_sample;
    end
  end

  assign out_origin = '{
          job: ro_sink_tag.job,
          frame: ro_sink_tag.frame,
          channel: ro_sink_tag.channel,
          index: ro_sink_tag.index,
          aux: ro_sink_tag.aux,
          size: ro_sink_tag.size
      };
  assign tag_kept = out_origin == track_origin_q;

  // Proof forms, one expression each
  a_ro_flow_no_phantom :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && out_accept && open_q == '0));

  a_ro_flow_scaled :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && track_delay_q[ScaleDelay-1] && !scaled_valid));

  a_ro_flow_once :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && track_match && track_seen_q));

  a_ro_flow_tag :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) !(checking_q && track_match && !tag_kept));

  a_ro_flow_sample :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && track_match && !inject_seen_q &&
        (!track_scaled_valid_q || ro_sink_tag.ecc_error || ro_sink_sample != track_scaled_q)));

  a_ro_flow_leaves :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(checking_q && track_done && ((track_seen_q || track_match) != track_window)));

`ifndef FORMAL
  // Simulation forms
  a_ro_flow_no_phantom_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && out_accept |-> open_q != '0)
  else $error("mrs_reorder_flow_chk: output sample with no transform inside");

  a_ro_flow_scaled_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_delay_q[ScaleDelay-1] |-> scaled_valid)
  else $error("mrs_reorder_flow_chk: followed sample not at the scaler output");

  a_ro_flow_once_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_match |-> !track_seen_q)
  else $error("mrs_reorder_flow_chk: bin %0d sent twice", track_bin);

  a_ro_flow_tag_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_match |-> tag_kept)
  else $error("mrs_reorder_flow_chk: bin %0d sent with another tag", track_bin);

  a_ro_flow_sample_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_match && !inject_seen_q |->
      track_scaled_valid_q && !ro_sink_tag.ecc_error && ro_sink_sample == track_scaled_q)
  else
    $error(
        "mrs_reorder_flow_chk: bin %0d sent as %h, written as %h",
        track_bin,
        ro_sink_sample,
        track_scaled_q
    );

  a_ro_flow_leaves_sva :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && track_done |-> (track_seen_q || track_match) == track_window)
  else
    $error(
        "mrs_reorder_flow_chk: bin %0d sent %0d, window keeps it %0d",
        track_bin,
        track_seen_q || track_match,
        track_window
    );

  // Cover a followed sample that leaves and one that the window drops
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) track_match && track_window);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) track_done && !track_window);
`endif

endmodule
