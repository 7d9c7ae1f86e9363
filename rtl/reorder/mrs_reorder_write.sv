// Reorder write side

module mrs_reorder_write #(
    parameter int unsigned LogMaxSize = mrs_pkg::LogMaxFftSize,
    parameter int unsigned NumBanks = 2,
    parameter int unsigned RowWidth = 12,
    parameter int unsigned RingPtrWidth = 14
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  mrs_pkg::fft_cplx_t                               fft_ro_data,
    // The schedule has no use after the FFT
    /* verilator lint_off UNUSEDSIGNAL */
    input  mrs_pkg::fft_tag_t                                fft_ro_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mrs_pkg::xform_desc_t                             fft_ro_desc,
    output logic                                             ro_fft_advance,
    input  logic                 [                      1:0] host_ro_inject,
    output logic                                             ro_host_saturate,
    input  logic                                             sched_write_load,
    input  logic                 [         RingPtrWidth-1:0] read_write_free_ptr,
    input  logic                                             desc_write_space,
    output logic                                             write_desc_valid,
    output mrs_pkg::xform_desc_t                             write_desc_desc,
    output mrs_pkg::size_code_t                              write_desc_size,
    output logic                                             write_desc_overflow,
    output logic                                             write_ring_valid,
    output logic                 [             RowWidth-1:0] write_ring_row        [NumBanks],
    output logic                 [mrs_pkg::EccWordWidth-1:0] write_ring_code       [NumBanks],
    output logic                                             write_read_region_done
);

  import mrs_pkg::EccWordWidth;
  import mrs_pkg::OutShiftWidth;
  import mrs_pkg::fft_cplx_t;
  import mrs_pkg::sample_t;
  import mrs_pkg::size_code_t;
  import mrs_pkg::xform_desc_t;

  localparam int unsigned PositionWidth = LogMaxSize;
  localparam int unsigned SkidDepth = 8;
  localparam int unsigned SkidLevelWidth = $clog2(SkidDepth + 1);

  // Leave room for the pairs that still reach the skid after ro_fft_advance
  // falls, from five pipeline stages, the held low sample and the last take
  localparam int unsigned SkidMargin = 4;
  localparam logic [SkidLevelWidth-1:0] SkidLevelMax = SkidLevelWidth'(SkidDepth - SkidMargin);
  localparam int unsigned SingleBit = 0;
  localparam int unsigned DoubleBit = 1;

  typedef struct packed {
    logic [EccWordWidth-1:0] code_high;
    logic [EccWordWidth-1:0] code_low;
    logic [RingPtrWidth-1:0] addr_high;
    logic [RingPtrWidth-1:0] addr_low;
    logic bank_low;
    logic last;
  } pair_t;

  logic advance_q;
  logic take;
  logic [PositionWidth-1:0] position_q;
  logic [OutShiftWidth-1:0] out_shift_q;
  logic overflow_q;
  xform_desc_t desc_q;
  logic [RingPtrWidth-1:0] base_q;

  logic valid_s0;
  fft_cplx_t data_s0;
  logic last_s0;
  size_code_t size_s0;
  logic [PositionWidth-1:0] position_s0;
  logic [OutShiftWidth-1:0] shift_s0;
  logic [PositionWidth-1:0] position_reversed_s0;
  logic [PositionWidth-1:0] offset_s0;
  logic [PositionWidth-1:0] half_s0;

  logic valid_s1;
  logic [PositionWidth-1:0] offset_s1;
  logic [PositionWidth-1:0] half_s1;
  logic [RingPtrWidth-1:0] base_s1;
  logic low_s1;
  logic last_s1;

  logic valid_s2;
  logic [RingPtrWidth-1:0] addr_low_s2;
  logic [RingPtrWidth-1:0] addr_high_s2;
  logic bank_low_s2;
  logic low_s2;
  logic last_s2;

  logic [RingPtrWidth-1:0] addr_low_s3;
  logic [RingPtrWidth-1:0] addr_high_s3;
  logic bank_low_s3;
  logic low_s3;
  logic last_s3;
  logic scaled_valid_s3;
  sample_t scaled_s3;
  logic clamp_s3;
  logic [EccWordWidth-1:0] code_s3;

  logic valid_s4;
  logic [RingPtrWidth-1:0] addr_low_s4;
  logic [RingPtrWidth-1:0] addr_high_s4;
  logic bank_low_s4;
  logic low_s4;
  logic last_s4;
  logic [EccWordWidth-1:0] code_s4;

  logic [EccWordWidth-1:0] hold_code_q;
  logic [RingPtrWidth-1:0] hold_addr_low_q;
  logic [RingPtrWidth-1:0] hold_addr_high_q;
  logic hold_bank_low_q;

  // The advance margin keeps room in the skid, the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic skid_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic skid_in_valid;
  pair_t skid_in_pair;
  logic skid_out_valid;
  logic skid_out_ready;
  pair_t skid_out_pair;
  logic [SkidLevelWidth-1:0] skid_level;
  logic [RingPtrWidth-1:0] space_distance;
  logic space_ok;
  logic write_fire;
  logic [1:0] inject_q;
  logic [EccWordWidth-1:0] code_low_injected;

  function automatic logic [RingPtrWidth-1:0] size_points(size_code_t size);
    return RingPtrWidth'(1) << size;
  endfunction

  // Take a sample whenever the FFT advances with valid output
  assign take = advance_q && fft_ro_tag.valid;

  // Track the stream position and the transform's descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q  <= '0;
      out_shift_q <= '0;
      overflow_q  <= 1'b0;
    end else if (take) begin
      position_q <= fft_ro_tag.first ? PositionWidth'(1) : position_q + 1'b1;
      overflow_q <= (overflow_q && !fft_ro_tag.first) || fft_ro_tag.overflow;
      if (fft_ro_tag.first) begin
        out_shift_q <= fft_ro_desc.out_shift;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && fft_ro_tag.first) begin
      desc_q <= fft_ro_desc;
    end
  end

  // Register the sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      data_s0 <= fft_ro_data;
      last_s0 <= fft_ro_tag.last;
      size_s0 <= fft_ro_tag.size;
      position_s0 <= fft_ro_tag.first ? '0 : position_q;
      shift_s0 <= fft_ro_tag.first ? fft_ro_desc.out_shift : out_shift_q;
    end
  end

  // Allocate the next region once the last sample is in
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else if (valid_s0 && last_s0) begin
      base_q <= base_q + size_points(size_s0);
    end
  end

  // Hand the descriptor to the region store with the last sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_desc_valid <= 1'b0;
    end else begin
      write_desc_valid <= valid_s0 && last_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0 && last_s0) begin
      write_desc_desc <= desc_q;
      write_desc_size <= size_s0;
      write_desc_overflow <= overflow_q;
    end
  end

  // Reverse the position into the region offset
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < PositionWidth; bit_index++) begin
      position_reversed_s0[bit_index] = position_s0[PositionWidth-1-bit_index];
    end
    offset_s0 = position_reversed_s0 >> (PositionWidth - 32'(size_s0));
    half_s0   = PositionWidth'(1) << (size_s0 - 1'b1);
  end

  // Scale to 16 bits
  mrs_reorder_scale u_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (valid_s0),
      .in_value  (data_s0),
      .in_shift  (shift_s0),
      .out_valid (scaled_valid_s3),
      .out_sample(scaled_s3),
      .out_clamp (clamp_s3)
  );

  // Encode
  mrs_secded_enc u_enc (
      .in_data (scaled_s3),
      .out_code(code_s3)
  );

  // Advance the address stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s4 <= 1'b0;
      ro_host_saturate <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      valid_s4 <= scaled_valid_s3;
      ro_host_saturate <= scaled_valid_s3 && clamp_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      offset_s1 <= offset_s0;
      half_s1 <= half_s0;
      base_s1 <= base_q;
      low_s1 <= !position_s0[0];
      last_s1 <= last_s0;
    end
    if (valid_s1) begin
      addr_low_s2 <= base_s1 + RingPtrWidth'(offset_s1);
      addr_high_s2 <= base_s1 + RingPtrWidth'(offset_s1 | half_s1);
      bank_low_s2 <= offset_s1[0];
      low_s2 <= low_s1;
      last_s2 <= last_s1;
    end
    if (valid_s2) begin
      addr_low_s3 <= addr_low_s2;
      addr_high_s3 <= addr_high_s2;
      bank_low_s3 <= bank_low_s2;
      low_s3 <= low_s2;
      last_s3 <= last_s2;
    end
    if (scaled_valid_s3) begin
      addr_low_s4 <= addr_low_s3;
      addr_high_s4 <= addr_high_s3;
      bank_low_s4 <= bank_low_s3;
      low_s4 <= low_s3;
      last_s4 <= last_s3;
      code_s4 <= code_s3;
    end
  end

  // Hold the low sample of each pair
  always_ff @(posedge clk) begin
    if (valid_s4 && low_s4) begin
      hold_code_q <= code_s4;
      hold_addr_low_q <= addr_low_s4;
      hold_addr_high_q <= addr_high_s4;
      hold_bank_low_q <= bank_low_s4;
    end
  end

  // Queue complete pairs
  assign skid_in_valid = valid_s4 && !low_s4;
  assign skid_in_pair = '{
          code_high: code_s4,
          code_low: hold_code_q,
          addr_high: hold_addr_high_q,
          addr_low: hold_addr_low_q,
          bank_low: hold_bank_low_q,
          last: last_s4
      };

  mrs_fifo #(
      .Width($bits(pair_t)),
      .Depth(SkidDepth)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_pair),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_pair),
      .level    (skid_level)
  );

  // Hold the FFT before the skid can overflow
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      advance_q <= 1'b0;
    end else begin
      advance_q <= (skid_level <= SkidLevelMax) && desc_write_space;
    end
  end

  assign ro_fft_advance = advance_q;

  // Write a pair once the older region has read its entries
  assign space_distance = skid_out_pair.addr_high - read_write_free_ptr;
  assign space_ok = !space_distance[RingPtrWidth-1];
  assign write_fire = sched_write_load && skid_out_valid && space_ok;
  assign skid_out_ready = write_fire;

  // Arm error injection, the next written low sample takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_q <= '0;
    end else begin
      inject_q <= (write_fire ? 2'b00 : inject_q) | host_ro_inject;
    end
  end

  always_comb begin
    code_low_injected = skid_out_pair.code_low;
    if (inject_q[DoubleBit]) begin
      code_low_injected[1:0] = ~code_low_injected[1:0];
    end else if (inject_q[SingleBit]) begin
      code_low_injected[0] = ~code_low_injected[0];
    end
  end

  // Steer the two samples to their banks
  assign write_ring_valid = write_fire;
  assign write_ring_row[0] = skid_out_pair.bank_low ? skid_out_pair.addr_high[RowWidth:1] :
      skid_out_pair.addr_low[RowWidth:1];
  assign write_ring_row[1] = skid_out_pair.bank_low ? skid_out_pair.addr_low[RowWidth:1] :
      skid_out_pair.addr_high[RowWidth:1];
  assign write_ring_code[0] = skid_out_pair.bank_low ? skid_out_pair.code_high : code_low_injected;
  assign write_ring_code[1] = skid_out_pair.bank_low ? code_low_injected : skid_out_pair.code_high;
  assign write_read_region_done = write_fire && skid_out_pair.last;

endmodule
