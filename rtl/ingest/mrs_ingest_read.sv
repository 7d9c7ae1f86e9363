// Chirp-buffer read port

module mrs_ingest_read (
    input logic clk,
    input logic rst_n,
    input logic seq_ing_read_valid,
    input logic seq_ing_read_half,
    input logic [mrs_pkg::ChirpSlotWidth-1:0] seq_ing_read_slot,
    output logic ing_seq_read_ready,
    output logic ing_seq_data_valid,
    output mrs_pkg::sample_t ing_seq_data,
    output logic ing_seq_data_last,
    input logic seq_ing_data_ready,
    input mrs_pkg::size_code_t [1:0] jobs_read_log_size,
    output logic read_buffer_request,
    output logic read_buffer_half,
    output logic [2:0] read_buffer_bank,
    output logic [10:0] read_buffer_row,
    output logic [1:0] read_buffer_tag,
    output logic read_buffer_first,
    input logic buffer_read_grant,
    input logic buffer_read_valid,
    input logic [1:0][mrs_pkg::EccWordWidth-1:0] buffer_read_code,
    input logic [1:0] buffer_read_tag,
    output logic read_jobs_done,
    output logic read_jobs_done_half,
    output logic [1:0] read_events_single,
    output logic [1:0] read_events_double,
    output logic read_events_half
);

  import mrs_pkg::ChirpSlotWidth;
  import mrs_pkg::EccDataWidth;
  import mrs_pkg::size_code_t;
  import mrs_pkg::sample_t;

  localparam int unsigned PairLanes = 2;
  localparam int unsigned BankWidth = 3;
  localparam int unsigned RowWidth = 11;
  localparam int unsigned PairWidth = 11;
  localparam int unsigned MinLogSize = 3;
  localparam int unsigned TagLast = 0;
  localparam int unsigned TagHalf = 1;

  // Pairs held ahead of the consumer
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned LevelWidth = $clog2(FifoDepth + 1);
  localparam int unsigned FlightWidth = LevelWidth;

  typedef struct packed {
    logic half;
    logic last;
    sample_t [PairLanes-1:0] sample;
  } pair_t;

  // Fetch side
  logic fetch_busy_q;
  logic fetch_half_q;
  logic [BankWidth-1:0] fetch_bank_q;
  logic [RowWidth-1:0] fetch_row_q;
  logic [PairWidth-1:0] fetch_pair_q;
  logic [PairWidth-1:0] fetch_pair_last_q;
  logic [FlightWidth-1:0] flight_q;
  logic request_accept;
  logic fetch_last;
  size_code_t request_log_size;

  // Decode and prefetch FIFO
  logic decode_valid_s4;
  pair_t decode_pair_s4;
  logic [PairLanes-1:0] single_s3;
  logic [PairLanes-1:0] double_s3;
  logic [PairLanes-1:0][EccDataWidth-1:0] data_s3;
  logic [PairLanes-1:0] single_s4;
  logic [PairLanes-1:0] double_s4;
  // The credit count keeps the FIFO from filling, the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic fifo_out_valid;
  logic fifo_pop;
  pair_t fifo_head;
  logic [LevelWidth-1:0] fifo_level;

  // Output side
  logic phase_q;
  logic take;

  // Accept a request once every pair of the previous slot is fetched
  assign ing_seq_read_ready = !fetch_busy_q;
  assign request_accept = seq_ing_read_valid && !fetch_busy_q;
  assign request_log_size = jobs_read_log_size[seq_ing_read_half];

  // Ask for the next pair while the FIFO has room for it
  assign read_buffer_request = fetch_busy_q &&
      ((FlightWidth + 1)'(flight_q) + (FlightWidth + 1)'(fifo_level) < (FlightWidth + 1)'(FifoDepth));
  assign read_buffer_half = fetch_half_q;
  assign read_buffer_bank = fetch_bank_q;
  assign read_buffer_row = fetch_row_q;
  assign fetch_last = (fetch_pair_q == fetch_pair_last_q);
  assign read_buffer_tag[TagLast] = fetch_last;
  assign read_buffer_tag[TagHalf] = fetch_half_q;
  assign read_buffer_first = (fetch_pair_q == '0);

  // Step through the slot, two samples in two banks per pair
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy_q <= 1'b0;
    end else if (request_accept) begin
      fetch_busy_q <= 1'b1;
    end else if (buffer_read_grant && fetch_last) begin
      fetch_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (request_accept) begin
      fetch_half_q <= seq_ing_read_half;
      fetch_bank_q <= BankWidth'(seq_ing_read_slot);
      fetch_row_q <= seq_ing_read_slot << (request_log_size - size_code_t'(MinLogSize));
      fetch_pair_q <= '0;
      fetch_pair_last_q <= PairWidth'((1 << (request_log_size - 1'b1)) - 1);
    end else if (buffer_read_grant) begin
      fetch_bank_q <= fetch_bank_q + BankWidth'(PairLanes);
      fetch_pair_q <= fetch_pair_q + 1'b1;
      if (fetch_pair_q[1:0] == 2'b11) begin
        fetch_row_q <= fetch_row_q + 1'b1;
      end
    end
  end

  // Count pairs granted and not yet in the FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (buffer_read_grant != decode_valid_s4) begin
      flight_q <= buffer_read_grant ? flight_q + 1'b1 : flight_q - 1'b1;
    end
  end

  // Correct single errors and flag double errors
  for (genvar lane = 0; lane < PairLanes; lane++) begin : g_decode
    mrs_secded_dec u_decode (
        .in_code   (buffer_read_code[lane]),
        .out_data  (data_s3[lane]),
        .out_single(single_s3[lane]),
        .out_double(double_s3[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_valid_s4 <= 1'b0;
    end else begin
      decode_valid_s4 <= buffer_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_read_valid) begin
      decode_pair_s4.half <= buffer_read_tag[TagHalf];
      decode_pair_s4.last <= buffer_read_tag[TagLast];
      decode_pair_s4.sample <= data_s3;
      single_s4 <= single_s3;
      double_s4 <= double_s3;
    end
  end

  assign read_events_single = decode_valid_s4 ? 2'(single_s4[0]) + 2'(single_s4[1]) : '0;
  assign read_events_double = decode_valid_s4 ? 2'(double_s4[0]) + 2'(double_s4[1]) : '0;
  assign read_events_half   = decode_pair_s4.half;

  mrs_fifo #(
      .Width($bits(pair_t)),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decode_valid_s4),
      .in_ready (fifo_in_ready),
      .in_data  (decode_pair_s4),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_head),
      .level    (fifo_level)
  );

  // Start a slot as soon as its first pair is at the head. The bank arbiter
  // grants a slot's first pair ahead of the other port and never lets a port
  // wait two cycles in a row, so each later pair arrives by the time it is
  // needed and no bubble enters the transform.
  assign ing_seq_data_valid = fifo_out_valid;
  assign ing_seq_data = fifo_head.sample[phase_q];
  assign ing_seq_data_last = fifo_head.last && phase_q;
  assign take = ing_seq_data_valid && seq_ing_data_ready;
  assign fifo_pop = take && phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else if (take) begin
      phase_q <= !phase_q;
    end
  end

  // Report the end of every slot
  assign read_jobs_done = take && ing_seq_data_last;
  assign read_jobs_done_half = fifo_head.half;

endmodule
