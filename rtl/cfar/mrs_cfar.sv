// CFAR engine

module mrs_cfar
  import mrs_pkg::*;
#(
    parameter int unsigned MaxTrain = 32
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              seq_cfar_start,
    input  logic        [   FrameIdWidth-1:0] seq_cfar_frame,
    input  frame_desc_t [  NumFrameSlots-1:0] seq_frames,
    output logic                              cfar_nci_read_valid,
    output logic        [    MapKeyWidth-1:0] cfar_nci_read_k,
    output logic        [DopplerBinWidth-1:0] cfar_nci_read_d,
    input  logic        [  MapValueWidth-1:0] nci_cfar_read_value,
    input  logic        [  RotationWidth-1:0] nci_cfar_read_rotation,
    output logic                              cfar_pk_valid,
    input  logic                              cfar_pk_ready,
    output cfar_cell_t                        cfar_pk_cell,
    output logic                              cfar_seq_done
);

  localparam int unsigned ValueWidth = MapValueWidth;
  localparam int unsigned MaxGuard = 8;
  localparam int unsigned MaxOffset = MapValueWidth;
  localparam int unsigned MainLength = MaxTrain + 2 * MaxGuard + 2;
  localparam int unsigned LeftLength = MaxTrain + MaxOffset - 1;
  localparam int unsigned RankWidth = 7;
  localparam int unsigned TrainWidth = 6;
  localparam int unsigned ReciprocalWidth = 17;
  localparam int unsigned ReachWidth = 7;
  localparam int unsigned FlushWidth = 7;
  localparam int unsigned AddrWidth = $clog2(MapCells);
  localparam int unsigned BitWidth = 5;
  localparam int unsigned ThresholdWidth = ValueWidth + 1;

  // Flush a pass with one shift per stage between arrival and push, which
  // are the tap at MaxTrain + GUARD, stage 0, the select stages and the test
  localparam int unsigned SelectStages = MaxOffset;
  localparam int unsigned FlushBase = MaxTrain + 1 + SelectStages + 2;

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);

  typedef enum logic [1:0] {
    CtrlIdle,
    CtrlLaunch,
    CtrlScan,
    CtrlSend
  } ctrl_state_t;

  typedef struct packed {
    logic occupied;
    logic flag;
    logic [RotationWidth-1:0] rotation;
    logic [ValueWidth-1:0] value;
  } cut_meta_t;

  ctrl_state_t state_q;
  logic pass_doppler_q;
  logic [MapKeyWidth-1:0] key_last_q;
  logic [DopplerBinWidth-1:0] bin_last_q;
  cfar_mode_t mode_q;
  logic doppler_enable_q;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic ddm_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cfar_window_t range_window_q;
  cfar_window_t doppler_window_q;
  // Only the CFAR fields of a frame are read here
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t frame;
  /* verilator lint_on UNUSEDSIGNAL */
  cfar_window_t window;
  logic [3:0] log_doppler;
  logic [DopplerBinWidth-1:0] doppler_last;
  logic [DopplerBinWidth-1:0] doppler_half;
  logic [DopplerBinWidth-1:0] doppler_reach;
  logic [TrainWidth-1:0] doppler_train;
  cfar_window_t doppler_window;
  logic launch;
  logic take_last;

  logic credit;
  logic [1:0] scan_in_flight;
  logic scan_busy;
  logic flags_busy;
  logic flags_read;
  logic [AddrWidth-BitWidth-1:0] flags_addr;
  logic [BitWidth-1:0] flags_bit_s2;
  logic shift_s2;
  logic cut_s2;
  logic flag_s2;

  logic [MainLength-1:0][ValueWidth-1:0] main_value;
  logic [LeftLength-1:0][ValueWidth-1:0] left_value;
  logic valid_s0;
  cut_meta_t meta_s0;
  logic [MaxTrain-1:0] right_mask_s0;
  logic [MaxTrain-1:0] left_mask_s0;
  logic [RankWidth-1:0] rank_s0;
  logic [TrainWidth-1:0] left_count_s0;
  logic [ReciprocalWidth-1:0] reciprocal_s0;
  logic [ValueWidth-1:0] average_statistic;
  logic [ValueWidth-1:0] order_statistic;
  logic [SelectStages-1:0] meta_valid_q;
  cut_meta_t meta_q[SelectStages];
  logic [ValueWidth-1:0] statistic;

  logic test_valid_q;
  cut_meta_t test_q;
  logic [ValueWidth-1:0] test_statistic_q;
  logic [ThresholdWidth-1:0] test_threshold_q;
  logic push;
  logic pass;

  logic [MapKeyWidth-1:0] out_key_q;
  logic [DopplerBinWidth-1:0] out_bin_q;
  cfar_cell_t out_cell;
  // The credit keeps room in the queue, the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OutLevelWidth-1:0] out_level;

  // Take the frame settings at start
  assign frame = seq_frames[seq_cfar_frame];

  // Size the map, Ld = L / M Doppler bins in a DDM frame
  assign log_doppler = frame.log_loops - (frame.ddm.enable ? 4'(frame.ddm.log_bands) : 4'd0);
  assign doppler_last = DopplerBinWidth'((1 << log_doppler) - 1);

  // Cut the Doppler training cells at floor((Ld - 1) / 2) bins from the cell
  // under test. The commit check refuses a GUARD that leaves none.
  assign doppler_half = doppler_last >> 1;
  assign doppler_reach = DopplerBinWidth'(frame.cfar_doppler.guard) +
      DopplerBinWidth'(frame.cfar_doppler.train);
  assign doppler_train = (doppler_reach > doppler_half) ?
      TrainWidth'(doppler_half - DopplerBinWidth'(frame.cfar_doppler.guard)) :
      frame.cfar_doppler.train;

  assign doppler_window = '{
          train: doppler_train,
          guard: frame.cfar_doppler.guard,
          rank: frame.cfar_doppler.rank,
          offset: frame.cfar_doppler.offset
      };

  always_ff @(posedge clk) begin
    if (state_q == CtrlIdle && seq_cfar_start) begin
      key_last_q <= MapKeyWidth'(frame.bin_count - 1'b1);
      bin_last_q <= doppler_last;
      mode_q <= frame.cfar_mode;
      doppler_enable_q <= frame.cfar_doppler_enable;
      ddm_q <= frame.ddm.enable;
      range_window_q <= frame.cfar_range;
      doppler_window_q <= doppler_window;
    end
  end

  // Finish from the scan state as well. The last cell is pushed on the final
  // flush shift, so it can be taken in the cycle the scan goes idle.
  assign take_last = cfar_pk_valid && cfar_pk_ready && cfar_pk_cell.last;

  // Run the Doppler pass when enabled, then the range pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CtrlIdle;
      pass_doppler_q <= 1'b0;
    end else begin
      case (state_q)
        CtrlIdle: begin
          if (seq_cfar_start) begin
            state_q <= CtrlLaunch;
            pass_doppler_q <= frame.cfar_doppler_enable;
          end
        end
        CtrlLaunch: begin
          state_q <= CtrlScan;
        end
        CtrlScan: begin
          if (!scan_busy && !flags_busy) begin
            if (pass_doppler_q) begin
              state_q <= CtrlLaunch;
              pass_doppler_q <= 1'b0;
            end else if (take_last) begin
              state_q <= CtrlIdle;
            end else begin
              state_q <= CtrlSend;
            end
          end
        end
        CtrlSend: begin
          if (take_last) begin
            state_q <= CtrlIdle;
          end
        end
        default: begin
          state_q <= CtrlIdle;
        end
      endcase
    end
  end

  assign launch = (state_q == CtrlLaunch);
  assign window = pass_doppler_q ? doppler_window_q : range_window_q;

  // Issue reads while the output queue has room for every cell in flight
  assign credit = pass_doppler_q ||
      ((OutLevelWidth + 1)'(out_level) + (OutLevelWidth + 1)'(scan_in_flight) <
       (OutLevelWidth + 1)'(OutDepth));

  mrs_cfar_scan u_scan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_scan_start     (launch),
      .ctrl_scan_doppler   (pass_doppler_q),
      .ctrl_scan_key_last  (key_last_q),
      .ctrl_scan_bin_last  (bin_last_q),
      .ctrl_scan_reach     (ReachWidth'(window.guard) + ReachWidth'(window.train)),
      .ctrl_scan_flush     (FlushWidth'(FlushBase) + FlushWidth'(window.guard)),
      .ctrl_scan_credit    (credit),
      .cfar_nci_read_valid (cfar_nci_read_valid),
      .cfar_nci_read_k     (cfar_nci_read_k),
      .cfar_nci_read_d     (cfar_nci_read_d),
      .scan_flags_read     (flags_read),
      .scan_flags_addr     (flags_addr),
      .scan_window_shift_s2(shift_s2),
      .scan_window_cut_s2  (cut_s2),
      .scan_flags_bit_s2   (flags_bit_s2),
      .scan_ctrl_in_flight (scan_in_flight),
      .scan_ctrl_busy      (scan_busy)
  );

  mrs_cfar_flags u_flags (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_flags_start    (launch),
      .test_flags_valid    (push && pass_doppler_q),
      .test_flags_pass     (pass),
      .scan_flags_read     (flags_read),
      .scan_flags_addr     (flags_addr),
      .scan_flags_bit_s2   (flags_bit_s2),
      .flags_window_flag_s2(flag_s2),
      .flags_ctrl_busy     (flags_busy)
  );

  mrs_cfar_window #(
      .MaxTrain(MaxTrain)
  ) u_window (
      .clk                 (clk),
      .rst_n               (rst_n),
      .scan_window_start   (launch),
      .scan_window_doppler (pass_doppler_q),
      .scan_window_key_last(key_last_q),
      .scan_window_train   (window.train),
      .scan_window_guard   (window.guard),
      .scan_window_rank    (window.rank),
      .scan_window_shift   (shift_s2),
      .scan_window_value   (nci_cfar_read_value),
      .scan_window_rotation(nci_cfar_read_rotation),
      .scan_window_cut     (cut_s2),
      .scan_window_flag    (flag_s2),
      .window_main_value   (main_value),
      .window_left_value   (left_value),
      .window_valid_s0     (valid_s0),
      .window_value_s0     (meta_s0.value),
      .window_rotation_s0  (meta_s0.rotation),
      .window_flag_s0      (meta_s0.flag),
      .window_occupied_s0  (meta_s0.occupied),
      .window_right_mask_s0(right_mask_s0),
      .window_left_mask_s0 (left_mask_s0),
      .window_rank_s0      (rank_s0),
      .window_left_count_s0(left_count_s0),
      .window_reciprocal_s0(reciprocal_s0)
  );

  mrs_cfar_average #(
      .MaxTrain(MaxTrain)
  ) u_average (
      .clk                         (clk),
      .window_average_advance      (shift_s2 && mode_q == CfarCellAverage),
      .window_average_main_value   (main_value),
      .window_average_left_value   (left_value),
      .window_average_right_mask_s0(right_mask_s0),
      .window_average_left_mask_s0 (left_mask_s0),
      .window_average_reciprocal_s0(reciprocal_s0),
      .average_statistic           (average_statistic)
  );

  mrs_cfar_order #(
      .MaxTrain(MaxTrain)
  ) u_order (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .window_order_start        (launch),
      .window_order_doppler      (pass_doppler_q),
      .window_order_key_last     (key_last_q),
      .window_order_train        (window.train),
      .window_order_guard        (window.guard),
      .window_order_advance      (shift_s2 && mode_q == CfarOrderedStatistic),
      .window_order_value        (nci_cfar_read_value),
      .window_order_main_value   (main_value),
      .window_order_left_value   (left_value),
      .window_order_left_count_s0(left_count_s0),
      .window_order_rank_s0      (rank_s0),
      .order_statistic           (order_statistic)
  );

  // Carry the cell under test beside the statistic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_valid_q <= '0;
    end else if (shift_s2) begin
      meta_valid_q <= {meta_valid_q[SelectStages-2:0], valid_s0};
    end
  end

  always_ff @(posedge clk) begin
    if (shift_s2) begin
      meta_q[0] <= meta_s0;
      for (int unsigned stage = 1; stage < SelectStages; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // Add the offset to the statistic of the mode
  assign statistic = (mode_q == CfarOrderedStatistic) ? order_statistic : average_statistic;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_valid_q <= 1'b0;
    end else if (shift_s2) begin
      test_valid_q <= meta_valid_q[SelectStages-1];
    end
  end

  always_ff @(posedge clk) begin
    if (shift_s2) begin
      test_q <= meta_q[SelectStages-1];
      test_statistic_q <= statistic;
      test_threshold_q <= ThresholdWidth'(statistic) + ThresholdWidth'(window.offset);
    end
  end

  // Compare with the threshold as the cell leaves on the next shift
  assign push = shift_s2 && test_valid_q;
  assign pass = test_q.occupied && (ThresholdWidth'(test_q.value) > test_threshold_q);

  // Number the range pass cells, d then k
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_key_q <= '0;
      out_bin_q <= '0;
    end else if (launch) begin
      out_key_q <= '0;
      out_bin_q <= '0;
    end else if (push && !pass_doppler_q) begin
      if (out_key_q == key_last_q) begin
        out_key_q <= '0;
        out_bin_q <= out_bin_q + 1'b1;
      end else begin
        out_key_q <= out_key_q + 1'b1;
      end
    end
  end

  assign out_cell = '{
          k: out_key_q,
          d: out_bin_q,
          value: test_q.value,
          statistic: test_statistic_q,
          rotation: test_q.rotation,
          detected: pass && (test_q.flag || !doppler_enable_q),
          last: (out_key_q == key_last_q) && (out_bin_q == bin_last_q)
      };

  mrs_fifo #(
      .Width($bits(cfar_cell_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && !pass_doppler_q),
      .in_ready (out_in_ready),
      .in_data  (out_cell),
      .out_valid(cfar_pk_valid),
      .out_ready(cfar_pk_ready),
      .out_data (cfar_pk_cell),
      .level    (out_level)
  );

  // Report the pass once its last cell is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfar_seq_done <= 1'b0;
    end else begin
      cfar_seq_done <= take_last;
    end
  end

endmodule
