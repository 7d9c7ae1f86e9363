// Reorder

module mrs_reorder #(
    parameter int unsigned LogMaxSize = mrs_pkg::LogMaxFftSize,
    parameter int unsigned Entries = mrs_pkg::ReorderEntries
) (
    input  logic                       clk,
    input  logic                       rst_n,
    output logic                       ro_fft_advance,
    input  mrs_pkg::fft_cplx_t         fft_ro_data,
    input  mrs_pkg::fft_tag_t          fft_ro_tag,
    input  mrs_pkg::xform_desc_t       fft_ro_desc,
    output logic                       ro_sink_valid,
    input  logic                       ro_sink_ready,
    output mrs_pkg::sample_t           ro_sink_sample,
    output mrs_pkg::xform_tag_t        ro_sink_tag,
    input  logic                 [1:0] host_ro_inject,
    output logic                       ro_host_saturate,
    output logic                       ro_host_ecc_single,
    output logic                       ro_host_ecc_double
);

  import mrs_pkg::EccWordWidth;
  import mrs_pkg::LogMinFftSize;
  import mrs_pkg::size_code_t;
  import mrs_pkg::xform_desc_t;

  localparam int unsigned NumBanks = 2;
  localparam int unsigned AddrWidth = $clog2(Entries);
  localparam int unsigned RowWidth = AddrWidth - 1;

  // One extra bit tells a full ring from an empty one
  localparam int unsigned RingPtrWidth = AddrWidth + 1;

  // The ring holds at most one region per eight entries. The region store
  // keeps a margin of four records, so reduced rings still get eight.
  localparam int unsigned MinRegionDepth = 8;
  localparam int unsigned RegionDepth = (Entries >> LogMinFftSize) < MinRegionDepth ?
      MinRegionDepth : Entries >> LogMinFftSize;

  // Reduced sizes are for the formal proofs
  if (Entries != (1 << AddrWidth) || Entries < (2 << LogMaxSize) ||
      LogMaxSize > mrs_pkg::LogMaxFftSize) begin : g_size_check
    $error(
        "mrs_reorder: %0d entries do not fit transforms of up to %0d points",
        Entries,
        1 << LogMaxSize
    );
  end

  logic phase_q;
  logic load_write;
  logic [RingPtrWidth-1:0] read_write_free_ptr;
  logic desc_write_space;
  logic write_desc_valid;
  xform_desc_t write_desc_desc;
  size_code_t write_desc_size;
  logic write_desc_overflow;
  logic desc_read_valid;
  logic desc_read_ready;
  xform_desc_t desc_read_desc;
  size_code_t desc_read_size;
  logic desc_read_overflow;
  logic write_ring_valid;
  logic [RowWidth-1:0] write_ring_row[NumBanks];
  logic [EccWordWidth-1:0] write_ring_code[NumBanks];
  logic write_read_region_done;
  logic read_ring_valid;
  logic [RowWidth-1:0] read_ring_row;
  logic [EccWordWidth-1:0] ring_read_code[NumBanks];

  // Alternate the slots, commands for a write slot load in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign load_write = !phase_q;

  mrs_reorder_write #(
      .LogMaxSize  (LogMaxSize),
      .NumBanks    (NumBanks),
      .RowWidth    (RowWidth),
      .RingPtrWidth(RingPtrWidth)
  ) u_write (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fft_ro_data           (fft_ro_data),
      .fft_ro_tag            (fft_ro_tag),
      .fft_ro_desc           (fft_ro_desc),
      .ro_fft_advance        (ro_fft_advance),
      .host_ro_inject        (host_ro_inject),
      .ro_host_saturate      (ro_host_saturate),
      .sched_write_load      (load_write),
      .read_write_free_ptr   (read_write_free_ptr),
      .desc_write_space      (desc_write_space),
      .write_desc_valid      (write_desc_valid),
      .write_desc_desc       (write_desc_desc),
      .write_desc_size       (write_desc_size),
      .write_desc_overflow   (write_desc_overflow),
      .write_ring_valid      (write_ring_valid),
      .write_ring_row        (write_ring_row),
      .write_ring_code       (write_ring_code),
      .write_read_region_done(write_read_region_done)
  );

  mrs_reorder_desc #(
      .Depth(RegionDepth)
  ) u_desc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_desc_load_write(load_write),
      .write_desc_valid     (write_desc_valid),
      .write_desc_desc      (write_desc_desc),
      .write_desc_size      (write_desc_size),
      .write_desc_overflow  (write_desc_overflow),
      .desc_write_space     (desc_write_space),
      .desc_read_valid      (desc_read_valid),
      .desc_read_ready      (desc_read_ready),
      .desc_read_desc       (desc_read_desc),
      .desc_read_size       (desc_read_size),
      .desc_read_overflow   (desc_read_overflow)
  );

  mrs_reorder_ring #(
      .NumBanks(NumBanks),
      .RowWidth(RowWidth)
  ) u_ring (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_ring_load_write(load_write),
      .write_ring_valid     (write_ring_valid),
      .write_ring_row       (write_ring_row),
      .write_ring_code      (write_ring_code),
      .read_ring_valid      (read_ring_valid),
      .read_ring_row        (read_ring_row),
      .ring_read_code       (ring_read_code)
  );

  mrs_reorder_read #(
      .LogMaxSize  (LogMaxSize),
      .NumBanks    (NumBanks),
      .RowWidth    (RowWidth),
      .RingPtrWidth(RingPtrWidth),
      .RegionDepth (RegionDepth)
  ) u_read (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_read_load       (!load_write),
      .desc_read_valid       (desc_read_valid),
      .desc_read_ready       (desc_read_ready),
      .desc_read_desc        (desc_read_desc),
      .desc_read_size        (desc_read_size),
      .desc_read_overflow    (desc_read_overflow),
      .write_read_region_done(write_read_region_done),
      .read_write_free_ptr   (read_write_free_ptr),
      .read_ring_valid       (read_ring_valid),
      .read_ring_row         (read_ring_row),
      .ring_read_code        (ring_read_code),
      .ro_sink_valid         (ro_sink_valid),
      .ro_sink_ready         (ro_sink_ready),
      .ro_sink_sample        (ro_sink_sample),
      .ro_sink_tag           (ro_sink_tag),
      .ro_host_ecc_single    (ro_host_ecc_single),
      .ro_host_ecc_double    (ro_host_ecc_double)
  );

endmodule
