// Angle pass control

module mrs_angle_pass
  import mrs_pkg::*;
#(
    localparam int unsigned NumPipelines = 2
) (
    input logic clk,
    input logic rst_n,
    input frame_desc_t [NumFrameSlots-1:0] seq_frames,
    input logic seq_ang_start,
    input logic [FrameIdWidth-1:0] seq_ang_frame,
    input logic seq_ang_abort,
    output logic ang_seq_done,
    input logic pk_seq_done,
    output logic pass_active,
    output logic pass_abort,
    output logic pass_halt,
    output logic [FrameIdWidth-1:0] pass_frame,
    output logic [3:0] pass_log_loops,
    output logic [3:0] pass_log_folded,
    output logic [ChannelWidth-1:0] pass_channels,
    output logic [ChannelWidth-1:0] pass_virtual_channels,
    output logic [4:0] pass_rx_count,
    output logic [BinWidth-1:0] pass_bin_start,
    output logic [AxiAddrWidth-BaseAlignBits-1:0] pass_cube_base,
    output logic [PhaseStepWidth-1:0] pass_phase_step,
    output size_code_t pass_log_azimuth,
    output size_code_t pass_log_elevation,
    output logic [FftShiftWidth-1:0] pass_azimuth_fft_shift,
    output logic [FftShiftWidth-1:0] pass_elevation_fft_shift,
    output logic [OutShiftWidth-1:0] pass_azimuth_out_shift,
    output logic [OutShiftWidth-1:0] pass_elevation_out_shift,
    output logic [1:0] pass_calibration_bank,
    output logic [1:0] pass_array_map_bank,
    output logic [DdmBandWidth-1:0] pass_band_mask,
    output logic [DdmTxWidth-1:0] pass_last_transmitter,
    output logic [DdmMaxTx-1:0][DdmBandWidth-1:0] pass_bands,
    input logic records_sent,
    input logic ang_cw_valid,
    input logic tables_ready,
    input logic request_busy,
    input logic intake_busy,
    input logic [NumPipelines-1:0] lane_idle,
    input logic ang_dr_gather_valid,
    input logic ang_dr_gather_ready,
    input logic dr_ang_gather_valid,
    input logic dr_ang_gather_last
);

  localparam int unsigned NumChannelSlots = 8;
  localparam int unsigned MaxGathers = NumPipelines * NumChannelSlots * DdmMaxTx;
  localparam int unsigned OutstandingWidth = $clog2(MaxGathers + 1);

  // Profile fields of the frame in its angle pass
  typedef struct packed {
    logic [FrameIdWidth-1:0] frame;
    logic [3:0] log_loops;
    logic [3:0] log_folded;
    logic [ChannelWidth-1:0] channels;
    logic [ChannelWidth-1:0] virtual_channels;
    logic [4:0] rx_count;
    logic [BinWidth-1:0] bin_start;
    logic [AxiAddrWidth-BaseAlignBits-1:0] cube_base;
    logic [PhaseStepWidth-1:0] phase_step;
    size_code_t log_azimuth;
    size_code_t log_elevation;
    logic [FftShiftWidth-1:0] azimuth_fft_shift;
    logic [FftShiftWidth-1:0] elevation_fft_shift;
    logic [OutShiftWidth-1:0] azimuth_out_shift;
    logic [OutShiftWidth-1:0] elevation_out_shift;
    logic [1:0] calibration_bank;
    logic [1:0] array_map_bank;
    logic [DdmBandWidth-1:0] band_mask;
    logic [DdmTxWidth-1:0] last_transmitter;
    logic [DdmMaxTx-1:0][DdmBandWidth-1:0] bands;
  } pass_t;

  pass_t pass_q;
  // Only the angle fields of the profile are kept
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t start_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic start_ddm;
  logic [ChannelWidth-1:0] start_virtual_channels;
  logic active_q;
  logic abort_q;
  logic list_ended_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic gather_sent;
  logic gather_back;
  logic drained;
  logic pass_end;

  // Latch the profile at the start of the pass. A DDM frame gathers R beats
  // per transmitter, places T x R channels and has no phase compensation.
  assign start_desc = seq_frames[seq_ang_frame];
  assign start_ddm = start_desc.ddm.enable;
  assign start_virtual_channels = start_ddm ?
      start_desc.channel_count * ChannelWidth'(start_desc.ddm.tx_count) : start_desc.channel_count;

  always_ff @(posedge clk) begin
    if (seq_ang_start) begin
      pass_q <= '{
          frame: seq_ang_frame,
          log_loops: start_desc.log_loops,
          log_folded: start_desc.log_loops - (start_ddm ? 4'(start_desc.ddm.log_bands) : 4'd0),
          channels: start_desc.channel_count,
          virtual_channels: start_virtual_channels,
          rx_count: start_desc.rx_count,
          bin_start: start_desc.bin_start,
          cube_base: start_desc.doppler_cube_base,
          phase_step: start_ddm ? '0 : start_desc.phase_step,
          log_azimuth: start_desc.azimuth_size,
          log_elevation: start_desc.elevation_size,
          azimuth_fft_shift: fft_shift_total(start_desc.azimuth_size, start_desc.azimuth_schedule),
          elevation_fft_shift:
          fft_shift_total
          (
              start_desc.elevation_size, start_desc.elevation_schedule
          ),
          azimuth_out_shift: start_desc.azimuth_out_shift,
          elevation_out_shift: start_desc.elevation_out_shift,
          calibration_bank: start_desc.calibration_bank,
          array_map_bank: start_desc.array_map_bank,
          band_mask: start_ddm ? DdmBandWidth'((1 << start_desc.ddm.log_bands) - 1) : '0,
          last_transmitter: start_ddm ? start_desc.ddm.tx_count - 1'b1 : '0,
          bands: start_desc.ddm.bands
      };
    end
  end

  // Drive the profile ports
  assign pass_frame = pass_q.frame;
  assign pass_log_loops = pass_q.log_loops;
  assign pass_log_folded = pass_q.log_folded;
  assign pass_channels = pass_q.channels;
  assign pass_virtual_channels = pass_q.virtual_channels;
  assign pass_rx_count = pass_q.rx_count;
  assign pass_bin_start = pass_q.bin_start;
  assign pass_cube_base = pass_q.cube_base;
  assign pass_phase_step = pass_q.phase_step;
  assign pass_log_azimuth = pass_q.log_azimuth;
  assign pass_log_elevation = pass_q.log_elevation;
  assign pass_azimuth_fft_shift = pass_q.azimuth_fft_shift;
  assign pass_elevation_fft_shift = pass_q.elevation_fft_shift;
  assign pass_azimuth_out_shift = pass_q.azimuth_out_shift;
  assign pass_elevation_out_shift = pass_q.elevation_out_shift;
  assign pass_calibration_bank = pass_q.calibration_bank;
  assign pass_array_map_bank = pass_q.array_map_bank;
  assign pass_band_mask = pass_q.band_mask;
  assign pass_last_transmitter = pass_q.last_transmitter;
  assign pass_bands = pass_q.bands;

  // Run the pass from its start to its end
  assign pass_active = active_q;
  assign pass_abort = abort_q || (active_q && seq_ang_abort);
  assign pass_halt = !active_q || pass_abort;
  assign drained = !request_busy && !intake_busy && outstanding_q == '0 && (&lane_idle) &&
      tables_ready;
  assign pass_end = active_q && list_ended_q && !ang_cw_valid && tables_ready &&
      (pass_abort ? drained : records_sent);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      abort_q <= 1'b0;
      list_ended_q <= 1'b0;
      ang_seq_done <= 1'b0;
    end else begin
      ang_seq_done <= pass_end;
      if (seq_ang_start) begin
        active_q <= 1'b1;
        abort_q <= 1'b0;
        list_ended_q <= 1'b0;
      end else if (pass_end) begin
        active_q <= 1'b0;
        abort_q  <= 1'b0;
      end else if (active_q) begin
        if (seq_ang_abort) begin
          abort_q <= 1'b1;
        end
        if (pk_seq_done) begin
          list_ended_q <= 1'b1;
        end
      end
    end
  end

  // Count the gathers in flight
  assign gather_sent = ang_dr_gather_valid && ang_dr_gather_ready;
  assign gather_back = dr_ang_gather_valid && dr_ang_gather_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (gather_sent != gather_back) begin
      outstanding_q <= gather_sent ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

endmodule
