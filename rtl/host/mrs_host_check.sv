// Shadow set limit check

module mrs_host_check
  import mrs_pkg::*;
#(
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned AngleLogMaxAzimuth = LogMaxAzimuthSize,
    parameter int unsigned IngestNumLanes = NumLanes,
    parameter int unsigned RxCountWidth = $clog2(NumLanes + 1),
    parameter int unsigned NumElevationRows = 1 << ElevationRowWidth
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  frame_desc_t                        shadow_profile,
    input  logic                               shadow_write,
    input  logic        [NumElevationRows-1:0] map_rows_populated,
    input  logic                               map_write,
    output logic        [    RxCountWidth-1:0] check_rx_count,
    output logic        [    ChannelWidth-1:0] check_channel_count,
    output logic                               check_valid,
    output logic                               check_settled
);

  localparam int unsigned Latency = 3;
  localparam int unsigned SettleWidth = $clog2(Latency + 1);
  localparam int unsigned MinTxSlots = 1;
  localparam int unsigned BinCountStepBits = 3;
  localparam int unsigned MaxOutShiftValue = MaxOutShift;
  localparam int unsigned MinTrain = 1;
  localparam int unsigned MaxTrain = 32;
  localparam int unsigned MaxGuard = 8;

  // Size limits of the build. The Doppler, azimuth and elevation transforms
  // run on the range pipelines, so none can be larger than FftLogMaxSize.
  localparam int unsigned LoopLogLimit = 9;
  localparam int unsigned MinRangeLog = LogMinFftSize;
  localparam int unsigned MaxRangeLog = FftLogMaxSize;
  localparam int unsigned MinLogLoops = 4;
  localparam int unsigned MaxLogLoops = FftLogMaxSize < LoopLogLimit ? FftLogMaxSize : LoopLogLimit;
  localparam int unsigned MinBinCount = 8;
  localparam int unsigned MaxBinCount = 1 << FftLogMaxSize;
  localparam int unsigned MinAzimuthLog = LogMinFftSize;
  localparam int unsigned MaxAzimuthLog = AngleLogMaxAzimuth < FftLogMaxSize ?
      AngleLogMaxAzimuth : FftLogMaxSize;
  localparam int unsigned MinElevationLog = LogMinFftSize;
  localparam int unsigned MaxElevationLog = LogMaxElevationSize < FftLogMaxSize ?
      LogMaxElevationSize : FftLogMaxSize;
  localparam int unsigned LogBufferSamples = 14;
  localparam int unsigned LogMaxCubeCells = 16;
  localparam logic [1:0] BadShift = 2'd3;

  // Widths of the products, a 4-bit log shifts by up to 15
  localparam int unsigned GroupChirpsWidth = 12;
  localparam int unsigned GroupCountWidth = 13;
  localparam int unsigned MaxLogShift = 15;
  localparam int unsigned ChirpsWidth = TxSlotWidth + MaxLogShift;
  localparam int unsigned ProductWidth = GroupChirpsWidth + GroupCountWidth;
  localparam int unsigned BinsWidth = BinCountWidth + MaxLogShift + 1;
  localparam int unsigned GroupRxWidth = GroupChirpsWidth + RxCountWidth;
  localparam int unsigned SamplesWidth = GroupRxWidth + MaxLogShift + 1;
  localparam int unsigned CompareWidth = 32;
  localparam int unsigned RowCountWidth = $clog2(NumElevationRows + 1);
  localparam int unsigned LogMaxAngleCells = $clog2(MaxAngleCells);

  // DDM limits
  localparam int unsigned MinLogBands = 1;
  localparam int unsigned MaxLogBands = $clog2(DdmMaxBands);
  localparam int unsigned MinDdmTx = 1;
  localparam int unsigned LogMinFoldedBins = $clog2(DdmMinFoldedBins);
  localparam int unsigned FoldWidth = 5;

  // Refuse a build whose Doppler or azimuth range would be empty
  localparam bit SizesValid = FftLogMaxSize >= MinLogLoops && FftLogMaxSize <= LogMaxFftSize &&
      AngleLogMaxAzimuth >= MinAzimuthLog && AngleLogMaxAzimuth <= LogMaxAzimuthSize;

  if (!SizesValid) begin : g_size_check
    $error(
        "mrs_host_check: FftLogMaxSize %0d or AngleLogMaxAzimuth %0d is outside %0d to %0d and %0d to %0d",
        FftLogMaxSize,
        AngleLogMaxAzimuth,
        MinLogLoops,
        LogMaxFftSize,
        MinAzimuthLog,
        LogMaxAzimuthSize
    );
  end

  // Only the limited fields of the set are checked
  /* verilator lint_off UNUSEDSIGNAL */
  frame_desc_t profile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic field_error;
  logic shift_error;
  logic [RxCountWidth-1:0] rx_count;
  ddm_profile_t ddm;
  logic tx_slots_error;
  logic ddm_field_error;
  logic ddm_count_error;
  logic [DdmMaxTx-1:0] band_active;
  logic [DdmMaxTx-1:0] band_high;
  logic band_repeat;
  logic fold_short;
  logic [DdmMaxBands-1:0] occupancy;
  logic [3:0] log_fold;
  logic [TxSlotWidth-1:0] tx_slots;

  logic field_error_s1;
  logic [RxCountWidth-1:0] rx_count_s1;
  logic [ProductWidth-1:0] group_product_s1;
  logic [ChirpsWidth-1:0] chirps_s1;
  logic [BinCountWidth:0] bin_end_s1;
  logic [BinCountWidth-1:0] bin_count_s1;
  logic [3:0] log_fold_s1;
  logic [CfarGuardWidth-1:0] doppler_guard_s1;
  logic ddm_enable_s1;
  logic ddm_error_s1;
  logic [DdmMaxBands-1:0] occupancy_s1;
  logic [DdmLogBandsWidth-1:0] log_bands_s1;
  logic group_zero_s1;
  logic [GroupChirpsWidth-1:0] group_chirps_s1;
  logic [TxSlotWidth-1:0] tx_slots_s1;
  size_code_t range_size_s1;
  logic [RowCountWidth-1:0] map_rows_s1;
  logic angle_check_s1;
  size_code_t azimuth_size_s1;

  logic [BinsWidth-1:0] bins_folded;
  logic [CompareWidth-1:0] folded_half;
  logic doppler_guard_error;
  logic [MaxLogBands:1] mirrored;
  logic occupancy_symmetric;

  logic field_error_s2;
  logic [GroupRxWidth-1:0] group_rx_s2;
  logic rx_error_s2;
  logic group_error_s2;
  logic bin_error_s2;
  size_code_t range_size_s2;
  logic map_error_s2;

  logic [RowCountWidth-1:0] map_rows;
  logic [SamplesWidth-1:0] group_samples;
  logic [SettleWidth-1:0] settle_count_q;

  assign profile = shadow_profile;

  assign ddm = profile.ddm;

  // Ignore TX_SLOTS in a DDM set, whose frames have one TX slot
  assign tx_slots_error = !ddm.enable && ((profile.tx_slots < TxSlotWidth'(MinTxSlots)) ||
      (profile.tx_slots > TxSlotWidth'(MaxTxSlots)));
  assign tx_slots = ddm.enable ? TxSlotWidth'(1) : profile.tx_slots;

  // Check the DDM fields against their ranges
  assign ddm_field_error = ddm.enable && ((ddm.log_bands < DdmLogBandsWidth'(MinLogBands)) ||
      (ddm.log_bands > DdmLogBandsWidth'(MaxLogBands)) ||
      (ddm.tx_count < DdmTxWidth'(MinDdmTx)) || (ddm.tx_count > DdmTxWidth'(DdmMaxTx)));

  // Refuse T at or above M
  assign ddm_count_error = (CompareWidth'(ddm.tx_count) >> ddm.log_bands) != '0;

  // Mark the bands of the transmitters below T, and those at or above M
  always_comb begin
    occupancy = '0;
    for (int unsigned tx = 0; tx < DdmMaxTx; tx++) begin
      band_active[tx] = DdmTxWidth'(tx) < ddm.tx_count;
      band_high[tx]   = (ddm.bands[tx] >> ddm.log_bands) != '0;
      if (band_active[tx]) begin
        occupancy[ddm.bands[tx]] = 1'b1;
      end
    end
  end

  // Find a band used twice
  always_comb begin
    band_repeat = 1'b0;
    for (int unsigned tx = 1; tx < DdmMaxTx; tx++) begin
      for (int unsigned other = 0; other < tx; other++) begin
        band_repeat |= band_active[tx] && ddm.bands[tx] == ddm.bands[other];
      end
    end
  end

  // Refuse fewer than eight folded bins, L / M < 8
  assign fold_short = FoldWidth'(profile.log_loops) <
      FoldWidth'(ddm.log_bands) + FoldWidth'(LogMinFoldedBins);

  // Size the map by the folded bins in a DDM set
  assign log_fold = ddm.enable ? profile.log_loops - 4'(ddm.log_bands) : profile.log_loops;

  // Check every field against its range
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic window_error(cfar_window_t window);
    return (window.train < 6'(MinTrain)) || (window.train > 6'(MaxTrain)) ||
        (window.guard > 4'(MaxGuard)) || (window.rank == '0) ||
        (window.rank > {window.train, 1'b0});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lanes of the ingest build, a mask bit above them is refused
  localparam logic [NumLanes-1:0] BuiltLanes = NumLanes'((33'(1) << IngestNumLanes) - 33'(1));

  always_comb begin
    field_error = (profile.lane_mask == '0) || ((profile.lane_mask & ~BuiltLanes) != '0) ||
        (profile.range_size < SizeCodeWidth'(MinRangeLog)) ||
        (profile.range_size > SizeCodeWidth'(MaxRangeLog)) ||
        tx_slots_error || ddm_field_error ||
        (profile.log_loops < 4'(MinLogLoops)) || (profile.log_loops > 4'(MaxLogLoops)) ||
        (profile.bin_count < BinCountWidth'(MinBinCount)) ||
        (profile.bin_count > BinCountWidth'(MaxBinCount)) ||
        (profile.bin_count[BinCountStepBits-1:0] != '0) ||
        (profile.range_out_shift > OutShiftWidth'(MaxOutShiftValue)) ||
        (profile.doppler_out_shift > OutShiftWidth'(MaxOutShiftValue)) ||
        (profile.azimuth_out_shift > OutShiftWidth'(MaxOutShiftValue)) ||
        (profile.elevation_out_shift > OutShiftWidth'(MaxOutShiftValue)) ||
        window_error(profile.cfar_range) || window_error(profile.cfar_doppler) ||
        (profile.azimuth_size < SizeCodeWidth'(MinAzimuthLog)) ||
        (profile.azimuth_size > SizeCodeWidth'(MaxAzimuthLog)) ||
        (profile.elevation_size < SizeCodeWidth'(MinElevationLog)) ||
        (profile.elevation_size > SizeCodeWidth'(MaxElevationLog));
  end

  // Find a stage shift of 3
  always_comb begin
    shift_error = 1'b0;
    for (int unsigned stage = 0; stage < NumStages; stage++) begin
      shift_error |= (profile.range_schedule[stage] == BadShift) ||
          (profile.doppler_schedule[stage] == BadShift) ||
          (profile.azimuth_schedule[stage] == BadShift) ||
          (profile.elevation_schedule[stage] == BadShift);
    end
  end

  // Count the lanes
  always_comb begin
    rx_count = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      rx_count += RxCountWidth'(profile.lane_mask[lane]);
    end
  end

  // Count the populated rows of the named array-map bank
  always_comb begin
    map_rows = '0;
    for (int unsigned row = 0; row < NumElevationRows; row++) begin
      map_rows += RowCountWidth'(map_rows_populated[row]);
    end
  end

  // Stage 1, lane count, group product, shifts and the DDM band table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_error_s1 <= 1'b1;
      rx_count_s1 <= '0;
      group_product_s1 <= '0;
      chirps_s1 <= '0;
      bin_end_s1 <= '0;
      bin_count_s1 <= '0;
      log_fold_s1 <= '0;
      doppler_guard_s1 <= '0;
      ddm_enable_s1 <= 1'b0;
      ddm_error_s1 <= 1'b0;
      occupancy_s1 <= '0;
      log_bands_s1 <= '0;
      group_zero_s1 <= 1'b1;
      group_chirps_s1 <= '0;
      tx_slots_s1 <= '0;
      range_size_s1 <= '0;
      map_rows_s1 <= '0;
      angle_check_s1 <= 1'b0;
      azimuth_size_s1 <= '0;
    end else begin
      field_error_s1 <= field_error || shift_error;
      rx_count_s1 <= rx_count;
      group_product_s1 <= ProductWidth'(profile.group_chirps) * ProductWidth'(profile.group_count);
      chirps_s1 <= ChirpsWidth'(tx_slots) << profile.log_loops;
      bin_end_s1 <= (BinCountWidth + 1)'(profile.bin_start) + (BinCountWidth + 1)'(profile.bin_count);
      bin_count_s1 <= profile.bin_count;
      log_fold_s1 <= log_fold;
      doppler_guard_s1 <= profile.cfar_doppler.guard;
      ddm_enable_s1 <= ddm.enable;
      ddm_error_s1 <= ddm.enable && (ddm_count_error || ((band_active & band_high) != '0) ||
          band_repeat || fold_short);
      occupancy_s1 <= occupancy;
      log_bands_s1 <= ddm.log_bands;
      group_zero_s1 <= profile.group_chirps == '0;
      group_chirps_s1 <= profile.group_chirps;
      tx_slots_s1 <= tx_slots;
      range_size_s1 <= profile.range_size;
      map_rows_s1 <= map_rows;
      angle_check_s1 <= profile.post_enable && profile.angle_enable;
      azimuth_size_s1 <= profile.azimuth_size;
    end
  end

  // Refuse more than 65,536 map cells, K x L or K x L / M
  assign bins_folded = BinsWidth'(bin_count_s1) << log_fold_s1;

  // Refuse a Doppler GUARD that leaves the cyclic window no training cell,
  // floor((L - 1) / 2) of the folded L
  assign folded_half = ~(CompareWidth'('1) << log_fold_s1) >> 1;
  assign doppler_guard_error = folded_half <= CompareWidth'(doppler_guard_s1);

  // Refuse an occupancy mask equal to one of its rotations. Such a mask
  // repeats with a period that divides M, and every proper divisor of a power
  // of two divides M / 2, so the two halves of the M bits are compared.
  for (genvar log_bands = 1; log_bands <= MaxLogBands; log_bands++) begin : g_mirror
    localparam int unsigned Half = 1 << (log_bands - 1);
    assign mirrored[log_bands] = occupancy_s1[Half-1:0] == occupancy_s1[2*Half-1:Half];
  end

  always_comb begin
    occupancy_symmetric = 1'b0;
    for (int unsigned log_bands = 1; log_bands <= MaxLogBands; log_bands++) begin
      if (log_bands_s1 == DdmLogBandsWidth'(log_bands)) begin
        occupancy_symmetric = mirrored[log_bands];
      end
    end
  end

  // Stage 2, products of the lane count and the comparisons
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      field_error_s2 <= 1'b1;
      group_rx_s2 <= '0;
      rx_error_s2 <= 1'b0;
      group_error_s2 <= 1'b0;
      bin_error_s2 <= 1'b0;
      range_size_s2 <= '0;
      map_error_s2 <= 1'b0;
      check_rx_count <= '0;
      check_channel_count <= '0;
    end else begin
      field_error_s2 <= field_error_s1 || group_zero_s1 ||
          (bins_folded > BinsWidth'(1 << LogMaxCubeCells)) || doppler_guard_error ||
          (ddm_enable_s1 && (ddm_error_s1 || occupancy_symmetric));
      group_rx_s2 <= GroupRxWidth'(group_chirps_s1) * GroupRxWidth'(rx_count_s1);
      rx_error_s2 <= (CompareWidth'(rx_count_s1) << range_size_s1) >
          (CompareWidth'(1'b1) << LogBufferSamples);
      group_error_s2 <= group_product_s1 != ProductWidth'(chirps_s1);
      bin_error_s2 <= CompareWidth'(bin_end_s1) > (CompareWidth'(1'b1) << range_size_s1);
      range_size_s2 <= range_size_s1;
      map_error_s2 <= angle_check_s1 &&
          ((CompareWidth'(map_rows_s1) << azimuth_size_s1) >
          (CompareWidth'(1'b1) << LogMaxAngleCells));
      check_rx_count <= rx_count_s1;
      check_channel_count <= ChannelWidth'(tx_slots_s1) * ChannelWidth'(rx_count_s1);
    end
  end

  // Stage 3, group samples and the result
  assign group_samples = SamplesWidth'(group_rx_s2) << range_size_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= !(field_error_s2 || rx_error_s2 || group_error_s2 || bin_error_s2 ||
          map_error_s2 || (group_samples > SamplesWidth'(1 << LogBufferSamples)));
    end
  end

  // Hold the result unsettled until a changed set or a write to its array-map
  // bank has passed every stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count_q <= SettleWidth'(Latency);
    end else if (shadow_write || map_write) begin
      settle_count_q <= SettleWidth'(Latency);
    end else if (settle_count_q != '0) begin
      settle_count_q <= settle_count_q - 1'b1;
    end
  end

  assign check_settled = settle_count_q == '0;

endmodule
