module sq_sched_mon (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_running,
    input logic i_job_start,
    input logic [2:0] i_owner,
    input logic i_cmd_held,
    input logic [8:0] i_groups,
    input logic [8:0] i_ch_landed_g,
    input logic [8:0] i_gram_g,
    input logic [8:0] i_coef_g,
    input logic [8:0] i_flt_g,
    input logic [8:0] i_det_g,
    input logic [8:0] i_smp_fetch_g,
    input logic [8:0] i_smp_landed_g,
    input logic [10:0] i_smp_free,
    input logic [10:0] i_smp_fetch_words,
    input logic i_flt_slot_free,
    input logic i_det_landed,
    input logic [3:0] i_out_cred,
    input logic [3:0] i_pass_count,
    input logic [1:0] i_shape_wait,
    input logic [7:0] i_mat_busy,
    input logic i_fetch_valid,
    input logic i_fetch_ready,
    input logic i_fetch_kind,
    input logic i_fetch_done_valid,
    input logic i_fetch_done_kind,
    input logic i_pick_det,
    input logic [9:0] i_det_count,
    input logic [9:0] i_det_rest,
    input logic [9:0] i_next_count
);

  typedef enum int {
    IDLE_TAIL,
    IDLE_CHANNEL,
    IDLE_MATRIX_SLOT,
    IDLE_COEFFICIENTS,
    IDLE_FILTER_SLOT,
    IDLE_FILTER_OTHER,
    IDLE_RING_CREDIT,
    IDLE_SAMPLES_IN_FLIGHT,
    IDLE_SAMPLES_OTHER,
    IDLE_OUT_CREDIT,
    IDLE_PASS_FIFO,
    IDLE_SHAPE,
    IDLE_CMD_HELD,
    IDLE_OTHER,
    IDLE_REASONS
  } idle_e;

  localparam string NAMES[IDLE_REASONS] = '{
      "all passes issued",
      "filter waits, channel not landed",
      "filter waits, no matrix slot",
      "filter waits, coefficients (cvt, gj, post)",
      "filter slot",
      "filter waits, other",
      "samples, ring full",
      "samples, fetch in flight",
      "samples, other",
      "output credit",
      "pass records full",
      "pass shape",
      "command held",
      "other"
  };

  bit active;
  bit was_running;
  longint now;
  longint cycles;
  longint idle[IDLE_REASONS];
  longint owner_cycles[8];
  longint fetch_stalled;
  longint mat_full;
  longint issue_q[$];
  longint latency_sum;
  longint latency_max;
  longint fetches;
  longint in_flight_sum;
  longint passes;
  longint elems;
  longint short_passes;
  longint short_filter;
  longint short_samples;
  longint short_last;
  longint first_pass;
  longint idle_before_first;

  function automatic idle_e idle_reason();
    if (i_cmd_held) begin
      return IDLE_CMD_HELD;
    end
    if (i_det_g >= i_groups) begin
      return IDLE_TAIL;
    end
    if (i_flt_g <= i_det_g) begin
      if (i_coef_g > i_flt_g) begin
        return i_flt_slot_free ? IDLE_FILTER_OTHER : IDLE_FILTER_SLOT;
      end
      if (i_gram_g > i_flt_g) begin
        return IDLE_COEFFICIENTS;
      end
      return (i_ch_landed_g <= i_gram_g) ? IDLE_CHANNEL : IDLE_MATRIX_SLOT;
    end
    if (!i_det_landed) begin
      if (i_smp_fetch_g <= i_det_g + 1 && i_smp_free < i_smp_fetch_words) begin
        return IDLE_RING_CREDIT;
      end
      return (i_smp_fetch_g > i_smp_landed_g) ? IDLE_SAMPLES_IN_FLIGHT : IDLE_SAMPLES_OTHER;
    end
    if (i_out_cred == '0) begin
      return IDLE_OUT_CREDIT;
    end
    if (i_pass_count >= 4'd8) begin
      return IDLE_PASS_FIFO;
    end
    return (i_shape_wait != '0) ? IDLE_SHAPE : IDLE_OTHER;
  endfunction

  function automatic void report();
    $display("sched monitor: %0d running cycles, owner idle %0d gram %0d filter %0d detect %0d",
             cycles, owner_cycles[0], owner_cycles[1], owner_cycles[2], owner_cycles[3]);
    for (int r = 0; r < IDLE_REASONS; r++) begin
      if (idle[r] != 0) begin
        $display("sched monitor: idle, %s: %0d", NAMES[r], idle[r]);
      end
    end
    $display("sched monitor: fetch held unaccepted %0d, every matrix slot busy %0d", fetch_stalled,
             mat_full);
    $display("sched monitor: sample fetch latency mean %0d max %0d over %0d, mean in flight %0.1f",
             latency_sum / (fetches + 1), latency_max, fetches,
             real'(in_flight_sum) / real'(cycles + 1));
    $display("sched monitor: %0d detection passes, %0d elements, %0d short", passes, elems,
             short_passes);
    $display("sched monitor: first detection pass at %0d, %0d idle cycles before it", first_pass,
             idle_before_first);
    $display("sched monitor: group ended short %0d at a late filter, %0d at late samples, %0d last",
             short_filter, short_samples, short_last);
  endfunction

  always_ff @(posedge i_clk) begin
    now <= now + 1;
    was_running <= active && i_running;
    if (was_running && !i_running) begin
      report();
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active <= 1'b0;
    end else begin
      if (i_job_start) begin
        active <= 1'b1;
        cycles = 0;
        fetch_stalled = 0;
        mat_full = 0;
        latency_sum = 0;
        latency_max = 0;
        fetches = 0;
        in_flight_sum = 0;
        passes = 0;
        elems = 0;
        short_passes = 0;
        short_filter = 0;
        short_samples = 0;
        short_last = 0;
        first_pass = 0;
        idle_before_first = 0;
        issue_q.delete();
        for (int r = 0; r < IDLE_REASONS; r++) begin
          idle[r] = 0;
        end
        for (int p = 0; p < 8; p++) begin
          owner_cycles[p] = 0;
        end
      end

      // sample fetch latency, completions in request order
      if (i_fetch_valid && i_fetch_ready && i_fetch_kind) begin
        issue_q.push_back(now);
      end
      if (i_fetch_done_valid && i_fetch_done_kind && issue_q.size() != 0) begin
        longint latency;
        latency = now - issue_q.pop_front();
        latency_sum += latency;
        fetches++;
        if (latency > latency_max) begin
          latency_max = latency;
        end
      end

      // pass shapes
      if (active && i_running && i_pick_det) begin
        passes++;
        elems += longint'(i_det_count) + longint'(i_next_count);
        if (passes == 1) begin
          first_pass = cycles;
          idle_before_first = owner_cycles[0];
        end
        if (32'(i_det_count) + 32'(i_next_count) < 32) begin
          short_passes++;
          if (i_det_count == i_det_rest && i_next_count == '0) begin
            if (i_det_g + 1 >= i_groups) begin
              short_last++;
            end else if (i_flt_g <= i_det_g + 1) begin
              short_filter++;
            end else begin
              short_samples++;
            end
          end
        end
      end

      // issue slot owner and idle reasons
      if (active && i_running) begin
        cycles++;
        in_flight_sum += issue_q.size();
        owner_cycles[i_owner]++;
        if (i_fetch_valid && !i_fetch_ready) begin
          fetch_stalled++;
        end
        if (i_mat_busy == '1) begin
          mat_full++;
        end
        if (i_owner == 3'd0) begin
          idle[idle_reason()]++;
        end
      end
    end
  end

endmodule

module sq_seq_mon (
    input logic i_clk,
    input logic i_slot_valid,
    input logic i_emit,
    input logic [2:0] i_phase,
    input logic [7:0] i_gap,
    input logic [7:0] i_copy
);

  longint stall[8];
  longint drain_stall[8];

  always_ff @(posedge i_clk) begin
    if (i_slot_valid && !i_emit) begin
      stall[i_phase]++;
      if (i_copy < i_gap) begin
        drain_stall[i_phase]++;
      end
    end
  end

  final begin
    for (int p = 1; p < 4; p++) begin
      $display("seq monitor: phase %0d held at a gate %0d cycles, %0d at the drain gate", p,
               stall[p], drain_stall[p]);
    end
  end

endmodule

// bound only into a top-level testbench build that names this file in EXTRA_VFLAGS
bind sq_sched sq_sched_mon u_sched_mon (
    .i_clk,
    .i_rst_n,
    .i_running(running),
    .i_job_start,
    .i_owner(i_pass_done.owner),
    .i_cmd_held(cmd_v_r),
    .i_groups(groups_r),
    .i_ch_landed_g(ch_landed_g_r),
    .i_gram_g(gram_g_r),
    .i_coef_g(coef_g_r),
    .i_flt_g(flt_g_r),
    .i_det_g(det_g_r),
    .i_smp_fetch_g(smp_fetch_g_r),
    .i_smp_landed_g(smp_landed_g_r),
    .i_smp_free(smp_free_r),
    .i_smp_fetch_words(smp_fetch_words),
    .i_flt_slot_free(flt_slot_free),
    .i_det_landed(det_landed_r),
    .i_out_cred(out_cred_r),
    .i_pass_count(pass_count),
    .i_shape_wait(shape_wait_r),
    .i_mat_busy(mat_busy_r),
    .i_fetch_valid(o_fetch_valid),
    .i_fetch_ready,
    .i_fetch_kind(o_fetch.kind),
    .i_fetch_done_valid,
    .i_fetch_done_kind,
    .i_pick_det(pick_det),
    .i_det_count(det_count_r),
    .i_det_rest(det_rest_r),
    .i_next_count(next_count_r)
);

bind sq_array_seq sq_seq_mon u_seq_mon (
    .i_clk,
    .i_slot_valid(slot_v),
    .i_emit(emit),
    .i_phase(slot_cmd.phase),
    .i_gap(8'(gap_r)),
    .i_copy(8'(slot_copy))
);
