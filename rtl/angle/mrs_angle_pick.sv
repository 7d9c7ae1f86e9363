// Azimuth peak pick

module mrs_angle_pick
  import mrs_pkg::*;
#(
    localparam int unsigned PowerWidth   = 37,
    localparam int unsigned ContextWidth = 5
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       pass_start,
    input  logic                       in_valid,
    input  logic [     PowerWidth-1:0] in_power,
    input  logic [AzimuthPosWidth-1:0] in_bin,
    input  logic                       in_last,
    input  logic [   ContextWidth-1:0] in_context,
    output logic                       out_valid,
    output logic [   ContextWidth-1:0] out_context,
    output logic [AzimuthPosWidth-1:0] out_first_bin,
    output logic [AzimuthPosWidth-1:0] out_second_bin,
    output logic                       out_first_valid,
    output logic                       out_second_valid
);

  // Candidate bin with its two cyclic neighbours
  typedef struct packed {
    logic [PowerWidth-1:0] power;
    logic [PowerWidth-1:0] left;
    logic [PowerWidth-1:0] right;
    logic [AzimuthPosWidth-1:0] bin;
    logic [ContextWidth-1:0] context_id;
    logic opening;
    logic closing;
  } candidate_t;

  logic [PowerWidth-1:0] bin0_q;
  logic [PowerWidth-1:0] bin1_q;
  logic [PowerWidth-1:0] previous_q;
  logic [PowerWidth-1:0] before_q;
  logic [1:0] tail_q;
  candidate_t tail_high_q;
  candidate_t tail_zero_q;
  logic body;
  logic decide;
  candidate_t candidate;
  logic decide_s1;
  logic peak_s1;
  // The neighbours are done with once the peak bit is taken
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t candidate_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic best_valid_q;
  logic second_valid_q;
  logic [PowerWidth-1:0] best_power_q;
  logic [PowerWidth-1:0] second_power_q;
  logic [AzimuthPosWidth-1:0] best_bin_q;
  logic [AzimuthPosWidth-1:0] second_bin_q;
  logic best_valid;
  logic second_valid;
  logic beats_best;
  logic beats_second;

  // Keep the first two bins and the last two for the cyclic window
  assign body = in_valid && in_bin > AzimuthPosWidth'(1);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      previous_q <= in_power;
      before_q   <= previous_q;
      if (in_bin == '0) begin
        bin0_q <= in_power;
      end
      if (in_bin == AzimuthPosWidth'(1)) begin
        bin1_q <= in_power;
      end
    end
  end

  // Queue the two wrapped bins after the last one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (pass_start) begin
      tail_q <= '0;
    end else if (in_valid && in_last) begin
      tail_q <= 2'd2;
    end else if (!body && tail_q != '0) begin
      tail_q <= tail_q - 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_last) begin
      tail_high_q <= '{
          power: in_power,
          left: previous_q,
          right: bin0_q,
          bin: in_bin,
          context_id: in_context,
          opening: 1'b0,
          closing: 1'b0
      };
      tail_zero_q <= '{
          power: bin0_q,
          left: in_power,
          right: bin1_q,
          bin: '0,
          context_id: in_context,
          opening: 1'b0,
          closing: 1'b1
      };
    end
  end

  // Decide one bin per cycle, the body first
  always_comb begin
    decide = 1'b0;
    candidate = tail_zero_q;
    if (body) begin
      decide = 1'b1;
      candidate = '{
          power: previous_q,
          left: before_q,
          right: in_power,
          bin: in_bin - 1'b1,
          context_id: in_context,
          opening: in_bin == AzimuthPosWidth'(2),
          closing: 1'b0
      };
    end else if (tail_q == 2'd2) begin
      decide = 1'b1;
      candidate = tail_high_q;
    end else if (tail_q == 2'd1) begin
      decide = 1'b1;
      candidate = tail_zero_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_s1 <= 1'b0;
    end else begin
      decide_s1 <= decide;
    end
  end

  always_ff @(posedge clk) begin
    if (decide) begin
      candidate_s1 <= candidate;
      peak_s1 <= candidate.power > candidate.left && candidate.power >= candidate.right;
    end
  end

  // Keep the two strongest peaks, ties to the smaller bin
  assign best_valid = best_valid_q && !candidate_s1.opening;
  assign second_valid = second_valid_q && !candidate_s1.opening;
  assign beats_best = !best_valid || candidate_s1.power > best_power_q ||
      (candidate_s1.power == best_power_q && candidate_s1.bin < best_bin_q);
  assign beats_second = !second_valid || candidate_s1.power > second_power_q ||
      (candidate_s1.power == second_power_q && candidate_s1.bin < second_bin_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q   <= 1'b0;
      second_valid_q <= 1'b0;
    end else if (decide_s1) begin
      if (peak_s1 && beats_best) begin
        best_valid_q   <= 1'b1;
        second_valid_q <= best_valid;
      end else if (peak_s1 && beats_second) begin
        best_valid_q   <= best_valid;
        second_valid_q <= 1'b1;
      end else begin
        best_valid_q   <= best_valid;
        second_valid_q <= second_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (decide_s1 && peak_s1) begin
      if (beats_best) begin
        best_power_q <= candidate_s1.power;
        best_bin_q <= candidate_s1.bin;
        second_power_q <= best_power_q;
        second_bin_q <= best_bin_q;
      end else if (beats_second) begin
        second_power_q <= candidate_s1.power;
        second_bin_q   <= candidate_s1.bin;
      end
    end
  end

  // Report after the wrapped bin zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= decide_s1 && candidate_s1.closing;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_s1 && candidate_s1.closing) begin
      out_context <= candidate_s1.context_id;
    end
  end

  assign out_first_valid = best_valid_q;
  assign out_second_valid = second_valid_q;
  assign out_first_bin = best_bin_q;
  assign out_second_bin = second_bin_q;

endmodule
