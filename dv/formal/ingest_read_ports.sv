// Chirp-buffer read ports of the proof harnesses

module mrs_ingest_read_ports_fv
  import mrs_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    write_valid,
    input  logic                                    write_half,
    input  size_code_t [1:0]                        read_log_size,
    input  logic       [1:0]                        read_valid,
    input  logic       [1:0]                        read_half,
    input  logic       [1:0][ChirpSlotWidth-1:0]    read_slot,
    output logic       [1:0]                        read_ready,
    output logic       [1:0]                        data_valid,
    output sample_t    [1:0]                        data,
    output logic       [1:0]                        data_last,
    input  logic       [1:0]                        data_ready,
    output logic       [1:0]                        done,
    output logic       [1:0]                        done_half,
    output logic       [1:0]                        buffer_request,
    output logic       [1:0]                        buffer_half,
    output logic       [1:0]                        buffer_grant,
    output logic       [1:0]                        buffer_valid,
    output logic       [1:0][1:0]                   buffer_read_tag
);

  localparam int unsigned NumPorts = 2;
  localparam int unsigned TagWidth = 2;
  localparam int unsigned PairQueueDepth = 8;

  logic [NumPorts-1:0] buffer_first;
  logic [NumPorts-1:0][2:0] buffer_bank;
  logic [NumPorts-1:0][10:0] buffer_row;
  logic [NumPorts-1:0][TagWidth-1:0] buffer_tag;
  logic [NumPorts-1:0][1:0][EccWordWidth-1:0] buffer_code;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    mrs_ingest_read u_read (
        .clk                (clk),
        .rst_n              (rst_n),
        .seq_ing_read_valid (read_valid[port]),
        .seq_ing_read_half  (read_half[port]),
        .seq_ing_read_slot  (read_slot[port]),
        .ing_seq_read_ready (read_ready[port]),
        .ing_seq_data_valid (data_valid[port]),
        .ing_seq_data       (data[port]),
        .ing_seq_data_last  (data_last[port]),
        .seq_ing_data_ready (data_ready[port]),
        .jobs_read_log_size (read_log_size),
        .read_buffer_request(buffer_request[port]),
        .read_buffer_first  (buffer_first[port]),
        .read_buffer_half   (buffer_half[port]),
        .read_buffer_bank   (buffer_bank[port]),
        .read_buffer_row    (buffer_row[port]),
        .read_buffer_tag    (buffer_tag[port]),
        .buffer_read_grant  (buffer_grant[port]),
        .buffer_read_valid  (buffer_valid[port]),
        .buffer_read_code   (buffer_code[port]),
        .buffer_read_tag    (buffer_read_tag[port]),
        .read_jobs_done     (done[port]),
        .read_jobs_done_half(done_half[port]),
        .read_events_single (),
        .read_events_double (),
        .read_events_half   ()
    );
  end

  // Share the banks between both ports, writes name their half only
  mrs_ingest_buffer #(
      .TagWidth(TagWidth)
  ) u_buffer (
      .clk                (clk),
      .rst_n              (rst_n),
      .lanes_buffer_write (write_valid),
      .lanes_buffer_half  (write_half),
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

  // Helper invariants for the induction: pairs in flight counted and within
  // the prefetch FIFO, and the pair in fetch within its slot
  logic [NumPorts-1:0] flight_legal;
  logic [NumPorts-1:0] pair_legal;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port_inv
    logic [3:0] flight_count;

    assign flight_count = 4'(u_buffer.grant_r1[port]) + 4'(u_buffer.grant_r2[port]) +
        4'(buffer_valid[port]) + 4'(g_port[port].u_read.decode_valid_s4);
    assign flight_legal[port] = g_port[port].u_read.flight_q == flight_count &&
        g_port[port].u_read.flight_q + g_port[port].u_read.u_fifo.level_q <= 4'(PairQueueDepth);
    assign pair_legal[port] = !g_port[port].u_read.fetch_busy_q ||
        g_port[port].u_read.fetch_pair_q <= g_port[port].u_read.fetch_pair_last_q;
  end

  always_comb begin
    if (rst_n) begin
      assert (&flight_legal);
      assert (&pair_legal);
    end
  end

endmodule
