module tb_core;

  import sq_pkg::*;

  parameter int unsigned D = 16;
  parameter int unsigned SEED = 3;

  localparam int unsigned Q = D / 2;
  localparam int unsigned GJ_LATENCY = 420;
  localparam int unsigned GJ_INTERVAL = 160;
  localparam int unsigned DMA_LAT_MIN = 40;
  localparam int unsigned DMA_LAT_MAX = 200;
  localparam int unsigned POST_LATENCY = 24;
  localparam int unsigned RETRY_LATENCY = 180;
  localparam int unsigned BUDGET_CYCLES = 110592;

  typedef struct {
    int group;
    int mat_slot;
    longint ready_at;
    bit retry_pending;
  } inv_entry_t;

  `include "sq_tb_array_cmd.svh"
  `include "sq_tb_sched_dut.svh"
  `include "sq_tb_array_dut.svh"

  // admitted cost of each job and the array cycles of each group against it
  logic cost_valid;
  logic cost_refuse;
  logic [23:0] cost_array;
  logic [23:0] cost_inv;

  sq_jobq_cost #(
      .D(D)
  ) u_cost (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(job_start),
      .i_job(job),
      .i_slot_len(32'hffff_ffff),
      .i_flush(1'b0),
      .i_commit(cost_valid && !cost_refuse),
      .o_valid(cost_valid),
      .o_refuse(cost_refuse),
      .o_array_cycles(cost_array),
      .o_inv_cycles(cost_inv)
  );

  sq_tb_cost_mon #(
      .D(D)
  ) u_cost_mon (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job(job),
      .i_job_start(job_start),
      .i_slot_valid(u_array.u_seq.slot_v),
      .i_slot_cmd(u_array.u_seq.slot_cmd),
      .i_cmd_valid(cmd_valid),
      .i_cmd_ready(cmd_ready),
      .i_cmd(cmd),
      .i_out_wait(1'b0),
      .i_cost_valid(cost_valid),
      .i_cost_cycles(cost_array),
      .i_cost_inv_cycles(cost_inv),
      .i_retry_max(32'(job.retry_max)),
      .i_readout_start(1'b0),
      .i_readout_done(1'b0)
  );

  // generated data
  string msg;

  function automatic int mix(int a, int b, int c, int d);
    int unsigned x;
    x = 32'h9e37_79b9 * (a + 1) ^ 32'h85eb_ca6b * (b + 7) ^ 32'hc2b2_ae35 * (c + 13) ^
        32'h27d4_eb2f * (d + 3) ^ SEED;
    x = x ^ (x >> 15);
    x = x * 32'h2c1b_3c6d;
    x = x ^ (x >> 12);
    x = x * 32'h297a_2d39;
    x = x ^ (x >> 15);
    return int'($signed(x[15:0]));
  endfunction

  function automatic cint_t h_val(int g, int a, int l);
    cint_t v;
    v.re = mix(1, g, a, l);
    v.im = mix(2, g, a, l);
    return v;
  endfunction

  function automatic cint_t y_val(int g, int e, int a);
    cint_t v;
    v.re = mix(3, g, e, a);
    v.im = mix(4, g, e, a);
    return v;
  endfunction

  function automatic cint_t b_val(int g, int k, int l);
    cint_t v;
    v.re = mix(5, g, k, l);
    v.im = mix(6, g, k, l);
    return v;
  endfunction

  function automatic int shift_val(int g, int k);
    return 18 + ((mix(7, g, k, 0) & 32'h7fff) % 6);
  endfunction

  function automatic int round_ref(longint value, int shift);
    longint r;
    r = (value + (longint'(1) <<< (shift - 1))) >>> shift;
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return int'(r);
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %s", what);
    end
  endtask

  // filter reference of the groups in flight
  cint_t w_ref[CH_SLOTS][MAX_UL_LAYERS][MAX_ANT];
  int w_group[CH_SLOTS];

  task automatic make_filter(int g);
    for (int k = 0; k < layers; k++) begin
      for (int a = 0; a < ants; a++) begin
        longint re, im;
        re = 0;
        im = 0;
        for (int l = 0; l < layers; l++) begin
          cint_t b, h;
          b = b_val(g, k, l);
          h = h_val(g, a, l);
          re += longint'(b.re) * h.re + longint'(b.im) * h.im;
          im += longint'(b.im) * h.re - longint'(b.re) * h.im;
        end
        w_ref[g%CH_SLOTS][k][a].re = round_ref(re, shift_val(g, k));
        w_ref[g%CH_SLOTS][k][a].im = round_ref(im, shift_val(g, k));
      end
    end
    w_group[g%CH_SLOTS] = g;
  endtask

  // dma: in order per kind, two beats per cycle shared, random latency
  fetch_entry_t chan_q[$];
  fetch_entry_t smp_q[$];
  longint bus_free;
  longint last_done[2];
  int fetches_seen[2];

  task automatic land(fetch_req_t req);
    if (req.kind == FETCH_CHAN) begin
      for (int w = 0; w < int'(CH_SLOT_WORDS); w++) ch_mem[req.ch_slot][w] = '0;
      for (int a = 0; a < ants; a++) begin
        for (int l = 0; l < layers; l++) begin
          put_chan(int'(req.ch_slot), ants, layers, a, l, h_val(req.group, a, l));
        end
      end
    end else begin
      int sub;
      sub = 12 * group_prbs(req.group);
      for (int c = 0; c < sub; c++) begin
        int e;
        e = int'(req.symbol) * sub + c;
        for (int a = 0; a < ants; a++) begin
          put_sample(int'(req.smp_base), ants, planes, c, a, y_val(req.group, e, a));
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      chan_q.delete();
      smp_q.delete();
      bus_free = 0;
      last_done[0] = 0;
      last_done[1] = 0;
    end else begin
      if (fetch_valid && fetch_ready) begin
        fetch_entry_t entry;
        longint beats;
        longint t;
        beats = (fetch.kind == FETCH_CHAN) ? (ants * layers + 15) / 16 :
            ((ants == 8) ? 6 : 12 * planes) * group_prbs(fetch.group);
        t = now + DMA_LAT_MIN + longint'($urandom % (DMA_LAT_MAX - DMA_LAT_MIN));
        if (bus_free < now) bus_free = now;
        bus_free = bus_free + (beats + 1) / 2;
        if (t < bus_free) t = bus_free;
        if (t <= last_done[fetch.kind]) t = last_done[fetch.kind] + 1;
        last_done[fetch.kind] = t;
        entry.req = fetch;
        entry.done_at = t;
        if (fetch.kind == FETCH_CHAN) chan_q.push_back(entry);
        else smp_q.push_back(entry);
        fetches_seen[fetch.kind]++;
      end
    end
  end

  initial begin
    fetch_done_valid = 1'b0;
    fetch_done_kind  = FETCH_CHAN;
    forever begin
      @(negedge clk);
      fetch_done_valid = 1'b0;
      if (rst_n) begin
        if (chan_q.size() != 0 && chan_q[0].done_at <= now) begin
          land(chan_q[0].req);
          fetch_done_valid = 1'b1;
          fetch_done_kind  = FETCH_CHAN;
          void'(chan_q.pop_front());
        end else if (smp_q.size() != 0 && smp_q[0].done_at <= now) begin
          land(smp_q[0].req);
          fetch_done_valid = 1'b1;
          fetch_done_kind  = FETCH_SMP;
          void'(smp_q.pop_front());
        end
      end
    end
  end

  assign dma_idle = chan_q.size() == 0 && smp_q.size() == 0;

  initial begin
    fetch_ready = 1'b0;
    forever begin
      @(negedge clk);
      fetch_ready = ($urandom % 8) != 0;
    end
  end

  // conversion and inversion: in group order, one inverse per interval, one retry
  inv_entry_t inv_q[$];
  longint inv_free_at;
  int gram_rows;
  int coef_groups;
  bit retried;
  int retry_wait;

  always @(posedge clk) begin
    if (rst_n && gram_valid) begin
      bit ok;
      int i;
      int g;
      g  = int'(gram.group);
      i  = int'(gram.row);
      ok = gram.epoch == job.epoch;
      for (int j = 0; j < layers; j++) begin
        longint re, im;
        re = 0;
        im = 0;
        for (int a = 0; a < ants; a++) begin
          cint_t hi, hj;
          hi = h_val(g, a, i);
          hj = h_val(g, a, j);
          re += longint'(hi.re) * hj.re + longint'(hi.im) * hj.im;
          im += longint'(hi.re) * hj.im - longint'(hi.im) * hj.re;
        end
        if ($signed(
                gram.values[j][ACC_W-1:0]
            ) != re || $signed(
                gram.values[j][CPLX_ACC_W-1:ACC_W]
            ) != im) begin
          ok = 1'b0;
        end
      end
      $sformat(msg, "gram group %0d row %0d", g, i);
      check(ok, msg);
      gram_rows++;
      if (gram.last) begin
        if (gram.retry) begin
          foreach (inv_q[n]) begin
            if (inv_q[n].group == g) begin
              inv_q[n].retry_pending = 1'b0;
              inv_q[n].ready_at = now + GJ_LATENCY;
            end
          end
        end else begin
          inv_entry_t entry;
          entry.group = g;
          entry.mat_slot = int'(gram.mat_slot);
          entry.ready_at = now + GJ_LATENCY;
          entry.retry_pending = g == retry_group;
          inv_q.push_back(entry);
        end
      end
    end
  end

  initial begin
    retry_valid = 1'b0;
    retry = '0;
    retry_wait = 0;
    forever begin
      @(negedge clk);
      if (rst_n && !term && !retried && inv_q.size() != 0) begin
        foreach (inv_q[n]) begin
          if (inv_q[n].retry_pending && inv_q[n].ready_at - GJ_LATENCY + RETRY_LATENCY <= now &&
              !retry_valid && !retried) begin
            retry_valid = 1'b1;
            retry.group = GROUP_W'(inv_q[n].group);
            retry.mat_slot = MAT_SLOT_W'(inv_q[n].mat_slot);
          end
        end
      end
      #1;
      if (retry_valid) retry_wait++;
      if (retry_valid && retry_ready) begin
        @(posedge clk);
        @(negedge clk);
        retry_valid = 1'b0;
        retried = 1'b1;
        $display("retry of group %0d served after %0d cycles", retry.group, retry_wait);
        retry_wait = 0;
      end
    end
  end

  initial begin
    coef_valid = 1'b0;
    coef = '0;
    mat_free_valid = 1'b0;
    mat_free_slot = '0;
    coef_done_valid = 1'b0;
    coef_done_group = '0;
    forever begin
      @(negedge clk);
      mat_free_valid  = 1'b0;
      coef_done_valid = 1'b0;
      if (rst_n && !term && inv_q.size() != 0 && !inv_q[0].retry_pending &&
          inv_q[0].ready_at <= now && inv_free_at <= now) begin
        inv_entry_t entry;
        entry = inv_q[0];
        inv_free_at = now + GJ_INTERVAL;
        make_filter(entry.group);
        mat_free_valid = 1'b1;
        mat_free_slot  = MAT_SLOT_W'(entry.mat_slot);
        for (int k = 0; k < layers && !term && rst_n; k++) begin
          for (int l = 0; l < layers && !term && rst_n; l++) begin
            coef_valid = 1'b1;
            coef.group = GROUP_W'(entry.group);
            coef.row = MAT_IDX_W'(k);
            coef.col = MAT_IDX_W'(l);
            coef.value = pack16(b_val(entry.group, k, l));
            coef.row_shift = SHIFT_W'(shift_val(entry.group, k));
            coef.last = k == layers - 1 && l == layers - 1;
            #1;
            while (!coef_ready) begin
              @(negedge clk);
              mat_free_valid = 1'b0;
              #1;
            end
            @(posedge clk);
            @(negedge clk);
            mat_free_valid = 1'b0;
          end
        end
        coef_valid = 1'b0;
        if (!term && rst_n) begin
          coef_done_valid = 1'b1;
          coef_done_group = GROUP_W'(entry.group);
          coef_groups++;
        end
        void'(inv_q.pop_front());
      end
    end
  end

  assign cvt_idle = !coef_valid;
  assign gj_idle  = inv_q.size() == 0 || term;

  always @(posedge clk) begin
    if (term || !rst_n) inv_q.delete();
    if (!rst_n) free_at.delete();
  end

  // detection outputs and output credits
  longint free_at[$];
  int det_elems_seen;
  int det_elems_exp;
  longint last_det_cycle;
  bit elem_seen[int];

  always @(posedge clk) begin
    if (rst_n && det_valid) begin
      bit ok;
      ok = det.epoch == job.epoch;
      for (int x = 0; x < 2; x++) begin
        if (det.elem_valid[x]) begin
          int g;
          int e;
          int key;
          g   = int'(det.group);
          e   = int'(det.elem) + x;
          key = g * 1024 + e;
          if (w_group[g%CH_SLOTS] != g || e >= group_elems(g) || elem_seen.exists(key)) begin
            ok = 1'b0;
          end else begin
            elem_seen[key] = 1'b1;
            for (int k = 0; k < layers; k++) begin
              longint re, im;
              re = 0;
              im = 0;
              for (int a = 0; a < ants; a++) begin
                cint_t w, y;
                w = w_ref[g%CH_SLOTS][k][a];
                y = y_val(g, e, a);
                re += longint'(w.re) * y.re - longint'(w.im) * y.im;
                im += longint'(w.re) * y.im + longint'(w.im) * y.re;
              end
              if ($signed(
                      det.values[8*x+k][ACC_W-1:0]
                  ) != re || $signed(
                      det.values[8*x+k][CPLX_ACC_W-1:ACC_W]
                  ) != im) begin
                ok = 1'b0;
              end
            end
          end
          det_elems_seen++;
        end
      end
      if (!ok) begin
        $sformat(msg, "detect group %0d elem %0d", det.group, det.elem);
        check(1'b0, msg);
      end
      if (det.pass_last) free_at.push_back(now + POST_LATENCY);
      last_det_cycle = now;
    end
  end

  initial begin
    out_free = 1'b0;
    forever begin
      @(negedge clk);
      out_free = 1'b0;
      if (free_at.size() != 0 && free_at[0] <= now) begin
        out_free = 1'b1;
        void'(free_at.pop_front());
      end
    end
  end

  assign post_idle = free_at.size() == 0;

  // phase ownership and counters
  longint phase_cycles[8];
  int flush_pulses;

  always @(posedge clk) begin
    now++;
    if (rst_n) begin
      phase_cycles[int'(array_phase)]++;
      if (flush_done) flush_pulses++;
    end
  end

  task automatic start_job(int n, int l, int g, int s, int first, int last, int retry_at);
    set_shape(n, l, g, s, first, last, retry_at);
    retried = 1'b0;
    gram_rows = 0;
    coef_groups = 0;
    det_elems_seen = 0;
    det_elems_exp = 0;
    elem_seen.delete();
    for (int i = 0; i < groups; i++) det_elems_exp += group_elems(i);
    for (int i = 0; i < int'(CH_SLOTS); i++) w_group[i] = -1;
    for (int i = 0; i < 8; i++) phase_cycles[i] = 0;
    fetches_seen[0] = 0;
    fetches_seen[1] = 0;
    inv_free_at = 0;
    @(negedge clk);
    job = '0;
    job.retry_max = RETRY_MAX_RESET;
    launch_job(DIR_UL, MODE_MMSE, first, last);
  endtask

  task automatic run_job(string name, int n, int l, int g, int s, int first, int last, int retry_at,
                         longint limit);
    longint start;
    longint cycles;
    start_job(n, l, g, s, first, last, retry_at);
    start = now;
    while (det_elems_seen < det_elems_exp && now - start < 4 * limit + 20000) @(posedge clk);
    cycles = last_det_cycle - start;
    repeat (200) @(posedge clk);
    $display(
        "job %s: %0d groups, %0d cycles to the last detection beat (gram %0d, filter %0d, detect %0d, idle %0d)",
        name, groups, cycles, phase_cycles[PH_GRAM], phase_cycles[PH_FILTER],
        phase_cycles[PH_DETECT], phase_cycles[PH_IDLE]);
    check(det_elems_seen == det_elems_exp, $sformatf(
          "%s: %0d of %0d elements detected", name, det_elems_seen, det_elems_exp));
    check(coef_groups == groups, $sformatf(
          "%s: filters for %0d of %0d groups", name, coef_groups, groups));
    check(retry_at < 0 || retried, $sformatf("%s: retry served", name));
    check(cycles <= limit, $sformatf("%s: %0d cycles against a limit of %0d", name, cycles, limit));
    check(sched_idle && array_idle, $sformatf("%s: scheduler and array idle at the end", name));
    @(negedge clk);
    job_active = 1'b0;
  endtask

  // random uplink shapes, every group checked against its admitted bound by the cost monitor
  task automatic random_jobs(int count);
    static int ant_choice [4] = '{8, 16, 32, 64};
    static int size_choice[3] = '{1, 2, 4};
    for (int j = 0; j < count; j++) begin
      int n;
      int l;
      int g;
      int s;
      int first;
      int prbs_run;
      int over_before;
      n = ant_choice[$urandom%4];
      l = 1 + $urandom % 8;
      g = size_choice[$urandom%3];
      s = 1 + $urandom % 14;
      first = $urandom % 200;
      prbs_run = 1 + $urandom % ((D >= 16) ? 24 : 6);
      over_before = u_cost_mon.over;
      run_job($sformatf(
              "random %0dx%0d g%0d s%0d prb %0d-%0d", n, l, g, s, first, first + prbs_run - 1), n,
              l, g, s, first, first + prbs_run - 1, ($urandom % 3 == 0) ? 0 : -1, 2000000);
      check(u_cost_mon.over == over_before, $sformatf(
            "random job %0d: every group within its admitted array cycles", j));
      check(
          u_cost_mon.rtl_seen &&
            u_cost_mon.rtl_total == u_cost_mon.job_total + u_cost_mon.retry_allowance,
          $sformatf(
          "random job %0d: admitted cost %0d equals the group bounds %0d and retries %0d",
          j,
          u_cost_mon.rtl_total,
          u_cost_mon.job_total,
          u_cost_mon.retry_allowance
          ));
    end
  endtask

  task automatic abort_job(string name, int n, int l, int g, int s, int first, int last, int after);
    longint start;
    int pulses;
    start_job(n, l, g, s, first, last, -1);
    repeat (after) @(posedge clk);
    @(negedge clk);
    term   = 1'b1;
    pulses = flush_pulses;
    start  = now;
    while (flush_pulses == pulses && now - start < 20000) @(posedge clk);
    check(flush_pulses == pulses + 1, $sformatf("%s: flush done after termination", name));
    repeat (50) @(posedge clk);
    check(flush_pulses == pulses + 1, $sformatf("%s: one flush done pulse", name));
    check(sched_idle && array_idle, $sformatf("%s: idle after the flush", name));
    check(!fetch_valid && !cmd_valid, $sformatf("%s: nothing issued after the flush", name));
    @(negedge clk);
    term = 1'b0;
    job_active = 1'b0;
    inv_q.delete();
    chan_q.delete();
    smp_q.delete();
    free_at.delete();
  endtask

  task automatic reset_job(string name, int n, int l, int g, int s, int first, int last, int after);
    start_job(n, l, g, s, first, last, -1);
    repeat (after) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    job_active = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check(sched_idle && array_idle && !fetch_valid && !cmd_valid && !coef_ready == 1'b0, $sformatf(
          "%s: idle and ready in the first cycle after reset", name));
  endtask

  initial begin
    flush_pulses = 0;
    start_bench();

    if (D >= 16) begin
      run_job("reference 64x8 273 prb g1 s12", 64, 8, 1, 12, 0, 272, 20, BUDGET_CYCLES);
      run_job("16x4 g2 s3 partial", 16, 4, 2, 3, 5, 40, 3, 20000);
      run_job("16x8 273 prb g1 s12", 16, 8, 1, 12, 0, 272, -1, 2 * 26208);
      run_job("32x8 273 prb g1 s12", 32, 8, 1, 12, 0, 272, -1, 2 * 52416);
      run_job("8x8 zf square", 8, 8, 1, 2, 0, 30, -1, 20000);
      run_job("32x1 g4 s1", 32, 1, 4, 1, 0, 50, -1, 20000);
      abort_job("abort mid job", 64, 8, 1, 12, 0, 272, 6000);
      reset_job("reset mid job", 64, 8, 1, 12, 0, 272, 3000);
      run_job("after abort 64x2", 64, 2, 2, 4, 10, 60, 5, 20000);
      random_jobs(8);
    end else begin
      run_job("8x2 g1 s2", 8, 2, 1, 2, 0, 20, 4, 20000);
      abort_job("abort mid job", 8, 2, 1, 2, 0, 40, 700);
      reset_job("reset mid job", 8, 2, 1, 2, 0, 40, 500);
      run_job("after abort 8x1", 8, 1, 2, 3, 0, 11, -1, 20000);
      run_job("64x8 g1 s12", 64, 8, 1, 12, 0, 3, 1, 400000);
      run_job("16x5 g2 s3 partial", 16, 5, 2, 3, 5, 12, -1, 200000);
      abort_job("abort 32x8", 32, 8, 4, 7, 0, 20, 9000);
      random_jobs(8);
    end
    check(u_cost_mon.over == 0, "no group over its admitted array cycles");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "core test failed");
    $finish;
  end

endmodule
