// Two-port RAM from two single-port banks

// Addresses are interleaved over an even and an odd bank. A write that meets a
// read in its bank is parked for one cycle and a read of the parked address is
// served from the parking register. One write per cycle is sustained only when
// each port steps through consecutive addresses, as a FIFO or ring does.
module mrs_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 8
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = (Depth + 1) / NumBanks;
  localparam int unsigned BankAddrWidth = AddrWidth - 1;

  logic write_bank;
  logic read_bank;
  logic park_bank;
  logic park_valid_q;
  logic [AddrWidth-1:0] park_addr_q;
  logic [Width-1:0] park_data_q;
  logic read_hits_park;
  logic read_uses_bank;
  logic park_retire;
  logic write_blocked;
  logic write_direct;
  logic read_bypass_s1;
  logic read_bank_s1;
  logic [Width-1:0] bypass_data_s1;
  logic [NumBanks-1:0] bank_en;
  logic [NumBanks-1:0] bank_we;
  logic [BankAddrWidth-1:0] bank_addr[NumBanks];
  logic [Width-1:0] bank_wdata[NumBanks];
  logic [Width-1:0] bank_rdata[NumBanks];

  if (Depth < 4) begin : g_depth_check
    $error("mrs_ram_1r1w: Depth must be at least 4");
  end

  assign write_bank = waddr[0];
  assign read_bank = raddr[0];
  assign park_bank = park_addr_q[0];

  // Arbitrate, the read goes first, then the parked write, then the new write
  assign read_hits_park = re && park_valid_q && (raddr == park_addr_q);
  assign read_uses_bank = re && !read_hits_park;
  assign park_retire = park_valid_q && !(read_uses_bank && (read_bank == park_bank));
  assign write_blocked = we && ((read_uses_bank && (read_bank == write_bank)) ||
                                (park_retire && (park_bank == write_bank)));
  assign write_direct = we && !write_blocked;

  // Park a blocked write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_valid_q <= 1'b0;
    end else if (write_blocked || park_retire) begin
      park_valid_q <= write_blocked;
    end
  end

  always_ff @(posedge clk) begin
    if (write_blocked) begin
      park_addr_q <= waddr;
      park_data_q <= wdata;
    end
  end

  // Drive the banks
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic read_here;
    logic park_here;
    logic write_here;

    assign read_here  = read_uses_bank && (read_bank == bank[0]);
    assign park_here  = park_retire && (park_bank == bank[0]);
    assign write_here = write_direct && (write_bank == bank[0]);

    always_comb begin
      bank_en[bank] = read_here || park_here || write_here;
      bank_we[bank] = !read_here;
      if (read_here) begin
        bank_addr[bank] = raddr[AddrWidth-1:1];
      end else if (park_here) begin
        bank_addr[bank] = park_addr_q[AddrWidth-1:1];
      end else begin
        bank_addr[bank] = waddr[AddrWidth-1:1];
      end
      bank_wdata[bank] = park_here ? park_data_q : wdata;
    end

    mrs_ram_sp #(
        .Depth(BankDepth),
        .Width(Width)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // Remember where the read data comes from
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bypass_s1 <= 1'b0;
      read_bank_s1   <= 1'b0;
    end else if (re) begin
      read_bypass_s1 <= read_hits_park;
      read_bank_s1   <= read_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (read_hits_park) begin
      bypass_data_s1 <= park_data_q;
    end
  end

  assign rdata = read_bypass_s1 ? bypass_data_s1 : bank_rdata[read_bank_s1];

endmodule
