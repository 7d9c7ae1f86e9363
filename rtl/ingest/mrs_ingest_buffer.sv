// Chirp buffer banks and their arbitration

module mrs_ingest_buffer #(
    parameter int unsigned TagWidth = 2
) (
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                                                             lanes_buffer_write,
    input  logic                                                             lanes_buffer_half,
    input  logic                                                             lanes_buffer_second,
    input  logic [2:0]                                                       lanes_buffer_bank,
    input  logic [1:0][                     10:0]                            lanes_buffer_row,
    input  logic [1:0][mrs_pkg::EccWordWidth-1:0]                            lanes_buffer_code,
    input  logic [1:0]                                                       host_ing_inject,
    input  logic [1:0]                                                       read_buffer_request,
    input  logic [1:0]                                                       read_buffer_half,
    input  logic [1:0][                      2:0]                            read_buffer_bank,
    input  logic [1:0][                     10:0]                            read_buffer_row,
    input  logic [1:0][             TagWidth-1:0]                            read_buffer_tag,
    input  logic [1:0]                                                       read_buffer_first,
    output logic [1:0]                                                       buffer_read_grant,
    output logic [1:0]                                                       buffer_read_valid,
    output logic [1:0][                      1:0][mrs_pkg::EccWordWidth-1:0] buffer_read_code,
    output logic [1:0][             TagWidth-1:0]                            buffer_read_tag
);

  import mrs_pkg::EccWordWidth;

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned NumPorts = 2;
  localparam int unsigned BankWidth = 3;
  localparam int unsigned RowWidth = 11;
  localparam int unsigned BankDepth = 2048;
  localparam logic [BankWidth-1:0] BankNear = BankWidth'(1);
  localparam logic [BankWidth-1:0] BankFar = BankWidth'(NumBanks - 1);

  logic conflict;
  logic favour_port1;
  logic [BankWidth-1:0] bank_distance;
  logic priority_q;
  logic [1:0] inject_q;
  logic [EccWordWidth-1:0] inject_flip;
  logic [NumPorts-1:0] grant_r1;
  logic [NumPorts-1:0] half_r1;
  logic [NumPorts-1:0][BankWidth-1:0] bank_r1;
  logic [NumPorts-1:0][RowWidth-1:0] row_r1;
  logic [NumPorts-1:0][TagWidth-1:0] tag_r1;
  logic [NumPorts-1:0] grant_r2;
  logic [NumPorts-1:0] half_r2;
  logic [NumPorts-1:0][BankWidth-1:0] bank_r2;
  logic [NumPorts-1:0][TagWidth-1:0] tag_r2;
  logic [EccWordWidth-1:0] bank_rdata[NumHalves][NumBanks];

  // Let one port wait when both need a bank of the same half. The first pair
  // of a slot goes ahead, because its port starts its transform on that pair
  // alone while the other port holds pairs in hand.
  assign bank_distance = read_buffer_bank[0] - read_buffer_bank[1];
  assign conflict = (&read_buffer_request) && (read_buffer_half[0] == read_buffer_half[1]) &&
      (bank_distance == '0 || bank_distance == BankNear || bank_distance == BankFar);
  assign favour_port1 = (read_buffer_first[0] != read_buffer_first[1]) ? read_buffer_first[1] :
      priority_q;
  assign buffer_read_grant[0] = read_buffer_request[0] && (!conflict || !favour_port1);
  assign buffer_read_grant[1] = read_buffer_request[1] && (!conflict || favour_port1);

  // Hand priority to the port that waited
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_q <= 1'b0;
    end else if (conflict) begin
      priority_q <= !favour_port1;
    end
  end

  // Register the granted reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_r1 <= '0;
      grant_r2 <= '0;
      buffer_read_valid <= '0;
    end else begin
      grant_r1 <= buffer_read_grant;
      grant_r2 <= grant_r1;
      buffer_read_valid <= grant_r2;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (buffer_read_grant[port]) begin
        half_r1[port] <= read_buffer_half[port];
        bank_r1[port] <= read_buffer_bank[port];
        row_r1[port]  <= read_buffer_row[port];
        tag_r1[port]  <= read_buffer_tag[port];
      end
      if (grant_r1[port]) begin
        half_r2[port] <= half_r1[port];
        bank_r2[port] <= bank_r1[port];
        tag_r2[port]  <= tag_r1[port];
      end
    end
  end

  // Arm an error for the next word written, DOUBLE wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_q <= '0;
    end else if (lanes_buffer_write) begin
      inject_q <= host_ing_inject;
    end else begin
      inject_q <= inject_q | host_ing_inject;
    end
  end

  always_comb begin
    inject_flip = '0;
    if (inject_q[1]) begin
      inject_flip[1:0] = 2'b11;
    end else if (inject_q[0]) begin
      inject_flip[0] = 1'b1;
    end
  end

  // Drive every bank from the write pair or from one read port
  for (genvar half = 0; half < NumHalves; half++) begin : g_half
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      logic write_first;
      logic write_second;
      logic [NumPorts-1:0] read_hit;
      logic bank_en;
      logic bank_we;
      logic [RowWidth-1:0] bank_addr;
      logic [EccWordWidth-1:0] bank_wdata;

      assign write_first = lanes_buffer_write && (lanes_buffer_half == 1'(half)) &&
          (lanes_buffer_bank == BankWidth'(bank));
      assign write_second = lanes_buffer_write && lanes_buffer_second &&
          (lanes_buffer_half == 1'(half)) && (lanes_buffer_bank + 1'b1 == BankWidth'(bank));
      for (genvar port = 0; port < NumPorts; port++) begin : g_port
        assign read_hit[port] = grant_r1[port] && (half_r1[port] == 1'(half)) &&
            (bank_r1[port] == BankWidth'(bank) || bank_r1[port] + 1'b1 == BankWidth'(bank));
      end

      assign bank_en = write_first || write_second || (|read_hit);
      assign bank_we = write_first || write_second;

      always_comb begin
        if (write_first) begin
          bank_addr = lanes_buffer_row[0];
        end else if (write_second) begin
          bank_addr = lanes_buffer_row[1];
        end else if (read_hit[0]) begin
          bank_addr = row_r1[0];
        end else begin
          bank_addr = row_r1[1];
        end
      end
      assign bank_wdata = write_first ? lanes_buffer_code[0] ^ inject_flip : lanes_buffer_code[1];

      mrs_ram_sp #(
          .Depth(BankDepth),
          .Width(EccWordWidth)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(bank_rdata[half][bank])
      );
    end
  end

  // Pick each port's two words from the bank outputs
  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (grant_r2[port]) begin
        buffer_read_code[port][0] <= bank_rdata[half_r2[port]][bank_r2[port]];
        buffer_read_code[port][1] <= bank_rdata[half_r2[port]][bank_r2[port]+1'b1];
        buffer_read_tag[port] <= tag_r2[port];
      end
    end
  end

endmodule
