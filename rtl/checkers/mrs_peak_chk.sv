// Peak grouping checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_peak_chk
  import mrs_pkg::*;
(
    input logic                                                         clk,
    input logic                                                         rst_n,
    input logic                                                         cfar_pk_valid,
    input logic                                                         cfar_pk_ready,
    input cfar_cell_t                                                   cfar_pk_cell,
    input frame_desc_t [          NumFrameSlots-1:0]                    seq_frames,
    input logic        [           FrameIdWidth-1:0]                    seq_pk_frame,
    input logic                                                         pk_ang_valid,
    input logic                                                         pk_ang_ready,
    input logic        [           AxiDataWidth-1:0]                    pk_ang_record,
    input logic        [           FrameIdWidth-1:0]                    pk_ang_frame,
    input logic                                                         pk_seq_done,
    input logic        [$clog2(MaxDetections+1)-1:0]                    pk_seq_count,
    input logic        [                       31:0]                    pk_seq_overflow,
    input logic        [            MapKeyWidth-1:0]                    bin_last,
    input logic        [        DopplerBinWidth-1:0]                    doppler_last,
    input logic                                                         ddm,
    input logic        [          RotationWidth-1:0]                    band_last,
    input logic                                                         own_valid,
    input logic                                                         own_last,
    input logic                                                         row_valid,
    input logic                                                         decide_valid,
    input logic                                                         decide_peak,
    input logic                                                         decide_front,
    input logic        [        DopplerBinWidth-1:0]                    decide_d,
    input logic                                                         buffer_read,
    input logic        [            MapKeyWidth-1:0]                    buffer_read_k,
    input logic                                                         tail_read,
    input logic                                                         front_write,
    input logic                                                         list_active,
    input logic                                                         out_push,
    input logic                                                         out_push_ready,
    input logic                                                         decide,
    input logic                                                         decide_detected,
    input logic        [        DopplerBinWidth-1:0]                    own_d,
    input logic        [          RotationWidth-1:0]                    own_rotation,
    input logic                                                         own_first_column,
    input logic                                                         own_last_column,
    input logic        [                        7:0]                    placed,
    input logic        [                        7:0]                    near,
    input logic        [                        7:0]                    outranked,
    input logic        [                        7:0]                    beaten,
    input logic        [                        7:0][RotationWidth-1:0] neighbour_rotation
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

  localparam int unsigned CountWidth = $clog2(MaxDetections + 1);
  localparam int unsigned FieldWidth = 16;
  localparam int unsigned RecordUsedBits = 4 * FieldWidth;
  localparam int unsigned RotationLow = 195;
  localparam int unsigned NumNeighbours = 8;
  localparam int unsigned OrderWidth = 2 * FieldWidth;
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(MaxDetections);

  logic accept;
  logic pop;
  logic [MapKeyWidth-1:0] frame_bin_last;
  logic [DopplerBinWidth-1:0] frame_doppler_last;
  logic [3:0] frame_log_doppler;
  // Only the Doppler and rotation fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  detection_record_t record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AxiDataWidth-1:0] record_rest;
  int folded_bins;
  int loops;
  int own_resolved;
  int neighbour_step[NumNeighbours];
  int neighbour_resolved[NumNeighbours];
  int neighbour_distance[NumNeighbours];
  logic [NumNeighbours-1:0] near_expected;
  logic [MapKeyWidth-1:0] expect_k_q;
  logic [DopplerBinWidth-1:0] expect_d_q;
  logic [CountWidth-1:0] sent_q;
  logic [CountWidth-1:0] peaks_q;
  logic [31:0] beyond_q;
  logic [OrderWidth-1:0] order;
  logic [OrderWidth-1:0] last_order_q;
  logic first_record_q;

  assign accept = cfar_pk_valid && cfar_pk_ready;
  assign pop = pk_ang_valid && pk_ang_ready;

  // Check both streams
  mrs_handshake_chk #(
      .Width($bits(cfar_cell_t))
  ) u_cell_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (cfar_pk_valid),
      .ready  (cfar_pk_ready),
      .payload(cfar_pk_cell)
  );

  mrs_handshake_chk #(
      .Width(AxiDataWidth + FrameIdWidth)
  ) u_record_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pk_ang_valid),
      .ready  (pk_ang_ready),
      .payload({pk_ang_frame, pk_ang_record})
  );

  // Follow the range pass order, d then k
  assign frame_bin_last = MapKeyWidth'(seq_frames[seq_pk_frame].bin_count - 1'b1);
  assign frame_log_doppler = seq_frames[seq_pk_frame].log_loops -
      (seq_frames[seq_pk_frame].ddm.enable ? 4'(seq_frames[seq_pk_frame].ddm.log_bands) : 4'd0);
  assign frame_doppler_last = DopplerBinWidth'((1 << frame_log_doppler) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_k_q <= '0;
      expect_d_q <= '0;
    end else if (accept) begin
      if (cfar_pk_cell.last) begin
        expect_k_q <= '0;
        expect_d_q <= '0;
      end else if (cfar_pk_cell.k == frame_bin_last) begin
        expect_k_q <= '0;
        expect_d_q <= cfar_pk_cell.d + 1'b1;
      end else begin
        expect_k_q <= cfar_pk_cell.k + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      accept |-> cfar_pk_cell.k == expect_k_q && cfar_pk_cell.d == expect_d_q)
  else $error("mrs_peak_chk: cell out of range-pass order");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      accept |-> cfar_pk_cell.last ==
      (cfar_pk_cell.k == frame_bin_last && cfar_pk_cell.d == frame_doppler_last))
  else $error("mrs_peak_chk: last flag not on the last cell of the map");

  // Check the line buffer rows and the column 0 buffer port
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      buffer_read |-> buffer_read_k <= bin_last)
  else $error("mrs_peak_chk: buffer read outside the column");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) front_write |-> !tail_read)
  else $error("mrs_peak_chk: column 0 write met a tail read");

  // Check that only column 0 goes to the front of the table
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide_valid |-> decide_d <= doppler_last && decide_front == (decide_d == '0))
  else $error("mrs_peak_chk: decided cell of column %0d in the wrong table part", decide_d);

  // Check that no cell is taken from the last cell until the list is done
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      accept && cfar_pk_cell.last |=> !cfar_pk_ready)
  else $error("mrs_peak_chk: ready after the last cell");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !cfar_pk_ready && !pk_seq_done |=> !cfar_pk_ready)
  else $error("mrs_peak_chk: ready before the list is done");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) pk_seq_done |-> !cfar_pk_ready)
  else $error("mrs_peak_chk: done outside a list");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      own_valid && own_last |-> !row_valid)
  else $error("mrs_peak_chk: a row arrived behind the last cell");

  // Count the peaks of the pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peaks_q  <= '0;
      beyond_q <= '0;
    end else if (pk_seq_done) begin
      peaks_q  <= '0;
      beyond_q <= '0;
    end else if (decide_valid && decide_peak) begin
      if (peaks_q == CountFull) begin
        beyond_q <= beyond_q + 1'b1;
      end else begin
        peaks_q <= peaks_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pk_seq_done |-> pk_seq_count == peaks_q && pk_seq_overflow == beyond_q)
  else $error("mrs_peak_chk: done counts differ from the peaks decided");

  // Check the record stream against the table
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) out_push |-> out_push_ready)
  else $error("mrs_peak_chk: record FIFO pushed while full");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) pk_ang_valid |-> list_active)
  else $error("mrs_peak_chk: record outside the list phase");

  assign record = detection_record_t'(pk_ang_record);
  always_comb begin
    record_rest = pk_ang_record;
    record_rest[RecordUsedBits-1:0] = '0;
    record_rest[RotationLow+:RotationWidth] = '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pk_ang_valid |-> record_rest == '0)
  else $error("mrs_peak_chk: peak fields of a record are not 0");

  // Check the DDM fields of a record, the rotation below M and the resolved
  // bin below L, and both as in TDM in a TDM frame
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pk_ang_valid && !ddm |-> record.rotation == '0 && 32'(record.doppler) <= 32'(doppler_last))
  else
    $error(
        "mrs_peak_chk: TDM record with rotation %0d, Doppler bin %0d",
        record.rotation,
        record.doppler
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pk_ang_valid && ddm |-> record.rotation <= band_last &&
      32'(record.doppler) < (32'(doppler_last) + 1) * (32'(band_last) + 1) &&
      32'(record.doppler) / (32'(doppler_last) + 1) == 32'(record.rotation))
  else
    $error(
        "mrs_peak_chk: DDM record with rotation %0d, Doppler bin %0d",
        record.rotation,
        record.doppler
    );

  // Check the cells of the CFAR, rotation 0 in a TDM frame and below M in a
  // DDM frame
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      accept && !seq_frames[seq_pk_frame].ddm.enable |-> cfar_pk_cell.rotation == '0)
  else
    $error(
        "mrs_peak_chk: TDM cell (%0d, %0d) with rotation %0d",
        cfar_pk_cell.k,
        cfar_pk_cell.d,
        cfar_pk_cell.rotation
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      accept && seq_frames[seq_pk_frame].ddm.enable |->
      32'(cfar_pk_cell.rotation) < (32'd1 << seq_frames[seq_pk_frame].ddm.log_bands))
  else
    $error(
        "mrs_peak_chk: DDM cell (%0d, %0d) with rotation %0d",
        cfar_pk_cell.k,
        cfar_pk_cell.d,
        cfar_pk_cell.rotation
    );

  // Work out the neighbour rule from the resolved bins, r = j + s x Ld, and a
  // neighbour takes part when (r' - r) mod L is 0, 1 or L - 1
  assign folded_bins = 32'(doppler_last) + 1;
  assign loops = folded_bins * (32'(band_last) + 1);
  assign own_resolved = 32'(own_d) + 32'(own_rotation) * folded_bins;

  always_comb begin
    for (int unsigned index = 0; index < NumNeighbours; index++) begin
      // Neighbours 0, 3 and 5 are at j - 1, 2 and 7 at j + 1
      if (index == 0 || index == 3 || index == 5) begin
        neighbour_step[index] = -1;
      end else if (index == 2 || index == 4 || index == 7) begin
        neighbour_step[index] = 1;
      end else begin
        neighbour_step[index] = 0;
      end
      neighbour_resolved[index] = ((32'(own_d) + neighbour_step[index] + folded_bins) % folded_bins) +
          32'(neighbour_rotation[index]) * folded_bins;
      neighbour_distance[index] = (neighbour_resolved[index] - own_resolved + loops) % loops;
      near_expected[index] = !ddm || neighbour_distance[index] == 0 || neighbour_distance[index] == 1 ||
          neighbour_distance[index] == loops - 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide |-> (near & placed) == (near_expected & placed))
  else
    $error(
        "mrs_peak_chk: neighbours %b of (d %0d, rotation %0d) taken, the rule takes %b",
        near & placed,
        own_d,
        own_rotation,
        near_expected & placed
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide |-> beaten == (placed & near & outranked))
  else $error("mrs_peak_chk: a neighbour ignored by the rule beat the cell, or the reverse");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide |-> own_d <= doppler_last && own_first_column == (own_d == '0) &&
      own_last_column == (own_d == doppler_last))
  else
    $error(
        "mrs_peak_chk: decided cell at d %0d with column flags %b%b",
        own_d,
        own_first_column,
        own_last_column
    );

  // Cover a DDM neighbour left out by the rule, one that would have beaten a
  // detected cell, and a peak that stands only because of the rule
  c_ddm_neighbour_ignored :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide && ddm && (placed & ~near) != '0);

  c_ddm_stronger_ignored :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide && ddm && decide_detected && (placed & ~near & outranked) != '0);

  c_ddm_peak_by_rule :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide && ddm && decide_detected && beaten == '0 && (placed & ~near & outranked) != '0);

  c_ddm_wrap_neighbour :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide && ddm && own_first_column && placed[3] && near[3] && own_rotation != neighbour_rotation[3]);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pk_ang_valid |-> pk_ang_frame == seq_pk_frame)
  else $error("mrs_peak_chk: record of another frame slot");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) pk_seq_done |=> !pk_seq_done)
  else $error("mrs_peak_chk: done longer than one cycle");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (pk_seq_done) begin
      sent_q <= '0;
    end else if (pop) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pk_seq_done |-> pk_seq_count == sent_q)
  else $error("mrs_peak_chk: done count differs from the records sent");

  // Check that records leave in table order, by folded Doppler bin and then
  // range bin
  assign order = {
    pk_ang_record[2*FieldWidth-1:FieldWidth] & FieldWidth'(doppler_last),
    pk_ang_record[FieldWidth-1:0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_record_q <= 1'b1;
      last_order_q   <= '0;
    end else if (pk_seq_done) begin
      first_record_q <= 1'b1;
    end else if (pop) begin
      first_record_q <= 1'b0;
      last_order_q   <= order;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pop && !first_record_q |-> order > last_order_q)
  else $error("mrs_peak_chk: records out of table order");

  // Cover a stalled record, a full table and an empty list
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) pk_ang_valid && !pk_ang_ready);

  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      decide_valid && decide_peak && peaks_q == CountFull);

  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      pk_seq_done && pk_seq_count == '0);

endmodule
