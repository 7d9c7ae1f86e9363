// Angle unit checker

// Concurrent assertions are evaluated at time 0 and at the first clock edges
// from the random initial state, before a reset that started without a
// falling edge has reached every flop, so every property waits two edges

module mrs_angle_chk
  import mrs_pkg::*;
#(
    localparam int unsigned NumPipelines = 2,
    localparam int unsigned PoolWidth = ReorderAddrWidth
) (
    input logic clk,
    input logic rst_n,
    input logic seq_ang_start,
    input logic ang_seq_done,
    input logic pk_ang_valid,
    input logic pk_ang_ready,
    input logic [RecordWidth-1:0] pk_ang_record,
    input logic [FrameIdWidth-1:0] pk_ang_frame,
    input logic ang_cw_valid,
    input logic ang_cw_ready,
    input logic [RecordWidth-1:0] ang_cw_record,
    input logic [FrameIdWidth-1:0] ang_cw_frame,
    input logic ang_dr_gather_valid,
    input logic ang_dr_gather_ready,
    input gather_req_t ang_dr_gather,
    input logic dr_ang_gather_valid,
    // The beat data is checked by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input gather_beat_t dr_ang_gather,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumPipelines-1:0] ang_seq_valid,
    input logic [NumPipelines-1:0] ang_seq_ready,
    input logic [$bits(sample_t)+$bits(xform_desc_t)+1:0] ang_seq0_payload,
    input logic [$bits(sample_t)+$bits(xform_desc_t)+1:0] ang_seq1_payload,
    input logic [NumPipelines-1:0] ang_seq_azimuth,
    input logic [NumPipelines-1:0] route_ang_ready,
    input logic pass_active,
    input logic record_take,
    input logic record_send,
    input logic record_through,
    input logic [NumPipelines-1:0][PoolWidth:0] pool_reserved,
    input logic [PoolWidth:0] pool_region,
    input logic [NumPipelines-1:0] azimuth_start,
    input logic [NumPipelines-1:0] channel_collision,
    input logic [NumPipelines-1:0] line_collision,
    input logic [NumPipelines-1:0] pool_collision,
    input logic [7:0] gathers_outstanding,
    input logic pass_ddm,
    input logic [4:0] pass_rx_count,
    input logic [DdmTxWidth-1:0] pass_last_transmitter,
    input logic [DdmTxWidth-1:0] gather_transmitter,
    input logic request_push,
    input logic request_ready
);

  localparam int unsigned CountWidth = $clog2(MaxDetections + 1);
  localparam int unsigned BaseWidth = 64;
  localparam int unsigned DetectionGathers = 16;
  localparam int unsigned BurstBeats = 16;

  // Count the first clock edges
  bit [1:0] edge_count = 2'd0;
  logic checks_off;
  always @(posedge clk) begin
    if (edge_count != 2'd2) begin
      edge_count <= edge_count + 2'd1;
    end
  end
  assign checks_off = edge_count != 2'd2;

  logic [CountWidth-1:0] taken_q;
  logic [CountWidth-1:0] sent_q;
  logic [BaseWidth-1:0] base_q[MaxDetections];
  logic [FrameIdWidth-1:0] frame_q;
  logic send_pop;
  logic holds_pass_q;

  // Check every stream
  mrs_handshake_chk #(
      .Width(RecordWidth + FrameIdWidth)
  ) u_table_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (pk_ang_valid),
      .ready  (pk_ang_ready),
      .payload({pk_ang_frame, pk_ang_record})
  );

  mrs_handshake_chk #(
      .Width(RecordWidth + FrameIdWidth)
  ) u_record_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ang_cw_valid),
      .ready  (ang_cw_ready),
      .payload({ang_cw_frame, ang_cw_record})
  );

  mrs_handshake_chk #(
      .Width($bits(gather_req_t))
  ) u_gather_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ang_dr_gather_valid),
      .ready  (ang_dr_gather_ready),
      .payload(ang_dr_gather)
  );

  mrs_handshake_chk #(
      .Width($bits(ang_seq0_payload))
  ) u_seq0_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ang_seq_valid[0]),
      .ready  (ang_seq_ready[0]),
      .payload(ang_seq0_payload)
  );

  mrs_handshake_chk #(
      .Width($bits(ang_seq1_payload))
  ) u_seq1_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (ang_seq_valid[1]),
      .ready  (ang_seq_ready[1]),
      .payload(ang_seq1_payload)
  );

  // Check that transform outputs are always taken
  assert property (@(posedge clk) disable iff (!rst_n || checks_off) route_ang_ready == '1)
  else $error("mrs_angle_chk: route ready is not 1");

  // Check that records leave in the order they were taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holds_pass_q <= 1'b0;
    end else if (record_send || record_through) begin
      holds_pass_q <= record_send;
    end
  end

  assign send_pop = ang_cw_valid && ang_cw_ready && holds_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (seq_ang_start) begin
      taken_q <= '0;
    end else if (record_take) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (record_take) begin
      base_q[taken_q[CountWidth-2:0]] <= pk_ang_record[BaseWidth-1:0];
      frame_q <= pk_ang_frame;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (seq_ang_start) begin
      sent_q <= '0;
    end else if (send_pop) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      send_pop |-> sent_q < taken_q && ang_cw_frame == frame_q &&
      ang_cw_record[BaseWidth-1:0] == base_q[sent_q[CountWidth-2:0]])
  else $error("mrs_angle_chk: record %0d out of order", sent_q);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off) ang_seq_done |-> $past(
      pass_active
  ) && !pass_active)
  else $error("mrs_angle_chk: done outside the end of a pass");

  // Check the spectra pools and that every transform has its reservation
  for (genvar pipe = 0; pipe < NumPipelines; pipe++) begin : g_pipe
    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        pool_reserved[pipe] <= (PoolWidth + 1)'(ReorderEntries))
    else $error("mrs_angle_chk: pool %0d over-reserved", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        ang_seq_valid[pipe] && ang_seq_azimuth[pipe] |->
        pool_reserved[pipe] >= pool_region && pool_region != '0)
    else $error("mrs_angle_chk: transform offered on %0d without its reservation", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off)
        azimuth_start[pipe] |-> pool_reserved[pipe] + pool_region <=
        (PoolWidth + 1)'(ReorderEntries))
    else $error("mrs_angle_chk: detection started on %0d without pool room", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) !channel_collision[pipe])
    else $error("mrs_angle_chk: channel buffer read and write met on %0d", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) !line_collision[pipe])
    else $error("mrs_angle_chk: power line read and write met on %0d", pipe);

    assert property (@(posedge clk) disable iff (!rst_n || checks_off) !pool_collision[pipe])
    else $error("mrs_angle_chk: pool read granted against a write on %0d", pipe);
  end

  // Check the gathers in flight, T per detection in a DDM frame
  logic [8:0] gathers_allowed;
  assign gathers_allowed = 9'(DetectionGathers) * (9'(pass_last_transmitter) + 9'd1);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      9'(gathers_outstanding) <= gathers_allowed)
  else
    $error(
        "mrs_angle_chk: %0d gathers in flight, at most %0d", gathers_outstanding, gathers_allowed
    );

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      dr_ang_gather_valid |-> gathers_outstanding != '0)
  else $error("mrs_angle_chk: gathered beat without a gather in flight");

  // Check that the beats of one gather arrive together under one tag
  logic beat_open_q;
  logic [GatherTagWidth-1:0] beat_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_open_q <= 1'b0;
    end else if (dr_ang_gather_valid) begin
      beat_open_q <= !dr_ang_gather.last;
    end
  end

  always_ff @(posedge clk) begin
    if (dr_ang_gather_valid) begin
      beat_tag_q <= dr_ang_gather.tag;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      dr_ang_gather_valid && beat_open_q |-> dr_ang_gather.tag == beat_tag_q)
  else $error("mrs_angle_chk: gathered beat of another gather inside a gather");

  // Check the DDM gathers of a detection, R beats each and in t order
  logic gather_fire;
  logic [DdmTxWidth-1:0] transmitter_next_q;
  logic [GatherTagWidth-1:0] gather_tag_q;

  assign gather_fire = ang_dr_gather_valid && ang_dr_gather_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transmitter_next_q <= '0;
    end else if (seq_ang_start) begin
      transmitter_next_q <= '0;
    end else if (gather_fire) begin
      transmitter_next_q <= (gather_transmitter == pass_last_transmitter) ? '0 :
          gather_transmitter + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_fire) begin
      gather_tag_q <= ang_dr_gather.tag;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      ang_dr_gather_valid && pass_ddm |-> ang_dr_gather.beats != '0 &&
      ang_dr_gather.beats <= ChannelWidth'(pass_rx_count))
  else
    $error("mrs_angle_chk: DDM gather of %0d beats, R is %0d", ang_dr_gather.beats, pass_rx_count);

  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      gather_fire |-> gather_transmitter == transmitter_next_q &&
      (transmitter_next_q == '0 || ang_dr_gather.tag == gather_tag_q))
  else
    $error(
        "mrs_angle_chk: gather of transmitter %0d tag %0d, expected transmitter %0d",
        gather_transmitter,
        ang_dr_gather.tag,
        transmitter_next_q
    );

  // Cover a DDM gather over a 512-byte boundary and a DDM frame of 12 transmitters
  c_ddm_gather_split :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      gather_fire && pass_ddm &&
      ChannelWidth'(ang_dr_gather.addr[8:5]) + ang_dr_gather.beats > ChannelWidth'(BurstBeats));

  c_ddm_twelve_transmitters :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off)
      gather_fire && pass_ddm && gather_transmitter == DdmTxWidth'(DdmMaxTx - 1));

  // Cover a held record, an abort-free pass end and both pipelines busy
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) ang_cw_valid && !ang_cw_ready);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) ang_seq_valid == '1);

  // Cover a read error inside a gather
  c_gather_error :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) dr_ang_gather_valid && dr_ang_gather.error);

  // Push a detection to the gather requests only while they are ready
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      request_push |-> request_ready)
  else $error("mrs_angle_chk: detection pushed to the gather requests while not ready");

endmodule
