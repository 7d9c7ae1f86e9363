// Mersing-RSP shared definitions

package mrs_pkg;

  // Front end and cube samples
  localparam int unsigned NumLanes = 16;
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned TxSlotWidth = 4;
  localparam int unsigned MaxTxSlots = 12;
  localparam int unsigned MaxChannels = 192;
  localparam int unsigned MinValidSpacing = 8;

  // FFT datapath
  localparam int unsigned FftWidth = 24;
  localparam int unsigned TwiddleWidth = 18;
  localparam int unsigned TwiddleFracBits = 17;
  localparam int unsigned LogMinFftSize = 3;
  localparam int unsigned LogMaxFftSize = 12;
  localparam int unsigned MaxFftSize = 1 << LogMaxFftSize;
  localparam int unsigned SizeCodeWidth = 4;
  localparam int unsigned NumStages = 7;
  localparam int unsigned StageShiftWidth = 2;
  localparam int unsigned FftShiftWidth = 4;
  localparam int unsigned OutShiftWidth = 4;
  localparam int unsigned MaxOutShift = 8;
  localparam int unsigned ShiftTotalWidth = 5;
  localparam int unsigned TwiddleMagWidth = 18;
  localparam int unsigned CmulLatency = 4;
  localparam int unsigned W8Latency = 3;

  // Input-to-output latency in advancing cycles, equal for every size
  localparam int unsigned FftLatency = 4150;

  // Transform descriptor fields
  localparam int unsigned FrameIdWidth = 2;
  localparam int unsigned ChannelWidth = 8;
  localparam int unsigned IndexWidth = 12;
  localparam int unsigned AuxWidth = 8;
  localparam int unsigned BinWidth = 12;
  localparam int unsigned BinCountWidth = 13;

  // On-chip buffers
  localparam int unsigned ReorderEntries = 8192;
  localparam int unsigned ReorderAddrWidth = 13;
  localparam int unsigned DescFifoEntries = 576;
  localparam int unsigned ChirpHalfSamples = 16384;
  localparam int unsigned WindowCoefWidth = 18;

  // SECDED (39,32)
  localparam int unsigned EccDataWidth = 32;
  localparam int unsigned EccCheckWidth = 7;
  localparam int unsigned EccWordWidth = EccDataWidth + EccCheckWidth;

  // Host and memory ports
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned AxiAddrWidth = 64;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiLenWidth = 8;
  localparam int unsigned MaxWriteBursts = 128;
  localparam int unsigned MaxReadBursts = 32;
  localparam int unsigned BaseAlignBits = 12;

  // Detection path
  localparam int unsigned MapCells = 65536;
  localparam int unsigned MaxDetections = 4096;
  localparam int unsigned MapValueWidth = 16;
  localparam int unsigned CfarTrainWidth = 6;
  localparam int unsigned CfarGuardWidth = 4;
  localparam int unsigned CfarRankWidth = 7;

  // Doppler-division MIMO: M = 2**log_bands sub-bands, T transmitters
  localparam int unsigned DdmMaxTx = 12;
  localparam int unsigned DdmMaxBands = 16;
  localparam int unsigned DdmBandWidth = 4;
  localparam int unsigned DdmLogBandsWidth = 3;
  localparam int unsigned DdmTxWidth = 4;
  localparam int unsigned RotationWidth = 4;
  localparam int unsigned DdmMinFoldedBins = 8;

  typedef logic signed [SampleWidth-1:0] sample_word_t;
  typedef logic signed [FftWidth-1:0] fft_word_t;
  typedef logic [SizeCodeWidth-1:0] size_code_t;
  typedef logic [StageShiftWidth-1:0] stage_shift_t;

  // Cube element, I in the low half
  typedef struct packed {
    sample_word_t q;
    sample_word_t i;
  } sample_t;

  // FFT datapath word, real part in the low half
  typedef struct packed {
    fft_word_t im;
    fft_word_t re;
  } fft_cplx_t;

  // Per-stage shifts, element k belongs to stage position Sk
  typedef stage_shift_t [NumStages-1:0] fft_schedule_t;

  typedef enum logic [1:0] {
    JobRange = 2'd0,
    JobDoppler = 2'd1,
    JobAzimuth = 2'd2,
    JobElevation = 2'd3
  } job_t;

  // Tag carried by every sample through the FFT
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    size_code_t size;
    fft_schedule_t schedule;
    logic overflow;
  } fft_tag_t;

  // Transform descriptor, travels beside the FFT in its descriptor FIFO
  typedef struct packed {
    job_t job;
    logic [FrameIdWidth-1:0] frame;
    logic [ChannelWidth-1:0] channel;
    logic [IndexWidth-1:0] index;
    logic [AuxWidth-1:0] aux;
    logic [FftShiftWidth-1:0] fft_shift;
    logic [OutShiftWidth-1:0] out_shift;
    logic [BinWidth-1:0] bin_start;
    logic [BinCountWidth-1:0] bin_count;
  } xform_desc_t;

  // Tag of every reorder output sample
  typedef struct packed {
    job_t job;
    logic [FrameIdWidth-1:0] frame;
    logic [ChannelWidth-1:0] channel;
    logic [IndexWidth-1:0] index;
    logic [AuxWidth-1:0] aux;
    logic [BinWidth-1:0] bin;
    size_code_t size;
    logic [ShiftTotalWidth-1:0] shift_total;
    logic overflow;
    logic ecc_error;
    logic first;
    logic last;
  } xform_tag_t;

  // Chirp-buffer half
  typedef enum logic [1:0] {
    HalfFree = 2'd0,
    HalfWriting = 2'd1,
    HalfClosed = 2'd2,
    HalfReading = 2'd3
  } half_state_t;

  // Frame descriptor slot
  typedef enum logic [2:0] {
    FrameIdle = 3'd0,
    FrameRange = 3'd1,
    FrameWaitPost = 3'd2,
    FrameDoppler = 3'd3,
    FrameDetect = 3'd4,
    FrameAngle = 3'd5,
    FrameList = 3'd6
  } frame_phase_t;

  typedef enum logic {
    CfarCellAverage = 1'b0,
    CfarOrderedStatistic = 1'b1
  } cfar_mode_t;

  // Per-direction CFAR window
  typedef struct packed {
    logic [CfarTrainWidth-1:0] train;
    logic [CfarGuardWidth-1:0] guard;
    logic [CfarRankWidth-1:0] rank;
    logic [15:0] offset;
  } cfar_window_t;

  // Doppler-division MIMO fields of a profile
  typedef struct packed {
    logic enable;
    logic [DdmLogBandsWidth-1:0] log_bands;
    logic [DdmTxWidth-1:0] tx_count;
    logic [DdmMaxTx-1:0][DdmBandWidth-1:0] bands;
  } ddm_profile_t;

  // Profile taken from the committed shadow set at frame-start
  typedef struct packed {
    logic [NumLanes-1:0] lane_mask;
    logic [4:0] rx_count;
    logic [TxSlotWidth-1:0] tx_slots;
    logic [ChannelWidth-1:0] channel_count;
    logic [3:0] log_loops;
    size_code_t range_size;
    logic [BinWidth-1:0] bin_start;
    logic [BinCountWidth-1:0] bin_count;
    logic [11:0] group_chirps;
    logic [12:0] group_count;
    fft_schedule_t range_schedule;
    fft_schedule_t doppler_schedule;
    fft_schedule_t azimuth_schedule;
    fft_schedule_t elevation_schedule;
    logic [OutShiftWidth-1:0] range_out_shift;
    logic [OutShiftWidth-1:0] doppler_out_shift;
    logic [OutShiftWidth-1:0] azimuth_out_shift;
    logic [OutShiftWidth-1:0] elevation_out_shift;
    logic dc_enable;
    logic range_window_enable;
    logic doppler_window_enable;
    logic blank_enable;
    logic [15:0] blank_threshold;
    logic range_window_bank;
    logic [1:0] doppler_window_bank;
    logic [1:0] calibration_bank;
    logic [1:0] array_map_bank;
    cfar_mode_t cfar_mode;
    logic cfar_doppler_enable;
    cfar_window_t cfar_range;
    cfar_window_t cfar_doppler;
    size_code_t azimuth_size;
    size_code_t elevation_size;
    logic angle_enable;
    logic [23:0] phase_step;
    logic post_enable;
    logic [AxiAddrWidth-BaseAlignBits-1:0] range_cube_base_0;
    logic [AxiAddrWidth-BaseAlignBits-1:0] range_cube_base_1;
    logic [AxiAddrWidth-BaseAlignBits-1:0] range_cube_base_2;
    logic [AxiAddrWidth-BaseAlignBits-1:0] doppler_cube_base;
    logic [AxiAddrWidth-BaseAlignBits-1:0] list_base_0;
    logic [AxiAddrWidth-BaseAlignBits-1:0] list_base_1;
    ddm_profile_t ddm;
  } frame_desc_t;

  localparam int unsigned NumFrameSlots = 3;
  localparam int unsigned ChirpSlotWidth = 11;
  localparam int unsigned ChirpPositionWidth = 13;
  localparam int unsigned LoopWidth = 9;

  // Blanked lane samples of one chirp, at most R x N = ChirpHalfSamples. The
  // testbenches read these parameters as plain expressions, so no $clog2.
  localparam int unsigned ChirpBlankedWidth = 15;

  // Range transform ready in a closed chirp-buffer half
  typedef struct packed {
    logic half;
    logic [FrameIdWidth-1:0] frame;
    logic [ChirpSlotWidth-1:0] slot;
    logic [TxSlotWidth-1:0] tx_slot;
    logic [LoopWidth-1:0] loop;
    logic [3:0] lane_rank;
    logic last_of_half;
  } range_job_t;

  // Counter and interrupt events, one cycle each
  typedef struct packed {
    logic chirp_stored;
    logic chirp_dropped;
    logic [4:0] drop_cause;
    logic [ChirpPositionWidth-1:0] missing_count;
    logic extra_sample;
    logic extra_chirp;
    logic axi_write_error;
    logic [AxiAddrWidth-1:0] axi_write_error_addr;
    logic axi_read_error;
    logic [AxiAddrWidth-1:0] axi_read_error_addr;
    logic [1:0] ecc_single;
    logic [1:0] ecc_double;
    logic [1:0] fft_overflow;
    logic [1:0] output_saturation;
    logic frame_done;
    logic frame_aborted;
    logic list_overflow;
    logic [1:0] busy;
    logic [ChirpBlankedWidth-1:0] blanked;
  } host_event_t;

  localparam int unsigned MapKeyWidth = 12;
  localparam int unsigned DopplerBinWidth = 9;

  // Cell of the CFAR range pass for peak grouping
  typedef struct packed {
    logic [MapKeyWidth-1:0] k;
    logic [DopplerBinWidth-1:0] d;
    logic [MapValueWidth-1:0] value;
    logic [MapValueWidth-1:0] statistic;
    logic [RotationWidth-1:0] rotation;
    logic detected;
    logic last;
  } cfar_cell_t;

  // Angle processing
  localparam int unsigned LogMaxAzimuthSize = 8;
  localparam int unsigned LogMaxElevationSize = 5;
  localparam int unsigned MaxAngleCells = 4096;
  localparam int unsigned AzimuthPosWidth = 8;
  localparam int unsigned ElevationRowWidth = 5;
  localparam int unsigned PhaseStepWidth = 24;
  localparam int unsigned CalibrationFracBits = 14;
  localparam int unsigned GatherTagWidth = 6;
  localparam int unsigned RecordWidth = AxiDataWidth;
  localparam int unsigned PeakPowerWidth = 32;

  // Angle estimate of one peak
  typedef struct packed {
    logic [PeakPowerWidth-1:0] power;
    logic [15:0] elevation;
    logic [15:0] azimuth;
  } angle_peak_t;

  // Detection record, one list beat
  typedef struct packed {
    logic [56:0] reserved;
    logic [RotationWidth-1:0] rotation;
    logic second_valid;
    logic first_valid;
    logic read_error;
    angle_peak_t second;
    angle_peak_t first;
    logic [MapValueWidth-1:0] statistic;
    logic [MapValueWidth-1:0] value;
    logic [15:0] doppler;
    logic [15:0] range;
  } detection_record_t;

  // Angle gather, V consecutive beats of the range-Doppler cube
  typedef struct packed {
    logic [AxiAddrWidth-1:0] addr;
    logic [ChannelWidth-1:0] beats;
    logic [2:0] lane;
    logic [FrameIdWidth-1:0] frame;
    logic [GatherTagWidth-1:0] tag;
  } gather_req_t;

  // One gathered channel value
  typedef struct packed {
    sample_t data;
    logic error;
    logic last;
    logic [GatherTagWidth-1:0] tag;
  } gather_beat_t;

  // Sum of the stage shifts that a transform of the given size applies, on a
  // pipeline built for 2**log_max_size points
  function automatic logic [FftShiftWidth-1:0] fft_shift_total(
      size_code_t size, fft_schedule_t schedule, int unsigned log_max_size = LogMaxFftSize);
    logic [FftShiftWidth-1:0] total;
    int unsigned first_stage;
    int unsigned last_stage;
    first_stage = (log_max_size + 1 - int'(size)) >> 1;
    last_stage = log_max_size / 2;
    total = '0;
    for (int unsigned stage = 0; stage < NumStages; stage++) begin
      if (stage >= first_stage && stage <= last_stage) begin
        total = total + FftShiftWidth'(schedule[stage] == 2'd3 ? 2'd2 : schedule[stage]);
      end
    end
    return total;
  endfunction

  // Move the schedule fields S0 to S6 of the full chain to the stage
  // positions of a pipeline built for 2**log_max_size points. Such a pipeline
  // starts at chain position (LogMaxFftSize - log_max_size) / 2, so the fields
  // before it are dropped.
  function automatic fft_schedule_t fft_build_schedule(fft_schedule_t schedule,
                                                       int unsigned log_max_size);
    fft_schedule_t build;
    int unsigned first_position;
    first_position = (LogMaxFftSize - log_max_size) / 2;
    build = '0;
    for (int unsigned position = 0; position < NumStages; position++) begin
      if (position + first_position < NumStages) begin
        build[position] = schedule[position+first_position];
      end
    end
    return build;
  endfunction

  // Shadow profile at reset, also taken by the frames before the first commit.
  // A size above the largest of the build resets to that largest size.
  function automatic frame_desc_t reset_profile(int unsigned fft_log_max_size,
                                                int unsigned angle_log_max_azimuth);
    size_code_t range_log;
    size_code_t azimuth_log;
    range_log = size_code_t'(fft_log_max_size < 8 ? fft_log_max_size : 8);
    azimuth_log = size_code_t'(angle_log_max_azimuth < fft_log_max_size ? angle_log_max_azimuth :
                               fft_log_max_size);
    if (azimuth_log > 4'd6) begin
      azimuth_log = 4'd6;
    end
    return '{
        lane_mask: 16'h000F,
        rx_count: 5'd4,
        tx_slots: 4'd3,
        channel_count: 8'd12,
        log_loops: 4'd4,
        range_size: range_log,
        bin_start: 12'd0,
        bin_count: BinCountWidth'(1) << range_log,
        group_chirps: 12'd16,
        group_count: 13'd3,
        range_schedule: '0,
        doppler_schedule: '0,
        azimuth_schedule: '0,
        elevation_schedule: '0,
        range_out_shift: 4'd8,
        doppler_out_shift: 4'd8,
        azimuth_out_shift: 4'd8,
        elevation_out_shift: 4'd8,
        dc_enable: 1'b1,
        range_window_enable: 1'b0,
        doppler_window_enable: 1'b0,
        blank_enable: 1'b0,
        blank_threshold: 16'd0,
        range_window_bank: 1'b0,
        doppler_window_bank: 2'd0,
        calibration_bank: 2'd0,
        array_map_bank: 2'd0,
        cfar_mode: CfarCellAverage,
        cfar_doppler_enable: 1'b1,
        cfar_range: '{train: 6'd8, guard: 4'd2, rank: 7'd8, offset: 16'h0300},
        cfar_doppler: '{train: 6'd8, guard: 4'd2, rank: 7'd8, offset: 16'h0300},
        azimuth_size: azimuth_log,
        elevation_size: 4'd3,
        angle_enable: 1'b0,
        phase_step: 24'd0,
        post_enable: 1'b1,
        range_cube_base_0: '0,
        range_cube_base_1: '0,
        range_cube_base_2: '0,
        doppler_cube_base: '0,
        list_base_0: '0,
        list_base_1: '0,
        ddm: '{enable: 1'b0, log_bands: 3'd2, tx_count: 4'd1, bands: '0}
    };
  endfunction

endpackage
