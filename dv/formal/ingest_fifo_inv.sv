// Flop FIFO helper invariants

module mrs_ingest_fifo_inv #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic [                            Width-1:0] mem           [Depth],
    input  logic [((Depth > 1) ? $clog2(Depth) : 1)-1:0] write_ptr,
    input  logic [((Depth > 1) ? $clog2(Depth) : 1)-1:0] read_ptr,
    input  logic [                $clog2(Depth + 1)-1:0] level_q,
    input  logic                                         full_q,
    input  logic                                         empty_q,
    output logic [                            Depth-1:0] entry_valid,
    output logic [                            Depth-1:0] entry_youngest,
    output logic [                            Depth-1:0] entry_top,
    output logic [                            Depth-1:0] entry_next,
    output logic [                            Depth-1:0] entry_low
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned LevelWidth = $clog2(Depth + 1);

  logic [LevelWidth-1:0] distance;
  logic level_legal;
  logic flags_legal;
  logic pointers_legal;

  // Compare the level with the pointer distance
  assign distance = (write_ptr >= read_ptr) ? LevelWidth'(write_ptr - read_ptr) :
      LevelWidth'(Depth) - LevelWidth'(read_ptr - write_ptr);
  assign level_legal = level_q <= LevelWidth'(Depth);
  assign flags_legal = full_q == (level_q == LevelWidth'(Depth)) && empty_q == (level_q == '0);
  assign pointers_legal = (PtrWidth + 1)'(write_ptr) < (PtrWidth + 1)'(Depth) &&
      (PtrWidth + 1)'(read_ptr) < (PtrWidth + 1)'(Depth) &&
      (distance == level_q || (write_ptr == read_ptr && full_q));

  always_comb begin
    if (rst_n) begin
      assert (level_legal);
      assert (flags_legal);
      assert (pointers_legal);
    end
  end

  // Mark the occupied entries and the youngest one. List them by storage
  // place rather than by age, to keep the memory out of any multiplexer.
  for (genvar place = 0; place < Depth; place++) begin : g_entry
    logic [PtrWidth:0] age_wide;
    logic [LevelWidth-1:0] age;

    assign age_wide = (PtrWidth + 1)'(place) + (PtrWidth + 1)'(Depth) - (PtrWidth + 1)'(read_ptr);
    assign age = (age_wide >= (PtrWidth + 1)'(Depth)) ?
        LevelWidth'(age_wide - (PtrWidth + 1)'(Depth)) : LevelWidth'(age_wide);
    assign entry_valid[place] = age < level_q;
    assign entry_youngest[place] = age + 1'b1 == level_q;
    assign entry_top[place] = mem[place][Width-1];
    assign entry_next[place] = mem[place][Width-2];
    assign entry_low[place] = mem[place][0];
  end

endmodule

// Keep the level, flags and pointers of every FIFO in step
bind mrs_fifo mrs_ingest_fifo_inv #(
    .Width(Width),
    .Depth(Depth)
) u_fifo_inv (
    .clk           (clk),
    .rst_n         (rst_n),
    .mem           (mem),
    .write_ptr     (write_ptr),
    .read_ptr      (read_ptr),
    .level_q       (level_q),
    .full_q        (full_q),
    .empty_q       (empty_q),
    .entry_valid   (),
    .entry_youngest(),
    .entry_top     (),
    .entry_next    (),
    .entry_low     ()
);
