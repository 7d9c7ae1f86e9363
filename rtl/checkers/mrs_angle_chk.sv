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
    input logic                                                                clk,
    input logic                                                                rst_n,
    input logic                                                                seq_ang_start,
    input logic                                                                ang_seq_done,
    input logic                                                                pk_ang_valid,
    input logic                                                                pk_ang_ready,
    input logic         [                        RecordWidth-1:0]              pk_ang_record,
    input logic         [                       FrameIdWidth-1:0]              pk_ang_frame,
    input logic                                                                ang_cw_valid,
    input logic                                                                ang_cw_ready,
    input logic         [                        RecordWidth-1:0]              ang_cw_record,
    input logic         [                       FrameIdWidth-1:0]              ang_cw_frame,
    input logic                                                                ang_dr_gather_valid,
    input logic                                                                ang_dr_gather_ready,
    input gather_req_t                                                         ang_dr_gather,
    input logic                                                                dr_ang_gather_valid,
    // The beat data is checked by the testbench
    /* verilator lint_off UNUSEDSIGNAL */
    input gather_beat_t                                                        dr_ang_gather,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         [                       NumPipelines-1:0]              ang_seq_valid,
    input logic         [                       NumPipelines-1:0]              ang_seq_ready,
    input logic         [$bits(sample_t)+$bits(xform_desc_t)+1:0]              ang_seq0_payload,
    input logic         [$bits(sample_t)+$bits(xform_desc_t)+1:0]              ang_seq1_payload,
    input logic         [                       NumPipelines-1:0]              ang_seq_azimuth,
    input logic         [                       NumPipelines-1:0]              route_ang_ready,
    input logic                                                                pass_active,
    input logic                                                                record_take,
    input logic                                                                record_send,
    input logic                                                                record_through,
    input logic         [                       NumPipelines-1:0][PoolWidth:0] pool_reserved,
    input logic         [                            PoolWidth:0]              pool_region,
    input logic         [                       NumPipelines-1:0]              azimuth_start,
    input logic         [                       NumPipelines-1:0]              channel_collision,
    input logic         [                       NumPipelines-1:0]              line_collision,
    input logic         [                       NumPipelines-1:0]              pool_collision,
    input logic         [                                    5:0]              gathers_outstanding
);

  localparam int unsigned CountWidth = $clog2(MaxDetections + 1);
  localparam int unsigned BaseWidth = 64;
  localparam int unsigned MaxGathers = 16;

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

  // Check the gathers in flight
  assert property (@(posedge clk) disable iff (!rst_n || checks_off)
      gathers_outstanding <= 6'(MaxGathers))
  else $error("mrs_angle_chk: more than %0d gathers in flight", MaxGathers);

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

  // Cover a held record, an abort-free pass end and both pipelines busy
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) ang_cw_valid && !ang_cw_ready);
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) ang_seq_valid == '1);

  // Cover a read error inside a gather
  c_gather_error :
  cover property (@(posedge clk) disable iff (!rst_n || checks_off) dr_ang_gather_valid && dr_ang_gather.error);

endmodule
