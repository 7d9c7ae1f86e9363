// Detection table and record stream

module mrs_peak_table (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        pass_table_start,
    input  logic [               mrs_pkg::BinWidth-1:0] pass_table_bin_start,
    input  logic [            mrs_pkg::MapKeyWidth-1:0] pass_table_bin_last,
    input  logic [                                 3:0] pass_table_log_doppler,
    input  logic                                        window_table_valid,
    input  logic                                        window_table_peak,
    input  logic                                        window_table_front,
    input  logic                                        window_table_last,
    input  logic [            mrs_pkg::MapKeyWidth-1:0] window_table_k,
    input  logic [        mrs_pkg::DopplerBinWidth-1:0] window_table_d,
    input  logic [          mrs_pkg::MapValueWidth-1:0] window_table_value,
    input  logic [          mrs_pkg::RotationWidth-1:0] window_table_rotation,
    input  logic [          mrs_pkg::MapValueWidth-1:0] window_table_statistic,
    output logic                                        pk_ang_valid,
    input  logic                                        pk_ang_ready,
    output logic [           mrs_pkg::AxiDataWidth-1:0] pk_ang_record,
    output logic                                        pk_seq_done,
    output logic [$clog2(mrs_pkg::MaxDetections+1)-1:0] pk_seq_count,
    output logic [                                31:0] pk_seq_overflow
);

  import mrs_pkg::AxiDataWidth;
  import mrs_pkg::BinWidth;
  import mrs_pkg::DopplerBinWidth;
  import mrs_pkg::MapKeyWidth;
  import mrs_pkg::MapValueWidth;
  import mrs_pkg::MaxDetections;
  import mrs_pkg::RotationWidth;
  import mrs_pkg::detection_record_t;

  localparam int unsigned AddrWidth = $clog2(MaxDetections);
  localparam int unsigned CountWidth = $clog2(MaxDetections + 1);
  localparam int unsigned OverflowWidth = 32;
  localparam int unsigned FieldWidth = 16;
  localparam int unsigned RangeBinWidth = BinWidth + 1;
  localparam logic [CountWidth-1:0] CountFull = CountWidth'(MaxDetections);

  // Output FIFO, deep enough for the two reads in flight and one waiting beat
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutLevelWidth = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [MapKeyWidth-1:0] k;
    logic [DopplerBinWidth-1:0] d;
    logic [RotationWidth-1:0] rotation;
    logic [MapValueWidth-1:0] value;
    logic [MapValueWidth-1:0] statistic;
  } entry_t;

  typedef struct packed {
    logic [RangeBinWidth-1:0]   range_bin;
    logic [DopplerBinWidth-1:0] doppler_bin;
    logic [RotationWidth-1:0]   rotation;
    logic [MapValueWidth-1:0]   value;
    logic [MapValueWidth-1:0]   statistic;
  } beat_t;

  logic [CountWidth-1:0] count_q;
  logic [OverflowWidth-1:0] overflow_q;
  logic [CountWidth-1:0] rest_q;
  logic [AddrWidth-1:0] front_q;
  logic [AddrWidth-1:0] base_q;
  logic [AddrWidth-1:0] list_first;
  logic [AddrWidth-1:0] write_addr;
  logic full;
  logic rest_full;
  logic write;
  entry_t write_entry;
  logic list_q;
  logic [CountWidth-1:0] issued_q;
  logic [CountWidth-1:0] sent_q;
  logic issue;
  logic table_en_s0;
  logic table_we_s0;
  logic [AddrWidth-1:0] table_addr_s0;
  entry_t table_wdata_s0;
  logic read_s0;
  logic read_s1;
  entry_t read_entry_s1;
  logic valid_s2;
  entry_t entry_s2;
  beat_t beat_s2;
  logic [OutLevelWidth-1:0] out_level;
  logic [OutLevelWidth-1:0] out_claimed;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t out_beat;
  logic pop;
  logic done_q;
  detection_record_t record;

  // Count the peaks of the pass, the first 4,096 in pass order are kept
  assign full = (count_q == CountFull);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      overflow_q <= '0;
    end else if (pass_table_start) begin
      count_q <= '0;
      overflow_q <= '0;
    end else if (window_table_valid && window_table_peak) begin
      if (full) begin
        overflow_q <= overflow_q + 1'b1;
      end else begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Place the table as a ring starting at K. Column 0 is decided last, so its
  // peaks are written downwards from K - 1 and overwrite exactly the peaks of
  // the other columns that fall beyond the table.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= '0;
    end else begin
      base_q <= pass_table_bin_last + 1'b1;
    end
  end

  assign rest_full = (rest_q == CountFull);
  assign write = window_table_valid && window_table_peak && (window_table_front || !rest_full);
  assign write_addr = window_table_front ? (base_q - 1'b1 - front_q) : (base_q + rest_q[AddrWidth-1:0]);
  assign list_first = base_q - front_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rest_q  <= '0;
      front_q <= '0;
    end else if (pass_table_start) begin
      rest_q  <= '0;
      front_q <= '0;
    end else if (write) begin
      if (window_table_front) begin
        front_q <= front_q + 1'b1;
      end else begin
        rest_q <= rest_q + 1'b1;
      end
    end
  end

  assign write_entry = '{
          k: window_table_k,
          d: window_table_d,
          rotation: window_table_rotation,
          value: window_table_value,
          statistic: window_table_statistic
      };

  // Read the table in order once the last cell is decided
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_q <= 1'b0;
    end else if (window_table_valid && window_table_last) begin
      list_q <= 1'b1;
    end else if (done_q) begin
      list_q <= 1'b0;
    end
  end

  assign out_claimed = out_level + OutLevelWidth'(read_s0) + OutLevelWidth'(read_s1) +
      OutLevelWidth'(valid_s2);
  assign issue = list_q && !done_q && (issued_q != count_q) &&
      (out_claimed < OutLevelWidth'(OutDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (pass_table_start) begin
      issued_q <= '0;
    end else if (issue) begin
      issued_q <= issued_q + 1'b1;
    end
  end

  // Register the table command, so the address add and select do not run into
  // the pins of the macros, which are spread over the table's rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_en_s0 <= 1'b0;
      table_we_s0 <= 1'b0;
    end else begin
      table_en_s0 <= write || issue;
      table_we_s0 <= write;
    end
  end

  always_ff @(posedge clk) begin
    if (write || issue) begin
      table_addr_s0  <= write ? write_addr : list_first + issued_q[AddrWidth-1:0];
      table_wdata_s0 <= write_entry;
    end
  end

  mrs_ram_sp #(
      .Depth(MaxDetections),
      .Width($bits(entry_t))
  ) u_table (
      .clk  (clk),
      .en   (table_en_s0),
      .we   (table_we_s0),
      .addr (table_addr_s0),
      .wdata(table_wdata_s0),
      .rdata(read_entry_s1)
  );

  // Register the read data and form the range bin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s0  <= 1'b0;
      read_s1  <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      read_s0  <= issue;
      read_s1  <= read_s0;
      valid_s2 <= read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_s1) begin
      entry_s2 <= read_entry_s1;
    end
  end

  // Resolve the Doppler bin r = j + s x Ld, which is d itself in a TDM frame
  assign beat_s2 = '{
          range_bin: RangeBinWidth'(pass_table_bin_start) + RangeBinWidth'(entry_s2.k),
          doppler_bin:
          entry_s2.d
          | (
          DopplerBinWidth'(entry_s2.rotation) << pass_table_log_doppler
          ),
          rotation: entry_s2.rotation,
          value: entry_s2.value,
          statistic: entry_s2.statistic
      };

  // Queue the beats for the cube writer
  mrs_fifo #(
      .Width($bits(beat_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2),
      .in_ready (out_push_ready),
      .in_data  (beat_s2),
      .out_valid(pk_ang_valid),
      .out_ready(pk_ang_ready),
      .out_data (out_beat),
      .level    (out_level)
  );

  assign pop = pk_ang_valid && pk_ang_ready;

  always_comb begin
    record = '0;
    record.range = FieldWidth'(out_beat.range_bin);
    record.doppler = FieldWidth'(out_beat.doppler_bin);
    record.value = out_beat.value;
    record.statistic = out_beat.statistic;
    record.rotation = out_beat.rotation;
  end

  assign pk_ang_record = record;

  // Signal the end of the list once every record is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else if (pass_table_start) begin
      sent_q <= '0;
    end else if (pop) begin
      sent_q <= sent_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= list_q && !done_q && (sent_q == count_q);
    end
  end

  assign pk_seq_done = done_q;
  assign pk_seq_count = count_q;
  assign pk_seq_overflow = overflow_q;

endmodule
