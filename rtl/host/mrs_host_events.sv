// Host event counters and interrupt status

module mrs_host_events
  import mrs_pkg::*;
#(
    parameter int unsigned WordWidth  = 5,
    parameter int unsigned NumIrqBits = 11
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  host_event_t                    ing_host_event,
    input  host_event_t                    seq_host_event,
    input  host_event_t                    cw_host_event,
    input  host_event_t                    dr_host_event,
    input  logic                           ro0_host_saturate,
    input  logic                           ro0_host_ecc_single,
    input  logic                           ro0_host_ecc_double,
    input  logic                           ro1_host_saturate,
    input  logic                           ro1_host_ecc_single,
    input  logic                           ro1_host_ecc_double,
    input  logic                           seq_host_commit_refused,
    input  logic                           apb_counter_write,
    input  logic        [   WordWidth-1:0] apb_counter_word,
    output logic        [ApbDataWidth-1:0] counter_apb_rdata,
    input  logic                           apb_irq_write,
    input  logic        [  NumIrqBits-1:0] apb_irq_clear,
    input  logic        [  NumIrqBits-1:0] apb_irq_enable,
    output logic        [  NumIrqBits-1:0] irq_status,
    output logic                           irq
);

  localparam int unsigned NumSources = 4;
  localparam int unsigned NumPipelines = 2;
  localparam int unsigned NumWords = 22;
  localparam int unsigned IncWidth = 16;
  localparam int unsigned NumCauses = 5;
  localparam int unsigned CauseMissing = 4;
  localparam int unsigned AddrWordWidth = AxiAddrWidth / 2;

  // Counter words, byte address 0x200 + 4 x word
  localparam int unsigned WordChirpsStored = 0;
  localparam int unsigned WordChirpsDropped = 1;
  localparam int unsigned WordDropCause = 2;
  localparam int unsigned WordExtraSamples = 3;
  localparam int unsigned WordExtraChirps = 4;
  localparam int unsigned WordWriteErrors = 5;
  localparam int unsigned WordReadErrors = 6;
  localparam int unsigned WordWriteAddrLow = 7;
  localparam int unsigned WordWriteAddrHigh = 8;
  localparam int unsigned WordReadAddrLow = 9;
  localparam int unsigned WordReadAddrHigh = 10;
  localparam int unsigned WordEccSingle = 11;
  localparam int unsigned WordEccDouble = 12;
  localparam int unsigned WordFftOverflows = 13;
  localparam int unsigned WordSaturations = 14;
  localparam int unsigned WordFramesDone = 15;
  localparam int unsigned WordFramesAborted = 16;
  localparam int unsigned WordConfigErrors = 17;
  localparam int unsigned WordListOverflows = 18;
  localparam int unsigned WordBusyCycles0 = 19;
  localparam int unsigned WordBusyCycles1 = 20;
  localparam int unsigned WordBlankedSamples = 21;

  // Interrupt bits
  localparam int unsigned IrqFrameDone = 0;
  localparam int unsigned IrqChirpDrop = 1;
  localparam int unsigned IrqAxiWriteError = 2;
  localparam int unsigned IrqAxiReadError = 3;
  localparam int unsigned IrqEccDouble = 4;
  localparam int unsigned IrqListOverflow = 5;
  localparam int unsigned IrqFrameOverrun = 6;
  localparam int unsigned IrqConfigError = 7;
  localparam int unsigned IrqEccSingle = 8;
  localparam int unsigned IrqFftOverflow = 9;
  localparam int unsigned IrqExtraSamples = 10;

  localparam logic [NumWords-1:0] IsCounter = ~(NumWords'(1) << WordDropCause |
      NumWords'(1) << WordWriteAddrLow | NumWords'(1) << WordWriteAddrHigh |
      NumWords'(1) << WordReadAddrLow | NumWords'(1) << WordReadAddrHigh);

  host_event_t source_event[NumSources];
  logic [IncWidth-1:0] increment[NumWords];
  logic [NumCauses-1:0] cause;
  logic write_error;
  logic [AxiAddrWidth-1:0] write_error_addr;
  logic read_error;
  logic [AxiAddrWidth-1:0] read_error_addr;

  logic [IncWidth-1:0] increment_s1[NumWords];
  logic [NumCauses-1:0] cause_s1;
  logic write_error_s1;
  logic [AxiAddrWidth-1:0] write_error_addr_s1;
  logic read_error_s1;
  logic [AxiAddrWidth-1:0] read_error_addr_s1;

  logic [NumWords-1:0] word_clear;
  logic [ApbDataWidth-1:0] count[NumWords];
  logic [NumCauses-1:0] drop_cause_q;
  logic write_error_held_q;
  logic [AxiAddrWidth-1:0] write_error_addr_q;
  logic read_error_held_q;
  logic [AxiAddrWidth-1:0] read_error_addr_q;
  logic [NumIrqBits-1:0] irq_set;

  assign source_event[0] = ing_host_event;
  assign source_event[1] = seq_host_event;
  assign source_event[2] = cw_host_event;
  assign source_event[3] = dr_host_event;

  // Sum the events of every source, one count per source and bit
  always_comb begin
    for (int unsigned word = 0; word < NumWords; word++) begin
      increment[word] = '0;
    end
    cause = '0;
    for (int unsigned source = 0; source < NumSources; source++) begin
      increment[WordChirpsStored] += IncWidth'(source_event[source].chirp_stored);
      increment[WordChirpsDropped] += IncWidth'(source_event[source].chirp_dropped) +
          IncWidth'(source_event[source].missing_count);
      increment[WordExtraSamples] += IncWidth'(source_event[source].extra_sample);
      increment[WordExtraChirps] += IncWidth'(source_event[source].extra_chirp);
      increment[WordWriteErrors] += IncWidth'(source_event[source].axi_write_error);
      increment[WordReadErrors] += IncWidth'(source_event[source].axi_read_error);
      increment[WordFramesDone] += IncWidth'(source_event[source].frame_done);
      increment[WordFramesAborted] += IncWidth'(source_event[source].frame_aborted);
      increment[WordListOverflows] += IncWidth'(source_event[source].list_overflow);
      increment[WordBusyCycles0] += IncWidth'(source_event[source].busy[0]);
      increment[WordBusyCycles1] += IncWidth'(source_event[source].busy[1]);
      increment[WordBlankedSamples] += IncWidth'(source_event[source].blanked);
      for (int unsigned bit_index = 0; bit_index < NumPipelines; bit_index++) begin
        increment[WordEccSingle] += IncWidth'(source_event[source].ecc_single[bit_index]);
        increment[WordEccDouble] += IncWidth'(source_event[source].ecc_double[bit_index]);
        increment[WordFftOverflows] += IncWidth'(source_event[source].fft_overflow[bit_index]);
        increment[WordSaturations] += IncWidth'(source_event[source].output_saturation[bit_index]);
      end
      cause |= source_event[source].drop_cause;
      if (source_event[source].missing_count != '0) begin
        cause[CauseMissing] = 1'b1;
      end
    end
    increment[WordEccSingle] += IncWidth'(ro0_host_ecc_single) + IncWidth'(ro1_host_ecc_single);
    increment[WordEccDouble] += IncWidth'(ro0_host_ecc_double) + IncWidth'(ro1_host_ecc_double);
    increment[WordSaturations] += IncWidth'(ro0_host_saturate) + IncWidth'(ro1_host_saturate);
    increment[WordConfigErrors] = IncWidth'(seq_host_commit_refused);
  end

  // Pick the error address of the first source in source order
  always_comb begin
    write_error = 1'b0;
    write_error_addr = '0;
    read_error = 1'b0;
    read_error_addr = '0;
    for (int source = NumSources - 1; source >= 0; source--) begin
      if (source_event[source].axi_write_error) begin
        write_error = 1'b1;
        write_error_addr = source_event[source].axi_write_error_addr;
      end
      if (source_event[source].axi_read_error) begin
        read_error = 1'b1;
        read_error_addr = source_event[source].axi_read_error_addr;
      end
    end
  end

  // Register the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned word = 0; word < NumWords; word++) begin
        increment_s1[word] <= '0;
      end
      cause_s1 <= '0;
      write_error_s1 <= 1'b0;
      read_error_s1 <= 1'b0;
    end else begin
      for (int unsigned word = 0; word < NumWords; word++) begin
        increment_s1[word] <= increment[word];
      end
      cause_s1 <= cause;
      write_error_s1 <= write_error;
      read_error_s1 <= read_error;
    end
  end

  always_ff @(posedge clk) begin
    if (write_error) begin
      write_error_addr_s1 <= write_error_addr;
    end
    if (read_error) begin
      read_error_addr_s1 <= read_error_addr;
    end
  end

  // Decode the clearing writes
  always_comb begin
    word_clear = '0;
    if (apb_counter_write) begin
      word_clear[apb_counter_word] = 1'b1;
    end
  end

  // Count
  for (genvar word = 0; word < NumWords; word++) begin : g_word
    if (IsCounter[word]) begin : g_counter
      mrs_host_counter #(
          .Width   (ApbDataWidth),
          .IncWidth(IncWidth)
      ) u_counter (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (word_clear[word]),
          .increment(increment_s1[word]),
          .count    (count[word])
      );
    end else begin : g_no_counter
      assign count[word] = '0;
    end
  end

  // Keep drop causes, a new cause wins over a clear
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_cause_q <= '0;
    end else if (word_clear[WordDropCause] || cause_s1 != '0) begin
      drop_cause_q <= (word_clear[WordDropCause] ? '0 : drop_cause_q) | cause_s1;
    end
  end

  // Capture the first failing write since the count was cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_error_held_q <= 1'b0;
      write_error_addr_q <= '0;
    end else if (write_error_s1 && (!write_error_held_q || word_clear[WordWriteErrors])) begin
      write_error_held_q <= 1'b1;
      write_error_addr_q <= write_error_addr_s1;
    end else if (word_clear[WordWriteErrors]) begin
      write_error_held_q <= 1'b0;
      write_error_addr_q <= '0;
    end else if (word_clear[WordWriteAddrLow] || word_clear[WordWriteAddrHigh]) begin
      write_error_addr_q <= '0;
    end
  end

  // Capture the first failing read since the count was cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_error_held_q <= 1'b0;
      read_error_addr_q <= '0;
    end else if (read_error_s1 && (!read_error_held_q || word_clear[WordReadErrors])) begin
      read_error_held_q <= 1'b1;
      read_error_addr_q <= read_error_addr_s1;
    end else if (word_clear[WordReadErrors]) begin
      read_error_held_q <= 1'b0;
      read_error_addr_q <= '0;
    end else if (word_clear[WordReadAddrLow] || word_clear[WordReadAddrHigh]) begin
      read_error_addr_q <= '0;
    end
  end

  // Select the word read
  always_comb begin
    counter_apb_rdata = '0;
    for (int unsigned word = 0; word < NumWords; word++) begin
      if (apb_counter_word == WordWidth'(word)) begin
        counter_apb_rdata = count[word];
      end
    end
    case (apb_counter_word)
      WordWidth'(WordDropCause): counter_apb_rdata = ApbDataWidth'(drop_cause_q);
      WordWidth'(WordWriteAddrLow): counter_apb_rdata = write_error_addr_q[AddrWordWidth-1:0];
      WordWidth'(WordWriteAddrHigh):
      counter_apb_rdata = write_error_addr_q[AxiAddrWidth-1:AddrWordWidth];
      WordWidth'(WordReadAddrLow): counter_apb_rdata = read_error_addr_q[AddrWordWidth-1:0];
      WordWidth'(WordReadAddrHigh):
      counter_apb_rdata = read_error_addr_q[AxiAddrWidth-1:AddrWordWidth];
      default: ;
    endcase
  end

  // Raise interrupt bits from the counted events
  always_comb begin
    irq_set = '0;
    irq_set[IrqFrameDone] = increment_s1[WordFramesDone] != '0;
    irq_set[IrqChirpDrop] = increment_s1[WordChirpsDropped] != '0;
    irq_set[IrqAxiWriteError] = increment_s1[WordWriteErrors] != '0;
    irq_set[IrqAxiReadError] = increment_s1[WordReadErrors] != '0;
    irq_set[IrqEccDouble] = increment_s1[WordEccDouble] != '0;
    irq_set[IrqListOverflow] = increment_s1[WordListOverflows] != '0;
    irq_set[IrqFrameOverrun] = increment_s1[WordFramesAborted] != '0;
    irq_set[IrqConfigError] = increment_s1[WordConfigErrors] != '0;
    irq_set[IrqEccSingle] = increment_s1[WordEccSingle] != '0;
    irq_set[IrqFftOverflow] = increment_s1[WordFftOverflows] != '0;
    irq_set[IrqExtraSamples] = (increment_s1[WordExtraSamples] != '0) ||
        (increment_s1[WordExtraChirps] != '0);
  end

  // Clear written ones, a new event wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~(apb_irq_write ? apb_irq_clear : '0)) | irq_set;
      irq <= (irq_status & apb_irq_enable) != '0;
    end
  end

endmodule
