// Detection map banks and read port

module mrs_nci_map #(
    localparam int unsigned NumPipes = 2,
    localparam int unsigned MapColumnWidth = 2,
    localparam int unsigned MapAddrWidth = 13,
    localparam int unsigned NumMapBanks = NumPipes << MapColumnWidth
) (
    input logic clk,
    input logic rst_n,
    input mrs_pkg::frame_desc_t [mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input logic [mrs_pkg::FrameIdWidth-1:0] seq_nci_frame,
    input logic [NumPipes-1:0] lane_map_write_valid,
    input logic [NumPipes-1:0][MapColumnWidth-1:0] lane_map_write_column,
    input logic [NumPipes-1:0][MapAddrWidth-1:0] lane_map_write_addr,
    input logic [NumPipes-1:0][mrs_pkg::MapValueWidth-1:0] lane_map_write_value,
    input logic [NumPipes-1:0][mrs_pkg::RotationWidth-1:0] lane_map_write_rotation,
    input logic cfar_nci_read_valid,
    input logic [mrs_pkg::MapKeyWidth-1:0] cfar_nci_read_k,
    input logic [mrs_pkg::DopplerBinWidth-1:0] cfar_nci_read_d,
    output logic [mrs_pkg::MapValueWidth-1:0] nci_cfar_read_value,
    output logic [mrs_pkg::RotationWidth-1:0] nci_cfar_read_rotation
);

  import mrs_pkg::*;

  localparam int unsigned MapBankDepth = MapCells / NumMapBanks;
  localparam int unsigned MapBankWidth = $clog2(NumMapBanks);
  localparam int unsigned MapWordWidth = MapValueWidth + RotationWidth;
  localparam int unsigned MapRowWidth = MapKeyWidth - 1;
  localparam int unsigned LogLoopsWidth = 4;
  localparam logic [LogLoopsWidth-1:0] ResetLogLoops = 4'd4;

  typedef logic [MapBankWidth-1:0] map_bank_t;
  typedef logic [MapAddrWidth-1:0] map_addr_t;
  typedef logic [DopplerBinWidth-1:0] doppler_t;

  logic [NumMapBanks-1:0] map_write_hit;
  logic [NumMapBanks-1:0] map_cfar_hit;
  logic [LogLoopsWidth-1:0] read_row_shift_q;
  logic [LogLoopsWidth-1:0] read_log_folded;

  map_bank_t cfar_bank;
  map_addr_t cfar_addr;

  logic cfar_read_s1;
  map_bank_t cfar_bank_s1;
  logic [MapWordWidth-1:0] bank_rdata_s1[NumMapBanks];

  // Place cell (k, d) at row k >> 1 of stride L / 4 in bank (k mod 2, d mod 4)
  function automatic map_bank_t cell_bank(logic parity, logic [MapColumnWidth-1:0] column);
    return {parity, column};
  endfunction

  function automatic map_addr_t cell_addr(logic [MapRowWidth-1:0] row, doppler_t doppler,
                                          logic [LogLoopsWidth-1:0] row_shift);
    return (MapAddrWidth'(row) << row_shift) | MapAddrWidth'(doppler >> MapColumnWidth);
  endfunction

  // Register the geometry of the frame in post-processing, L / M bins in DDM
  assign read_log_folded = seq_frames[seq_nci_frame].log_loops -
      (seq_frames[seq_nci_frame].ddm.enable ? LogLoopsWidth'(seq_frames[seq_nci_frame].ddm.log_bands) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_shift_q <= ResetLogLoops - LogLoopsWidth'(MapColumnWidth);
    end else begin
      read_row_shift_q <= read_log_folded - LogLoopsWidth'(MapColumnWidth);
    end
  end

  // Locate the requested cell
  assign cfar_bank = cell_bank(cfar_nci_read_k[0], cfar_nci_read_d[MapColumnWidth-1:0]);
  assign cfar_addr = cell_addr(cfar_nci_read_k[MapKeyWidth-1:1], cfar_nci_read_d, read_row_shift_q);

  // Drive the banks, a lane write goes ahead of the read. The word holds the
  // value in its low 16 bits and the rotation above.
  for (genvar bank = 0; bank < NumMapBanks; bank++) begin : g_bank
    localparam int unsigned Pipe = bank >> MapColumnWidth;
    localparam logic [MapColumnWidth-1:0] Column = MapColumnWidth'(bank);
    map_addr_t addr;

    assign map_write_hit[bank] = lane_map_write_valid[Pipe] &&
        (lane_map_write_column[Pipe] == Column);
    assign map_cfar_hit[bank] = cfar_nci_read_valid && (cfar_bank == map_bank_t'(bank));
    assign addr = map_write_hit[bank] ? lane_map_write_addr[Pipe] : cfar_addr;

    mrs_ram_sp #(
        .Depth(MapBankDepth),
        .Width(MapWordWidth)
    ) u_ram (
        .clk(clk),
        .en(map_write_hit[bank] || map_cfar_hit[bank]),
        .we(map_write_hit[bank]),
        .addr(addr),
        .wdata({lane_map_write_rotation[Pipe], lane_map_write_value[Pipe]}),
        .rdata(bank_rdata_s1[bank])
    );
  end

  // Remember which bank answers the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfar_read_s1 <= 1'b0;
    end else begin
      cfar_read_s1 <= cfar_nci_read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cfar_nci_read_valid) begin
      cfar_bank_s1 <= cfar_bank;
    end
  end

  // Register the read data, two cycles after the request. The register is
  // reset so that the port is known before the first read, because no port
  // marks the data valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nci_cfar_read_value <= '0;
      nci_cfar_read_rotation <= '0;
    end else if (cfar_read_s1) begin
      {nci_cfar_read_rotation, nci_cfar_read_value} <= bank_rdata_s1[cfar_bank_s1];
    end
  end

endmodule
