// Pipeline load monitor

module mrs_load_monitor
  import mrs_pkg::*;
#(
    parameter int unsigned NumPipelines = 2,
    parameter int unsigned CountWidth = 32,
    parameter int unsigned KindWidth = $bits(job_t) + SizeCodeWidth,
    parameter int unsigned NumJobKinds = 4
) (
    input logic clk,
    input logic rst_n,

    // Pipeline inputs
    input logic        [NumPipelines-1:0] ro_fft_advance,
    input fft_tag_t    [NumPipelines-1:0] seq_fft_tag,
    input xform_desc_t [NumPipelines-1:0] seq_fft_desc,

    // Queued work
    input logic                    ing_seq_job_valid,
    input logic                    seq_ing_job_ready,
    input logic [NumPipelines-1:0] post_seq_valid,

    // Frame events
    input logic seq_host_frame_aborted,

    // Figures
    output logic [CountWidth-1:0] monitor_cycle,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_samples,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_range_samples,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_queued_idle,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_queued_hold,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_transitions,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_max_gap,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_max_gap_cycle,
    output logic [NumPipelines-1:0][KindWidth-1:0] monitor_max_gap_from,
    output logic [NumPipelines-1:0][KindWidth-1:0] monitor_max_gap_to,
    output logic [NumPipelines-1:0] monitor_max_gap_range_ready,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_fresh_starts,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_max_fresh,
    output logic [NumPipelines-1:0][NumJobKinds-1:0][CountWidth-1:0] monitor_next_ready,
    output logic [NumPipelines-1:0][CountWidth-1:0] monitor_max_next_gap,
    output logic [CountWidth-1:0] monitor_post_offered,
    output logic [CountWidth-1:0] monitor_abut_range_doppler,
    output logic [CountWidth-1:0] monitor_abut_doppler_range,
    output logic [CountWidth-1:0] monitor_abut_range_change,
    output logic [CountWidth-1:0] monitor_range_jobs,
    output logic [CountWidth-1:0] monitor_range_starts,
    output logic [CountWidth-1:0] monitor_max_range_wait,
    output logic [CountWidth-1:0] monitor_max_range_wait_cycle,
    output logic [CountWidth-1:0] monitor_max_shared_wait,
    output logic [CountWidth-1:0] monitor_aborts,
    output logic [CountWidth-1:0] monitor_abort_cycle
);

  typedef logic [KindWidth-1:0] kind_t;
  typedef logic signed [CountWidth:0] pending_t;

  logic [NumPipelines-1:0] take;
  logic [NumPipelines-1:0] start;
  logic [NumPipelines-1:0] finish;
  logic [NumPipelines-1:0] range_start;
  logic [NumPipelines-1:0] queued;
  logic [NumPipelines-1:0] inside_q;
  logic [NumPipelines-1:0] range_inside_q;
  logic [NumPipelines-1:0] gap_open_q;
  logic [NumPipelines-1:0] gap_first_q;
  logic [NumPipelines-1:0] gap_waiting_q;
  logic [NumPipelines-1:0] gap_range_ready_q;
  logic [NumPipelines-1:0] gap_next_q;
  logic [NumPipelines-1:0][CountWidth-1:0] gap_q;
  kind_t [NumPipelines-1:0] kind_q;
  kind_t [NumPipelines-1:0] gap_from_q;
  kind_t [NumPipelines-1:0] start_kind;
  pending_t pending;
  logic [1:0] range_start_count;
  logic head_active_q;
  logic [CountWidth-1:0] head_since_q;
  logic [CountWidth-1:0] head_shared_q;
  logic both_range;
  logic [NumPipelines-1:0] ended_q;
  fft_tag_t [NumPipelines-1:0] last_tag_q;
  job_t [NumPipelines-1:0] last_job_q;
  logic [NumPipelines-1:0] abut_range_doppler;
  logic [NumPipelines-1:0] abut_doppler_range;
  logic [NumPipelines-1:0] abut_range_change;

  // Decode the pipeline inputs
  always_comb begin
    range_start_count = '0;
    for (int pipe = 0; pipe < NumPipelines; pipe++) begin
      take[pipe] = ro_fft_advance[pipe] && seq_fft_tag[pipe].valid;
      start[pipe] = take[pipe] && seq_fft_tag[pipe].first;
      finish[pipe] = take[pipe] && seq_fft_tag[pipe].last;
      range_start[pipe] = start[pipe] && seq_fft_desc[pipe].job == JobRange;
      start_kind[pipe] = {seq_fft_desc[pipe].job, seq_fft_tag[pipe].size};
      range_start_count = range_start_count + 2'(range_start[pipe]);
    end
  end

  // Count range jobs handed over and not yet started, plus the one offered now
  assign pending = pending_t'(monitor_range_jobs) - pending_t'(monitor_range_starts)
      + pending_t'(ing_seq_job_valid);
  assign both_range = &range_inside_q;

  always_comb begin
    for (int pipe = 0; pipe < NumPipelines; pipe++) begin
      queued[pipe] = post_seq_valid[pipe] || pending > 0;
    end
  end

  // Classify transforms that start in the advancing cycle after the previous one ended
  always_comb begin
    for (int pipe = 0; pipe < NumPipelines; pipe++) begin
      abut_range_doppler[pipe] = start[pipe] && ended_q[pipe] && last_job_q[pipe] == JobRange
          && seq_fft_desc[pipe].job == JobDoppler;
      abut_doppler_range[pipe] = start[pipe] && ended_q[pipe] && last_job_q[pipe] == JobDoppler
          && seq_fft_desc[pipe].job == JobRange;
      abut_range_change[pipe] = start[pipe] && ended_q[pipe] && last_job_q[pipe] == JobRange
          && seq_fft_desc[pipe].job == JobRange && (seq_fft_tag[pipe].size != last_tag_q[pipe].size
          || seq_fft_tag[pipe].schedule != last_tag_q[pipe].schedule);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= '0;
      last_tag_q <= '0;
      last_job_q <= '0;
      monitor_abut_range_doppler <= '0;
      monitor_abut_doppler_range <= '0;
      monitor_abut_range_change <= '0;
    end else begin
      for (int pipe = 0; pipe < NumPipelines; pipe++) begin
        if (finish[pipe]) begin
          ended_q[pipe] <= 1'b1;
          last_tag_q[pipe] <= seq_fft_tag[pipe];
          last_job_q[pipe] <= job_t'(kind_q[pipe][KindWidth-1-:$bits(job_t)]);
        end else if (ro_fft_advance[pipe]) begin
          ended_q[pipe] <= 1'b0;
        end
      end
      monitor_abut_range_doppler <= monitor_abut_range_doppler + CountWidth'($countones(
          abut_range_doppler
      ));
      monitor_abut_doppler_range <= monitor_abut_doppler_range + CountWidth'($countones(
          abut_doppler_range
      ));
      monitor_abut_range_change <= monitor_abut_range_change + CountWidth'($countones(
          abut_range_change
      ));
    end
  end

  // Track each pipeline's transforms and the gaps between them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      monitor_cycle <= '0;
      monitor_post_offered <= '0;
      monitor_samples <= '0;
      monitor_range_samples <= '0;
      monitor_queued_idle <= '0;
      monitor_queued_hold <= '0;
      monitor_transitions <= '0;
      monitor_max_gap <= '0;
      monitor_max_gap_cycle <= '0;
      monitor_max_gap_from <= '0;
      monitor_max_gap_to <= '0;
      inside_q <= '0;
      range_inside_q <= '0;
      gap_open_q <= '0;
      gap_first_q <= '0;
      gap_waiting_q <= '0;
      gap_range_ready_q <= '0;
      monitor_max_gap_range_ready <= '0;
      monitor_fresh_starts <= '0;
      monitor_max_fresh <= '0;
      monitor_next_ready <= '0;
      monitor_max_next_gap <= '0;
      gap_next_q <= '0;
      gap_q <= '0;
      kind_q <= '0;
      gap_from_q <= '0;
    end else begin
      monitor_cycle <= monitor_cycle + 1'b1;
      if (|post_seq_valid) begin
        monitor_post_offered <= monitor_post_offered + 1'b1;
      end
      for (int pipe = 0; pipe < NumPipelines; pipe++) begin
        if (take[pipe]) begin
          monitor_samples[pipe] <= monitor_samples[pipe] + 1'b1;
        end
        if (take[pipe] && (start[pipe] ? range_start[pipe] : range_inside_q[pipe])) begin
          monitor_range_samples[pipe] <= monitor_range_samples[pipe] + 1'b1;
        end
        if (ro_fft_advance[pipe] && !seq_fft_tag[pipe].valid && queued[pipe]) begin
          monitor_queued_idle[pipe] <= monitor_queued_idle[pipe] + 1'b1;
        end
        if (!ro_fft_advance[pipe] && (queued[pipe] || inside_q[pipe])) begin
          monitor_queued_hold[pipe] <= monitor_queued_hold[pipe] + 1'b1;
        end

        // Open a gap at each last sample and close it at the next first. Only a gap with work
        // queued in its first cycle is held to the limit, because work that arrives while the
        // pipeline is idle starts after the fixed input path.
        if (start[pipe]) begin
          inside_q[pipe] <= 1'b1;
          range_inside_q[pipe] <= range_start[pipe];
          kind_q[pipe] <= start_kind[pipe];
          gap_open_q[pipe] <= 1'b0;
          if (gap_open_q[pipe] && (gap_first_q[pipe] || gap_waiting_q[pipe])) begin
            monitor_transitions[pipe] <= monitor_transitions[pipe] + 1'b1;
            if (gap_next_q[pipe]) begin
              monitor_next_ready[pipe][gap_from_q[pipe][KindWidth-1-:$bits(
                  job_t
              )]] <= monitor_next_ready[pipe][gap_from_q[pipe][KindWidth-1-:$bits(
                  job_t
              )]] + 1'b1;
              if (gap_q[pipe] > monitor_max_next_gap[pipe]) begin
                monitor_max_next_gap[pipe] <= gap_q[pipe];
              end
            end
            if (gap_q[pipe] > monitor_max_gap[pipe] || monitor_transitions[pipe] == '0) begin
              monitor_max_gap[pipe] <= gap_q[pipe];
              monitor_max_gap_cycle[pipe] <= monitor_cycle;
              monitor_max_gap_from[pipe] <= gap_from_q[pipe];
              monitor_max_gap_to[pipe] <= start_kind[pipe];
              monitor_max_gap_range_ready[pipe] <= gap_range_ready_q[pipe];
            end
          end else if (gap_open_q[pipe]) begin
            monitor_fresh_starts[pipe] <= monitor_fresh_starts[pipe] + 1'b1;
            if (gap_q[pipe] > monitor_max_fresh[pipe]) begin
              monitor_max_fresh[pipe] <= gap_q[pipe];
            end
          end
        end else if (finish[pipe]) begin
          inside_q[pipe] <= 1'b0;
          range_inside_q[pipe] <= 1'b0;
          gap_open_q[pipe] <= 1'b1;
          gap_first_q[pipe] <= 1'b1;
          gap_range_ready_q[pipe] <= pending > 0;
          gap_next_q[pipe] <= 1'b0;
          gap_q[pipe] <= '0;
          gap_from_q[pipe] <= kind_q[pipe];
        end else if (gap_open_q[pipe]) begin
          if (gap_first_q[pipe]) begin
            gap_first_q[pipe] <= 1'b0;
            gap_waiting_q[pipe] <= queued[pipe];

            // Note a range transform that became ready in the cycle after the last sample
            gap_next_q[pipe] <= !gap_range_ready_q[pipe] && pending > 0;
          end
          if (ro_fft_advance[pipe] && queued[pipe]) begin
            gap_q[pipe] <= gap_q[pipe] + 1'b1;
          end
        end
      end
    end
  end

  // Time the range job at the head of the queue from the cycle it became head to its first sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      monitor_range_jobs <= '0;
      monitor_range_starts <= '0;
      monitor_max_range_wait <= '0;
      monitor_max_range_wait_cycle <= '0;
      monitor_max_shared_wait <= '0;
      head_active_q <= 1'b0;
      head_since_q <= '0;
      head_shared_q <= '0;
    end else begin
      if (ing_seq_job_valid && seq_ing_job_ready) begin
        monitor_range_jobs <= monitor_range_jobs + 1'b1;
      end
      monitor_range_starts <= monitor_range_starts + CountWidth'(range_start_count);
      if (range_start_count != '0) begin
        if (head_active_q && monitor_cycle - head_since_q > monitor_max_range_wait) begin
          monitor_max_range_wait <= monitor_cycle - head_since_q;
          monitor_max_range_wait_cycle <= monitor_cycle;
        end
        if (head_active_q && head_shared_q > monitor_max_shared_wait) begin
          monitor_max_shared_wait <= head_shared_q;
        end
        head_active_q <= pending > pending_t'(range_start_count);
        head_since_q  <= monitor_cycle + 1'b1;
        head_shared_q <= '0;
      end else if (!head_active_q && pending > 0) begin
        head_active_q <= 1'b1;
        head_since_q  <= monitor_cycle;
        head_shared_q <= '0;
      end else if (head_active_q && !both_range) begin
        head_shared_q <= head_shared_q + 1'b1;
      end
    end
  end

  // Note every abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      monitor_aborts <= '0;
      monitor_abort_cycle <= '0;
    end else if (seq_host_frame_aborted) begin
      monitor_aborts <= monitor_aborts + 1'b1;
      monitor_abort_cycle <= monitor_cycle;
    end
  end

endmodule
