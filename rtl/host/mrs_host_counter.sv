// Saturating event counter

module mrs_host_counter #(
    parameter int unsigned Width = 32,
    parameter int unsigned IncWidth = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [IncWidth-1:0] increment,
    output logic [   Width-1:0] count
);

  logic [  Width:0] sum;
  logic [Width-1:0] count_next;

  // Add with carry out, stick at all ones
  assign sum = {1'b0, count} + (Width + 1)'(increment);
  assign count_next = sum[Width] ? '1 : sum[Width-1:0];

  // Clear first, an event of the same cycle still counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= Width'(increment);
    end else if (increment != '0) begin
      count <= count_next;
    end
  end

endmodule
