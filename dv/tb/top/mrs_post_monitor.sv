// Post-processing pass monitor

module mrs_post_monitor #(
    parameter int unsigned NumPipelines = 2,
    parameter int unsigned CountWidth = 32,
    parameter int unsigned MaxWrites = 256
) (
    input logic clk,
    input logic rst_n,
    input logic [CountWidth-1:0] cycle,

    // Doppler grant and the ports that time the pass
    input logic                    post_start,
    input logic                    ar_fire,
    input logic                    r_fire,
    input logic [NumPipelines-1:0] doppler_fire,
    input logic                    w_last_fire,
    input logic                    b_fire,
    input logic                    fe_valid,

    // Figures of the pass since its grant
    output logic [CountWidth-1:0] monitor_grant,
    output logic [CountWidth-1:0] monitor_first_read,
    output logic [CountWidth-1:0] monitor_first_data,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_doppler_first,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_doppler_last,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_doppler_samples,
    output logic [CountWidth-1:0] monitor_write_latency_max,
    output logic [CountWidth-1:0] monitor_write_latency_min,
    output logic [CountWidth-1:0] monitor_last_valid
);

  localparam int unsigned PointerWidth = $clog2(MaxWrites);

  logic read_seen_q;
  logic data_seen_q;
  logic [NumPipelines-1:0] doppler_seen_q;
  logic [CountWidth-1:0] write_cycle_q[MaxWrites];
  logic [PointerWidth-1:0] write_head_q;
  logic [PointerWidth-1:0] write_tail_q;
  logic [CountWidth-1:0] latency;

  // Time the first read and its first beat after each grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_seen_q <= 1'b0;
      data_seen_q <= 1'b0;
      monitor_grant <= '0;
      monitor_first_read <= '0;
      monitor_first_data <= '0;
    end else if (post_start) begin
      read_seen_q <= 1'b0;
      data_seen_q <= 1'b0;
      monitor_grant <= cycle;
    end else begin
      if (ar_fire && !read_seen_q) begin
        read_seen_q <= 1'b1;
        monitor_first_read <= cycle;
      end
      if (r_fire && read_seen_q && !data_seen_q) begin
        data_seen_q <= 1'b1;
        monitor_first_data <= cycle;
      end
    end
  end

  // Time the Doppler samples taken by each pipeline
  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        doppler_seen_q[pipe] <= 1'b0;
        monitor_doppler_first[pipe] <= '0;
        monitor_doppler_last[pipe] <= '0;
        monitor_doppler_samples[pipe] <= '0;
      end else if (post_start) begin
        doppler_seen_q[pipe] <= 1'b0;
        monitor_doppler_samples[pipe] <= '0;
      end else if (doppler_fire[pipe]) begin
        doppler_seen_q[pipe] <= 1'b1;
        if (!doppler_seen_q[pipe]) begin
          monitor_doppler_first[pipe] <= cycle;
        end
        monitor_doppler_last[pipe] <= cycle;
        monitor_doppler_samples[pipe] <= monitor_doppler_samples[pipe] + 1'b1;
      end
    end
  end

  // Pair every last W beat with its response. The ID is always 0, so
  // responses come in burst order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_head_q <= '0;
      write_tail_q <= '0;
    end else begin
      if (w_last_fire) begin
        write_tail_q <= write_tail_q + 1'b1;
      end
      if (b_fire) begin
        write_head_q <= write_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_last_fire) begin
      write_cycle_q[write_tail_q] <= cycle;
    end
  end

  assign latency = cycle - write_cycle_q[write_head_q];

  // Keep the longest and shortest response latency since the grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      monitor_write_latency_max <= '0;
      monitor_write_latency_min <= '1;
    end else if (post_start) begin
      monitor_write_latency_max <= '0;
      monitor_write_latency_min <= '1;
    end else if (b_fire) begin
      if (latency > monitor_write_latency_max) begin
        monitor_write_latency_max <= latency;
      end
      if (latency < monitor_write_latency_min) begin
        monitor_write_latency_min <= latency;
      end
    end
  end

  // Note the last front-end valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      monitor_last_valid <= '0;
    end else if (fe_valid) begin
      monitor_last_valid <= cycle;
    end
  end

endmodule
