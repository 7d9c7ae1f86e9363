// CFAR map scan

module mrs_cfar_scan #(
    localparam int unsigned KeyWidth   = mrs_pkg::MapKeyWidth,
    localparam int unsigned BinWidth   = mrs_pkg::DopplerBinWidth,
    localparam int unsigned ReachWidth = 7,
    localparam int unsigned FlushWidth = 7,
    localparam int unsigned AddrWidth  = $clog2(mrs_pkg::MapCells),
    localparam int unsigned BitWidth   = 5
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ctrl_scan_start,
    input  logic                          ctrl_scan_doppler,
    input  logic [          KeyWidth-1:0] ctrl_scan_key_last,
    input  logic [          BinWidth-1:0] ctrl_scan_bin_last,
    input  logic [        ReachWidth-1:0] ctrl_scan_reach,
    input  logic [        FlushWidth-1:0] ctrl_scan_flush,
    input  logic                          ctrl_scan_credit,
    output logic                          cfar_nci_read_valid,
    output logic [          KeyWidth-1:0] cfar_nci_read_k,
    output logic [          BinWidth-1:0] cfar_nci_read_d,
    output logic                          scan_flags_read,
    output logic [AddrWidth-BitWidth-1:0] scan_flags_addr,
    output logic                          scan_window_shift_s2,
    output logic                          scan_window_cut_s2,
    output logic [          BitWidth-1:0] scan_flags_bit_s2,
    output logic [                   1:0] scan_ctrl_in_flight,
    output logic                          scan_ctrl_busy
);

  localparam int unsigned PositionWidth = BinWidth + 2;

  typedef enum logic [1:0] {
    ScanIdle,
    ScanRead,
    ScanFlush
  } scan_state_t;

  scan_state_t state_q;
  logic [KeyWidth-1:0] key_q;
  logic [BinWidth-1:0] bin_q;
  logic [PositionWidth-1:0] position_q;
  logic [AddrWidth-1:0] addr_q;
  logic [FlushWidth-1:0] flush_q;
  logic [PositionWidth-1:0] row_last_q;
  logic [PositionWidth-1:0] cut_first_q;
  logic [PositionWidth-1:0] cut_last_q;
  logic [BinWidth-1:0] bin_first_q;
  logic [AddrWidth-1:0] stride_q;
  logic [BinWidth-1:0] bin_first;
  logic issue;
  logic issue_read;
  logic issue_cut;
  logic key_end;
  logic bin_end;
  logic row_end;
  logic issue_s1;
  logic cut_s1;
  logic [BitWidth-1:0] bit_s1;

  // Start a Doppler row at d = -(GUARD + TRAIN) modulo L
  assign bin_first = (BinWidth'(0) - BinWidth'(ctrl_scan_reach)) & ctrl_scan_bin_last;

  // Issue one entry per credited cycle
  assign issue = (state_q != ScanIdle) && ctrl_scan_credit;
  assign issue_read = issue && (state_q == ScanRead);
  assign key_end = (key_q == ctrl_scan_key_last);
  assign bin_end = (bin_q == ctrl_scan_bin_last);
  assign row_end = (position_q == row_last_q);

  // Mark the cells under test, a Doppler row is read with its wrap-around
  // cells on both sides
  always_comb begin
    if (ctrl_scan_doppler) begin
      issue_cut = issue_read && (position_q >= cut_first_q) && (position_q <= cut_last_q);
    end else begin
      issue_cut = issue_read;
    end
  end

  // Step through the map, Doppler rows by k or range columns by d
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ScanIdle;
      key_q <= '0;
      bin_q <= '0;
      position_q <= '0;
      addr_q <= '0;
      flush_q <= '0;
    end else if (ctrl_scan_start) begin
      state_q <= ScanRead;
      key_q <= '0;
      bin_q <= ctrl_scan_doppler ? bin_first : '0;
      position_q <= '0;
      addr_q <= '0;
      flush_q <= ctrl_scan_flush;
    end else if (issue) begin
      if (state_q == ScanFlush) begin
        flush_q <= flush_q - 1'b1;
        if (flush_q == FlushWidth'(1)) begin
          state_q <= ScanIdle;
        end
      end else if (ctrl_scan_doppler) begin
        if (row_end) begin
          position_q <= '0;
          bin_q <= bin_first_q;
          key_q <= key_q + 1'b1;
          if (key_end) begin
            state_q <= ScanFlush;
          end
        end else begin
          position_q <= position_q + 1'b1;
          bin_q <= (bin_q + 1'b1) & ctrl_scan_bin_last;
        end
      end else begin
        if (key_end) begin
          key_q  <= '0;
          bin_q  <= bin_q + 1'b1;
          addr_q <= AddrWidth'(bin_q) + 1'b1;
          if (bin_end) begin
            state_q <= ScanFlush;
          end
        end else begin
          key_q  <= key_q + 1'b1;
          addr_q <= addr_q + stride_q;
        end
      end
    end
  end

  // Derive the row geometry once per pass
  always_ff @(posedge clk) begin
    if (ctrl_scan_start) begin
      row_last_q <= PositionWidth'(ctrl_scan_bin_last) + PositionWidth'(2 * ctrl_scan_reach);
      cut_first_q <= PositionWidth'(ctrl_scan_reach);
      cut_last_q <= PositionWidth'(ctrl_scan_bin_last) + PositionWidth'(ctrl_scan_reach);
      bin_first_q <= bin_first;
      stride_q <= AddrWidth'(ctrl_scan_bin_last) + 1'b1;
    end
  end

  assign cfar_nci_read_valid = issue_read;
  assign cfar_nci_read_k = key_q;
  assign cfar_nci_read_d = bin_q;

  // Read the Doppler pass bit a cycle later so it meets the map value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_s1 <= 1'b0;
      cut_s1 <= 1'b0;
      scan_flags_read <= 1'b0;
      scan_window_shift_s2 <= 1'b0;
      scan_window_cut_s2 <= 1'b0;
    end else begin
      issue_s1 <= issue;
      cut_s1 <= issue_cut;
      scan_flags_read <= issue_read && !ctrl_scan_doppler;
      scan_window_shift_s2 <= issue_s1;
      scan_window_cut_s2 <= cut_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      scan_flags_addr <= addr_q[AddrWidth-1:BitWidth];
      bit_s1 <= addr_q[BitWidth-1:0];
    end
    if (issue_s1) begin
      scan_flags_bit_s2 <= bit_s1;
    end
  end

  assign scan_ctrl_in_flight = 2'(issue_s1) + 2'(scan_window_shift_s2);
  assign scan_ctrl_busy = (state_q != ScanIdle) || issue_s1 || scan_window_shift_s2;

endmodule
