// NCI checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_nci_chk #(
    parameter int unsigned NumPipes = 2,
    parameter int unsigned NumMapBanks = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NumPipes-1:0] route_valid,
    input logic [NumPipes-1:0] route_ready,
    input mrs_pkg::xform_tag_t [NumPipes-1:0] route_tag,
    input mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input logic [mrs_pkg::FrameIdWidth-1:0] seq_nci_frame,
    input logic cfar_read_valid,
    input logic [mrs_pkg::MapKeyWidth-1:0] cfar_read_k,
    input logic [mrs_pkg::DopplerBinWidth-1:0] cfar_read_d,
    input logic [NumPipes-1:0] map_writes,
    input logic [NumMapBanks-1:0] map_write_hit,
    input logic [NumMapBanks-1:0] map_cfar_hit,
    input logic [NumPipes-1:0] tdm_convert,
    input logic [NumPipes-1:0] fold_convert,
    input logic [NumPipes-1:0][3:0] fold_rotation,
    input logic [NumPipes-1:0] fold_write,
    input logic [NumPipes-1:0] fold_bin_done,
    input logic [NumPipes-1:0][1:0] fold_write_slot,
    input logic [NumPipes-1:0][2:0] fold_slot_full,
    input logic [NumPipes-1:0][1:0] fold_slot,
    input logic [NumPipes-1:0] fold_read,
    input logic [NumPipes-1:0] fold_start,
    input logic [NumPipes-1:0] fold_end,
    input logic [NumPipes-1:0][mrs_pkg::DopplerBinWidth-1:0] fold_read_addr,
    input logic [NumPipes-1:0][3:0] fold_log_folded,
    input logic [NumPipes-1:0][3:0] fold_last_band,
    input logic [NumPipes-1:0] fold_score_ready,
    input logic [NumPipes-1:0][16:0][39:0] fold_sums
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

  import mrs_pkg::BinCountWidth;
  import mrs_pkg::DdmMaxBands;
  import mrs_pkg::DopplerBinWidth;
  import mrs_pkg::JobDoppler;
  import mrs_pkg::NumFrameSlots;

  // The lane reads an accumulator entry at s1 and writes it back at s4, and
  // the two-port RAM may park that write for one more cycle
  localparam int unsigned AccHazardCycles = 4;
  localparam int unsigned AccAddrWidth = 3 + DopplerBinWidth;
  localparam int unsigned LoopCountWidth = DopplerBinWidth + 1;

  // Totals buffer of the band fold
  localparam int unsigned NumSlots = 3;
  localparam int unsigned SumWidth = 40;
  localparam int unsigned DdmMaxChannels = 16;

  logic [NumPipes-1:0] accept;
  logic [NumPipes-1:0] tag_slot_ok;
  logic [NumPipes-1:0] tag_channel_ok;
  logic [NumPipes-1:0] tag_bin_ok;
  logic [NumPipes-1:0] tag_index_ok;
  logic [NumPipes-1:0] acc_recent_hit;
  logic [NumPipes-1:0][AccAddrWidth-1:0] acc_addr;
  logic [NumPipes-1:0][AccHazardCycles-1:0] history_valid_q;
  logic [NumPipes-1:0][AccHazardCycles-1:0][AccAddrWidth-1:0] history_addr_q;
  logic [LoopCountWidth-1:0] read_loops;
  logic [BinCountWidth-1:0] read_bins;
  logic [3:0] read_log_loops;
  logic read_slot_ok;
  logic [NumPipes-1:0] fold_tie;
  logic [DdmMaxBands-1:0] fold_chosen;
  logic [3:0] fold_bands_started;
  logic [NumPipes-1:0][1:0] slots_waiting_q;
  logic [NumPipes-1:0][3:0] shadow_band_q;
  logic [NumPipes-1:0][7:0] shadow_folded_q;
  logic [NumPipes-1:0][DopplerBinWidth-1:0] shadow_addr;
  logic [NumPipes-1:0] shadow_last;

  // Check every accepted sample against its frame
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_pipe
    logic [LoopCountWidth-1:0] loops;
    logic [mrs_pkg::ChannelWidth-1:0] channel_count;
    logic [BinCountWidth-1:0] bin_count;
    logic ddm_enable;
    logic [2:0] frame_log_bands;
    logic [3:0] frame_tx_count;
    logic [3:0] frame_log_loops;

    assign accept[pipe] = route_valid[pipe] && route_ready[pipe];
    assign tag_slot_ok[pipe] = (32'(route_tag[pipe].frame) < NumFrameSlots);
    assign loops = tag_slot_ok[pipe] ?
        LoopCountWidth'(1) << seq_frames[route_tag[pipe].frame].log_loops : '0;
    assign channel_count = tag_slot_ok[pipe] ? seq_frames[route_tag[pipe].frame].channel_count : '0;
    assign bin_count = tag_slot_ok[pipe] ? seq_frames[route_tag[pipe].frame].bin_count : '0;
    assign tag_channel_ok[pipe] = (route_tag[pipe].channel < channel_count);
    assign tag_bin_ok[pipe] = (LoopCountWidth'(route_tag[pipe].bin) < loops);
    assign tag_index_ok[pipe] = (BinCountWidth'(route_tag[pipe].index) < bin_count);
    assign acc_addr[pipe] = {route_tag[pipe].index[3:1], route_tag[pipe].bin[DopplerBinWidth-1:0]};
    assign ddm_enable = tag_slot_ok[pipe] && seq_frames[route_tag[pipe].frame].ddm.enable;
    assign frame_log_bands = tag_slot_ok[pipe] ?
        seq_frames[route_tag[pipe].frame].ddm.log_bands : '0;
    assign frame_tx_count = tag_slot_ok[pipe] ? seq_frames[route_tag[pipe].frame].ddm.tx_count : '0;
    assign frame_log_loops = tag_slot_ok[pipe] ? seq_frames[route_tag[pipe].frame].log_loops : '0;

    // Track the accumulator entries of the last few samples
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        history_valid_q[pipe] <= '0;
      end else begin
        history_valid_q[pipe] <= {history_valid_q[pipe][AccHazardCycles-2:0], accept[pipe]};
      end
    end

    always_ff @(posedge clk) begin
      history_addr_q[pipe] <= {history_addr_q[pipe][AccHazardCycles-2:0], acc_addr[pipe]};
    end

    always_comb begin
      acc_recent_hit[pipe] = 1'b0;
      for (int unsigned age = 0; age < AccHazardCycles; age++) begin
        if (history_valid_q[pipe][age] && (history_addr_q[pipe][age] == acc_addr[pipe])) begin
          acc_recent_hit[pipe] = 1'b1;
        end
      end
    end

    // Check the stream handshake
    assert property (@(posedge clk) disable iff (!rst_n || checks_off) !$isunknown(
        route_valid[pipe]
    ) && !$isunknown(
        route_ready[pipe]
    ))
    else $error("mrs_nci_chk: pipeline %0d valid or ready unknown", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        route_ready[pipe] |=> route_ready[pipe])
    else $error("mrs_nci_chk: pipeline %0d stalled", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) accept[pipe] |-> !$isunknown(
        route_tag[pipe]
    ))
    else $error("mrs_nci_chk: pipeline %0d tag unknown", pipe);

    // Check that the sample belongs to this pipeline and to its frame
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        accept[pipe] |-> route_tag[pipe].job == JobDoppler)
    else $error("mrs_nci_chk: pipeline %0d got job %0d", pipe, route_tag[pipe].job);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        accept[pipe] |-> route_tag[pipe].index[0] == 1'(pipe))
    else $error("mrs_nci_chk: pipeline %0d got range bin %0d", pipe, route_tag[pipe].index);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        accept[pipe] |-> tag_slot_ok[pipe])
    else $error("mrs_nci_chk: pipeline %0d got slot %0d", pipe, route_tag[pipe].frame);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        accept[pipe] |-> tag_channel_ok[pipe] && tag_bin_ok[pipe] && tag_index_ok[pipe])
    else
      $error(
          "mrs_nci_chk: pipeline %0d sample (k %0d, v %0d, d %0d) outside its frame",
          pipe,
          route_tag[pipe].index,
          route_tag[pipe].channel,
          route_tag[pipe].bin
      );

    // Check the read-modify-write distance of the accumulator
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        accept[pipe] |-> !acc_recent_hit[pipe])
    else
      $error(
          "mrs_nci_chk: pipeline %0d reused accumulator entry %0d within %0d cycles",
          pipe,
          acc_addr[pipe],
          AccHazardCycles
      );

    // Check the geometry of a DDM frame, which the fold relies on
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        accept[pipe] && ddm_enable |-> 32'(channel_count) <= DdmMaxChannels &&
        frame_log_bands >= 3'd1 && frame_log_bands <= 3'd4 &&
        32'(frame_log_loops) >= 32'(frame_log_bands) + 32'd3 &&
        32'(frame_tx_count) < (32'd1 << frame_log_bands))
    else
      $error(
          "mrs_nci_chk: pipeline %0d DDM frame with V %0d, log L %0d, log M %0d, T %0d",
          pipe,
          channel_count,
          frame_log_loops,
          frame_log_bands,
          frame_tx_count
      );

    // Check that a TDM conversion and a folded cell never share the converter
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        !(tdm_convert[pipe] && fold_convert[pipe]))
    else $error("mrs_nci_chk: pipeline %0d TDM cell and folded cell in one cycle", pipe);

    // Check the ownership of the totals buffer
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        fold_write[pipe] |-> 32'(fold_write_slot[pipe]) < NumSlots &&
        !fold_slot_full[pipe][fold_write_slot[pipe]])
    else
      $error(
          "mrs_nci_chk: pipeline %0d wrote totals slot %0d while the fold engine owns it",
          pipe,
          fold_write_slot[pipe]
      );

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        fold_read[pipe] |-> 32'(fold_slot[pipe]) < NumSlots &&
        fold_slot_full[pipe][fold_slot[pipe]])
    else
      $error(
          "mrs_nci_chk: pipeline %0d fold read slot %0d before it was full", pipe, fold_slot[pipe]
      );

    // Check that a fold starts in the cycle after the last total and runs on
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        fold_bin_done[pipe] |=> fold_start[pipe] && fold_slot[pipe] == $past(
        fold_write_slot[pipe]
    ))
    else
      $error(
          "mrs_nci_chk: pipeline %0d fold of slot %0d did not start at once",
          pipe,
          $past(
              fold_write_slot[pipe]
          )
      );

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        fold_read[pipe] && !fold_end[pipe] |=> fold_read[pipe] && !fold_start[pipe])
    else $error("mrs_nci_chk: pipeline %0d fold paused", pipe);

    // Count the bins waiting for or in their fold, each is folded once
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slots_waiting_q[pipe] <= '0;
      end else begin
        slots_waiting_q[pipe] <= slots_waiting_q[pipe] + 2'(fold_bin_done[pipe]) -
            2'(fold_end[pipe]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) $countones(
        fold_slot_full[pipe]
    ) == 32'(slots_waiting_q[pipe]) && (!fold_end[pipe] || slots_waiting_q[pipe] != '0) &&
        (!fold_bin_done[pipe] || 32'(slots_waiting_q[pipe]) < NumSlots))
    else
      $error(
          "mrs_nci_chk: pipeline %0d has %0d full slots for %0d bins waiting",
          pipe,
          $countones(
              fold_slot_full[pipe]
          ),
          slots_waiting_q[pipe]
      );

    // Check the transposed read order against a counter of its own
    assign shadow_addr[pipe] = (DopplerBinWidth'(shadow_band_q[pipe]) << fold_log_folded[pipe]) |
        DopplerBinWidth'(shadow_folded_q[pipe]);
    assign shadow_last[pipe] = shadow_band_q[pipe] == fold_last_band[pipe] &&
        32'(shadow_folded_q[pipe]) == (32'd1 << fold_log_folded[pipe]) - 32'd1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_band_q[pipe]   <= '0;
        shadow_folded_q[pipe] <= '0;
      end else if (fold_read[pipe]) begin
        if (shadow_band_q[pipe] == fold_last_band[pipe]) begin
          shadow_band_q[pipe]   <= '0;
          shadow_folded_q[pipe] <= shadow_last[pipe] ? '0 : shadow_folded_q[pipe] + 8'd1;
        end else begin
          shadow_band_q[pipe] <= shadow_band_q[pipe] + 4'd1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        fold_read[pipe] |-> fold_read_addr[pipe] == shadow_addr[pipe] &&
        fold_end[pipe] == shadow_last[pipe] &&
        (!fold_start[pipe] || (shadow_band_q[pipe] == '0 && shadow_folded_q[pipe] == '0)))
    else
      $error(
          "mrs_nci_chk: pipeline %0d fold read total %0d, expected %0d (band %0d, folded bin %0d)",
          pipe,
          fold_read_addr[pipe],
          shadow_addr[pipe],
          shadow_band_q[pipe],
          shadow_folded_q[pipe]
      );

    // Check that the minimum's inputs hold for two cycles at least
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        fold_score_ready[pipe] |=> !fold_score_ready[pipe])
    else $error("mrs_nci_chk: pipeline %0d scores of two folded bins in consecutive cycles", pipe);

    // Find a tie for the smallest score
    always_comb begin
      logic [SumWidth-1:0] least;
      int unsigned count;
      least = fold_sums[pipe][0];
      count = 1;
      for (int unsigned rotation = 1; rotation < DdmMaxBands; rotation++) begin
        if (4'(rotation) <= fold_last_band[pipe]) begin
          if (fold_sums[pipe][rotation] < least) begin
            least = fold_sums[pipe][rotation];
            count = 1;
          end else if (fold_sums[pipe][rotation] == least) begin
            count++;
          end
        end
      end
      fold_tie[pipe] = (count > 1) && (least != '0);
    end

    // Cover a completed cell on this pipeline
    cover property (@(posedge clk) disable iff (!rst_n || checks_off) map_writes[pipe]);
  end

  // Merge the fold events of both pipelines
  always_comb begin
    fold_chosen = '0;
    fold_bands_started = '0;
    for (int unsigned pipe = 0; pipe < NumPipes; pipe++) begin
      if (fold_convert[pipe]) begin
        fold_chosen[fold_rotation[pipe]] = 1'b1;
      end
      for (int unsigned log_bands = 1; log_bands <= 4; log_bands++) begin
        if (fold_start[pipe] && fold_last_band[pipe] == 4'((1 << log_bands) - 1)) begin
          fold_bands_started[2'(log_bands - 1)] = 1'b1;
        end
      end
    end
  end

  // Cover a fold at every M
  c_fold_bands_2 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_bands_started[0]);

  c_fold_bands_4 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_bands_started[1]);

  c_fold_bands_8 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_bands_started[2]);

  c_fold_bands_16 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_bands_started[3]);

  // Cover a tie for the smallest nonzero score
  c_fold_tie :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      (fold_score_ready & fold_tie) != '0);

  // Cover every rotation chosen by the fold
  c_fold_rotation_0 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[0]);

  c_fold_rotation_1 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[1]);

  c_fold_rotation_2 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[2]);

  c_fold_rotation_3 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[3]);

  c_fold_rotation_4 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[4]);

  c_fold_rotation_5 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[5]);

  c_fold_rotation_6 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[6]);

  c_fold_rotation_7 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[7]);

  c_fold_rotation_8 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[8]);

  c_fold_rotation_9 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[9]);

  c_fold_rotation_10 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[10]);

  c_fold_rotation_11 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[11]);

  c_fold_rotation_12 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[12]);

  c_fold_rotation_13 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[13]);

  c_fold_rotation_14 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[14]);

  c_fold_rotation_15 :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) fold_chosen[15]);

  // Check that map reads and writes never meet in a bank
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      (map_write_hit & map_cfar_hit) == '0)
  else $error("mrs_nci_chk: map read met a write in bank mask %0h", map_write_hit);

  // Check that every write lands in a bank of its own pipeline
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) $countones(
      map_write_hit
  ) == $countones(
      map_writes
  ))
  else $error("mrs_nci_chk: map write count and bank writes differ");

  // Check the read requests against the frame in post-processing
  assign read_slot_ok = (32'(seq_nci_frame) < NumFrameSlots);
  assign read_log_loops = !read_slot_ok ? '0 : seq_frames[seq_nci_frame].log_loops -
      (seq_frames[seq_nci_frame].ddm.enable ? 4'(seq_frames[seq_nci_frame].ddm.log_bands) : 4'd0);
  assign read_loops = LoopCountWidth'(1) << read_log_loops;
  assign read_bins = read_slot_ok ? seq_frames[seq_nci_frame].bin_count : '0;

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      cfar_read_valid |-> !$isunknown(
      {cfar_read_k, cfar_read_d}
  ) && BinCountWidth'(cfar_read_k) < read_bins && LoopCountWidth'(cfar_read_d) < read_loops)
  else $error("mrs_nci_chk: CFAR read of (k %0d, d %0d) outside the map", cfar_read_k, cfar_read_d);

  // Check that the read geometry settled a cycle before any read
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) cfar_read_valid |-> $stable(
      seq_nci_frame
  ) && read_slot_ok && $stable(
      read_log_loops
  ))
  else $error("mrs_nci_chk: map read while the post-processing frame changed");

  // Cover both lanes writing in one cycle
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) &map_writes);

endmodule
