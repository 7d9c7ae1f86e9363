// Reorder region descriptor store

module mrs_reorder_desc #(
    parameter int unsigned Depth = 1024
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 sched_desc_load_write,
    input  logic                 write_desc_valid,
    input  mrs_pkg::xform_desc_t write_desc_desc,
    input  mrs_pkg::size_code_t  write_desc_size,
    input  logic                 write_desc_overflow,
    output logic                 desc_write_space,
    output logic                 desc_read_valid,
    input  logic                 desc_read_ready,
    output mrs_pkg::xform_desc_t desc_read_desc,
    output mrs_pkg::size_code_t  desc_read_size,
    output logic                 desc_read_overflow
);

  import mrs_pkg::size_code_t;
  import mrs_pkg::xform_desc_t;

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = AddrWidth + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);

  // Leave room for the records that still arrive after the space flag falls,
  // at most two because every transform has at least eight samples
  localparam int unsigned SpaceMargin = 4;
  localparam logic [CountWidth-1:0] CountMax = CountWidth'(Depth - SpaceMargin);

  typedef struct packed {
    xform_desc_t desc;
    size_code_t size;
    logic overflow;
  } record_t;

  record_t pending_q;
  logic pending_valid_q;
  logic [AddrWidth-1:0] write_ptr_q;
  logic [AddrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] stored_q;
  logic [CountWidth-1:0] count_q;
  logic fetch;
  logic write_load;
  logic ram_en_q;
  logic ram_we_q;
  logic [AddrWidth-1:0] ram_addr_q;
  record_t ram_wdata_q;
  record_t ram_rdata;
  logic read_s1;
  logic read_s2;
  // The credit count keeps room in the queue, the checker watches in_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic out_valid;
  logic out_pop;
  record_t out_record;
  logic [OutLevelWidth-1:0] out_level;

  // Hold a new record until the next write slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (write_desc_valid) begin
      pending_valid_q <= 1'b1;
    end else if (sched_desc_load_write) begin
      pending_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write_desc_valid) begin
      pending_q <= '{
          desc: write_desc_desc,
          size: write_desc_size,
          overflow: write_desc_overflow
      };
    end
  end

  // Schedule the RAM, writes and reads take alternate cycles
  assign write_load = sched_desc_load_write && pending_valid_q;
  assign fetch = !sched_desc_load_write && (stored_q != '0) &&
      ((32'(out_level) + 32'(read_s1) + 32'(read_s2)) < OutDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
    end else begin
      ram_en_q <= write_load || fetch;
      ram_we_q <= sched_desc_load_write;
      if (write_load) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        stored_q <= stored_q + 1'b1;
      end else if (fetch) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        stored_q   <= stored_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      ram_addr_q  <= write_ptr_q;
      ram_wdata_q <= pending_q;
    end else if (fetch) begin
      ram_addr_q <= read_ptr_q;
    end
  end

  mrs_ram_sp #(
      .Depth(Depth),
      .Width($bits(record_t))
  ) u_ram (
      .clk  (clk),
      .en   (ram_en_q),
      .we   (ram_we_q),
      .addr (ram_addr_q),
      .wdata(ram_wdata_q),
      .rdata(ram_rdata)
  );

  // Track reads in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1 <= 1'b0;
      read_s2 <= 1'b0;
    end else begin
      read_s1 <= fetch;
      read_s2 <= read_s1;
    end
  end

  // Queue fetched records, the credit check above keeps room
  mrs_fifo #(
      .Width($bits(record_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_s2),
      .in_ready (out_in_ready),
      .in_data  (ram_rdata),
      .out_valid(out_valid),
      .out_ready(desc_read_ready),
      .out_data (out_record),
      .level    (out_level)
  );

  assign out_pop = out_valid && desc_read_ready;
  assign desc_read_valid = out_valid;
  assign desc_read_desc = out_record.desc;
  assign desc_read_size = out_record.size;
  assign desc_read_overflow = out_record.overflow;

  // Count every record held and flag the space
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      desc_write_space <= 1'b0;
    end else begin
      if (write_desc_valid && !out_pop) begin
        count_q <= count_q + 1'b1;
      end else if (!write_desc_valid && out_pop) begin
        count_q <= count_q - 1'b1;
      end
      desc_write_space <= count_q < CountMax;
    end
  end

endmodule
