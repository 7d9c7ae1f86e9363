// Angle record order

module mrs_angle_records
  import mrs_pkg::*;
#(
    localparam int unsigned NumPipelines = 2,
    localparam int unsigned NumContexts  = 32,
    localparam int unsigned ContextWidth = $clog2(NumContexts)
) (
    input logic clk,
    input logic rst_n,
    input logic seq_ang_start,
    input logic [NumFrameSlots-1:0] frame_post_enable,
    input logic [NumFrameSlots-1:0] frame_angle_enable,
    input logic pass_active,
    input logic pass_abort,
    input logic pass_halt,
    input logic [FrameIdWidth-1:0] pass_frame,
    input logic tables_ready,
    input logic pk_ang_valid,
    output logic pk_ang_ready,
    input logic [RecordWidth-1:0] pk_ang_record,
    input logic [FrameIdWidth-1:0] pk_ang_frame,
    output logic request_valid,
    input logic request_ready,
    output logic [GatherTagWidth-1:0] request_tag,
    input logic [NumPipelines-1:0] lane_take_ready,
    input logic [NumPipelines-1:0][ContextWidth-1:0] lane_take_context,
    output logic [NumPipelines-1:0] lane_take_valid,
    output logic [IndexWidth-1:0] take_index,
    input logic intake_valid,
    input logic intake_lane,
    output logic [NumPipelines-1:0] lane_beat_valid,
    input logic [NumPipelines-1:0] lane_record_valid,
    input detection_record_t [NumPipelines-1:0] lane_record,
    output logic [NumPipelines-1:0] lane_record_take,
    output logic [NumPipelines-1:0] route_ready,
    output logic ang_cw_valid,
    input logic ang_cw_ready,
    output logic [RecordWidth-1:0] ang_cw_record,
    output logic [FrameIdWidth-1:0] ang_cw_frame,
    output logic records_sent
);

  localparam int unsigned CountWidth = $clog2(MaxDetections + 1);

  logic [CountWidth-1:0] taken_q;
  logic [CountWidth-1:0] sent_q;
  logic record_angle;
  logic record_ours;
  logic take_lane;
  logic take;
  logic drop;
  logic pass_through;
  logic send_lane;
  logic send;
  logic out_load;

  // Sort the records: angle frames wait for their pass, the rest pass through
  assign record_angle = frame_post_enable[pk_ang_frame] && frame_angle_enable[pk_ang_frame];
  assign record_ours = pass_active && record_angle && pk_ang_frame == pass_frame;
  assign take_lane = taken_q[0];
  assign drop = pk_ang_valid && record_ours && pass_abort;
  assign take = pk_ang_valid && record_ours && !pass_abort && tables_ready &&
      lane_take_ready[take_lane] && request_ready;
  assign pass_through = pk_ang_valid && !record_angle && !pass_active && out_load;
  assign pk_ang_ready = take || drop || pass_through;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (seq_ang_start) begin
      taken_q <= '0;
    end else if (take) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  // Tag the gather request with the lane and its context
  assign request_valid = take;
  assign request_tag = {take_lane, lane_take_context[take_lane]};
  assign take_index = IndexWidth'(taken_q);

  // Run detection i on pipeline i mod 2
  for (genvar lane = 0; lane < NumPipelines; lane++) begin : g_lane
    assign lane_take_valid[lane]  = take && take_lane == lane[0];
    assign lane_beat_valid[lane]  = intake_valid && !pass_halt && intake_lane == lane[0];
    assign lane_record_take[lane] = send && send_lane == lane[0];
  end

  // Take the pipeline outputs in every cycle
  assign route_ready = '1;

  // Send the records in the order they were taken
  assign send_lane = sent_q[0];
  assign out_load = !ang_cw_valid || ang_cw_ready;
  assign send = pass_active && !pass_abort && out_load && sent_q != taken_q &&
      lane_record_valid[send_lane];
  assign records_sent = sent_q == taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (seq_ang_start) begin
      sent_q <= '0;
    end else if (send) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ang_cw_valid <= 1'b0;
    end else if (out_load) begin
      ang_cw_valid <= send || pass_through;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      ang_cw_record <= lane_record[send_lane];
      ang_cw_frame  <= pass_frame;
    end else if (pass_through) begin
      ang_cw_record <= pk_ang_record;
      ang_cw_frame  <= pk_ang_frame;
    end
  end

endmodule
