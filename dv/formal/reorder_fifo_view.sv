// Flop FIFO view for the reorder proof

module mrs_reorder_fifo_view #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                                                 rst_n,
    input  logic [                                    Width-1:0] mem        [Depth],
    input  logic [        ((Depth > 1) ? $clog2(Depth) : 1)-1:0] write_ptr,
    input  logic [        ((Depth > 1) ? $clog2(Depth) : 1)-1:0] read_ptr,
    input  logic [                        $clog2(Depth + 1)-1:0] level_q,
    input  logic                                                 full_q,
    input  logic                                                 empty_q,
    output logic [                             Depth-1:0][Width-1:0] entry,
    output logic [Depth-1:0][$clog2(Depth + 1)-1:0]              entry_age,
    output logic [                                    Depth-1:0] entry_valid
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LevelWidth = $clog2(Depth + 1);

  logic [LevelWidth-1:0] distance;

  // Check the level against the pointers and flags
  assign distance = (write_ptr >= read_ptr) ? LevelWidth'(write_ptr - read_ptr) :
      LevelWidth'(Depth) - LevelWidth'(read_ptr - write_ptr);

  always_comb begin
    if (rst_n) begin
      assert (level_q <= LevelWidth'(Depth));
      assert (full_q == (level_q == LevelWidth'(Depth)) && empty_q == (level_q == '0));
      assert ((PtrWidth + 1)'(write_ptr) < (PtrWidth + 1)'(Depth) &&
              (PtrWidth + 1)'(read_ptr) < (PtrWidth + 1)'(Depth) &&
              (distance == level_q || (write_ptr == read_ptr && full_q)));
    end
  end

  // List the entries by storage place with their age
  for (genvar place = 0; place < Depth; place++) begin : g_entry
    logic [PtrWidth:0] age_wide;

    assign age_wide = (PtrWidth + 1)'(place) + (PtrWidth + 1)'(Depth) - (PtrWidth + 1)'(read_ptr);
    assign entry_age[place] = (age_wide >= (PtrWidth + 1)'(Depth)) ?
        LevelWidth'(age_wide - (PtrWidth + 1)'(Depth)) : LevelWidth'(age_wide);
    assign entry_valid[place] = entry_age[place] < level_q;
    assign entry[place] = mem[place];
  end

endmodule

bind mrs_fifo mrs_reorder_fifo_view #(
    .Width(Width),
    .Depth(Depth)
) u_view (
    .rst_n      (rst_n),
    .mem        (mem),
    .write_ptr  (write_ptr),
    .read_ptr   (read_ptr),
    .level_q    (level_q),
    .full_q     (full_q),
    .empty_q    (empty_q),
    .entry      (),
    .entry_age  (),
    .entry_valid()
);
