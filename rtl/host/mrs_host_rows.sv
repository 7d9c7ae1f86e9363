// Array-map row occupancy

module mrs_host_rows
  import mrs_pkg::*;
#(
    parameter int unsigned NumMapBanks = 4,
    parameter int unsigned NumElevationRows = 1 << ElevationRowWidth
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          apb_map_write,
    input  logic [                                   1:0] apb_map_bank,
    input  logic [                      ApbDataWidth-1:0] apb_map_old_entry,
    input  logic [                      ApbDataWidth-1:0] apb_map_new_entry,
    output logic [NumMapBanks-1:0][NumElevationRows-1:0] rows_populated
);

  localparam int unsigned RowShift = 8;
  localparam int unsigned EnableBit = 31;
  localparam int unsigned CountWidth = $clog2(MaxChannels + 1);

  typedef struct packed {
    logic enable;
    logic [ElevationRowWidth-1:0] row;
  } map_entry_t;

  map_entry_t old_entry;
  map_entry_t new_entry;
  logic [CountWidth-1:0] row_count_q[NumMapBanks][NumElevationRows];

  assign old_entry = '{
          enable: apb_map_old_entry[EnableBit],
          row: apb_map_old_entry[RowShift+:ElevationRowWidth]
      };
  assign new_entry = '{
          enable: apb_map_new_entry[EnableBit],
          row: apb_map_new_entry[RowShift+:ElevationRowWidth]
      };

  // Move the entry from its old row count to its new one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < NumMapBanks; bank++) begin
        for (int unsigned row = 0; row < NumElevationRows; row++) begin
          row_count_q[bank][row] <= '0;
        end
      end
    end else if (apb_map_write) begin
      for (int unsigned row = 0; row < NumElevationRows; row++) begin
        if (old_entry.enable && old_entry.row == ElevationRowWidth'(row) &&
            !(new_entry.enable && new_entry.row == ElevationRowWidth'(row))) begin
          row_count_q[apb_map_bank][row] <= row_count_q[apb_map_bank][row] - 1'b1;
        end
        if (new_entry.enable && new_entry.row == ElevationRowWidth'(row) &&
            !(old_entry.enable && old_entry.row == ElevationRowWidth'(row))) begin
          row_count_q[apb_map_bank][row] <= row_count_q[apb_map_bank][row] + 1'b1;
        end
      end
    end
  end

  // Flag the rows that hold an enabled entry
  always_comb begin
    for (int unsigned bank = 0; bank < NumMapBanks; bank++) begin
      for (int unsigned row = 0; row < NumElevationRows; row++) begin
        rows_populated[bank][row] = row_count_q[bank][row] != '0;
      end
    end
  end

endmodule
