// Cube writer request arbiter

module mrs_cube_writer_arbiter #(
    parameter int unsigned NumSources = 2,
    parameter int unsigned Width = 8
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [NumSources-1:0] source_valid,
    output logic [NumSources-1:0] source_ready,
    input  logic [     Width-1:0] source_data  [NumSources],
    output logic                  arbiter_valid,
    input  logic                  arbiter_ready,
    output logic [     Width-1:0] arbiter_data
);

  logic [NumSources-1:0] above_last_q;
  logic [NumSources-1:0] valid_above;
  logic [NumSources-1:0] candidates;
  logic [NumSources-1:0] grant;
  logic arbiter_fire;

  // Prefer the sources above the last grant, then wrap around
  assign valid_above = source_valid & above_last_q;
  assign candidates = (valid_above != '0) ? valid_above : source_valid;
  assign grant = candidates & (~candidates + NumSources'(1));

  assign arbiter_valid = (source_valid != '0);
  assign arbiter_fire = arbiter_valid && arbiter_ready;
  assign source_ready = arbiter_ready ? grant : '0;

  // Select the granted payload
  always_comb begin
    arbiter_data = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      if (grant[source]) begin
        arbiter_data = source_data[source];
      end
    end
  end

  // Move the priority past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_last_q <= '1;
    end else if (arbiter_fire) begin
      above_last_q <= ~((grant << 1) - NumSources'(1));
    end
  end

endmodule
