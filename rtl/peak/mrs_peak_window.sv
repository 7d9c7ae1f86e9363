// Peak neighbourhood and tie rule

module mrs_peak_window (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               cfar_window_valid,
    input  mrs_pkg::cfar_cell_t                                cfar_window_cell,
    input  logic                [    mrs_pkg::MapKeyWidth-1:0] pass_window_bin_last,
    input  logic                [mrs_pkg::DopplerBinWidth-1:0] pass_window_doppler_last,
    input  logic                                               pass_window_ddm,
    input  logic                [  mrs_pkg::RotationWidth-1:0] pass_window_band_last,
    output logic                                               window_table_valid,
    output logic                                               window_table_peak,
    output logic                                               window_table_front,
    output logic                                               window_table_last,
    output logic                [    mrs_pkg::MapKeyWidth-1:0] window_table_k,
    output logic                [mrs_pkg::DopplerBinWidth-1:0] window_table_d,
    output logic                [  mrs_pkg::MapValueWidth-1:0] window_table_value,
    output logic                [  mrs_pkg::RotationWidth-1:0] window_table_rotation,
    output logic                [  mrs_pkg::MapValueWidth-1:0] window_table_statistic
);

  import mrs_pkg::DopplerBinWidth;
  import mrs_pkg::MapKeyWidth;
  import mrs_pkg::MapValueWidth;
  import mrs_pkg::RotationWidth;

  localparam int unsigned MaxBins = 1 << MapKeyWidth;
  localparam int unsigned RingWidth = MapKeyWidth;

  typedef logic [RingWidth-1:0] ring_t;

  typedef logic [MapValueWidth-1:0] value_t;
  typedef logic [RotationWidth-1:0] rotation_t;

  // Map value and band rotation of one cell
  typedef struct packed {
    rotation_t rotation;
    value_t value;
  } cell_t;

  // Cells (k, d - 1), (k, d) and (k, d + 1)
  typedef struct packed {
    cell_t below;
    cell_t centre;
    cell_t above;
  } row_t;

  // Ring entry of a cell, its own fields and the cell K earlier
  typedef struct packed {
    cell_t  current;
    value_t statistic;
    logic   detected;
    cell_t  below;
  } line_t;

  // Column 0 after its comparison with columns 0 and 1
  typedef struct packed {
    cell_t  current;
    value_t statistic;
    logic   survivor;
  } front_t;

  // Row source
  typedef enum logic [1:0] {
    SourceStream,
    SourceLastColumn,
    SourceFirstColumn
  } source_t;

  // Cell under test with its position and the neighbours that exist
  typedef struct packed {
    logic [MapKeyWidth-1:0] k;
    logic [DopplerBinWidth-1:0] d;
    value_t statistic;
    logic detected;
    logic last;
    logic partial;
    logic front;
    logic has_prev_row;
    logic has_next_row;
    logic has_below;
    logic has_centre;
    logic has_above;
    logic first_column;
    logic last_column;
  } info_t;

  // Decided cell
  typedef struct packed {
    logic last;
    logic partial;
    logic front;
    logic [MapKeyWidth-1:0] k;
    logic [DopplerBinWidth-1:0] d;
    value_t value;
    rotation_t rotation;
    value_t statistic;
  } entry_t;

  // Neighbours, previous row first
  localparam int unsigned NumNeighbours = 8;
  localparam int unsigned PrevBelow = 0;
  localparam int unsigned PrevCentre = 1;
  localparam int unsigned PrevAbove = 2;
  localparam int unsigned OwnBelow = 3;
  localparam int unsigned OwnAbove = 4;
  localparam int unsigned NextBelow = 5;
  localparam int unsigned NextCentre = 6;
  localparam int unsigned NextAbove = 7;

  typedef enum logic [1:0] {
    TailIdle,
    TailLastColumn,
    TailFirstColumn
  } tail_state_t;

  tail_state_t tail_state_q;
  logic [MapKeyWidth-1:0] tail_k_q;
  ring_t tail_ring_q;
  ring_t ring_write_q;
  ring_t ring_read;
  ring_t ring_s1;
  logic tail_issue;
  logic tail_end;
  logic request;
  ring_t request_ring;
  logic [MapKeyWidth-1:0] request_k;
  logic line_write;
  ring_t line_write_ring;
  line_t line_write_entry;
  line_t line_read_s1;
  line_t line_rdata_s1;
  line_t forward_entry_s1;
  logic forward_s1;
  logic front_write;
  logic [MapKeyWidth-1:0] front_write_k;
  front_t front_write_entry;
  front_t front_read_s1;
  logic valid_s1;
  source_t source_s1;
  logic [MapKeyWidth-1:0] k_s1;
  cell_t cell_s1;
  value_t cell_statistic_s1;
  logic cell_detected_s1;
  logic [DopplerBinWidth-1:0] cell_d_s1;
  logic row_valid_s1;
  row_t row_s1;
  info_t info_s1;
  logic valid_s2;
  row_t row_s2;
  info_t info_s2;
  row_t prev_row_q;
  row_t own_row_q;
  info_t own_info_q;
  rotation_t own_below_rotation_q;
  rotation_t own_above_rotation_q;
  logic own_valid_q;
  logic flush;
  logic decide;
  value_t [NumNeighbours-1:0] neighbour;
  rotation_t [NumNeighbours-1:0] neighbour_rotation;
  rotation_t [NumNeighbours-1:0] expected_rotation;
  logic [NumNeighbours-1:0] placed;
  logic [NumNeighbours-1:0] near;
  logic [NumNeighbours-1:0] exists;
  logic [NumNeighbours-1:0] earlier;
  logic [NumNeighbours-1:0] outranked;
  logic [NumNeighbours-1:0] beaten;
  logic [NumNeighbours-1:0] beaten_s3;
  logic detected_s3;
  entry_t entry_s3;
  logic valid_s3;
  logic peak_s4;
  entry_t entry_s4;
  logic valid_s4;

  // Revisit the last and first columns once the stream has ended, because
  // each is the Doppler neighbour of the other
  assign tail_issue = (tail_state_q != TailIdle);
  assign tail_end = (tail_state_q == TailLastColumn) ? (tail_k_q == pass_window_bin_last) :
      (tail_k_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_state_q <= TailIdle;
      tail_k_q <= '0;
    end else if (cfar_window_valid && cfar_window_cell.last) begin
      tail_state_q <= TailLastColumn;
      tail_k_q <= '0;
    end else if (tail_issue) begin
      if (tail_state_q == TailLastColumn) begin
        if (tail_end) begin
          tail_state_q <= TailFirstColumn;
        end else begin
          tail_k_q <= tail_k_q + 1'b1;
        end
      end else if (tail_end) begin
        tail_state_q <= TailIdle;
      end else begin
        tail_k_q <= tail_k_q - 1'b1;
      end
    end
  end

  // Keep every cell in a ring and read the one K cells back, so both ports
  // step through consecutive addresses as the two-port RAM requires
  assign ring_read = ring_write_q + ~pass_window_bin_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_q <= '0;
    end else if (cfar_window_valid) begin
      ring_write_q <= ring_write_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_ring_q <= '0;
    end else if (cfar_window_valid && cfar_window_cell.last) begin
      tail_ring_q <= ring_read + 1'b1;
    end else if (tail_issue && !tail_end) begin
      if (tail_state_q == TailLastColumn) begin
        tail_ring_q <= tail_ring_q + 1'b1;
      end else begin
        tail_ring_q <= tail_ring_q - 1'b1;
      end
    end
  end

  // Read the buffers for the accepted cell or the tail row
  assign request = cfar_window_valid || tail_issue;
  assign request_k = cfar_window_valid ? cfar_window_cell.k : tail_k_q;
  assign request_ring = cfar_window_valid ? ring_read : tail_ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= request;
    end
  end

  always_ff @(posedge clk) begin
    if (cfar_window_valid) begin
      cell_s1 <= '{rotation: cfar_window_cell.rotation, value: cfar_window_cell.value};
      cell_statistic_s1 <= cfar_window_cell.statistic;
      cell_detected_s1 <= cfar_window_cell.detected;
      cell_d_s1 <= cfar_window_cell.d;
      ring_s1 <= ring_write_q;
    end
    if (request) begin
      k_s1 <= request_k;
      case (tail_state_q)
        TailLastColumn: source_s1 <= SourceLastColumn;
        TailFirstColumn: source_s1 <= SourceFirstColumn;
        default: source_s1 <= SourceStream;
      endcase
    end
  end

  mrs_ram_1r1w #(
      .Depth(MaxBins),
      .Width($bits(line_t))
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (line_write),
      .waddr(line_write_ring),
      .wdata(line_write_entry),
      .re   (request),
      .raddr(request_ring),
      .rdata(line_rdata_s1)
  );

  // Forward a write that meets the read of its own row, as it does when K is 1
  always_ff @(posedge clk) begin
    if (request) begin
      forward_s1 <= line_write && (line_write_ring == request_ring);
      forward_entry_s1 <= line_write_entry;
    end
  end

  assign line_read_s1 = forward_s1 ? forward_entry_s1 : line_rdata_s1;

  // Write the stream cell to the ring
  assign line_write = valid_s1 && (source_s1 == SourceStream);
  assign line_write_ring = ring_s1;
  assign line_write_entry = '{
          current: cell_s1,
          statistic: cell_statistic_s1,
          detected: cell_detected_s1,
          below: line_read_s1.current
      };

  // Keep column 0, written by its partial decisions and read by the tail only
  mrs_ram_sp #(
      .Depth(MaxBins),
      .Width($bits(front_t))
  ) u_front (
      .clk  (clk),
      .en   (front_write || tail_issue),
      .we   (front_write),
      .addr (front_write ? front_write_k : tail_k_q),
      .wdata(front_write_entry),
      .rdata(front_read_s1)
  );

  // Form the row whose centre is one column behind the stream
  always_comb begin
    row_valid_s1 = valid_s1;
    row_s1 = '{below: line_read_s1.below, centre: line_read_s1.current, above: cell_s1};
    info_s1 = '{
        k: k_s1,
        d: cell_d_s1 - 1'b1,
        statistic: line_read_s1.statistic,
        detected: line_read_s1.detected,
        last: 1'b0,
        partial: (cell_d_s1 == DopplerBinWidth'(1)),
        front: 1'b0,
        has_prev_row: (k_s1 != '0),
        has_next_row: (k_s1 != pass_window_bin_last),
        has_below: (cell_d_s1 != DopplerBinWidth'(1)),
        has_centre: 1'b1,
        has_above: 1'b1,
        first_column: (cell_d_s1 == DopplerBinWidth'(1)),
        last_column: 1'b0
    };

    case (source_s1)
      SourceLastColumn: begin
        row_s1.above = front_read_s1.current;
        info_s1.d = pass_window_doppler_last;
        info_s1.partial = 1'b0;
        info_s1.has_below = 1'b1;
        info_s1.first_column = 1'b0;
        info_s1.last_column = 1'b1;
      end
      // Column 0 meets the last column here, rows run from k = K - 1 down
      SourceFirstColumn: begin
        row_s1 = '{below: line_read_s1.current, centre: front_read_s1.current, above: '0};
        info_s1.d = '0;
        info_s1.statistic = front_read_s1.statistic;
        info_s1.detected = front_read_s1.survivor;
        info_s1.last = (k_s1 == '0);
        info_s1.partial = 1'b0;
        info_s1.front = 1'b1;
        info_s1.has_prev_row = (k_s1 != pass_window_bin_last);
        info_s1.has_next_row = (k_s1 != '0);
        info_s1.has_below = 1'b1;
        info_s1.has_centre = 1'b0;
        info_s1.has_above = 1'b0;
        info_s1.first_column = 1'b1;
      end
      default: begin
        row_valid_s1 = valid_s1 && (cell_d_s1 != '0);
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= row_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid_s1) begin
      row_s2  <= row_s1;
      info_s2 <= info_s1;
    end
  end

  // Decide the held row when the next row arrives or when it is the last
  assign flush  = own_valid_q && own_info_q.last;
  assign decide = own_valid_q && (valid_s2 || own_info_q.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_valid_q <= 1'b0;
    end else if (valid_s2) begin
      own_valid_q <= 1'b1;
    end else if (flush) begin
      own_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      prev_row_q <= own_row_q;
      own_row_q  <= row_s2;
      own_info_q <= info_s2;
    end
  end

  // Find the rotation that puts a neighbour within one resolved bin of the
  // cell. Column Ld - 1 beside column 0 lies in the band below, because
  // r = j + s x Ld. With Ld at 8 or more no neighbour of another rotation can
  // come that close, so an equal rotation stands for the cyclic distance test.
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      own_below_rotation_q <= row_s2.centre.rotation;
      own_above_rotation_q <= row_s2.centre.rotation;
      if (info_s2.first_column) begin
        own_below_rotation_q <= (row_s2.centre.rotation - 1'b1) & pass_window_band_last;
      end
      if (info_s2.last_column) begin
        own_above_rotation_q <= (row_s2.centre.rotation + 1'b1) & pass_window_band_last;
      end
    end
  end

  // Gather the neighbours with their existence and order
  always_comb begin
    neighbour[PrevBelow] = prev_row_q.below.value;
    neighbour[PrevCentre] = prev_row_q.centre.value;
    neighbour[PrevAbove] = prev_row_q.above.value;
    neighbour[OwnBelow] = own_row_q.below.value;
    neighbour[OwnAbove] = own_row_q.above.value;
    neighbour[NextBelow] = row_s2.below.value;
    neighbour[NextCentre] = row_s2.centre.value;
    neighbour[NextAbove] = row_s2.above.value;

    neighbour_rotation[PrevBelow] = prev_row_q.below.rotation;
    neighbour_rotation[PrevCentre] = prev_row_q.centre.rotation;
    neighbour_rotation[PrevAbove] = prev_row_q.above.rotation;
    neighbour_rotation[OwnBelow] = own_row_q.below.rotation;
    neighbour_rotation[OwnAbove] = own_row_q.above.rotation;
    neighbour_rotation[NextBelow] = row_s2.below.rotation;
    neighbour_rotation[NextCentre] = row_s2.centre.rotation;
    neighbour_rotation[NextAbove] = row_s2.above.rotation;

    expected_rotation[PrevBelow] = own_below_rotation_q;
    expected_rotation[PrevCentre] = own_row_q.centre.rotation;
    expected_rotation[PrevAbove] = own_above_rotation_q;
    expected_rotation[OwnBelow] = own_below_rotation_q;
    expected_rotation[OwnAbove] = own_above_rotation_q;
    expected_rotation[NextBelow] = own_below_rotation_q;
    expected_rotation[NextCentre] = own_row_q.centre.rotation;
    expected_rotation[NextAbove] = own_above_rotation_q;

    placed[PrevBelow] = own_info_q.has_prev_row && own_info_q.has_below;
    placed[PrevCentre] = own_info_q.has_prev_row && own_info_q.has_centre;
    placed[PrevAbove] = own_info_q.has_prev_row && own_info_q.has_above;
    placed[OwnBelow] = own_info_q.has_below;
    placed[OwnAbove] = own_info_q.has_above;
    placed[NextBelow] = own_info_q.has_next_row && own_info_q.has_below;
    placed[NextCentre] = own_info_q.has_next_row && own_info_q.has_centre;
    placed[NextAbove] = own_info_q.has_next_row && own_info_q.has_above;

    // The wrap neighbour of d = 0 is d = L - 1, which comes later in the pass,
    // and the wrap neighbour of d = L - 1 is d = 0, which came earlier
    earlier[PrevBelow] = !own_info_q.first_column;
    earlier[PrevCentre] = 1'b1;
    earlier[PrevAbove] = own_info_q.last_column;
    earlier[OwnBelow] = !own_info_q.first_column;
    earlier[OwnAbove] = own_info_q.last_column;
    earlier[NextBelow] = !own_info_q.first_column;
    earlier[NextCentre] = 1'b0;
    earlier[NextAbove] = own_info_q.last_column;
  end

  // Compare the cell with every neighbour. In a DDM frame a neighbour whose
  // resolved bin is not within one bin of the cell's does not exist.
  for (genvar index = 0; index < NumNeighbours; index++) begin : g_neighbour
    assign near[index] = !pass_window_ddm || (neighbour_rotation[index] == expected_rotation[index]);
    assign exists[index] = placed[index] && near[index];
    assign outranked[index] = earlier[index] ? (neighbour[index] >= own_row_q.centre.value) :
        (neighbour[index] > own_row_q.centre.value);
    assign beaten[index] = exists[index] && outranked[index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= decide;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      beaten_s3 <= beaten;
      detected_s3 <= own_info_q.detected;
      entry_s3 <= '{
          last: own_info_q.last,
          partial: own_info_q.partial,
          front: own_info_q.front,
          k: own_info_q.k,
          d: own_info_q.d,
          value: own_row_q.centre.value,
          rotation: own_row_q.centre.rotation,
          statistic: own_info_q.statistic
      };
    end
  end

  // Keep a detected cell that no neighbour beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      peak_s4  <= detected_s3 && (beaten_s3 == '0);
      entry_s4 <= entry_s3;
    end
  end

  // Park the partial decisions of column 0 until the tail
  assign front_write = valid_s4 && entry_s4.partial;
  assign front_write_k = entry_s4.k;
  assign front_write_entry = '{
          current: '{rotation: entry_s4.rotation, value: entry_s4.value},
          statistic: entry_s4.statistic,
          survivor: peak_s4
      };

  assign window_table_valid = valid_s4 && !entry_s4.partial;
  assign window_table_peak = peak_s4;
  assign window_table_front = entry_s4.front;
  assign window_table_last = entry_s4.last;
  assign window_table_k = entry_s4.k;
  assign window_table_d = entry_s4.d;
  assign window_table_value = entry_s4.value;
  assign window_table_rotation = entry_s4.rotation;
  assign window_table_statistic = entry_s4.statistic;

endmodule
