// Angle transform issue of one pipeline

module mrs_angle_issue
  import mrs_pkg::*;
#(
    localparam int unsigned NumContexts = 32,
    localparam int unsigned ContextWidth = $clog2(NumContexts),
    localparam int unsigned SeqWidth = ContextWidth + 1,
    localparam int unsigned NumRows = 1 << ElevationRowWidth,
    localparam int unsigned GridAddrWidth = ReorderAddrWidth - 1
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      pass_start,
    input  logic                                                      pass_abort,
    input  logic        [    FrameIdWidth-1:0]                        pass_frame,
    input  size_code_t                                                pass_log_azimuth,
    input  size_code_t                                                pass_log_elevation,
    input  logic        [   FftShiftWidth-1:0]                        pass_azimuth_fft_shift,
    input  logic        [   FftShiftWidth-1:0]                        pass_elevation_fft_shift,
    input  logic        [   OutShiftWidth-1:0]                        pass_azimuth_out_shift,
    input  logic        [   OutShiftWidth-1:0]                        pass_elevation_out_shift,
    input  logic        [         NumRows-1:0]                        rows_populated,
    input  logic        [ ElevationRowWidth:0]                        rows_count,
    input  logic        [         NumRows-1:0][ElevationRowWidth-1:0] rows_number,
    input  logic                                                      grid_write,
    input  logic        [   GridAddrWidth-1:0]                        grid_addr,
    input  logic        [      ChannelWidth:0]                        grid_data,
    input  logic                                                      channel_write,
    // Only the slot bits of the context pick a channel buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [    ContextWidth-1:0]                        channel_context,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    ChannelWidth-1:0]                        channel_number,
    input  sample_t                                                   channel_sample,
    input  logic        [        SeqWidth-1:0]                        intake_seq,
    input  logic        [     NumContexts-1:0]                        context_gathered,
    input  logic        [     NumContexts-1:0]                        context_picked,
    input  logic        [     NumContexts-1:0][       IndexWidth-1:0] context_index,
    input  logic        [     NumContexts-1:0][  AzimuthPosWidth-1:0] context_first_bin,
    input  logic        [     NumContexts-1:0][  AzimuthPosWidth-1:0] context_second_bin,
    input  logic        [     NumContexts-1:0]                        context_first_valid,
    input  logic        [     NumContexts-1:0]                        context_second_valid,
    output logic        [        SeqWidth-1:0]                        fetch_seq,
    output logic        [     NumContexts-1:0][ ReorderAddrWidth-1:0] context_pool_base,
    output logic                                                      empty_valid,
    output logic        [    ContextWidth-1:0]                        empty_context,
    output logic                                                      unpicked_valid,
    output logic        [    ContextWidth-1:0]                        unpicked_context,
    output logic                                                      pool_read,
    output logic        [ReorderAddrWidth-1:0]                        pool_read_addr,
    input  logic                                                      pool_read_grant,
    input  sample_t                                                   pool_rdata,
    output logic                                                      ang_seq_valid,
    input  logic                                                      ang_seq_ready,
    output sample_t                                                   ang_seq_data,
    output logic                                                      ang_seq_first,
    output logic                                                      ang_seq_last,
    output xform_desc_t                                               ang_seq_desc,
    output logic        [  ReorderAddrWidth:0]                        pool_reserved,
    output logic                                                      issue_idle
);

  localparam int unsigned NumSlots = 8;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned StreamDepth = 8;
  localparam int unsigned LevelWidth = $clog2(StreamDepth + 1);
  localparam int unsigned PoolEntries = ReorderEntries;
  localparam int unsigned PoolWidth = ReorderAddrWidth;
  localparam int unsigned MaxElevationSize = 1 << LogMaxElevationSize;

  typedef enum logic [1:0] {
    GrantNone = 2'd0,
    GrantAzimuth = 2'd1,
    GrantElevation = 2'd2
  } grant_t;

  typedef enum logic [1:0] {
    ElevationIdle   = 2'd0,
    ElevationFill   = 2'd1,
    ElevationFull   = 2'd2,
    ElevationStream = 2'd3
  } elevation_state_t;

  // One sample of the stream with its transform
  typedef struct packed {
    sample_t data;
    logic first;
    logic last;
    xform_desc_t desc;
  } stream_entry_t;

  // Fetch fields that follow the grid and channel reads
  typedef struct packed {
    logic first;
    logic last;
    logic [ContextWidth-1:0] context_id;
    logic [ElevationRowWidth-1:0] rank;
  } fetch_info_t;

  grant_t grant_q;
  elevation_state_t elevation_q;
  logic [PoolWidth-1:0] alloc_q;
  logic [PoolWidth:0] reserved_q;
  logic [SeqWidth-1:0] fetch_seq_q;
  logic [SeqWidth-1:0] elevation_seq_q;
  logic [ContextWidth-1:0] azimuth_context;
  logic [ContextWidth-1:0] elevation_context;
  logic [PoolWidth:0] region_size;
  logic [AzimuthPosWidth:0] azimuth_size;
  logic [LogMaxElevationSize:0] elevation_size;
  logic [LogMaxElevationSize:0] elevation_last;
  logic azimuth_waiting;
  logic azimuth_start;
  logic azimuth_empty;
  logic elevation_waiting;
  logic elevation_free;
  logic [ElevationRowWidth-1:0] rank_q;
  logic [AzimuthPosWidth-1:0] position_q;
  logic fetch_open_q;
  logic fetch;
  logic fetch_last;
  logic fetch_row_last;
  logic fetch_valid_f1;
  logic fetch_valid_f2;
  fetch_info_t fetch_info_f1;
  fetch_info_t fetch_info_f2;
  logic grid_placed_f2;
  logic [ChannelWidth:0] grid_rdata;
  logic [GridAddrWidth-1:0] grid_ram_addr;
  logic [GridAddrWidth-1:0] fetch_addr_q;
  logic [PoolWidth-1:0] fill_addr_q;
  logic [PoolWidth-1:0] column_first;
  logic [PoolWidth-1:0] column_second;
  sample_t channel_rdata[NumSlots];
  logic [LevelWidth-1:0] stream_level;
  logic stream_push;
  stream_entry_t stream_in;
  logic stream_out_valid;
  stream_entry_t stream_out;
  logic stream_room;
  logic [LogMaxElevationSize:0] fill_q;
  logic fill_pending_q;
  logic [LogMaxElevationSize-1:0] fill_slot_q;
  logic second_q;
  sample_t buffer_q[MaxElevationSize];
  logic [LogMaxElevationSize:0] drain_q;
  logic fill_step;
  logic fill_needs_read;
  logic fill_done;
  logic elevation_push;
  xform_desc_t azimuth_desc;
  xform_desc_t elevation_desc;
  logic stream_idle;
  // Room is checked before every push
  /* verilator lint_off UNUSEDSIGNAL */
  logic stream_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign azimuth_size = (AzimuthPosWidth + 1)'(1) << pass_log_azimuth;
  assign elevation_size = (LogMaxElevationSize + 1)'(1) << pass_log_elevation;
  assign elevation_last = elevation_size - 1'b1;
  assign region_size = (PoolWidth + 1)'(rows_count) << pass_log_azimuth;
  assign azimuth_context = fetch_seq_q[ContextWidth-1:0];
  assign elevation_context = elevation_seq_q[ContextWidth-1:0];

  // Keep the channel values of eight gathers
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_channel
    logic write_here;
    logic read_here;
    assign write_here = channel_write && channel_context[SlotWidth-1:0] == SlotWidth'(slot);
    assign read_here = fetch_valid_f1 && fetch_info_f1.context_id[SlotWidth-1:0] ==
        SlotWidth'(slot) && !write_here;
    mrs_ram_sp #(
        .Depth(MaxChannels),
        .Width($bits(sample_t))
    ) u_channels (
        .clk  (clk),
        .en   (write_here || read_here),
        .we   (write_here),
        .addr (write_here ? channel_number : grid_rdata[ChannelWidth-1:0]),
        .wdata(channel_sample),
        .rdata(channel_rdata[slot])
    );
  end

  // Grid of populated rows by azimuth position
  assign grid_ram_addr = grid_write ? grid_addr : fetch_addr_q;

  mrs_ram_sp #(
      .Depth(1 << GridAddrWidth),
      .Width(ChannelWidth + 1)
  ) u_grid (
      .clk  (clk),
      .en   (grid_write || fetch),
      .we   (grid_write),
      .addr (grid_ram_addr),
      .wdata(grid_data),
      .rdata(grid_rdata)
  );

  // Start the next azimuth detection when its gather is in and the pool has room
  assign azimuth_waiting = fetch_seq_q != intake_seq && context_gathered[azimuth_context] &&
      !pass_abort;
  assign azimuth_empty = rows_count == '0;
  assign elevation_waiting = elevation_q == ElevationFull && !pass_abort;
  assign azimuth_start = grant_q == GrantNone && !elevation_waiting && azimuth_waiting &&
      ((PoolWidth + 1)'(PoolEntries) - reserved_q >= region_size);

  // Fetch one grid position per cycle while the stream has room
  assign stream_room = (LevelWidth + 2)'(stream_level) + (LevelWidth + 2)'(fetch_valid_f1) +
      (LevelWidth + 2)'(fetch_valid_f2) < (LevelWidth + 2)'(StreamDepth);
  assign fetch = grant_q == GrantAzimuth && fetch_open_q && stream_room;
  assign fetch_row_last = position_q == AzimuthPosWidth'(azimuth_size - 1'b1);
  assign fetch_last = fetch_row_last && (ElevationRowWidth + 1)'(rank_q) == rows_count - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= GrantNone;
      fetch_open_q <= 1'b0;
      fetch_seq_q <= '0;
      alloc_q <= '0;
      rank_q <= '0;
      position_q <= '0;
      fetch_addr_q <= '0;
    end else if (pass_start) begin
      grant_q <= GrantNone;
      fetch_open_q <= 1'b0;
      fetch_seq_q <= '0;
      alloc_q <= '0;
      rank_q <= '0;
      position_q <= '0;
      fetch_addr_q <= '0;
    end else begin
      if (azimuth_start) begin
        fetch_seq_q <= fetch_seq_q + SeqWidth'(azimuth_empty);
        if (!azimuth_empty) begin
          grant_q <= GrantAzimuth;
          fetch_open_q <= 1'b1;
          alloc_q <= alloc_q + region_size[PoolWidth-1:0];
          rank_q <= '0;
          position_q <= '0;
          fetch_addr_q <= '0;
        end
      end else if (grant_q == GrantNone && elevation_waiting) begin
        grant_q <= GrantElevation;
      end else if (grant_q == GrantAzimuth) begin
        if (fetch) begin
          position_q   <= fetch_row_last ? '0 : position_q + 1'b1;
          fetch_addr_q <= fetch_addr_q + 1'b1;
          if (fetch_row_last) begin
            rank_q <= rank_q + 1'b1;
          end
          if (fetch_last) begin
            fetch_open_q <= 1'b0;
            fetch_seq_q  <= fetch_seq_q + 1'b1;
          end else if (fetch_row_last && pass_abort) begin
            fetch_open_q <= 1'b0;
          end
        end
        if (!fetch_open_q && !fetch_valid_f1 && !fetch_valid_f2) begin
          grant_q <= GrantNone;
        end
      end else if (grant_q == GrantElevation && elevation_push && drain_q == elevation_last) begin
        grant_q <= GrantNone;
      end
    end
  end

  // Keep the pool base of each context with a region. The bases are reset,
  // because the port carries every context and none marks which hold one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      context_pool_base <= '0;
    end else if (azimuth_start && !azimuth_empty) begin
      context_pool_base[azimuth_context] <= alloc_q;
    end
  end

  assign empty_valid = azimuth_start && azimuth_empty;
  assign empty_context = azimuth_context;
  assign fetch_seq = fetch_seq_q;

  // Read the grid, then the channel it names
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_f1 <= 1'b0;
      fetch_valid_f2 <= 1'b0;
    end else begin
      fetch_valid_f1 <= fetch;
      fetch_valid_f2 <= fetch_valid_f1;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      fetch_info_f1 <= '{
          first: position_q == '0,
          last: fetch_row_last,
          context_id: azimuth_context,
          rank: rank_q
      };
    end
    if (fetch_valid_f1) begin
      fetch_info_f2  <= fetch_info_f1;
      grid_placed_f2 <= grid_rdata[ChannelWidth];
    end
  end

  always_comb begin
    azimuth_desc = '0;
    azimuth_desc.job = JobAzimuth;
    azimuth_desc.frame = pass_frame;
    azimuth_desc.channel = ChannelWidth'(rows_number[fetch_info_f2.rank]);
    azimuth_desc.index = context_index[fetch_info_f2.context_id];
    azimuth_desc.aux = AuxWidth'(fetch_info_f2.context_id);
    azimuth_desc.fft_shift = pass_azimuth_fft_shift;
    azimuth_desc.out_shift = pass_azimuth_out_shift;
    azimuth_desc.bin_start = '0;
    azimuth_desc.bin_count = BinCountWidth'(azimuth_size);
  end

  // Take the peaks of the next detection in order and fill the elevation input
  assign fill_needs_read = rows_populated[fill_q[ElevationRowWidth-1:0]];
  assign pool_read = elevation_q == ElevationFill && fill_q != elevation_size && fill_needs_read;
  assign pool_read_addr = fill_addr_q;

  // Start each column at its bin in row rank 0 and step one row per read
  assign column_first = context_pool_base[elevation_context] +
      PoolWidth'(context_first_bin[elevation_context]);
  assign column_second = context_pool_base[elevation_context] +
      PoolWidth'(context_second_bin[elevation_context]);

  always_ff @(posedge clk) begin
    if (elevation_q == ElevationIdle) begin
      fill_addr_q <= column_first;
    end else if (elevation_q == ElevationStream) begin
      fill_addr_q <= column_second;
    end else if (fill_step && fill_needs_read) begin
      fill_addr_q <= fill_addr_q + PoolWidth'(azimuth_size);
    end
  end
  assign fill_step = elevation_q == ElevationFill && fill_q != elevation_size && (!fill_needs_read || pool_read_grant);
  assign fill_done = elevation_q == ElevationFill && fill_q == elevation_size && !fill_pending_q;
  assign elevation_push = grant_q == GrantElevation && elevation_q == ElevationStream &&
      stream_level < LevelWidth'(StreamDepth);
  assign elevation_free = (elevation_q == ElevationStream && elevation_push &&
      drain_q == elevation_last &&
      (second_q || !context_second_valid[elevation_context])) ||
      unpicked_valid;
  assign unpicked_valid = elevation_q == ElevationIdle && elevation_seq_q != fetch_seq_q &&
      context_picked[elevation_context] && !context_first_valid[elevation_context] && !pass_abort;
  assign unpicked_context = elevation_context;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elevation_q <= ElevationIdle;
      elevation_seq_q <= '0;
      second_q <= 1'b0;
      fill_q <= '0;
      fill_pending_q <= 1'b0;
      drain_q <= '0;
    end else if (pass_start) begin
      elevation_q <= ElevationIdle;
      elevation_seq_q <= '0;
      second_q <= 1'b0;
      fill_q <= '0;
      fill_pending_q <= 1'b0;
      drain_q <= '0;
    end else begin
      fill_pending_q <= fill_step && fill_needs_read;
      case (elevation_q)
        ElevationIdle: begin
          if (unpicked_valid) begin
            elevation_seq_q <= elevation_seq_q + 1'b1;
          end else if (elevation_seq_q != fetch_seq_q && context_picked[elevation_context] &&
                       !pass_abort) begin
            elevation_q <= ElevationFill;
            second_q <= 1'b0;
            fill_q <= '0;
          end
        end
        ElevationFill: begin
          if (fill_step) begin
            fill_q <= fill_q + 1'b1;
          end
          if (fill_done) begin
            elevation_q <= pass_abort ? ElevationIdle : ElevationFull;
          end
        end
        ElevationFull: begin
          drain_q <= '0;
          if (grant_q == GrantElevation) begin
            elevation_q <= ElevationStream;
          end else if (pass_abort) begin
            elevation_q <= ElevationIdle;
          end
        end
        default: begin
          if (elevation_push) begin
            drain_q <= drain_q + 1'b1;
            if (drain_q == elevation_last) begin
              if (!second_q && context_second_valid[elevation_context] && !pass_abort) begin
                elevation_q <= ElevationFill;
                second_q <= 1'b1;
                fill_q <= '0;
              end else begin
                elevation_q <= ElevationIdle;
                elevation_seq_q <= elevation_seq_q + 1'b1;
              end
            end
          end
        end
      endcase
    end
  end

  // Write the elevation input, unpopulated rows as zero
  always_ff @(posedge clk) begin
    if (fill_step && !fill_needs_read) begin
      buffer_q[fill_q[LogMaxElevationSize-1:0]] <= '0;
    end
    if (fill_step) begin
      fill_slot_q <= fill_q[LogMaxElevationSize-1:0];
    end
    if (fill_pending_q) begin
      buffer_q[fill_slot_q] <= pool_rdata;
    end
  end

  always_comb begin
    elevation_desc = '0;
    elevation_desc.job = JobElevation;
    elevation_desc.frame = pass_frame;
    elevation_desc.channel = ChannelWidth'(second_q);
    elevation_desc.index = context_index[elevation_context];
    elevation_desc.aux = AuxWidth'(elevation_context);
    elevation_desc.fft_shift = pass_elevation_fft_shift;
    elevation_desc.out_shift = pass_elevation_out_shift;
    elevation_desc.bin_start = '0;
    elevation_desc.bin_count = BinCountWidth'(elevation_size);
  end

  // Free the pool region once its last elevation input is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (pass_start) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + ((azimuth_start && !azimuth_empty) ? region_size : '0) -
          (elevation_free ? region_size : '0);
    end
  end

  assign pool_reserved = reserved_q;

  // Queue the samples for the sequencer
  always_comb begin
    stream_push = 1'b0;
    stream_in   = '0;
    if (fetch_valid_f2) begin
      stream_push = 1'b1;
      stream_in.data = grid_placed_f2 ? channel_rdata[fetch_info_f2.context_id[SlotWidth-1:0]] : '0;
      stream_in.first = fetch_info_f2.first;
      stream_in.last = fetch_info_f2.last;
      stream_in.desc = azimuth_desc;
    end else if (elevation_push) begin
      stream_push = 1'b1;
      stream_in.data = buffer_q[drain_q[LogMaxElevationSize-1:0]];
      stream_in.first = drain_q == '0;
      stream_in.last = drain_q == elevation_last;
      stream_in.desc = elevation_desc;
    end
  end

  mrs_fifo #(
      .Width($bits(stream_entry_t)),
      .Depth(StreamDepth)
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stream_push),
      .in_ready (stream_ready),
      .in_data  (stream_in),
      .out_valid(stream_out_valid),
      .out_ready(ang_seq_ready),
      .out_data (stream_out),
      .level    (stream_level)
  );

  assign ang_seq_valid = stream_out_valid;
  assign ang_seq_data = stream_out.data;
  assign ang_seq_first = stream_out.first;
  assign ang_seq_last = stream_out.last;
  assign ang_seq_desc = stream_out.desc;

  assign stream_idle = grant_q == GrantNone && !stream_out_valid;
  assign issue_idle = stream_idle && elevation_q != ElevationFill && elevation_q != ElevationStream;

endmodule
