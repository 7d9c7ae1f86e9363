// Ingest event reports

module mrs_ingest_events (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   front_event_stored,
    input  logic                                                   front_event_dropped,
    input  logic                 [                            4:0] front_event_cause,
    input  logic                 [mrs_pkg::ChirpPositionWidth-1:0] front_event_missing,
    input  logic                                                   front_event_extra_sample,
    input  logic                                                   front_event_extra_chirp,
    input  logic                 [                            1:0] lanes_blanked_count,
    input  logic                                                   lanes_blanked_restart,
    input  logic                                                   lanes_blanked_commit,
    input  logic                 [      mrs_pkg::FrameIdWidth-1:0] lanes_blanked_frame,
    input  logic                 [1:0][mrs_pkg::FrameIdWidth-1:0]  jobs_read_frame,
    input  logic                 [1:0][                       1:0] read_events_single,
    input  logic                 [1:0][                       1:0] read_events_double,
    input  logic                 [                            1:0] read_events_half,
    output mrs_pkg::host_event_t                                   ing_host_event,
    output logic                 [ mrs_pkg::ChirpBlankedWidth-1:0] ing_seq_blanked,
    output logic                 [      mrs_pkg::FrameIdWidth-1:0] ing_seq_blanked_frame,
    output logic                                                   ing_seq_ecc_double,
    output logic                 [      mrs_pkg::FrameIdWidth-1:0] ing_seq_ecc_frame
);

  import mrs_pkg::FrameIdWidth;
  import mrs_pkg::NumFrameSlots;
  import mrs_pkg::ChirpBlankedWidth;

  localparam int unsigned NumPorts = 2;
  localparam int unsigned PendingWidth = 4;
  localparam logic [PendingWidth-1:0] PendingMax = '1;

  logic [PendingWidth-1:0] single_pending_q;
  logic [NumFrameSlots-1:0][PendingWidth-1:0] double_pending_q;
  logic ecc_single_q;
  logic ecc_double_q;
  logic [FrameIdWidth-1:0] ecc_frame_q;
  logic [ChirpBlankedWidth-1:0] chirp_blanked_q;
  logic [ChirpBlankedWidth-1:0] blanked_report_q;
  logic [FrameIdWidth-1:0] blanked_frame_q;

  // Queue ECC events, up to four words can be decoded in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single_pending_q <= '0;
      double_pending_q <= '0;
      ecc_single_q <= 1'b0;
      ecc_double_q <= 1'b0;
      ecc_frame_q <= '0;
    end else begin
      logic [PendingWidth+1:0] single_next;
      logic double_sent;
      single_next = (PendingWidth + 2)'(single_pending_q) + (PendingWidth + 2)'(read_events_single[0]) +
          (PendingWidth + 2)'(read_events_single[1]) - (PendingWidth + 2)'(single_pending_q != '0);
      single_pending_q <= (single_next > (PendingWidth + 2)'(PendingMax)) ? PendingMax :
          PendingWidth'(single_next);
      ecc_single_q <= (single_pending_q != '0);

      double_sent = 1'b0;
      ecc_double_q <= 1'b0;
      for (int unsigned frame = 0; frame < NumFrameSlots; frame++) begin
        logic [PendingWidth+1:0] double_next;
        logic send;
        send = !double_sent && (double_pending_q[frame] != '0);
        double_sent = double_sent || send;
        double_next = (PendingWidth + 2)'(double_pending_q[frame]) - (PendingWidth + 2)'(send);
        for (int unsigned port = 0; port < NumPorts; port++) begin
          if (jobs_read_frame[read_events_half[port]] == FrameIdWidth'(frame)) begin
            double_next = double_next + (PendingWidth + 2)'(read_events_double[port]);
          end
        end
        double_pending_q[frame] <= (double_next > (PendingWidth + 2)'(PendingMax)) ? PendingMax :
            PendingWidth'(double_next);
        if (send) begin
          ecc_double_q <= 1'b1;
          ecc_frame_q  <= FrameIdWidth'(frame);
        end
      end
    end
  end

  // Hold the blanked samples of a chirp until its final flush pass, so a
  // chirp dropped after its first writes never counts them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_blanked_q  <= '0;
      blanked_report_q <= '0;
      blanked_frame_q  <= '0;
    end else begin
      blanked_report_q <= '0;
      if (lanes_blanked_commit) begin
        chirp_blanked_q  <= '0;
        blanked_report_q <= chirp_blanked_q + ChirpBlankedWidth'(lanes_blanked_count);
        blanked_frame_q  <= lanes_blanked_frame;
      end else if (lanes_blanked_restart) begin
        chirp_blanked_q <= ChirpBlankedWidth'(lanes_blanked_count);
      end else begin
        chirp_blanked_q <= chirp_blanked_q + ChirpBlankedWidth'(lanes_blanked_count);
      end
    end
  end

  assign ing_seq_ecc_double = ecc_double_q;
  assign ing_seq_blanked = blanked_report_q;
  assign ing_seq_blanked_frame = blanked_frame_q;
  assign ing_seq_ecc_frame = ecc_frame_q;

  // Report the chirp, ECC and blanking events, every other field is 0
  always_comb begin
    ing_host_event = '0;
    ing_host_event.chirp_stored = front_event_stored;
    ing_host_event.chirp_dropped = front_event_dropped;
    ing_host_event.drop_cause = front_event_cause;
    ing_host_event.missing_count = front_event_missing;
    ing_host_event.extra_sample = front_event_extra_sample;
    ing_host_event.extra_chirp = front_event_extra_chirp;
    ing_host_event.ecc_single[0] = ecc_single_q;
    ing_host_event.ecc_double[0] = ecc_double_q;
    ing_host_event.blanked = blanked_report_q;
  end

endmodule
