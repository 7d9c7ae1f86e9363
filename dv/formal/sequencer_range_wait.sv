// Range wait proof harness

module mrs_sequencer_range_wait_fv (
    input logic                                                 clk,
    input logic                                                 engine_port,
    input logic                                                 jobs_input_valid,
    input mrs_pkg::xform_desc_t                                 jobs_input_desc,
    input mrs_pkg::size_code_t                                  jobs_input_size,
    input mrs_pkg::fft_schedule_t                               jobs_input_schedule,
    input logic                                                 jobs_input_half,
    input logic                   [mrs_pkg::ChirpSlotWidth-1:0] jobs_input_slot,
    input logic                   [ mrs_pkg::NumFrameSlots-1:0] frames_input_aborted,
    input mrs_pkg::frame_desc_t   [ mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input logic                                                 ro_fft_advance,
    input mrs_pkg::size_code_t    [                        1:0] jobs_read_log_size,
    input logic                   [                        1:0] post_valid,
    input mrs_pkg::sample_t       [                        1:0] post_data,
    input logic                   [                        1:0] post_first,
    input logic                   [                        1:0] post_last,
    input mrs_pkg::xform_desc_t   [                        1:0] post_desc,
    input logic                                                 other_request,
    input logic                                                 other_first,
    input logic                                                 other_half,
    input logic                   [                        2:0] other_bank,
    input logic                   [                       10:0] other_row
);

  import mrs_pkg::*;

  // Small largest transform, also set in the checker bind below
  localparam int unsigned MaxSize = 16;
  localparam int unsigned LogMaxSize = $clog2(MaxSize);
  localparam int unsigned MinLogSize = 3;
  localparam int unsigned CountWidth = LogMaxSize + 1;
  localparam int unsigned NumStreams = 2;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned TagWidth = 2;

  // Hold reset for the first cycle only
  bit   boot_q = 1'b0;
  logic rst_n;
  always @(posedge clk) begin
    boot_q <= 1'b1;
  end
  assign rst_n = boot_q;

  // Pick the buffer port of the engine during reset and keep it
  logic port_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_q <= engine_port;
    end
  end

  logic [NumStreams-1:0] post_ready;
  logic read_valid;
  logic read_half;
  logic [ChirpSlotWidth-1:0] read_slot;
  logic read_ready;
  logic data_valid;
  sample_t data;
  logic data_last;
  logic data_ready;
  logic own_request;
  logic own_first;
  logic own_half;
  logic [2:0] own_bank;
  logic [10:0] own_row;
  logic [TagWidth-1:0] own_tag;
  logic [NumPorts-1:0] buffer_request;
  logic [NumPorts-1:0] buffer_half;
  logic [NumPorts-1:0][2:0] buffer_bank;
  logic [NumPorts-1:0][10:0] buffer_row;
  logic [NumPorts-1:0][TagWidth-1:0] buffer_tag;
  logic [NumPorts-1:0] buffer_grant;
  logic [NumPorts-1:0] buffer_valid;
  logic [NumPorts-1:0][1:0][EccWordWidth-1:0] buffer_code;
  logic [NumPorts-1:0][TagWidth-1:0] buffer_read_tag;

  // Keep the chirp size of both halves within the small largest transform
  for (genvar half = 0; half < 2; half++) begin : g_half
    logic size_legal;

    assign size_legal = jobs_read_log_size[half] >= size_code_t'(MinLogSize) &&
        jobs_read_log_size[half] <= size_code_t'(LogMaxSize);

    always_comb begin
      assume (size_legal);
    end
  end

  // Track every post-processing transform of both streams
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    logic taken;
    logic busy_q;
    logic [CountWidth-1:0] count_q;
    logic gapless;
    logic bounded;

    assign taken = post_valid[stream] && post_ready[stream];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q  <= 1'b0;
        count_q <= '0;
      end else if (taken) begin
        busy_q  <= !post_last[stream];
        count_q <= post_last[stream] ? '0 : count_q + 1'b1;
      end
    end

    // Keep a started transform gapless and within the largest size
    assign gapless = !rst_n || !busy_q || post_valid[stream];
    assign bounded = !post_valid[stream] || count_q != CountWidth'(MaxSize - 1) ||
        post_last[stream];

    always_comb begin
      assume (gapless);
      assume (bounded);
    end
  end

  // Describe a taken job in the next cycle, as the job queue does
  logic input_ready;
  logic describe_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      describe_q <= 1'b0;
    end else begin
      describe_q <= jobs_input_valid && input_ready;
    end
  end

  mrs_sequencer_input u_input (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .jobs_input_valid          (jobs_input_valid),
      .input_jobs_ready          (input_ready),
      .jobs_input_describe       (describe_q),
      .input_jobs_idle           (),
      .jobs_input_desc           (jobs_input_desc),
      .jobs_input_size           (jobs_input_size),
      .jobs_input_schedule       (jobs_input_schedule),
      .jobs_input_half           (jobs_input_half),
      .jobs_input_slot           (jobs_input_slot),
      .frames_input_aborted      (frames_input_aborted),
      .seq_frames                (seq_frames),
      .dr_seq_valid              (post_valid[0]),
      .dr_seq_ready              (post_ready[0]),
      .dr_seq_data               (post_data[0]),
      .dr_seq_first              (post_first[0]),
      .dr_seq_last               (post_last[0]),
      .dr_seq_desc               (post_desc[0]),
      .ang_seq_valid             (post_valid[1]),
      .ang_seq_ready             (post_ready[1]),
      .ang_seq_data              (post_data[1]),
      .ang_seq_first             (post_first[1]),
      .ang_seq_last              (post_last[1]),
      .ang_seq_desc              (post_desc[1]),
      .seq_ing_read_valid        (read_valid),
      .seq_ing_read_half         (read_half),
      .seq_ing_read_slot         (read_slot),
      .ing_seq_read_ready        (read_ready),
      .ing_seq_data_valid        (data_valid),
      .ing_seq_data              (data),
      .ing_seq_data_last         (data_last),
      .seq_ing_data_ready        (data_ready),
      .ro_fft_advance            (ro_fft_advance),
      .seq_fft_data              (),
      .seq_fft_tag               (),
      .seq_fft_desc              (),
      .input_frames_discard      (),
      .input_frames_discard_frame(),
      .input_frames_issue        (),
      .input_frames_issue_frame  (),
      .input_host_busy           ()
  );

  mrs_ingest_read u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_ing_read_valid (read_valid),
      .seq_ing_read_half  (read_half),
      .seq_ing_read_slot  (read_slot),
      .ing_seq_read_ready (read_ready),
      .ing_seq_data_valid (data_valid),
      .ing_seq_data       (data),
      .ing_seq_data_last  (data_last),
      .seq_ing_data_ready (data_ready),
      .jobs_read_log_size (jobs_read_log_size),
      .read_buffer_request(own_request),
      .read_buffer_first  (own_first),
      .read_buffer_half   (own_half),
      .read_buffer_bank   (own_bank),
      .read_buffer_row    (own_row),
      .read_buffer_tag    (own_tag),
      .buffer_read_grant  (buffer_grant[port_q]),
      .buffer_read_valid  (buffer_valid[port_q]),
      .buffer_read_code   (buffer_code[port_q]),
      .buffer_read_tag    (buffer_read_tag[port_q]),
      .read_jobs_done     (),
      .read_jobs_done_half(),
      .read_events_single (),
      .read_events_double (),
      .read_events_half   ()
  );

  // Let the other port ask for any bank in any cycle
  // Let the other port ask for a slot's first pair only after the pairs of
  // its last slot, at least four at the smallest size, so it cannot win
  // every bank conflict, as a real read port cannot
  localparam int unsigned MinPairs = (1 << MinLogSize) / 2;
  logic [NumPorts-1:0] buffer_first;
  logic [2:0] other_pairs_q;
  logic other_granted;
  logic other_first_legal;

  assign other_granted = buffer_grant[!port_q];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_pairs_q <= 3'(MinPairs);
    end else if (other_granted && other_first) begin
      other_pairs_q <= 3'd1;
    end else if (other_granted && other_pairs_q < 3'(MinPairs)) begin
      other_pairs_q <= other_pairs_q + 3'd1;
    end
  end
  assign other_first_legal = !other_first || other_pairs_q >= 3'(MinPairs);

  always_comb begin
    assume (other_first_legal);
  end

  assign buffer_first = port_q ? {own_first, other_first} : {other_first, own_first};
  assign buffer_request = port_q ? {own_request, other_request} : {other_request, own_request};
  assign buffer_half = port_q ? {own_half, other_half} : {other_half, own_half};
  assign buffer_bank = port_q ? {own_bank, other_bank} : {other_bank, own_bank};
  assign buffer_row = port_q ? {own_row, other_row} : {other_row, own_row};
  assign buffer_tag = port_q ? {own_tag, TagWidth'(0)} : {TagWidth'(0), own_tag};

  // Share the banks between both ports, with no chirp being written
  mrs_ingest_buffer #(
      .TagWidth(TagWidth)
  ) u_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .lanes_buffer_write (1'b0),
      .lanes_buffer_half  (1'b0),
      .lanes_buffer_second(1'b0),
      .lanes_buffer_bank  ('0),
      .lanes_buffer_row   ('0),
      .lanes_buffer_code  ('0),
      .host_ing_inject    ('0),
      .read_buffer_request(buffer_request),
      .read_buffer_first  (buffer_first),
      .read_buffer_half   (buffer_half),
      .read_buffer_bank   (buffer_bank),
      .read_buffer_row    (buffer_row),
      .read_buffer_tag    (buffer_tag),
      .buffer_read_grant  (buffer_grant),
      .buffer_read_valid  (buffer_valid),
      .buffer_read_code   (buffer_code),
      .buffer_read_tag    (buffer_read_tag)
  );

  // Reach a wait of a whole largest transform. Run the file in cover mode to
  // see it.
  logic long_wait;

  assign long_wait = u_input.u_range_chk.range_wait_q >= MaxSize;

  always_comb begin
    cover (long_wait);
  end

endmodule

// Check the range wait of the engine, at the harness size
bind mrs_sequencer_input mrs_sequencer_range_chk #(
    .MaxSize(16)
) u_range_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ro_fft_advance(ro_fft_advance),
    .range_next    (next_valid_q),
    .active_valid  (active_valid_q),
    .active_first  (active_first_q),
    .data_take     (data_take)
);
