// Non-coherent integration and detection map

module mrs_nci #(
    localparam int unsigned NumPipes = 2
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                route0_nci_valid,
    output logic                                                route0_nci_ready,
    input  mrs_pkg::sample_t                                    route0_nci_sample,
    input  mrs_pkg::xform_tag_t                                 route0_nci_tag,
    input  logic                                                route1_nci_valid,
    output logic                                                route1_nci_ready,
    input  mrs_pkg::sample_t                                    route1_nci_sample,
    input  mrs_pkg::xform_tag_t                                 route1_nci_tag,
    input  mrs_pkg::frame_desc_t [  mrs_pkg::NumFrameSlots-1:0] seq_frames,
    input  logic                 [   mrs_pkg::FrameIdWidth-1:0] seq_nci_frame,
    input  logic                                                cfar_nci_read_valid,
    input  logic                 [    mrs_pkg::MapKeyWidth-1:0] cfar_nci_read_k,
    input  logic                 [mrs_pkg::DopplerBinWidth-1:0] cfar_nci_read_d,
    output logic                 [  mrs_pkg::MapValueWidth-1:0] nci_cfar_read_value,
    output logic                 [  mrs_pkg::RotationWidth-1:0] nci_cfar_read_rotation,
    output logic                 [                NumPipes-1:0] nci_seq_map_writes
);

  localparam int unsigned MapColumnWidth = 2;
  localparam int unsigned MapAddrWidth = 13;

  logic [NumPipes-1:0] route_nci_valid;
  logic [NumPipes-1:0] route_nci_ready;
  mrs_pkg::sample_t [NumPipes-1:0] route_nci_sample;
  mrs_pkg::xform_tag_t [NumPipes-1:0] route_nci_tag;
  logic [NumPipes-1:0] lane_map_write_valid;
  logic [NumPipes-1:0][MapColumnWidth-1:0] lane_map_write_column;
  logic [NumPipes-1:0][MapAddrWidth-1:0] lane_map_write_addr;
  logic [NumPipes-1:0][mrs_pkg::MapValueWidth-1:0] lane_map_write_value;
  logic [NumPipes-1:0][mrs_pkg::RotationWidth-1:0] lane_map_write_rotation;

  // Gather the pipeline streams
  assign route_nci_valid = {route1_nci_valid, route0_nci_valid};
  assign route_nci_sample = {route1_nci_sample, route0_nci_sample};
  assign route_nci_tag = {route1_nci_tag, route0_nci_tag};
  assign route0_nci_ready = route_nci_ready[0];
  assign route1_nci_ready = route_nci_ready[1];

  // Integrate each pipeline on its own, pipeline p carries the bins of parity p
  for (genvar pipe = 0; pipe < NumPipes; pipe++) begin : g_lane
    mrs_nci_lane u_lane (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .route_nci_valid        (route_nci_valid[pipe]),
        .route_nci_ready        (route_nci_ready[pipe]),
        .route_nci_sample       (route_nci_sample[pipe]),
        .route_nci_tag          (route_nci_tag[pipe]),
        .seq_frames             (seq_frames),
        .lane_map_write_valid   (lane_map_write_valid[pipe]),
        .lane_map_write_column  (lane_map_write_column[pipe]),
        .lane_map_write_addr    (lane_map_write_addr[pipe]),
        .lane_map_write_value   (lane_map_write_value[pipe]),
        .lane_map_write_rotation(lane_map_write_rotation[pipe])
    );
  end

  // Hold the map
  mrs_nci_map u_map (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_frames             (seq_frames),
      .seq_nci_frame          (seq_nci_frame),
      .lane_map_write_valid   (lane_map_write_valid),
      .lane_map_write_column  (lane_map_write_column),
      .lane_map_write_addr    (lane_map_write_addr),
      .lane_map_write_value   (lane_map_write_value),
      .lane_map_write_rotation(lane_map_write_rotation),
      .cfar_nci_read_valid    (cfar_nci_read_valid),
      .cfar_nci_read_k        (cfar_nci_read_k),
      .cfar_nci_read_d        (cfar_nci_read_d),
      .nci_cfar_read_value    (nci_cfar_read_value),
      .nci_cfar_read_rotation (nci_cfar_read_rotation)
  );

  // Count one map cell per lane write, a folded cell in a DDM frame
  assign nci_seq_map_writes = lane_map_write_valid;

endmodule
