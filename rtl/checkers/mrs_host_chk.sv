// Host port checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_host_chk
  import mrs_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           apb_psel,
    input logic                           apb_penable,
    input logic                           apb_pwrite,
    input logic        [ApbAddrWidth-1:0] apb_paddr,
    input logic        [ApbDataWidth-1:0] apb_pwdata,
    input logic        [ApbDataWidth-1:0] apb_prdata,
    input logic                           apb_pready,
    input logic                           apb_pslverr,
    input logic                           apb_table_read,
    input logic                           apb_read_ready,
    input logic                           profile_write,
    input logic                           profile_write_hold,
    input logic                           fe_host_frame_start,
    input logic                           irq,
    input frame_desc_t                    host_seq_profile,
    input logic                           host_seq_commit_pending,
    input logic                           host_seq_profile_valid,
    input logic                           seq_host_commit_taken,
    input logic                           seq_host_commit_refused,
    input logic                           shadow_write,
    input logic                           commit_write,
    input logic                           commit_pending,
    input logic                           table_write,
    input logic        [             3:0] table_write_bank,
    input logic        [            15:0] seq_host_bank_busy,
    input logic                           ctrl_write,
    input logic                           host_seq_abort_post,
    input logic                           host_ing_end_frame,
    input logic        [            31:0] seq_host_aborted_frame,
    input logic                           ing_host_window_valid,
    input logic                           ing_host_window_bank,
    input logic                           dr_host_window_valid,
    input logic        [             1:0] dr_host_window_bank,
    input logic        [             7:0] dr_host_window_index,
    input logic                           ang_host_table_valid,
    input logic                           ang_host_table_map,
    input logic        [             1:0] ang_host_table_bank,
    input logic        [             7:0] ang_host_table_channel
);

  // Count the first clock edges
  bit [1:0] edge_count = 2'd0;
  logic checks_off;
  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end
  assign checks_off = edge_count != 2'd2;

  // Cycles from the first cycle of a new shadow set to a settled check
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SinceWidth = 3;
  localparam logic [1:0] TableRangeWindow = 2'd0;
  localparam logic [1:0] TableDopplerWindow = 2'd1;
  localparam logic [1:0] TableCalibration = 2'd2;
  localparam logic [1:0] TableArrayMap = 2'd3;
  localparam int unsigned FrameStartHold = 4;
  localparam logic [ApbAddrWidth-1:0] CtrlAddress = 16'h0008;
  localparam logic [ApbAddrWidth-1:0] AbortedFrameAddress = 16'h0028;
  localparam int unsigned CtrlEndFrameBit = 8;
  localparam int unsigned CtrlAbortPostBit = 9;

  logic [SinceWidth-1:0] since_write_q;
  logic [FrameStartHold-1:0] frame_start_q;
  logic apb_setup_q;
  logic dr_read_q;
  logic [1:0] dr_bank_q;
  logic [7:0] dr_index_q;
  logic dr_memory_read;
  logic dr_memory_read_q;
  logic ang_read_q;
  logic ang_map_q;
  logic [1:0] ang_bank_q;
  logic [1:0] ang_table;
  logic [7:0] ang_channel_q;
  logic ang_memory_read;
  logic ang_memory_read_q;
  logic apb_first_wait_q;
  logic apb_first_access;
  logic apb_second_access;

  // Count cycles since the shadow set last changed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_write_q <= '0;
    end else if (shadow_write) begin
      since_write_q <= '0;
    end else if (since_write_q != '1) begin
      since_write_q <= since_write_q + 1'b1;
    end
  end

  // Keep the frame-starts of the four cycles before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_start_q <= '0;
    end else begin
      frame_start_q <= {frame_start_q[FrameStartHold-2:0], fe_host_frame_start};
    end
  end

  // Mark the first and second access cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_setup_q <= 1'b0;
      apb_first_wait_q <= 1'b0;
    end else begin
      apb_setup_q <= apb_psel && !apb_penable;
      apb_first_wait_q <= apb_first_access && !apb_pready;
    end
  end

  assign apb_first_access = apb_psel && apb_penable && apb_setup_q;
  assign apb_second_access = apb_psel && apb_penable && apb_first_wait_q;

  // Check the outputs in reset
  assert property (@(posedge clk) disable iff (checks_off) !rst_n |-> !apb_pready)
  else $error("mrs_host_chk: apb_pready high in reset");

  assert property (@(posedge clk) disable iff (checks_off) !rst_n |-> !irq)
  else $error("mrs_host_chk: irq high in reset");

  // Check the requester side of APB4
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) apb_penable |-> apb_psel)
  else $error("mrs_host_chk: penable without psel");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("mrs_host_chk: setup phase not followed by an access phase");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_psel && apb_penable && !apb_pready |=>
      apb_psel && apb_penable && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ))
  else $error("mrs_host_chk: request changed during wait states");

  // Check the completer side of APB4
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) apb_psel |-> !$isunknown(
      apb_pready
  ) && !$isunknown(
      apb_pslverr
  ))
  else $error("mrs_host_chk: pready or pslverr unknown");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) apb_pslverr |-> apb_pready)
  else $error("mrs_host_chk: pslverr without pready");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) apb_pready |-> apb_psel && apb_penable)
  else $error("mrs_host_chk: pready outside an access phase");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_psel && !apb_penable ##1 apb_psel && apb_penable && !apb_table_read &&
      !profile_write_hold |-> apb_pready)
  else $error("mrs_host_chk: register access not done in its first access cycle");

  // Check the fixed wait and the frame-start hold of profile writes
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_first_access && profile_write |-> !apb_pready)
  else $error("mrs_host_chk: profile write done in its first access cycle");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_pready && profile_write |-> frame_start_q == '0)
  else $error("mrs_host_chk: profile write done within four cycles of a frame-start");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_second_access && profile_write && frame_start_q == '0 |-> apb_pready)
  else $error("mrs_host_chk: profile write not done in its second access cycle");

  // Check the table read bound of one wait state
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_second_access && apb_table_read |-> apb_pready)
  else $error("mrs_host_chk: table read waited more than one cycle");

  // Check that a write to a table of entry pairs has read its old pair
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      table_write && table_write_bank[3:2] != TableRangeWindow |-> apb_read_ready)
  else $error("mrs_host_chk: table write without its old entry pair");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_pready && !apb_pwrite && !apb_table_read |-> !$isunknown(
      apb_prdata
  ))
  else $error("mrs_host_chk: read data unknown");

  // Check the commit rules
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      host_seq_commit_pending |-> commit_pending && since_write_q >= SinceWidth'(SettleCycles))
  else $error("mrs_host_chk: commit offered before the check settled");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) host_seq_commit_pending && $past(
      host_seq_commit_pending
  ) |-> $stable(
      host_seq_profile
  ) && $stable(
      host_seq_profile_valid
  ))
  else $error("mrs_host_chk: pending set changed");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) shadow_write |=> !commit_pending)
  else $error("mrs_host_chk: shadow write left the commit pending");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      (seq_host_commit_taken || seq_host_commit_refused) && !commit_write |=> !commit_pending)
  else $error("mrs_host_chk: taken or refused commit still pending");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_host_commit_taken || seq_host_commit_refused |-> host_seq_commit_pending)
  else $error("mrs_host_chk: commit taken or refused while none was offered");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(seq_host_commit_taken && seq_host_commit_refused))
  else $error("mrs_host_chk: commit both taken and refused");

  // Rebuild the DDM limits of a set, every rotation of the occupancy mask
  // compared, as a second reading of the rules the check applies
  // Only the size, loop, CFAR and DDM fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ddm_limits_kept(frame_desc_t profile);
  /* verilator lint_on UNUSEDSIGNAL */
    int unsigned bands;
    int unsigned folded_bins;
    logic kept;
    logic [DdmMaxBands-1:0] occupancy;
    logic [DdmMaxBands-1:0] rotated;
    bands = 1 << profile.ddm.log_bands;
    kept = profile.ddm.log_bands inside {[1 : 4]} && profile.ddm.tx_count inside {[1 : DdmMaxTx]} &&
        int'(profile.ddm.tx_count) < bands &&
        int'(profile.log_loops) >= int'(profile.ddm.log_bands) + $clog2(DdmMinFoldedBins);
    if (kept) begin
      folded_bins = 1 << (profile.log_loops - 4'(profile.ddm.log_bands));
      kept = int'(profile.bin_count) * folded_bins <= MapCells &&
          int'(profile.cfar_doppler.guard) < (folded_bins - 1) >> 1;
      occupancy = '0;
      for (int unsigned tx = 0; tx < DdmMaxTx; tx++) begin
        if (tx < profile.ddm.tx_count) begin
          if (int'(profile.ddm.bands[tx]) >= bands || occupancy[profile.ddm.bands[tx]]) begin
            kept = 1'b0;
          end else begin
            occupancy[profile.ddm.bands[tx]] = 1'b1;
          end
        end
      end
      for (int unsigned step = 1; step < DdmMaxBands; step++) begin
        if (step < bands) begin
          rotated = '0;
          for (int unsigned band = 0; band < DdmMaxBands; band++) begin
            if (band < bands && occupancy[band]) begin
              rotated[(band+step)%bands] = 1'b1;
            end
          end
          if (rotated == occupancy) begin
            kept = 1'b0;
          end
        end
      end
    end
    return kept;
  endfunction

  // Check that an offered DDM set keeps the DDM limits and reaches the units
  // as one TX slot of R channels
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      host_seq_commit_pending && host_seq_profile_valid && host_seq_profile.ddm.enable |->
      ddm_limits_kept(
      host_seq_profile
  ))
  else $error("mrs_host_chk: DDM set offered as valid breaks a DDM limit");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      host_seq_commit_pending && host_seq_profile.ddm.enable |->
      host_seq_profile.tx_slots == TxSlotWidth'(1) &&
      host_seq_profile.channel_count == ChannelWidth'(host_seq_profile.rx_count))
  else $error("mrs_host_chk: DDM set offered with more than one TX slot");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      host_seq_commit_pending && !host_seq_profile.ddm.enable |->
      host_seq_profile.channel_count ==
      ChannelWidth'(host_seq_profile.tx_slots) * ChannelWidth'(host_seq_profile.rx_count))
  else $error("mrs_host_chk: channel count of a TDM set is not T x R");

  // Cover an offered DDM set, valid and refused
  c_ddm_set_valid :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      host_seq_commit_pending && host_seq_profile_valid && host_seq_profile.ddm.enable);

  c_ddm_set_refused :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      seq_host_commit_refused && host_seq_profile.ddm.enable);

  // Check that units never read a bank that the host writes
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      table_write && table_write_bank[3:2] == TableRangeWindow |->
      !(ing_host_window_valid && ing_host_window_bank == table_write_bank[0]))
  else $error("mrs_host_chk: range window bank written while read");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      table_write && table_write_bank[3:2] == TableDopplerWindow |->
      !(dr_host_window_valid && dr_host_window_bank == table_write_bank[1:0]))
  else $error("mrs_host_chk: Doppler window bank written while read");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      table_write && table_write_bank[3] |->
      !(ang_host_table_valid && ang_table == table_write_bank[3:2] &&
        ang_host_table_bank == table_write_bank[1:0]))
  else $error("mrs_host_chk: angle table bank written while read");

  // Cover an angle read beside a write to the other table's bank of the same number
  c_angle_read_beside_write :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      table_write && table_write_bank[3] && ang_host_table_valid &&
      ang_table != table_write_bank[3:2] && ang_host_table_bank == table_write_bank[1:0]);

  // Find the unit reads that need a bank memory, the second entry of a pair
  // read in the cycle after the first is served without one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_read_q <= 1'b0;
      dr_bank_q <= '0;
      dr_index_q <= '0;
      dr_memory_read_q <= 1'b0;
      ang_read_q <= 1'b0;
      ang_map_q <= 1'b0;
      ang_bank_q <= '0;
      ang_channel_q <= '0;
      ang_memory_read_q <= 1'b0;
    end else begin
      dr_read_q <= dr_host_window_valid;
      dr_bank_q <= dr_host_window_bank;
      dr_index_q <= dr_host_window_index;
      dr_memory_read_q <= dr_memory_read;
      ang_read_q <= ang_host_table_valid;
      ang_map_q <= ang_host_table_map;
      ang_bank_q <= ang_host_table_bank;
      ang_channel_q <= ang_host_table_channel;
      ang_memory_read_q <= ang_memory_read;
    end
  end

  assign dr_memory_read = dr_host_window_valid && !(dr_host_window_index[0] && dr_read_q &&
      dr_bank_q == dr_host_window_bank && dr_index_q + 1'b1 == dr_host_window_index);
  assign ang_table = ang_host_table_map ? TableArrayMap : TableCalibration;
  assign ang_memory_read = ang_host_table_valid && !(ang_host_table_channel[0] && ang_read_q &&
      ang_map_q == ang_host_table_map && ang_bank_q == ang_host_table_bank &&
      ang_channel_q + 1'b1 == ang_host_table_channel);

  // Check that no unit reads one bank memory in two cycles running
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      ing_host_window_valid |=> !ing_host_window_valid)
  else $error("mrs_host_chk: range window read in two cycles running");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(dr_memory_read && dr_memory_read_q && dr_bank_q == dr_host_window_bank))
  else $error("mrs_host_chk: Doppler window bank read from memory in two cycles running");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !(ang_memory_read && ang_memory_read_q && ang_map_q == ang_host_table_map &&
        ang_bank_q == ang_host_table_bank))
  else $error("mrs_host_chk: angle table bank read from memory in two cycles running");

  // Check that units read busy banks only
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      ing_host_window_valid |-> seq_host_bank_busy[{TableRangeWindow, 1'b0, ing_host_window_bank}])
  else $error("mrs_host_chk: range window read from a free bank");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      dr_host_window_valid |-> seq_host_bank_busy[{TableDopplerWindow, dr_host_window_bank}])
  else $error("mrs_host_chk: Doppler window read from a free bank");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      ang_host_table_valid |-> seq_host_bank_busy[{ang_table, ang_host_table_bank}])
  else $error("mrs_host_chk: angle table read from a free bank");

  // Cover a table read that waits and a refused commit
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_psel && apb_penable && !apb_pready ##1 apb_pready);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) seq_host_commit_refused);

  // Cover shadow and commit writes on the cycle of a frame-start
  c_shadow_write_at_start :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) shadow_write && fe_host_frame_start);

  c_commit_at_start :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) commit_write && fe_host_frame_start);

  // Check that the command bits pulse once for each CTRL write that sets them
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      ctrl_write |=> host_seq_abort_post == $past(
      apb_pwdata[CtrlAbortPostBit]
  ) && host_ing_end_frame == $past(
      apb_pwdata[CtrlEndFrameBit]
  ))
  else $error("mrs_host_chk: CTRL command bits not passed on");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      !ctrl_write |=> !host_seq_abort_post && !host_ing_end_frame)
  else $error("mrs_host_chk: command pulse without a CTRL write");

  // Check that the command bits read 0 and ABORTED_FRAME is read-only
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_pready && !apb_pwrite && apb_paddr == CtrlAddress |-> apb_prdata[ApbDataWidth-1:1] == '0)
  else $error("mrs_host_chk: CTRL reads a command bit");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_pready && !apb_pwrite && apb_paddr == AbortedFrameAddress |->
      apb_prdata == seq_host_aborted_frame && !apb_pslverr)
  else $error("mrs_host_chk: ABORTED_FRAME read wrong");

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      apb_pready && apb_pwrite && apb_paddr == AbortedFrameAddress |-> apb_pslverr)
  else $error("mrs_host_chk: write to ABORTED_FRAME accepted");

  // Cover an abort command
  c_abort_post_command :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) host_seq_abort_post);

endmodule
