// Top-level testbench harness

module mrs_top_tb
  import mrs_pkg::*;
#(
    parameter int unsigned PlayerDepth = 1 << 18,
    parameter int unsigned FftLogMaxSize = LogMaxFftSize,
    parameter int unsigned AngleLogMaxAzimuth = LogMaxAzimuthSize,
    parameter int unsigned IngestNumLanes = NumLanes
) (
    input  logic clk,
    input  logic rst_n,
    output logic irq,
    output logic [7:0] lane_count,

    // Front-end player
    input logic player_load,
    input logic [31:0] player_length,
    output logic player_busy,
    output logic [31:0] player_index,
    output logic [31:0] cycle_count,

    // Host port
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ApbAddrWidth-1:0] apb_paddr,
    input logic [ApbDataWidth-1:0] apb_pwdata,
    input logic [ApbDataWidth/8-1:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // Memory port
    output logic [AxiIdWidth-1:0] axi_awid,
    output logic [AxiAddrWidth-1:0] axi_awaddr,
    output logic [AxiLenWidth-1:0] axi_awlen,
    output logic [2:0] axi_awsize,
    output logic [1:0] axi_awburst,
    output logic axi_awlock,
    output logic [3:0] axi_awcache,
    output logic [2:0] axi_awprot,
    output logic [3:0] axi_awqos,
    output logic axi_awvalid,
    input logic axi_awready,
    output logic [AxiDataWidth-1:0] axi_wdata,
    output logic [AxiStrbWidth-1:0] axi_wstrb,
    output logic axi_wlast,
    output logic axi_wvalid,
    input logic axi_wready,
    input logic [AxiIdWidth-1:0] axi_bid,
    input logic [1:0] axi_bresp,
    input logic axi_bvalid,
    output logic axi_bready,
    output logic [AxiIdWidth-1:0] axi_arid,
    output logic [AxiAddrWidth-1:0] axi_araddr,
    output logic [AxiLenWidth-1:0] axi_arlen,
    output logic [2:0] axi_arsize,
    output logic [1:0] axi_arburst,
    output logic axi_arlock,
    output logic [3:0] axi_arcache,
    output logic [2:0] axi_arprot,
    output logic [3:0] axi_arqos,
    output logic axi_arvalid,
    input logic axi_arready,
    input logic [AxiIdWidth-1:0] axi_rid,
    input logic [AxiDataWidth-1:0] axi_rdata,
    input logic [1:0] axi_rresp,
    input logic axi_rlast,
    input logic axi_rvalid,
    output logic axi_rready
);

  // Player record: delay, events, TX slot, then lane samples with I low.
  // A record holds every lane of the full-size block, and a reduced ingest
  // takes the low lanes of it.
  localparam int unsigned DelayWidth = 20;
  localparam int unsigned HeaderWidth = 32;
  localparam int unsigned LaneBits = NumLanes * 2 * SampleWidth;
  localparam int unsigned RecordWidth = HeaderWidth + LaneBits;
  localparam int unsigned FrameStartBit = LaneBits + 11;
  localparam int unsigned ChirpStartBit = LaneBits + 10;
  localparam int unsigned ValidBit = LaneBits + 9;

  typedef logic [RecordWidth-1:0] record_t;

  record_t player_memory[PlayerDepth];
  string player_file;

  logic player_load_d;
  logic [DelayWidth-1:0] player_wait;
  record_t player_record;
  record_t player_next;

  logic fe_valid;
  sample_word_t [IngestNumLanes-1:0] fe_i;
  sample_word_t [IngestNumLanes-1:0] fe_q;
  logic fe_frame_start;
  logic fe_chirp_start;
  logic [TxSlotWidth-1:0] fe_tx_slot;

  assign lane_count = 8'(IngestNumLanes);

  initial begin
    if (!$value$plusargs("player_file=%s", player_file)) begin
      player_file = "player.hex";
    end
  end

  // Load the stimulus file on request
  always @(posedge clk) begin
    if (player_load) begin
      $readmemh(player_file, player_memory, 0, player_length - 1);
    end
  end

  // Count cycles since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 32'd1;
    end
  end

  assign player_record = player_memory[player_index];
  assign player_next   = player_memory[player_index+1];

  // Replay one record when its delay has passed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      player_load_d <= 1'b0;
      player_busy <= 1'b0;
      player_index <= '0;
      player_wait <= '0;
      fe_valid <= 1'b0;
      fe_frame_start <= 1'b0;
      fe_chirp_start <= 1'b0;
      fe_tx_slot <= '0;
      fe_i <= '0;
      fe_q <= '0;
    end else begin
      player_load_d <= player_load;
      fe_valid <= 1'b0;
      fe_frame_start <= 1'b0;
      fe_chirp_start <= 1'b0;
      if (player_load_d && player_length != 0) begin
        player_busy  <= 1'b1;
        player_index <= '0;
        player_wait  <= player_memory[0][RecordWidth-1-:DelayWidth];
      end else if (player_busy) begin
        if (player_wait <= DelayWidth'(1)) begin
          fe_valid <= player_record[ValidBit];
          fe_frame_start <= player_record[FrameStartBit];
          fe_chirp_start <= player_record[ChirpStartBit];
          fe_tx_slot <= player_record[LaneBits+:TxSlotWidth];
          for (int lane = 0; lane < IngestNumLanes; lane++) begin
            fe_i[lane] <= player_record[2*SampleWidth*lane+:SampleWidth];
            fe_q[lane] <= player_record[2*SampleWidth*lane+SampleWidth+:SampleWidth];
          end
          player_wait  <= player_next[RecordWidth-1-:DelayWidth];
          player_index <= player_index + 32'd1;
          if (player_index + 32'd1 >= player_length) begin
            player_busy <= 1'b0;
          end
        end else begin
          player_wait <= player_wait - DelayWidth'(1);
        end
      end
    end
  end

  // Size the RTL as a reduced netlist was synthesized
`ifdef MRS_NETLIST
  mrs_top u_top (
`else
  mrs_top #(
      .FftLogMaxSize     (FftLogMaxSize),
      .AngleLogMaxAzimuth(AngleLogMaxAzimuth),
      .IngestNumLanes    (IngestNumLanes)
  ) u_top (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq),
      .fe_valid(fe_valid),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_frame_start(fe_frame_start),
      .fe_chirp_start(fe_chirp_start),
      .fe_tx_slot(fe_tx_slot),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock(axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awqos(axi_awqos),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock(axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arqos(axi_arqos),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready)
  );

  // Watch pipeline sharing through the unit ports, which a netlist no longer has
`ifndef MRS_NETLIST
  mrs_load_monitor u_load_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .ro_fft_advance({u_top.ro1_fft_advance, u_top.ro0_fft_advance}),
      .seq_fft_tag({u_top.seq_fft1_tag, u_top.seq_fft0_tag}),
      .seq_fft_desc({u_top.seq_fft1_desc, u_top.seq_fft0_desc}),
      .ing_seq_job_valid(u_top.ing_seq_job_valid),
      .seq_ing_job_ready(u_top.seq_ing_job_ready),
      .post_seq_valid({
        u_top.dr_seq1_valid || u_top.ang_seq1_valid, u_top.dr_seq0_valid || u_top.ang_seq0_valid
      }),
      .seq_host_frame_aborted(u_top.seq_host_event.frame_aborted),
      .monitor_cycle(),
      .monitor_samples(),
      .monitor_range_samples(),
      .monitor_queued_idle(),
      .monitor_queued_hold(),
      .monitor_transitions(),
      .monitor_max_gap(),
      .monitor_max_gap_cycle(),
      .monitor_max_gap_from(),
      .monitor_max_gap_to(),
      .monitor_max_gap_range_ready(),
      .monitor_fresh_starts(),
      .monitor_max_fresh(),
      .monitor_next_ready(),
      .monitor_max_next_gap(),
      .monitor_post_offered(),
      .monitor_abut_range_doppler(),
      .monitor_abut_doppler_range(),
      .monitor_abut_range_change(),
      .monitor_range_jobs(),
      .monitor_range_starts(),
      .monitor_max_range_wait(),
      .monitor_max_range_wait_cycle(),
      .monitor_max_shared_wait(),
      .monitor_aborts(),
      .monitor_abort_cycle()
  );

  // Time the post-processing passes for the frame period tests
  mrs_post_monitor u_post_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(cycle_count),
      .post_start(u_top.u_sequencer.u_post.start_post),
      .ar_fire(axi_arvalid && axi_arready),
      .r_fire(axi_rvalid && axi_rready),
      .doppler_fire({
        u_top.dr_seq1_valid && u_top.dr_seq1_ready, u_top.dr_seq0_valid && u_top.dr_seq0_ready
      }),
      .w_last_fire(axi_wvalid && axi_wready && axi_wlast),
      .b_fire(axi_bvalid && axi_bready),
      .fe_valid(fe_valid),
      .monitor_grant(),
      .monitor_first_read(),
      .monitor_first_data(),
      .monitor_doppler_first(),
      .monitor_doppler_last(),
      .monitor_doppler_samples(),
      .monitor_write_latency_max(),
      .monitor_write_latency_min(),
      .monitor_last_valid()
  );
`endif

endmodule
