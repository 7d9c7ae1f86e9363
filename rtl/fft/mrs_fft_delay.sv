// FFT feedback delay line

// The line behaves as a shift register of Depth entries that moves on every
// advancing cycle. Long lines keep two entries per word of a single-port RAM
// and alternate reads and writes, so the RAM sees one access per cycle.
module mrs_fft_delay #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8,
    parameter bit UseRam = 1'b0
) (
    // A zero-depth line is a wire and a flop line needs no reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk,
    input  logic             rst_n,
    input  logic             advance,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [Width-1:0] in_data,
    output logic [Width-1:0] out_data
);

  if (Depth == 0) begin : g_wire

    // Pass straight through, the feedback loop already has its registers
    assign out_data = in_data;

  end else if (!UseRam) begin : g_flops

    logic [Width-1:0] line_q[Depth];

    // Shift one place
    always_ff @(posedge clk) begin
      if (advance) begin
        line_q[0] <= in_data;
        for (int unsigned entry = 1; entry < Depth; entry++) begin
          line_q[entry] <= line_q[entry-1];
        end
      end
    end

    assign out_data = line_q[Depth-1];

  end else begin : g_ram

    // An odd depth takes one flop behind the RAM
    localparam int unsigned PairDepth = Depth - (Depth % 2);
    localparam bit ExtraFlop = (Depth % 2) == 1;
    localparam int unsigned Words = PairDepth / 2 - 1;
    localparam int unsigned AddrWidth = $clog2(Words);
    localparam logic [AddrWidth-1:0] AddrLast = AddrWidth'(Words - 1);

    logic write_phase_q;
    logic [AddrWidth-1:0] addr_q;
    logic [Width-1:0] pair_low_q;
    logic [2*Width-1:0] ram_rdata;
    logic [Width-1:0] pair_out_q;

    if (Words < 2) begin : g_depth_check
      $error("mrs_fft_delay: a RAM line needs Depth of at least 6");
    end

    // Alternate read and write, step the word address after each write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_phase_q <= 1'b0;
        addr_q <= '0;
      end else if (advance) begin
        write_phase_q <= !write_phase_q;
        if (write_phase_q) begin
          addr_q <= (addr_q == AddrLast) ? '0 : addr_q + 1'b1;
        end
      end
    end

    // Hold the first entry of a pair until its partner arrives
    always_ff @(posedge clk) begin
      if (advance && !write_phase_q) begin
        pair_low_q <= in_data;
      end
    end

    // Read a word just before the same word is overwritten
    mrs_ram_sp #(
        .Depth(Words),
        .Width(2 * Width)
    ) u_ram (
        .clk  (clk),
        .en   (advance),
        .we   (write_phase_q),
        .addr (addr_q),
        .wdata({in_data, pair_low_q}),
        .rdata(ram_rdata)
    );

    // Unpack the read word over two advancing cycles
    always_ff @(posedge clk) begin
      if (advance) begin
        pair_out_q <= write_phase_q ? ram_rdata[Width-1:0] : ram_rdata[2*Width-1:Width];
      end
    end

    if (ExtraFlop) begin : g_extra
      logic [Width-1:0] extra_q;

      always_ff @(posedge clk) begin
        if (advance) begin
          extra_q <= pair_out_q;
        end
      end

      assign out_data = extra_q;
    end else begin : g_direct
      assign out_data = pair_out_q;
    end

  end

endmodule
