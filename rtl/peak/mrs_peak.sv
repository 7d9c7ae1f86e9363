// Peak grouping

module mrs_peak (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    input  logic                                                        cfar_pk_valid,
    output logic                                                        cfar_pk_ready,
    input  mrs_pkg::cfar_cell_t                                         cfar_pk_cell,
    input  mrs_pkg::frame_desc_t [          mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input  logic                 [           mrs_pkg::FrameIdWidth-1:0] seq_pk_frame,
    output logic                                                        pk_ang_valid,
    input  logic                                                        pk_ang_ready,
    output logic                 [           mrs_pkg::AxiDataWidth-1:0] pk_ang_record,
    output logic                 [           mrs_pkg::FrameIdWidth-1:0] pk_ang_frame,
    output logic                                                        pk_seq_done,
    output logic                 [$clog2(mrs_pkg::MaxDetections+1)-1:0] pk_seq_count,
    output logic                 [                                31:0] pk_seq_overflow
);

  import mrs_pkg::BinWidth;
  import mrs_pkg::DopplerBinWidth;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::MapKeyWidth;
  import mrs_pkg::MapValueWidth;
  import mrs_pkg::RotationWidth;
  import mrs_pkg::frame_desc_t;

  logic accept;
  logic started_q;
  logic busy_q;
  logic pass_start;
  logic [FrameIdWidth-1:0] frame_q;
  logic [BinWidth-1:0] bin_start_q;
  logic [MapKeyWidth-1:0] bin_last_q;
  logic [DopplerBinWidth-1:0] doppler_last_q;
  logic [3:0] log_doppler_q;
  logic ddm_q;
  logic [RotationWidth-1:0] band_last_q;
  // Only the size, range and DDM fields of a frame are read here
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t frame;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] log_doppler;
  logic window_table_valid;
  logic window_table_peak;
  logic window_table_front;
  logic window_table_last;
  logic [MapKeyWidth-1:0] window_table_k;
  logic [DopplerBinWidth-1:0] window_table_d;
  logic [MapValueWidth-1:0] window_table_value;
  logic [RotationWidth-1:0] window_table_rotation;
  logic [MapValueWidth-1:0] window_table_statistic;

  // Take cells until the last one, then hold off until the list is sent
  assign cfar_pk_ready = !busy_q;
  assign accept = cfar_pk_valid && cfar_pk_ready;
  assign pass_start = accept && !started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      if (accept) begin
        started_q <= !cfar_pk_cell.last;
      end
      if (accept && cfar_pk_cell.last) begin
        busy_q <= 1'b1;
      end else if (pk_seq_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  // Capture the frame settings with the first cell, the map of a DDM frame
  // has Ld = L / M Doppler bins
  assign frame = seq_frames[seq_pk_frame];
  assign log_doppler = frame.log_loops - (frame.ddm.enable ? 4'(frame.ddm.log_bands) : 4'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
      bin_start_q <= '0;
      bin_last_q <= '0;
      doppler_last_q <= '0;
      log_doppler_q <= '0;
      ddm_q <= 1'b0;
      band_last_q <= '0;
    end else if (pass_start) begin
      frame_q <= seq_pk_frame;
      bin_start_q <= frame.bin_start;
      bin_last_q <= MapKeyWidth'(frame.bin_count - 1'b1);
      doppler_last_q <= DopplerBinWidth'((1 << log_doppler) - 1);
      log_doppler_q <= log_doppler;
      ddm_q <= frame.ddm.enable;
      band_last_q <= frame.ddm.enable ? RotationWidth'((1 << frame.ddm.log_bands) - 1) : '0;
    end
  end

  assign pk_ang_frame = frame_q;

  // Find the peaks
  mrs_peak_window u_window (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfar_window_valid       (accept),
      .cfar_window_cell        (cfar_pk_cell),
      .pass_window_bin_last    (bin_last_q),
      .pass_window_doppler_last(doppler_last_q),
      .pass_window_ddm         (ddm_q),
      .pass_window_band_last   (band_last_q),
      .window_table_valid      (window_table_valid),
      .window_table_peak       (window_table_peak),
      .window_table_front      (window_table_front),
      .window_table_last       (window_table_last),
      .window_table_k          (window_table_k),
      .window_table_d          (window_table_d),
      .window_table_value      (window_table_value),
      .window_table_rotation   (window_table_rotation),
      .window_table_statistic  (window_table_statistic)
  );

  // Keep the table and send the list
  mrs_peak_table u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pass_table_start      (pass_start),
      .pass_table_bin_start  (bin_start_q),
      .pass_table_bin_last   (bin_last_q),
      .pass_table_log_doppler(log_doppler_q),
      .window_table_valid    (window_table_valid),
      .window_table_peak     (window_table_peak),
      .window_table_front    (window_table_front),
      .window_table_last     (window_table_last),
      .window_table_k        (window_table_k),
      .window_table_d        (window_table_d),
      .window_table_value    (window_table_value),
      .window_table_rotation (window_table_rotation),
      .window_table_statistic(window_table_statistic),
      .pk_ang_valid          (pk_ang_valid),
      .pk_ang_ready          (pk_ang_ready),
      .pk_ang_record         (pk_ang_record),
      .pk_seq_done           (pk_seq_done),
      .pk_seq_count          (pk_seq_count),
      .pk_seq_overflow       (pk_seq_overflow)
  );

endmodule
