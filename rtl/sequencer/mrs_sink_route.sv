// Reorder output router

module mrs_sink_route #(
    parameter bit NciPresent   = 1'b1,
    parameter bit AnglePresent = 1'b1
) (
    input  logic                ro_sink_valid,
    output logic                ro_sink_ready,
    input  mrs_pkg::sample_t    ro_sink_sample,
    input  mrs_pkg::xform_tag_t ro_sink_tag,
    output logic                route_cw_valid,
    input  logic                route_cw_ready,
    output mrs_pkg::sample_t    route_cw_sample,
    output mrs_pkg::xform_tag_t route_cw_tag,
    output logic                route_nci_valid,
    input  logic                route_nci_ready,
    output mrs_pkg::sample_t    route_nci_sample,
    output mrs_pkg::xform_tag_t route_nci_tag,
    output logic                route_ang_valid,
    input  logic                route_ang_ready,
    output mrs_pkg::sample_t    route_ang_sample,
    output mrs_pkg::xform_tag_t route_ang_tag,
    output logic                route_seq_done,
    output mrs_pkg::xform_tag_t route_seq_tag,
    output logic                route_seq_ecc_error
);

  import mrs_pkg::JobRange;
  import mrs_pkg::JobDoppler;
  import mrs_pkg::JobAzimuth;
  import mrs_pkg::JobElevation;

  logic is_range;
  logic is_doppler;
  logic is_angle;
  logic nci_ready;
  logic ang_ready;

  // Decode the job of the sample
  assign is_range = (ro_sink_tag.job == JobRange);
  assign is_doppler = (ro_sink_tag.job == JobDoppler);
  assign is_angle = (ro_sink_tag.job == JobAzimuth) || (ro_sink_tag.job == JobElevation);

  // Treat a missing consumer as always ready, the checker flags any sample sent to it
  assign nci_ready = NciPresent ? route_nci_ready : 1'b1;
  assign ang_ready = AnglePresent ? route_ang_ready : 1'b1;

  // Offer a Doppler sample to each side only while the other side is ready,
  // so both take it in the same cycle
  assign route_cw_valid = ro_sink_valid && (is_range || (is_doppler && nci_ready));
  assign route_nci_valid = NciPresent && ro_sink_valid && is_doppler && route_cw_ready;
  assign route_ang_valid = AnglePresent && ro_sink_valid && is_angle;

  always_comb begin
    ro_sink_ready = ang_ready;
    if (is_range) begin
      ro_sink_ready = route_cw_ready;
    end else if (is_doppler) begin
      ro_sink_ready = route_cw_ready && nci_ready;
    end
  end

  assign route_cw_sample = ro_sink_sample;
  assign route_cw_tag = ro_sink_tag;
  assign route_nci_sample = ro_sink_sample;
  assign route_nci_tag = ro_sink_tag;
  assign route_ang_sample = ro_sink_sample;
  assign route_ang_tag = ro_sink_tag;

  // Report the last sample of every transform
  assign route_seq_done = ro_sink_valid && ro_sink_ready && ro_sink_tag.last;
  assign route_seq_tag = ro_sink_tag;

  // Report every sample that carries a double-bit error
  assign route_seq_ecc_error = ro_sink_valid && ro_sink_ready && ro_sink_tag.ecc_error;

endmodule
