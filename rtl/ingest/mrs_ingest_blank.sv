// Ingest blanking look-ahead

module mrs_ingest_blank #(
    parameter int unsigned NumLanes = mrs_pkg::NumLanes
) (
    input logic clk,
    input logic rst_n,
    input logic [NumLanes-1:0][1:0][mrs_pkg::SampleWidth:0] lanes_blank_diff,
    input logic front_lanes_write_start,
    input logic front_lanes_sample_first,
    input logic front_lanes_sample_last,
    input mrs_pkg::size_code_t front_lanes_log_size,
    input logic front_blank_half,
    input logic [mrs_pkg::ChirpSlotWidth-1:0] front_blank_slot,
    input logic [mrs_pkg::LogMaxFftSize-1:0] front_blank_index,
    input logic [4:0] front_blank_lane_count,
    input logic [mrs_pkg::FrameIdWidth-1:0] front_blank_frame,
    input logic front_blank_window_enable,
    input logic front_blank_window_bank,
    input logic front_blank_enable,
    input logic [15:0] front_blank_threshold,
    output logic ing_host_window_valid,
    output logic ing_host_window_bank,
    output logic [10:0] ing_host_window_index,
    output logic blank_lanes_start,
    output logic blank_lanes_flush,
    output logic blank_lanes_half,
    output logic [mrs_pkg::ChirpSlotWidth-1:0] blank_lanes_slot,
    output logic [mrs_pkg::LogMaxFftSize-1:0] blank_lanes_index,
    output mrs_pkg::size_code_t blank_lanes_log_size,
    output logic [4:0] blank_lanes_lane_count,
    output logic [mrs_pkg::FrameIdWidth-1:0] blank_lanes_frame,
    output logic blank_lanes_window_enable,
    output logic [NumLanes-1:0][1:0][mrs_pkg::SampleWidth:0] blank_lanes_value,
    output logic [NumLanes-1:0][2:0] blank_lanes_level
);

  import mrs_pkg::SampleWidth;
  import mrs_pkg::ChirpSlotWidth;
  import mrs_pkg::LogMaxFftSize;
  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::size_code_t;

  localparam int unsigned NumParts = 2;
  localparam int unsigned DiffWidth = SampleWidth + 1;
  localparam int unsigned CompareWidth = DiffWidth + 1;
  localparam int unsigned IndexWidth = LogMaxFftSize;
  localparam int unsigned SizeWidth = LogMaxFftSize + 1;
  localparam int unsigned WindowIndexWidth = 11;
  localparam int unsigned LaneCountWidth = 5;
  localparam int unsigned ThresholdWidth = 16;
  localparam int unsigned LevelWidth = 3;
  localparam int unsigned Lookahead = 3;
  localparam int unsigned RingDepth = 4;
  localparam int unsigned RingIndexWidth = 2;
  localparam int unsigned FlushCountWidth = 2;
  localparam int unsigned WaitWidth = 3;

  // Start flush passes 8 cycles apart, the time the lane engine needs for 16
  // lanes
  localparam logic [WaitWidth-1:0] PassWait = WaitWidth'(mrs_pkg::MinValidSpacing - 1);

  // Levels: 0 passes the sample, 1 to 3 shift it right by that many bits,
  // 4 zeroes a burst sample
  localparam logic [LevelWidth-1:0] LevelBurst = LevelWidth'(Lookahead + 1);

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [CompareWidth-1:0] compare_t;

  // Fields that travel with one pass of the lane engine
  typedef struct packed {
    logic half;
    logic [ChirpSlotWidth-1:0] slot;
    logic [IndexWidth-1:0] index;
    size_code_t log_size;
    logic [LaneCountWidth-1:0] lane_count;
    logic [FrameIdWidth-1:0] frame;
    logic window_enable;
    logic window_bank;
  } pass_t;

  // Detection stage
  logic take_s1;
  logic first_s1;
  logic last_s1;
  logic enable_s1;
  logic [ThresholdWidth-1:0] threshold_s1;
  pass_t pass_s1;
  logic take_s2;
  logic first_s2;
  logic last_s2;
  logic emit_s2;
  logic [Lookahead:1] behind_s2;
  logic [RingIndexWidth-1:0] write_slot_s2;
  logic [WindowIndexWidth-1:0] window_index_s2;
  logic [NumLanes-1:0] burst_s2;
  pass_t pass_s2;

  // Look-ahead ring, sample n of a chirp in slot n mod 4
  diff_t ring_value_q[NumLanes][RingDepth][NumParts];
  logic [LevelWidth-1:0] ring_level_q[NumLanes][RingDepth];
  logic [RingIndexWidth-1:0] read_slot_q;
  logic [RingDepth-1:0] ring_written_q;
  logic read_written;

  // Flush of the last three samples of a chirp
  logic [FlushCountWidth-1:0] flush_left_q;
  logic [WaitWidth-1:0] flush_wait_q;
  pass_t flush_pass_q;

  logic normal_start;
  logic flush_start;
  pass_t start_pass;

  // Take the valid and its context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_s1 <= 1'b0;
      take_s2 <= 1'b0;
    end else begin
      take_s1 <= front_lanes_write_start;
      take_s2 <= take_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (front_lanes_write_start) begin
      first_s1 <= front_lanes_sample_first;
      last_s1 <= front_lanes_sample_last;
      enable_s1 <= front_blank_enable;
      threshold_s1 <= front_blank_threshold;
      pass_s1 <= '{
          half: front_blank_half,
          slot: front_blank_slot,
          index: front_blank_index,
          log_size: front_lanes_log_size,
          lane_count: front_blank_lane_count,
          frame: front_blank_frame,
          window_enable: front_blank_window_enable,
          window_bank: front_blank_window_bank
      };
    end
  end

  // Find the burst samples, strictly above the threshold
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_detect
    logic [NumParts-1:0] over;

    always_comb begin
      for (int unsigned part = 0; part < NumParts; part++) begin
        compare_t value;
        compare_t high;
        compare_t low;
        value = compare_t'(signed'(lanes_blank_diff[lane][part]));
        high = compare_t'({1'b0, threshold_s1});
        low = -high;
        over[part] = (value > high) || (value < low);
      end
    end

    always_ff @(posedge clk) begin
      if (take_s1) begin
        burst_s2[lane] <= enable_s1 && (over != '0);
      end
    end
  end

  // Name the sample that leaves the look-ahead and its window coefficient
  always_ff @(posedge clk) begin
    if (take_s1) begin
      logic [SizeWidth-1:0] size;
      logic [SizeWidth-1:0] index;
      size  = SizeWidth'(1) << pass_s1.log_size;
      index = SizeWidth'(pass_s1.index);
      first_s2 <= first_s1;
      last_s2  <= last_s1;
      emit_s2  <= (index >= SizeWidth'(Lookahead));
      for (int unsigned behind = 1; behind <= Lookahead; behind++) begin
        behind_s2[behind] <= (index >= SizeWidth'(behind));
      end
      write_slot_s2 <= RingIndexWidth'(pass_s1.index);
      if (index <= (size >> 1) + SizeWidth'(Lookahead - 1)) begin
        window_index_s2 <= WindowIndexWidth'(index - SizeWidth'(Lookahead));
      end else begin
        window_index_s2 <= WindowIndexWidth'(size + SizeWidth'(Lookahead - 1) - index);
      end
      pass_s2 <= pass_s1;
      pass_s2.index <= pass_s1.index - IndexWidth'(Lookahead);
    end
  end

  // Mark the ring slots written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_written_q <= '0;
    end else if (take_s2) begin
      ring_written_q[write_slot_s2] <= 1'b1;
    end
  end

  // Read 0 from a slot never written. The gate keeps the ring outputs known
  // after reset without a reset on every ring flop, and the lane engine reads
  // only slots that hold a sample.
  assign read_written = ring_written_q[read_slot_q];

  // Write the new sample and raise the levels of the three before it
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_ring
    logic [LevelWidth-1:0] carry;
    logic [RingIndexWidth-1:0] previous;

    assign previous = write_slot_s2 - 1'b1;

    // Carry the ramp after a burst into the new sample, never across chirps
    always_comb begin
      carry = '0;
      if (!first_s2 && ring_level_q[lane][previous] != '0) begin
        carry = ring_level_q[lane][previous] - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (take_s2) begin
        for (int unsigned part = 0; part < NumParts; part++) begin
          ring_value_q[lane][write_slot_s2][part] <= lanes_blank_diff[lane][part];
        end
        ring_level_q[lane][write_slot_s2] <= burst_s2[lane] ? LevelBurst : carry;
        for (int unsigned behind = 1; behind <= Lookahead; behind++) begin
          logic [RingIndexWidth-1:0] slot;
          logic [LevelWidth-1:0] ramp;
          slot = write_slot_s2 - RingIndexWidth'(behind);
          ramp = LevelBurst - LevelWidth'(behind);
          if (burst_s2[lane] && behind_s2[behind] && ring_level_q[lane][slot] < ramp) begin
            ring_level_q[lane][slot] <= ramp;
          end
        end
      end
    end

    // Hand the slot of the pass to the lane engine
    for (genvar part = 0; part < NumParts; part++) begin : g_part
      assign blank_lanes_value[lane][part] = read_written ?
          ring_value_q[lane][read_slot_q][part] : '0;
    end
    assign blank_lanes_level[lane] = read_written ? ring_level_q[lane][read_slot_q] : '0;
  end

  // Start a pass for the sample three valids back, or for the flush
  assign normal_start = take_s2 && emit_s2;
  assign flush_start  = (flush_left_q != '0) && (flush_wait_q == '0);
  assign start_pass   = flush_start ? flush_pass_q : pass_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot_q <= '0;
    end else if (normal_start || flush_start) begin
      read_slot_q <= RingIndexWidth'(start_pass.index);
    end
  end

  // Flush the last three samples of a written chirp at the pass spacing, so
  // each ring slot is read before the next chirp overwrites it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_left_q <= '0;
      flush_wait_q <= '0;
    end else if (take_s2 && last_s2) begin
      flush_left_q <= FlushCountWidth'(Lookahead);
      flush_wait_q <= PassWait;
    end else if (flush_start) begin
      flush_left_q <= flush_left_q - 1'b1;
      flush_wait_q <= PassWait;
    end else if (flush_wait_q != '0) begin
      flush_wait_q <= flush_wait_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_s2 && last_s2) begin
      flush_pass_q <= pass_s2;
      flush_pass_q.index <= pass_s2.index + 1'b1;
    end else if (flush_start) begin
      flush_pass_q.index <= flush_pass_q.index + 1'b1;
    end
  end

  // Request the coefficient of the sample that the pass writes
  assign ing_host_window_valid = normal_start || flush_start;
  assign ing_host_window_bank = start_pass.window_bank;
  assign ing_host_window_index = flush_start ? WindowIndexWidth'(flush_left_q - 1'b1) :
      window_index_s2;

  assign blank_lanes_start = normal_start || flush_start;
  assign blank_lanes_flush = flush_start;
  assign blank_lanes_half = start_pass.half;
  assign blank_lanes_slot = start_pass.slot;
  assign blank_lanes_index = start_pass.index;
  assign blank_lanes_log_size = start_pass.log_size;
  assign blank_lanes_lane_count = start_pass.lane_count;
  assign blank_lanes_frame = start_pass.frame;
  assign blank_lanes_window_enable = start_pass.window_enable;

endmodule
