// FFT protocol checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_fft_chk
  import mrs_pkg::*;
#(
    parameter int unsigned Latency = FftLatency,
    parameter int unsigned FifoEntries = DescFifoEntries,
    parameter int unsigned LogMaxSize = LogMaxFftSize
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 ro_fft_advance,
    // Only the framing fields of the tags are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input fft_tag_t                             seq_fft_tag,
    input fft_tag_t                             fft_ro_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                 desc_push,
    input logic                                 desc_in_ready,
    input logic                                 desc_pop,
    input logic                                 desc_out_valid,
    input logic     [$clog2(FifoEntries+1)-1:0] desc_level
);

  // Count the first clock edges
  bit [1:0] edge_count = 2'd0;
  logic checks_off;
  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end
  assign checks_off = edge_count != 2'd2;

  localparam int unsigned CountWidth = LogMaxSize + 1;
  localparam int unsigned PtrWidth = $clog2(FifoEntries);
  localparam int unsigned LevelWidth = $clog2(FifoEntries + 1);
  localparam int unsigned TimeWidth = 32;
  localparam logic [PtrWidth-1:0] PtrLast = PtrWidth'(FifoEntries - 1);
  localparam size_code_t SizeMin = SizeCodeWidth'(LogMinFftSize);
  localparam size_code_t SizeMax = SizeCodeWidth'(LogMaxSize);

  logic checking_q;
  logic in_take;
  logic in_busy_q;
  size_code_t in_size_q;
  fft_schedule_t in_schedule_q;
  logic [CountWidth-1:0] in_count_q;
  logic [CountWidth-1:0] in_position;
  logic [CountWidth-1:0] in_final;

  logic out_take;
  logic out_busy_q;
  size_code_t out_size_q;
  logic [CountWidth-1:0] out_count_q;
  logic [CountWidth-1:0] out_position;
  logic [CountWidth-1:0] out_final;

  logic [TimeWidth-1:0] time_q;
  size_code_t flight_size[FifoEntries];
  logic [TimeWidth-1:0] flight_time[FifoEntries];
  logic [PtrWidth-1:0] flight_write_q;
  logic [PtrWidth-1:0] flight_read_q;
  logic [LevelWidth-1:0] flight_level_q;
  logic in_after_last_q;
  logic flight_push;
  logic flight_pop;
  logic [TimeWidth-1:0] head_age;

  // Check from the first edge after reset, without disable iff on the asynchronous reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Follow the input transform
  assign in_take = ro_fft_advance && seq_fft_tag.valid;
  assign in_position = seq_fft_tag.first ? '0 : in_count_q;
  assign in_final = (CountWidth'(1) << seq_fft_tag.size) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_busy_q <= 1'b0;
      in_count_q <= '0;
      in_size_q <= '0;
      in_schedule_q <= '0;
    end else if (in_take) begin
      in_busy_q <= !seq_fft_tag.last;
      in_count_q <= in_position + 1'b1;
      in_size_q <= seq_fft_tag.size;
      in_schedule_q <= seq_fft_tag.schedule;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_after_last_q <= 1'b0;
    end else if (ro_fft_advance) begin
      in_after_last_q <= in_take && seq_fft_tag.last;
    end
  end

  // Check the input protocol
  a_in_size :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && in_take && seq_fft_tag.first |->
      seq_fft_tag.size >= SizeMin && seq_fft_tag.size <= SizeMax)
  else $error("mrs_fft_chk: size code %0d out of range", seq_fft_tag.size);

  a_in_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && ro_fft_advance && in_busy_q |-> seq_fft_tag.valid && !seq_fft_tag.first)
  else $error("mrs_fft_chk: input transform interrupted after %0d samples", in_count_q);

  a_in_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && in_take && !in_busy_q |-> seq_fft_tag.first)
  else $error("mrs_fft_chk: input sample outside a transform");

  a_in_constant :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && in_take && in_busy_q |-> seq_fft_tag.size == in_size_q &&
      seq_fft_tag.schedule == in_schedule_q)
  else $error("mrs_fft_chk: size or schedule changed inside a transform");

  a_in_last :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && in_take |-> seq_fft_tag.last == (in_position == in_final))
  else $error("mrs_fft_chk: input last at position %0d", in_position);

  // Check the descriptor FIFO
  a_desc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && desc_push |-> desc_in_ready)
  else $error("mrs_fft_chk: descriptor FIFO overflow");

  a_desc_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && desc_pop |-> desc_out_valid)
  else $error("mrs_fft_chk: descriptor FIFO underflow");

  // The FIFO pushes one advance after a first input and pops one before a first output
  a_desc_level :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q |->
      desc_level <= flight_level_q && desc_level + LevelWidth'(2) >= flight_level_q)
  else $error("mrs_fft_chk: %0d descriptors for %0d transforms", desc_level, flight_level_q);

  // Follow the output transform
  assign out_take = ro_fft_advance && fft_ro_tag.valid;
  assign out_position = fft_ro_tag.first ? '0 : out_count_q;
  assign out_final = (CountWidth'(1) << fft_ro_tag.size) - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy_q  <= 1'b0;
      out_count_q <= '0;
      out_size_q  <= '0;
    end else if (out_take) begin
      out_busy_q  <= !fft_ro_tag.last;
      out_count_q <= out_position + 1'b1;
      out_size_q  <= fft_ro_tag.size;
    end
  end

  // Check the output protocol
  a_out_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && ro_fft_advance && out_busy_q |-> fft_ro_tag.valid && !fft_ro_tag.first)
  else $error("mrs_fft_chk: output transform interrupted after %0d samples", out_count_q);

  a_out_starts_first :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && out_take && !out_busy_q |-> fft_ro_tag.first)
  else $error("mrs_fft_chk: output sample outside a transform");

  a_out_constant :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && out_take && out_busy_q |-> fft_ro_tag.size == out_size_q)
  else $error("mrs_fft_chk: output size changed inside a transform");

  a_out_last :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && out_take |-> fft_ro_tag.last == (out_position == out_final))
  else $error("mrs_fft_chk: output last at position %0d", out_position);

  // Keep the size and start time of every transform in flight
  assign flight_push = in_take && seq_fft_tag.first;
  assign flight_pop  = out_take && fft_ro_tag.first;
  assign head_age    = time_q - flight_time[flight_read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
      flight_write_q <= '0;
      flight_read_q <= '0;
      flight_level_q <= '0;
    end else begin
      if (ro_fft_advance) begin
        time_q <= time_q + 1'b1;
      end
      if (flight_push) begin
        flight_write_q <= (flight_write_q == PtrLast) ? '0 : flight_write_q + 1'b1;
      end
      if (flight_pop) begin
        flight_read_q <= (flight_read_q == PtrLast) ? '0 : flight_read_q + 1'b1;
      end
      if (flight_push != flight_pop) begin
        flight_level_q <= flight_push ? flight_level_q + 1'b1 : flight_level_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flight_push) begin
      flight_size[flight_write_q] <= seq_fft_tag.size;
      flight_time[flight_write_q] <= time_q;
    end
  end

  // Check that each transform leaves whole, in order, after exactly Latency
  a_out_entered :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && flight_pop |-> flight_level_q != '0)
  else $error("mrs_fft_chk: output transform that never entered");

  a_out_order_latency :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && flight_pop |->
      fft_ro_tag.size == flight_size[flight_read_q] && head_age == Latency)
  else
    $error(
        "mrs_fft_chk: output size %0d after %0d cycles, expected size %0d after %0d",
        fft_ro_tag.size,
        head_age,
        flight_size[flight_read_q],
        Latency
    );

  a_in_flight_age :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && flight_level_q != '0 |-> head_age <= Latency)
  else $error("mrs_fft_chk: transform still inside after %0d cycles", head_age);

  a_in_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && flight_push |-> flight_level_q != LevelWidth'(FifoEntries) || flight_pop)
  else $error("mrs_fft_chk: more than %0d transforms in flight", FifoEntries);

  // Cover back-to-back transforms and a full pipe of small ones
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && in_take && seq_fft_tag.first && in_after_last_q);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && flight_level_q > LevelWidth'(Latency / 16));

  // Cover the corner cases of the test plan
  c_overflow_full_size :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && out_take && fft_ro_tag.last && fft_ro_tag.overflow && fft_ro_tag.size == SizeMax);

  c_change_at_end :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      checking_q && in_take && seq_fft_tag.first && in_after_last_q &&
      (seq_fft_tag.size != in_size_q || seq_fft_tag.schedule != in_schedule_q));

  c_hold_mid_transform :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) checking_q && !ro_fft_advance && in_busy_q);

endmodule
