// Single-port RAM wrapper

module mrs_ram_sp #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 39
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  // Arrays up to this size are built from flops
  localparam int unsigned FlopBitsMax = 4096;

  // ASAP7 fakeram macros, area in square microns from their Liberty files
  localparam int unsigned NumKinds = 6;
  localparam int unsigned KindDepth[NumKinds] = '{2048, 256, 256, 128, 64, 256};
  localparam int unsigned KindWidth[NumKinds] = '{39, 32, 34, 64, 256, 256};
  localparam int unsigned KindArea[NumKinds] = '{3354, 344, 365, 344, 1517, 2752};
  localparam int unsigned Kind2048x39 = 0;
  localparam int unsigned Kind256x32 = 1;
  localparam int unsigned Kind256x34 = 2;
  localparam int unsigned Kind128x64 = 3;
  localparam int unsigned Kind64x256 = 4;
  localparam int unsigned Kind256x256 = 5;

  // Pick the macro whose tiling has the least area, then the fewest tiles
  function automatic int unsigned pick_kind();
    int unsigned best_kind;
    int unsigned best_area;
    int unsigned best_tiles;
    best_kind  = 0;
    best_area  = '1;
    best_tiles = '1;
    for (int unsigned kind = 0; kind < NumKinds; kind++) begin
      int unsigned tiles;
      int unsigned area;
      tiles = ((Depth + KindDepth[kind] - 1) / KindDepth[kind]) *
          ((Width + KindWidth[kind] - 1) / KindWidth[kind]);
      area = tiles * KindArea[kind];
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best_kind  = kind;
        best_area  = area;
        best_tiles = tiles;
      end
    end
    return best_kind;
  endfunction

  if (Depth < 2) begin : g_depth_check
    $error("mrs_ram_sp: Depth must be at least 2");
  end

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif
  localparam bit UseMacro = Synthesis && ((Depth * Width) > FlopBitsMax);

  if (UseMacro) begin : g_macro
    localparam int unsigned Kind = pick_kind();
    localparam int unsigned MacroDepth = KindDepth[Kind];
    localparam int unsigned MacroWidth = KindWidth[Kind];
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned NumRows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned NumColumns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PaddedWidth = NumColumns * MacroWidth;
    localparam int unsigned RowWidth = (NumRows > 1) ? $clog2(NumRows) : 1;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowWidth-1:0] addr_row;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] row_rdata[NumRows];
    logic read_s1;
    logic [RowWidth-1:0] read_row_s1;
    logic [Width-1:0] rdata_hold;
    logic [Width-1:0] rdata_macro;

    // Split the address into row and macro address
    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign macro_addr = addr[MacroAddrWidth-1:0];
      assign addr_row   = RowWidth'(addr[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_single_row
      assign macro_addr = MacroAddrWidth'(addr);
      assign addr_row   = '0;
    end

    // Pad unused columns with zeros, the macros have no write mask
    assign wdata_padded = PaddedWidth'(wdata);

    // Tile the macros, only the addressed row is enabled
    for (genvar row = 0; row < NumRows; row++) begin : g_row
      logic row_en;
      assign row_en = en && (addr_row == RowWidth'(row));
      for (genvar column = 0; column < NumColumns; column++) begin : g_column
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_padded[column*MacroWidth+:MacroWidth];
        assign row_rdata[row][column*MacroWidth+:MacroWidth] = tile_rdata;
        if (Kind == Kind2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind256x32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind256x34) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind128x64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (Kind == Kind256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_kind_check
          $error("mrs_ram_sp: no macro kind %0d", Kind);
        end
      end
    end

    // Track the row of the last read
    always_ff @(posedge clk) begin
      read_s1 <= en && !we;
      if (en && !we) begin
        read_row_s1 <= addr_row;
      end
    end

    // Hold the read data, the macro outputs change on every access
    assign rdata_macro = row_rdata[read_row_s1][Width-1:0];
    always_ff @(posedge clk) begin
      if (read_s1) begin
        rdata_hold <= rdata_macro;
      end
    end
    assign rdata = read_s1 ? rdata_macro : rdata_hold;

  end else begin : g_flop
    logic [Width-1:0] mem[Depth];

    // Write or read one word
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
