// Balanced population count

module mrs_cfar_popcount #(
    parameter  int unsigned Width      = 64,
    localparam int unsigned CountWidth = $clog2(Width + 1)
) (
    input  logic [     Width-1:0] in_bits,
    output logic [CountWidth-1:0] out_count
);

  localparam int unsigned Levels = $clog2(Width);
  localparam int unsigned Leaves = 1 << Levels;

  logic [Levels:0][Leaves-1:0][CountWidth-1:0] partial;

  // Add neighbours level by level
  always_comb begin
    partial = '0;
    for (int unsigned leaf = 0; leaf < Width; leaf++) begin
      partial[0][leaf] = CountWidth'(in_bits[leaf]);
    end
    for (int unsigned level = 1; level <= Levels; level++) begin
      for (int unsigned node = 0; node < (Leaves >> level); node++) begin
        partial[level][node] = partial[level-1][2*node] + partial[level-1][2*node+1];
      end
    end
  end

  assign out_count = partial[Levels][0];

endmodule
