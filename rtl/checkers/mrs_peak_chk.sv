// Peak grouping checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_peak_chk
  import mrs_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      cfar_pk_valid,
    input logic                                      cfar_pk_ready,
    input cfar_cell_t                                cfar_pk_cell,
    input frame_desc_t [          NumFrameSlots-1:0] seq_frames,
    input logic        [           FrameIdWidth-1:0] seq_pk_frame,
    input logic                                      pk_ang_valid,
    input logic                                      pk_ang_ready,
    input logic        [           AxiDataWidth-1:0] pk_ang_record,
    input logic        [           FrameIdWidth-1:0] pk_ang_frame,
    input logic                                      pk_seq_done,
    input logic        [$clog2(MaxDetections+1)-1:0] pk_seq_count,
    input logic        [                       31:0] pk_seq_overflow,
    input logic        [            MapKeyWidth-1:0] bin_last,
    input logic        [        DopplerBinWidth-1:0] doppler_last,
    input logic                                      own_valid,
    input logic                                      own_last,
    input logic                                      row_valid,
    input logic                                      decide_valid,
    input logic                                      decide_peak,
    input logic                                      decide_front,
    input logic        [        DopplerBinWidth-1:0] decide_d,
    input logic                                      buffer_read,
    input logic        [            MapKeyWidth-1:0] buffer_read_k,
    input logic                                      tail_read,
    input logic                                      front_write,
    input logic                                      list_active,
    input logic                                      out_push,
    input logic                                      out_push_ready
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
  localparam int unsigned OrderWidth = 2 * FieldWidth;
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(MaxDetections);

  logic accept;
  logic pop;
  logic [MapKeyWidth-1:0] frame_bin_last;
  logic [DopplerBinWidth-1:0] frame_doppler_last;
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
  assign frame_doppler_last = DopplerBinWidth'((1 << seq_frames[seq_pk_frame].log_loops) - 1);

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

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      pk_ang_valid |-> pk_ang_record[AxiDataWidth-1:RecordUsedBits] == '0)
  else $error("mrs_peak_chk: peak fields of a record are not 0");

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

  // Check that records leave in table order, by Doppler bin and then range bin
  assign order = {pk_ang_record[2*FieldWidth-1:FieldWidth], pk_ang_record[FieldWidth-1:0]};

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
