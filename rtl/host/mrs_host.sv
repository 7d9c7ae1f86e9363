// Host port

module mrs_host
  import mrs_pkg::*;
#(
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned AngleLogMaxAzimuth = LogMaxAzimuthSize,
    parameter int unsigned IngestNumLanes = NumLanes
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              apb_psel,
    input  logic                              apb_penable,
    input  logic                              apb_pwrite,
    input  logic        [   ApbAddrWidth-1:0] apb_paddr,
    input  logic        [   ApbDataWidth-1:0] apb_pwdata,
    input  logic        [                3:0] apb_pstrb,
    input  logic        [                2:0] apb_pprot,
    output logic        [   ApbDataWidth-1:0] apb_prdata,
    output logic                              apb_pready,
    output logic                              apb_pslverr,
    output logic                              irq,
    output frame_desc_t                       host_seq_profile,
    output logic                              host_seq_commit_pending,
    output logic                              host_seq_profile_valid,
    output logic                              host_seq_abort_post,
    input  logic                              seq_host_commit_taken,
    input  logic                              seq_host_commit_refused,
    input  logic        [               15:0] seq_host_bank_busy,
    input  logic        [               31:0] seq_host_frame_number,
    input  logic        [               31:0] seq_host_aborted_frame,
    input  logic                              seq_host_range_active,
    input  logic                              seq_host_post_active,
    input  logic        [                1:0] seq_host_frames_live,
    input  logic                              fe_host_frame_start,
    output logic                              host_ing_enable,
    output logic                              host_ing_end_frame,
    output logic        [                1:0] host_ing_inject,
    output logic        [                1:0] host_ro0_inject,
    output logic        [                1:0] host_ro1_inject,
    input  logic                              ing_host_window_valid,
    input  logic                              ing_host_window_bank,
    input  logic        [               10:0] ing_host_window_index,
    output logic        [WindowCoefWidth-1:0] host_ing_window_coef,
    input  logic                              dr_host_window_valid,
    input  logic        [                1:0] dr_host_window_bank,
    input  logic        [                7:0] dr_host_window_index,
    output logic        [WindowCoefWidth-1:0] host_dr_window_coef,
    input  logic                              ang_host_table_valid,
    input  logic                              ang_host_table_map,
    input  logic        [                1:0] ang_host_table_bank,
    input  logic        [                7:0] ang_host_table_channel,
    output logic        [   ApbDataWidth-1:0] host_ang_calibration,
    output logic        [   ApbDataWidth-1:0] host_ang_array_map,
    input  host_event_t                       ing_host_event,
    input  host_event_t                       seq_host_event,
    input  host_event_t                       cw_host_event,
    input  host_event_t                       dr_host_event,
    input  logic                              ro0_host_saturate,
    input  logic                              ro0_host_ecc_single,
    input  logic                              ro0_host_ecc_double,
    input  logic                              ro1_host_saturate,
    input  logic                              ro1_host_ecc_single,
    input  logic                              ro1_host_ecc_double
);

  localparam int unsigned WordWidth = 6;
  localparam int unsigned NumShadowWords = 35;
  localparam int unsigned NumIrqBits = 11;
  localparam int unsigned NumBankBits = 16;
  localparam int unsigned TableIndexWidth = 11;
  localparam int unsigned RxCountWidth = $clog2(NumLanes + 1);

  localparam logic [ApbDataWidth-1:0] BlockId = 32'h4D52_5350;
  localparam logic [ApbDataWidth-1:0] BlockVersion = 32'h0001_0000;
  localparam logic [1:0] TableRangeWindow = 2'd0;
  localparam logic [1:0] TableArrayMap = 2'd3;

  typedef enum logic [2:0] {
    RegionNone = 3'd0,
    RegionControl = 3'd1,
    RegionShadow = 3'd2,
    RegionCounter = 3'd3,
    RegionTable = 3'd4
  } region_t;

  // Control words, byte address 4 x word
  localparam int unsigned WordId = 0;
  localparam int unsigned WordVersion = 1;
  localparam int unsigned WordCtrl = 2;
  localparam int unsigned WordCommit = 3;
  localparam int unsigned WordStatus = 4;
  localparam int unsigned WordIrqStatus = 5;
  localparam int unsigned WordIrqEnable = 6;
  localparam int unsigned WordBankBusy = 7;
  localparam int unsigned WordErrInject = 8;
  localparam int unsigned WordFrameNumber = 9;
  localparam int unsigned WordAbortedFrame = 10;
  localparam int unsigned NumControlWords = 11;
  localparam int unsigned NumCounterWords = 22;
  localparam int unsigned CounterWordWidth = 5;
  localparam int unsigned NumMapBanks = 4;
  localparam int unsigned NumElevationRows = 1 << ElevationRowWidth;

  // Frame-starts before the current cycle that hold a profile write
  localparam int unsigned FrameStartHold = 4;

  // Control fields
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlEndFrameBit = 8;
  localparam int unsigned CtrlAbortPostBit = 9;
  localparam int unsigned CommitPendingBit = 0;
  localparam int unsigned InjectSingleBit = 0;
  localparam int unsigned InjectDoubleBit = 1;
  localparam int unsigned InjectChirpBufferBit = 4;
  localparam int unsigned InjectReorder0Bit = 5;
  localparam int unsigned InjectReorder1Bit = 6;

  // Shadow words, byte address 0x100 + 4 x word
  localparam int unsigned ShadowLaneMask = 0;
  localparam int unsigned ShadowChirpProfile = 1;
  localparam int unsigned ShadowRangeBins = 2;
  localparam int unsigned ShadowGroup = 3;
  localparam int unsigned ShadowRangeSchedule = 4;
  localparam int unsigned ShadowDopplerSchedule = 5;
  localparam int unsigned ShadowAzimuthSchedule = 6;
  localparam int unsigned ShadowElevationSchedule = 7;
  localparam int unsigned ShadowIngestCtrl = 8;
  localparam int unsigned ShadowTableSelect = 9;
  localparam int unsigned ShadowCfarCtrl = 10;
  localparam int unsigned ShadowCfarRangeWindow = 11;
  localparam int unsigned ShadowCfarRangeOffset = 12;
  localparam int unsigned ShadowCfarDopplerWindow = 13;
  localparam int unsigned ShadowCfarDopplerOffset = 14;
  localparam int unsigned ShadowAngleCtrl = 15;
  localparam int unsigned ShadowPhaseStep = 16;
  localparam int unsigned ShadowFrameCtrl = 17;
  localparam int unsigned ShadowRangeCubeBase0 = 20;
  localparam int unsigned ShadowRangeCubeBase1 = 22;
  localparam int unsigned ShadowRangeCubeBase2 = 24;
  localparam int unsigned ShadowDopplerCubeBase = 26;
  localparam int unsigned ShadowListBase0 = 28;
  localparam int unsigned ShadowListBase1 = 30;
  localparam int unsigned ShadowDdmCtrl = 32;
  localparam int unsigned ShadowDdmBandsLow = 33;
  localparam int unsigned ShadowDdmBandsHigh = 34;
  localparam int unsigned BandsLowWidth = ApbDataWidth / DdmBandWidth;

  // Reset set, shared with the sequencer. Its sizes are cut to the largest
  // that the check in mrs_host_check accepts, so a reduced build leaves reset
  // with a valid set.
  localparam frame_desc_t ResetProfile = reset_profile(FftLogMaxSize, AngleLogMaxAzimuth);

  // Place the fields of the reset set in their shadow words
  localparam logic [ApbDataWidth-1:0] LaneMaskReset = ApbDataWidth'(ResetProfile.lane_mask);
  localparam logic [ApbDataWidth-1:0] ChirpProfileReset = ApbDataWidth'({
      ResetProfile.log_loops, ResetProfile.tx_slots, ResetProfile.range_size});
  localparam logic [ApbDataWidth-1:0] RangeBinsReset = {
      3'd0, ResetProfile.bin_count, 4'd0, ResetProfile.bin_start};
  localparam logic [ApbDataWidth-1:0] GroupReset = {
      3'd0, ResetProfile.group_count, 4'd0, ResetProfile.group_chirps};
  localparam logic [ApbDataWidth-1:0] RangeScheduleReset = ApbDataWidth'({
      ResetProfile.range_out_shift, 2'd0, ResetProfile.range_schedule});
  localparam logic [ApbDataWidth-1:0] DopplerScheduleReset = ApbDataWidth'({
      ResetProfile.doppler_out_shift, 2'd0, ResetProfile.doppler_schedule});
  localparam logic [ApbDataWidth-1:0] AzimuthScheduleReset = ApbDataWidth'({
      ResetProfile.azimuth_out_shift, 2'd0, ResetProfile.azimuth_schedule});
  localparam logic [ApbDataWidth-1:0] ElevationScheduleReset = ApbDataWidth'({
      ResetProfile.elevation_out_shift, 2'd0, ResetProfile.elevation_schedule});
  localparam logic [ApbDataWidth-1:0] IngestCtrlReset = {
      ResetProfile.blank_threshold, 12'd0, ResetProfile.blank_enable,
      ResetProfile.doppler_window_enable, ResetProfile.range_window_enable,
      ResetProfile.dc_enable};
  localparam logic [ApbDataWidth-1:0] TableSelectReset = ApbDataWidth'({
      ResetProfile.array_map_bank, 2'd0, ResetProfile.calibration_bank, 2'd0,
      ResetProfile.doppler_window_bank, 3'd0, ResetProfile.range_window_bank});
  localparam logic [ApbDataWidth-1:0] CfarCtrlReset = ApbDataWidth'({
      ResetProfile.cfar_doppler_enable, ResetProfile.cfar_mode});
  localparam logic [ApbDataWidth-1:0] CfarRangeWindowReset = ApbDataWidth'({
      ResetProfile.cfar_range.rank, 4'd0, ResetProfile.cfar_range.guard, 2'd0,
      ResetProfile.cfar_range.train});
  localparam logic [ApbDataWidth-1:0] CfarRangeOffsetReset = ApbDataWidth'(
      ResetProfile.cfar_range.offset);
  localparam logic [ApbDataWidth-1:0] CfarDopplerWindowReset = ApbDataWidth'({
      ResetProfile.cfar_doppler.rank, 4'd0, ResetProfile.cfar_doppler.guard, 2'd0,
      ResetProfile.cfar_doppler.train});
  localparam logic [ApbDataWidth-1:0] CfarDopplerOffsetReset = ApbDataWidth'(
      ResetProfile.cfar_doppler.offset);
  localparam logic [ApbDataWidth-1:0] AngleCtrlReset = ApbDataWidth'({
      ResetProfile.elevation_size, ResetProfile.azimuth_size, 3'd0, ResetProfile.angle_enable});
  localparam logic [ApbDataWidth-1:0] PhaseStepReset = ApbDataWidth'(ResetProfile.phase_step);
  localparam logic [ApbDataWidth-1:0] FrameCtrlReset = ApbDataWidth'(ResetProfile.post_enable);
  localparam logic [ApbDataWidth-1:0] DdmCtrlReset = ApbDataWidth'({
      ResetProfile.ddm.tx_count, 1'b0, ResetProfile.ddm.log_bands, 3'd0, ResetProfile.ddm.enable});
  localparam logic [ApbDataWidth-1:0] DdmBandsLowReset = ResetProfile.ddm.bands[BandsLowWidth-1:0];
  localparam logic [ApbDataWidth-1:0] DdmBandsHighReset = ApbDataWidth'(
      ResetProfile.ddm.bands[DdmMaxTx-1:BandsLowWidth]);

  // Bases with their low bits, the low word first
  localparam int unsigned NumBases = 6;
  localparam logic [NumBases-1:0][2*ApbDataWidth-1:0] BaseReset = '{
      {ResetProfile.list_base_1, BaseAlignBits'(0)},
      {ResetProfile.list_base_0, BaseAlignBits'(0)},
      {ResetProfile.doppler_cube_base, BaseAlignBits'(0)},
      {ResetProfile.range_cube_base_2, BaseAlignBits'(0)},
      {ResetProfile.range_cube_base_1, BaseAlignBits'(0)},
      {ResetProfile.range_cube_base_0, BaseAlignBits'(0)}
  };

  // Writable bits and reset values of the shadow words, 0 where unmapped
  localparam logic [ApbDataWidth-1:0] ScheduleMask = 32'h000F_3FFF;
  localparam logic [ApbDataWidth-1:0] CfarWindowMask = 32'h007F_0F3F;
  localparam logic [ApbDataWidth-1:0] BaseLowMask = 32'hFFFF_F000;
  localparam logic [ApbDataWidth-1:0] BaseHighMask = 32'hFFFF_FFFF;
  localparam logic [ApbDataWidth-1:0] ShadowMask[NumShadowWords] = '{
      32'h0000_FFFF,
      32'h0000_0FFF,
      32'h1FFF_0FFF,
      32'h1FFF_0FFF,
      ScheduleMask,
      ScheduleMask,
      ScheduleMask,
      ScheduleMask,
      32'hFFFF_000F,
      32'h0000_3331,
      32'h0000_0003,
      CfarWindowMask,
      32'h0000_FFFF,
      CfarWindowMask,
      32'h0000_FFFF,
      32'h0000_0FF1,
      32'h00FF_FFFF,
      32'h0000_0001,
      32'h0000_0000,
      32'h0000_0000,
      BaseLowMask,
      BaseHighMask,
      BaseLowMask,
      BaseHighMask,
      BaseLowMask,
      BaseHighMask,
      BaseLowMask,
      BaseHighMask,
      BaseLowMask,
      BaseHighMask,
      BaseLowMask,
      BaseHighMask,
      32'h0000_0F71,
      32'hFFFF_FFFF,
      32'h0000_FFFF
  };
  localparam logic [ApbDataWidth-1:0] ShadowReset[NumShadowWords] = '{
      ShadowLaneMask: LaneMaskReset,
      ShadowChirpProfile: ChirpProfileReset,
      ShadowRangeBins: RangeBinsReset,
      ShadowGroup: GroupReset,
      ShadowRangeSchedule: RangeScheduleReset,
      ShadowDopplerSchedule: DopplerScheduleReset,
      ShadowAzimuthSchedule: AzimuthScheduleReset,
      ShadowElevationSchedule: ElevationScheduleReset,
      ShadowIngestCtrl: IngestCtrlReset,
      ShadowTableSelect: TableSelectReset,
      ShadowCfarCtrl: CfarCtrlReset,
      ShadowCfarRangeWindow: CfarRangeWindowReset,
      ShadowCfarRangeOffset: CfarRangeOffsetReset,
      ShadowCfarDopplerWindow: CfarDopplerWindowReset,
      ShadowCfarDopplerOffset: CfarDopplerOffsetReset,
      ShadowAngleCtrl: AngleCtrlReset,
      ShadowPhaseStep: PhaseStepReset,
      ShadowFrameCtrl: FrameCtrlReset,
      ShadowRangeCubeBase0: BaseReset[0][ApbDataWidth-1:0],
      ShadowRangeCubeBase0 + 1: BaseReset[0][2*ApbDataWidth-1:ApbDataWidth],
      ShadowRangeCubeBase1: BaseReset[1][ApbDataWidth-1:0],
      ShadowRangeCubeBase1 + 1: BaseReset[1][2*ApbDataWidth-1:ApbDataWidth],
      ShadowRangeCubeBase2: BaseReset[2][ApbDataWidth-1:0],
      ShadowRangeCubeBase2 + 1: BaseReset[2][2*ApbDataWidth-1:ApbDataWidth],
      ShadowDopplerCubeBase: BaseReset[3][ApbDataWidth-1:0],
      ShadowDopplerCubeBase + 1: BaseReset[3][2*ApbDataWidth-1:ApbDataWidth],
      ShadowListBase0: BaseReset[4][ApbDataWidth-1:0],
      ShadowListBase0 + 1: BaseReset[4][2*ApbDataWidth-1:ApbDataWidth],
      ShadowListBase1: BaseReset[5][ApbDataWidth-1:0],
      ShadowListBase1 + 1: BaseReset[5][2*ApbDataWidth-1:ApbDataWidth],
      ShadowDdmCtrl: DdmCtrlReset,
      ShadowDdmBandsLow: DdmBandsLowReset,
      ShadowDdmBandsHigh: DdmBandsHighReset,
      default: 32'h0000_0000
  };

  typedef struct packed {
    region_t region;
    logic [WordWidth-1:0] word;
    logic [1:0] table_select;
    logic [1:0] table_bank;
    logic [TableIndexWidth-1:0] table_index;
    logic error;
  } decode_t;

  typedef struct packed {
    region_t region;
    logic [WordWidth-1:0] word;
    logic [1:0] table_select;
    logic [1:0] table_bank;
    logic error;
  } access_t;

  decode_t decode;
  logic apb_captured_q;
  access_t apb_decode_q;
  logic apb_read_ready_q;
  logic apb_waited_q;
  logic apb_access;
  logic apb_table_read;
  logic apb_done;
  logic apb_write;
  logic table_read;
  logic table_read_issued;
  logic table_write;
  logic table_busy;
  logic [ApbDataWidth-1:0] table_rdata;
  logic [ApbDataWidth-1:0] control_rdata;
  logic [ApbDataWidth-1:0] counter_rdata;
  logic [ApbDataWidth-1:0] read_data;

  logic ctrl_enable_q;
  logic commit_pending_q;
  logic [FrameStartHold-2:0] frame_start_q;
  logic frame_start_hold_q;
  logic profile_write;
  logic profile_write_hold;
  logic [NumIrqBits-1:0] irq_enable_q;
  logic [NumIrqBits-1:0] irq_status;
  logic [ApbDataWidth-1:0] shadow_q[NumShadowWords];
  logic shadow_write;
  logic commit_write;
  logic [NumBankBits-1:0] pending_banks;
  logic [NumBankBits-1:0] bank_busy;
  logic map_write;
  logic [NumMapBanks-1:0][NumElevationRows-1:0] rows_populated;

  frame_desc_t shadow_profile;
  logic [RxCountWidth-1:0] check_rx_count;
  logic [ChannelWidth-1:0] check_channel_count;
  logic check_valid;
  logic check_settled;

  // Strobes and protection are ignored by the register map
  /* verilator lint_off UNUSEDSIGNAL */
  logic [6:0] apb_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign apb_unused = {apb_pstrb, apb_pprot};

  // Find the shadow words that hold a field
  function automatic logic shadow_mapped(logic [WordWidth-1:0] word);
    logic mapped;
    mapped = 1'b0;
    for (int unsigned index = 0; index < NumShadowWords; index++) begin
      if (word == WordWidth'(index) && ShadowMask[index] != '0) begin
        mapped = 1'b1;
      end
    end
    return mapped;
  endfunction

  // Decode the address
  always_comb begin
    decode = '{
        region: RegionNone,
        word: '0,
        table_select: '0,
        table_bank: '0,
        table_index: '0,
        error: 1'b0
    };
    decode.word = apb_paddr[WordWidth+1:2];
    decode.table_bank = apb_paddr[11:10];
    decode.table_index = TableIndexWidth'(apb_paddr[9:2]);
    if (apb_paddr[15:7] == 9'h000 && apb_paddr[6:2] < 5'(NumControlWords)) begin
      decode.region = RegionControl;
      decode.error = apb_pwrite && (decode.word == WordWidth'(WordId) ||
          decode.word == WordWidth'(WordVersion) || decode.word == WordWidth'(WordStatus) ||
          decode.word == WordWidth'(WordBankBusy) || decode.word == WordWidth'(WordFrameNumber) ||
          decode.word == WordWidth'(WordAbortedFrame));
    end else if (apb_paddr[15:8] == 8'h01 && shadow_mapped(decode.word)) begin
      decode.region = RegionShadow;
    end else if (apb_paddr[15:7] == 9'h004 && apb_paddr[6:2] < 5'(NumCounterWords)) begin
      decode.region = RegionCounter;
    end else if (apb_paddr[15:14] == 2'b01) begin
      decode.region = RegionTable;
      decode.table_select = 2'd0;
      decode.table_bank = {1'b0, apb_paddr[13]};
      decode.table_index = apb_paddr[12:2];
    end else if (apb_paddr[15:12] == 4'h8) begin
      decode.region = RegionTable;
      decode.table_select = 2'd1;
    end else if (apb_paddr[15:12] == 4'h9 && apb_paddr[9:8] != 2'b11) begin
      decode.region = RegionTable;
      decode.table_select = 2'd2;
    end else if (apb_paddr[15:12] == 4'hA && apb_paddr[9:8] != 2'b11) begin
      decode.region = RegionTable;
      decode.table_select = 2'd3;
    end
    if (decode.region == RegionNone || apb_paddr[1:0] != 2'b00) begin
      decode.error = 1'b1;
    end
  end

  // Hold the decode from the first cycle that sees the access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_captured_q   <= 1'b0;
      apb_read_ready_q <= 1'b0;
      apb_waited_q     <= 1'b0;
    end else if (apb_done) begin
      apb_captured_q   <= 1'b0;
      apb_read_ready_q <= 1'b0;
      apb_waited_q     <= 1'b0;
    end else begin
      if (apb_psel) begin
        apb_captured_q <= 1'b1;
      end
      if (table_read_issued) begin
        apb_read_ready_q <= 1'b1;
      end
      if (apb_access) begin
        apb_waited_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_psel && !apb_captured_q) begin
      apb_decode_q <= '{
          region: decode.region,
          word: decode.word,
          table_select: decode.table_select,
          table_bank: decode.table_bank,
          error: decode.error
      };
    end
  end

  // Read a table bank, a unit read of the same bank goes first. A write to a
  // table of entry pairs reads its pair here too, to keep the other entry,
  // and an array-map write takes its old entry for the row counts.
  assign table_read = apb_psel && decode.region == RegionTable && !decode.error &&
      !apb_read_ready_q && (!apb_pwrite || decode.table_select != TableRangeWindow);

  // Keep the frame-starts of the last four cycles in flops. The sequencer
  // takes the set two cycles after the pin and answers two cycles later, so a
  // profile write waits a fixed cycle and then while a frame-start is this
  // recent, and the pin never reaches apb_pready in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_q <= '0;
      frame_start_hold_q <= 1'b0;
    end else begin
      frame_start_q <= {frame_start_q[FrameStartHold-3:0], fe_host_frame_start};
      frame_start_hold_q <= fe_host_frame_start || frame_start_q != '0;
    end
  end

  assign profile_write = apb_pwrite && !apb_decode_q.error &&
      (apb_decode_q.region == RegionShadow ||
      (apb_decode_q.region == RegionControl && apb_decode_q.word == WordWidth'(WordCommit)));
  assign profile_write_hold = profile_write && (!apb_waited_q || frame_start_hold_q);

  // Complete registers at once and table reads when their data is out
  assign apb_access = apb_psel && apb_penable && apb_captured_q;
  assign apb_table_read = apb_decode_q.region == RegionTable && !apb_pwrite && !apb_decode_q.error;
  assign apb_pready = apb_access && (!apb_table_read || apb_read_ready_q) && !profile_write_hold;
  assign apb_done = apb_pready;

  assign bank_busy = seq_host_bank_busy | pending_banks;
  assign table_busy = bank_busy[{apb_decode_q.table_select, apb_decode_q.table_bank}];
  assign apb_pslverr = apb_pready && (apb_decode_q.error ||
      (apb_pwrite && apb_decode_q.region == RegionTable && table_busy));
  assign apb_write = apb_pready && apb_pwrite && !apb_pslverr;
  assign table_write = apb_write && apb_decode_q.region == RegionTable;

  // Tables
  mrs_host_tables #(
      .TableIndexWidth(TableIndexWidth)
  ) u_tables (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ing_host_window_valid (ing_host_window_valid),
      .ing_host_window_bank  (ing_host_window_bank),
      .ing_host_window_index (ing_host_window_index),
      .host_ing_window_coef  (host_ing_window_coef),
      .dr_host_window_valid  (dr_host_window_valid),
      .dr_host_window_bank   (dr_host_window_bank),
      .dr_host_window_index  (dr_host_window_index),
      .host_dr_window_coef   (host_dr_window_coef),
      .ang_host_table_valid  (ang_host_table_valid),
      .ang_host_table_map    (ang_host_table_map),
      .ang_host_table_bank   (ang_host_table_bank),
      .ang_host_table_channel(ang_host_table_channel),
      .host_ang_calibration  (host_ang_calibration),
      .host_ang_array_map    (host_ang_array_map),
      .apb_table_read        (table_read),
      .apb_table_write       (table_write),
      .apb_table_select      (decode.table_select),
      .apb_table_bank        (decode.table_bank),
      .apb_table_index       (decode.table_index),
      .apb_table_wdata       (apb_pwdata),
      .table_apb_read_issued (table_read_issued),
      .table_apb_rdata       (table_rdata)
  );

  // Count the enabled array-map entries of every row, the old entry is on the
  // table read data in the write cycle
  mrs_host_rows #(
      .NumMapBanks     (NumMapBanks),
      .NumElevationRows(NumElevationRows)
  ) u_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_map_write    (table_write && apb_decode_q.table_select == TableArrayMap),
      .apb_map_bank     (apb_decode_q.table_bank),
      .apb_map_old_entry(table_rdata),
      .apb_map_new_entry(apb_pwdata),
      .rows_populated   (rows_populated)
  );

  assign map_write = table_write && apb_decode_q.table_select == TableArrayMap &&
      apb_decode_q.table_bank == shadow_profile.array_map_bank;

  // Control register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
      irq_enable_q  <= '0;
    end else if (apb_write && apb_decode_q.region == RegionControl) begin
      if (apb_decode_q.word == WordWidth'(WordCtrl)) begin
        ctrl_enable_q <= apb_pwdata[CtrlEnableBit];
      end
      if (apb_decode_q.word == WordWidth'(WordIrqEnable)) begin
        irq_enable_q <= apb_pwdata[NumIrqBits-1:0];
      end
    end
  end

  // Double wins over single
  function automatic logic [1:0] inject_kind(logic [ApbDataWidth-1:0] data);
    return {data[InjectDoubleBit], data[InjectSingleBit] && !data[InjectDoubleBit]};
  endfunction

  // Pulse the commands and the error injections
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ing_end_frame <= 1'b0;
      host_seq_abort_post <= 1'b0;
      host_ing_inject <= '0;
      host_ro0_inject <= '0;
      host_ro1_inject <= '0;
    end else begin
      host_ing_end_frame <= apb_write && apb_decode_q.region == RegionControl &&
          apb_decode_q.word == WordWidth'(WordCtrl) && apb_pwdata[CtrlEndFrameBit];
      host_seq_abort_post <= apb_write && apb_decode_q.region == RegionControl &&
          apb_decode_q.word == WordWidth'(WordCtrl) && apb_pwdata[CtrlAbortPostBit];
      host_ing_inject <= '0;
      host_ro0_inject <= '0;
      host_ro1_inject <= '0;
      if (apb_write && apb_decode_q.region == RegionControl &&
          apb_decode_q.word == WordWidth'(WordErrInject)) begin
        if (apb_pwdata[InjectChirpBufferBit]) begin
          host_ing_inject <= inject_kind(apb_pwdata);
        end
        if (apb_pwdata[InjectReorder0Bit]) begin
          host_ro0_inject <= inject_kind(apb_pwdata);
        end
        if (apb_pwdata[InjectReorder1Bit]) begin
          host_ro1_inject <= inject_kind(apb_pwdata);
        end
      end
    end
  end

  assign host_ing_enable = ctrl_enable_q;

  // Shadow register writes
  assign shadow_write = apb_write && apb_decode_q.region == RegionShadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned word = 0; word < NumShadowWords; word++) begin
        shadow_q[word] <= ShadowReset[word];
      end
    end else if (shadow_write) begin
      for (int unsigned word = 0; word < NumShadowWords; word++) begin
        if (apb_decode_q.word == WordWidth'(word)) begin
          shadow_q[word] <= apb_pwdata & ShadowMask[word];
        end
      end
    end
  end

  // Clear the commit on a shadow write, set it on a COMMIT write
  assign commit_write = apb_write && apb_decode_q.region == RegionControl &&
      apb_decode_q.word == WordWidth'(WordCommit) && apb_pwdata[CommitPendingBit];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else if (shadow_write) begin
      commit_pending_q <= 1'b0;
    end else if (commit_write) begin
      commit_pending_q <= 1'b1;
    end else if (seq_host_commit_taken || seq_host_commit_refused) begin
      commit_pending_q <= 1'b0;
    end
  end

  // Offer the commit once the check has seen the set
  assign host_seq_commit_pending = commit_pending_q && check_settled;
  assign host_seq_profile_valid  = check_valid;

  // Mark the banks named by a pending set busy
  always_comb begin
    pending_banks = '0;
    if (commit_pending_q) begin
      pending_banks[{2'd0, 1'b0, shadow_profile.range_window_bank}] = 1'b1;
      pending_banks[{2'd1, shadow_profile.doppler_window_bank}] = 1'b1;
      pending_banks[{2'd2, shadow_profile.calibration_bank}] = 1'b1;
      pending_banks[{2'd3, shadow_profile.array_map_bank}] = 1'b1;
    end
  end

  // Assemble the shadow set
  function automatic logic [AxiAddrWidth-BaseAlignBits-1:0] base_of(int unsigned word);
    return {shadow_q[word+1], shadow_q[word][ApbDataWidth-1:BaseAlignBits]};
  endfunction

  always_comb begin
    shadow_profile = '0;
    shadow_profile.lane_mask = shadow_q[ShadowLaneMask][NumLanes-1:0];
    shadow_profile.range_size = shadow_q[ShadowChirpProfile][3:0];
    shadow_profile.tx_slots = shadow_q[ShadowChirpProfile][7:4];
    shadow_profile.log_loops = shadow_q[ShadowChirpProfile][11:8];
    shadow_profile.bin_start = shadow_q[ShadowRangeBins][11:0];
    shadow_profile.bin_count = shadow_q[ShadowRangeBins][28:16];
    shadow_profile.group_chirps = shadow_q[ShadowGroup][11:0];
    shadow_profile.group_count = shadow_q[ShadowGroup][28:16];
    shadow_profile.range_schedule = shadow_q[ShadowRangeSchedule][13:0];
    shadow_profile.doppler_schedule = shadow_q[ShadowDopplerSchedule][13:0];
    shadow_profile.azimuth_schedule = shadow_q[ShadowAzimuthSchedule][13:0];
    shadow_profile.elevation_schedule = shadow_q[ShadowElevationSchedule][13:0];
    shadow_profile.range_out_shift = shadow_q[ShadowRangeSchedule][19:16];
    shadow_profile.doppler_out_shift = shadow_q[ShadowDopplerSchedule][19:16];
    shadow_profile.azimuth_out_shift = shadow_q[ShadowAzimuthSchedule][19:16];
    shadow_profile.elevation_out_shift = shadow_q[ShadowElevationSchedule][19:16];
    shadow_profile.dc_enable = shadow_q[ShadowIngestCtrl][0];
    shadow_profile.range_window_enable = shadow_q[ShadowIngestCtrl][1];
    shadow_profile.doppler_window_enable = shadow_q[ShadowIngestCtrl][2];
    shadow_profile.blank_enable = shadow_q[ShadowIngestCtrl][3];
    shadow_profile.blank_threshold = shadow_q[ShadowIngestCtrl][31:16];
    shadow_profile.range_window_bank = shadow_q[ShadowTableSelect][0];
    shadow_profile.doppler_window_bank = shadow_q[ShadowTableSelect][5:4];
    shadow_profile.calibration_bank = shadow_q[ShadowTableSelect][9:8];
    shadow_profile.array_map_bank = shadow_q[ShadowTableSelect][13:12];
    shadow_profile.cfar_mode = cfar_mode_t'(shadow_q[ShadowCfarCtrl][0]);
    shadow_profile.cfar_doppler_enable = shadow_q[ShadowCfarCtrl][1];
    shadow_profile.cfar_range = '{
        train: shadow_q[ShadowCfarRangeWindow][5:0],
        guard: shadow_q[ShadowCfarRangeWindow][11:8],
        rank: shadow_q[ShadowCfarRangeWindow][22:16],
        offset: shadow_q[ShadowCfarRangeOffset][15:0]
    };
    shadow_profile.cfar_doppler = '{
        train: shadow_q[ShadowCfarDopplerWindow][5:0],
        guard: shadow_q[ShadowCfarDopplerWindow][11:8],
        rank: shadow_q[ShadowCfarDopplerWindow][22:16],
        offset: shadow_q[ShadowCfarDopplerOffset][15:0]
    };
    shadow_profile.angle_enable = shadow_q[ShadowAngleCtrl][0];
    shadow_profile.azimuth_size = shadow_q[ShadowAngleCtrl][7:4];
    shadow_profile.elevation_size = shadow_q[ShadowAngleCtrl][11:8];
    shadow_profile.phase_step = shadow_q[ShadowPhaseStep][23:0];
    shadow_profile.post_enable = shadow_q[ShadowFrameCtrl][0];
    shadow_profile.range_cube_base_0 = base_of(ShadowRangeCubeBase0);
    shadow_profile.range_cube_base_1 = base_of(ShadowRangeCubeBase1);
    shadow_profile.range_cube_base_2 = base_of(ShadowRangeCubeBase2);
    shadow_profile.doppler_cube_base = base_of(ShadowDopplerCubeBase);
    shadow_profile.list_base_0 = base_of(ShadowListBase0);
    shadow_profile.list_base_1 = base_of(ShadowListBase1);
    shadow_profile.ddm.enable = shadow_q[ShadowDdmCtrl][0];
    shadow_profile.ddm.log_bands = shadow_q[ShadowDdmCtrl][6:4];
    shadow_profile.ddm.tx_count = shadow_q[ShadowDdmCtrl][11:8];
    shadow_profile.ddm.bands = {
      shadow_q[ShadowDdmBandsHigh][(DdmMaxTx-BandsLowWidth)*DdmBandWidth-1:0],
      shadow_q[ShadowDdmBandsLow]
    };
  end

  // Check the set at every change
  mrs_host_check #(
      .FftLogMaxSize     (FftLogMaxSize),
      .AngleLogMaxAzimuth(AngleLogMaxAzimuth),
      .IngestNumLanes    (IngestNumLanes),
      .RxCountWidth      (RxCountWidth),
      .NumElevationRows  (NumElevationRows)
  ) u_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .shadow_profile     (shadow_profile),
      .shadow_write       (shadow_write),
      .map_rows_populated (rows_populated[shadow_profile.array_map_bank]),
      .map_write          (map_write),
      .check_rx_count     (check_rx_count),
      .check_channel_count(check_channel_count),
      .check_valid        (check_valid),
      .check_settled      (check_settled)
  );

  // Hand a DDM set on as a frame of one TX slot and R channels
  always_comb begin
    host_seq_profile = shadow_profile;
    if (shadow_profile.ddm.enable) begin
      host_seq_profile.tx_slots = TxSlotWidth'(1);
    end
    host_seq_profile.rx_count = check_rx_count;
    host_seq_profile.channel_count = check_channel_count;
  end

  // Counters and interrupts
  mrs_host_events #(
      .WordWidth (CounterWordWidth),
      .NumIrqBits(NumIrqBits)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .ing_host_event(ing_host_event),
      .seq_host_event(seq_host_event),
      .cw_host_event(cw_host_event),
      .dr_host_event(dr_host_event),
      .ro0_host_saturate(ro0_host_saturate),
      .ro0_host_ecc_single(ro0_host_ecc_single),
      .ro0_host_ecc_double(ro0_host_ecc_double),
      .ro1_host_saturate(ro1_host_saturate),
      .ro1_host_ecc_single(ro1_host_ecc_single),
      .ro1_host_ecc_double(ro1_host_ecc_double),
      .seq_host_commit_refused(seq_host_commit_refused),
      .apb_counter_write(apb_write && apb_decode_q.region == RegionCounter),
      .apb_counter_word(apb_decode_q.word[CounterWordWidth-1:0]),
      .counter_apb_rdata(counter_rdata),
      .apb_irq_write          (apb_write && apb_decode_q.region == RegionControl &&
                               apb_decode_q.word == WordWidth'(WordIrqStatus)),
      .apb_irq_clear(apb_pwdata[NumIrqBits-1:0]),
      .apb_irq_enable(irq_enable_q),
      .irq_status(irq_status),
      .irq(irq)
  );

  // Select the control word read
  always_comb begin
    case (apb_decode_q.word)
      WordWidth'(WordId): control_rdata = BlockId;
      WordWidth'(WordVersion): control_rdata = BlockVersion;
      WordWidth'(WordCtrl): control_rdata = ApbDataWidth'(ctrl_enable_q);
      WordWidth'(WordCommit): control_rdata = ApbDataWidth'(commit_pending_q);
      WordWidth'(WordStatus):
      control_rdata = ApbDataWidth'({
        seq_host_frames_live, seq_host_post_active, seq_host_range_active
      });
      WordWidth'(WordIrqStatus): control_rdata = ApbDataWidth'(irq_status);
      WordWidth'(WordIrqEnable): control_rdata = ApbDataWidth'(irq_enable_q);
      WordWidth'(WordBankBusy): control_rdata = ApbDataWidth'(bank_busy);
      WordWidth'(WordFrameNumber): control_rdata = seq_host_frame_number;
      WordWidth'(WordAbortedFrame): control_rdata = seq_host_aborted_frame;
      default: control_rdata = '0;
    endcase
  end

  // Select the read data
  always_comb begin
    case (apb_decode_q.region)
      RegionControl: read_data = control_rdata;
      RegionShadow: read_data = shadow_q[apb_decode_q.word];
      RegionCounter: read_data = counter_rdata;
      RegionTable: read_data = table_rdata;
      default: read_data = '0;
    endcase
  end

  assign apb_prdata = apb_decode_q.error ? '0 : read_data;

endmodule
