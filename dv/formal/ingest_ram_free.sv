// Chirp-buffer RAM with free read data

// The proofs look only at control, so every RAM is replaced by one whose read
// data is left undriven. The proof script turns undriven values into inputs
// that are free in every cycle.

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

  logic [Width-1:0] free_data;

  assign rdata = free_data;

endmodule
