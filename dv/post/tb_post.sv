module tb_post;
  import sq_pkg::*;

  import "DPI-C" function void tbp_seed(input int seed);
  import "DPI-C" function int tbp_make_group(
    input int g,
    input int kind,
    input int mode,
    input int antennas,
    input int layers,
    input int unsigned sigma2,
    input int unsigned pivot_thresh,
    input int unsigned retry_load,
    input int unsigned mmse_floor,
    input int unsigned ref_floor
  );
  import "DPI-C" function int unsigned tbp_b(
    input int g,
    input int k,
    input int j,
    input int part
  );
  import "DPI-C" function int tbp_singular(input int g);
  import "DPI-C" function int tbp_retried(input int g);
  import "DPI-C" function int tbp_ref_floor(input int g);
  import "DPI-C" function int unsigned tbp_lambda(input int g);
  import "DPI-C" function int unsigned tbp_flags(input int g);
  import "DPI-C" function int unsigned tbp_scale(
    input int g,
    input int k
  );
  import "DPI-C" function int tbp_filter_exp(
    input int g,
    input int k
  );
  import "DPI-C" function int tbp_out_shift(
    input int g,
    input int k
  );
  import "DPI-C" function int unsigned tbp_record_word(
    input int g,
    input int unsigned tag,
    input int word
  );
  import "DPI-C" function int tbp_round(
    input longint value,
    input int shift
  );

  // downlink groups worked out by the reference model
  import "DPI-C" function void tbd_seed(input int seed);
  import "DPI-C" function int tbd_make(
    input int g,
    input int kind,
    input int mode,
    input int antennas,
    input int layers,
    input int unsigned rho,
    input int unsigned pivot_thresh,
    input int unsigned retry_load,
    input int unsigned ref_floor
  );
  import "DPI-C" function int tbd_attempts(input int g);
  import "DPI-C" function int unsigned tbd_lambda(
    input int g,
    input int attempt
  );
  import "DPI-C" function int unsigned tbd_dmax(input int g);
  import "DPI-C" function int tbd_singular(input int g);
  import "DPI-C" function int tbd_ref_floor(input int g);
  import "DPI-C" function int tbd_retried(input int g);
  import "DPI-C" function int unsigned tbd_b(
    input int g,
    input int j,
    input int l,
    input int imag
  );
  import "DPI-C" function int tbd_e0(
    input int g,
    input int j
  );
  import "DPI-C" function int tbd_word_exp(
    input int g,
    input int p,
    input int j
  );
  import "DPI-C" function longint tbd_energy(
    input int g,
    input int p,
    input int j
  );
  import "DPI-C" function int unsigned tbd_scale(
    input int g,
    input int j
  );
  import "DPI-C" function int tbd_shift(
    input int g,
    input int j
  );
  import "DPI-C" function int unsigned tbd_flags(input int g);
  import "DPI-C" function int unsigned tbd_floor_mask(input int g);
  import "DPI-C" function int unsigned tbd_record_word(
    input int g,
    input int unsigned tag,
    input int word
  );
  import "DPI-C" function int tbd_precode(
    input int g,
    input int e
  );
  import "DPI-C" function longint tbd_zacc(
    input int a,
    input int imag
  );
  import "DPI-C" function int unsigned tbd_z(input int a);
  import "DPI-C" function int tbd_force_energy(
    input int g,
    input int j,
    input int variant
  );

  localparam int TIMEOUT = 3000000;
  localparam int PASS_BEATS = 16;
  localparam int QUAD_ELEMS = 8;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  job_t job;
  logic job_start;
  cfg_t cfg;
  logic term;
  status_e term_status;
  logic flush_done;
  logic rd_valid;
  gj_rd_t rd;
  logic rd_ready;
  logic fac_valid;
  factor_t fac;
  logic fac_ready;
  logic [FPU_CLIENTS-1:0] fpu_req_valid;
  fpu_req_t [FPU_CLIENTS-1:0] fpu_req;
  logic [FPU_CLIENTS-1:0] fpu_req_ready;
  fpu_rsp_t [FPU_CLIENTS-1:0] fpu_rsp;
  logic det_valid;
  det_drain_t det;
  logic dmax_valid;
  dl_dmax_t dmax;
  logic shift_valid;
  dl_shift_t shift;
  logic norm_valid;
  norm_beat_t norm;
  logic pre_valid;
  pre_drain_t pre;
  logic out_free;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_req_ready;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic wr_beat_ready;
  wr_ack_t wr_ack;
  logic out_backpressure;
  logic job_end;
  logic [RF_W-1:0] job_end_flags;
  logic idle;

  // the other client of the operator unit keeps it busy at random
  logic other_valid;
  fpu_req_t other_req;

  assign fpu_req_valid[0] = other_valid;
  assign fpu_req[0] = other_req;

  always @(negedge clk) begin
    if (!rst_n) begin
      other_valid = 1'b0;
    end else if (!other_valid || fpu_req_ready[0]) begin
      other_valid   = $urandom_range(0, 99) < 15;
      other_req.op  = $urandom_range(0, 1) ? FOP_MUL : FOP_ADD;
      other_req.tag = FPU_TAG_W'($urandom);
      other_req.a   = $urandom;
      other_req.b   = $urandom;
    end
  end

  sq_post dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job(job),
      .i_job_start(job_start),
      .i_cfg(cfg),
      .i_term(term),
      .i_term_status(term_status),
      .i_flush_done(flush_done),
      .i_rd_valid(rd_valid),
      .i_rd(rd),
      .o_rd_ready(rd_ready),
      .o_fac_valid(fac_valid),
      .o_fac(fac),
      .i_fac_ready(fac_ready),
      .o_fpu_req_valid(fpu_req_valid[1]),
      .o_fpu_req(fpu_req[1]),
      .i_fpu_req_ready(fpu_req_ready[1]),
      .i_fpu_rsp(fpu_rsp[1]),
      .i_det_valid(det_valid),
      .i_det(det),
      .o_out_free(out_free),
      .i_dmax_valid(dmax_valid),
      .i_dmax(dmax),
      .i_shift_valid(shift_valid),
      .i_shift(shift),
      .i_norm_valid(norm_valid),
      .i_norm(norm),
      .i_pre_valid(pre_valid),
      .i_pre(pre),
      .o_wr_req_valid(wr_req_valid),
      .o_wr_req(wr_req),
      .i_wr_req_ready(wr_req_ready),
      .o_wr_beat_valid(wr_beat_valid),
      .o_wr_beat(wr_beat),
      .i_wr_beat_ready(wr_beat_ready),
      .i_wr_ack(wr_ack),
      .o_out_backpressure(out_backpressure),
      .o_job_end(job_end),
      .o_job_end_flags(job_end_flags),
      .o_idle(idle)
  );

  sq_fpu u_fpu (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(fpu_req_valid),
      .i_req(fpu_req),
      .o_req_ready(fpu_req_ready),
      .o_rsp(fpu_rsp)
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // job under test
  int n_layers;
  int lp;
  int groups;
  int symbols;
  int group_prb;
  int prb_first;
  int prb_last;
  int antennas;
  int stall;
  int fac_first_cycle[512];
  int fac_last_cycle[512];
  int fac_groups_done;
  int shift_groups;
  int credits;
  int passes_sent;
  int frees;
  bit abort_run;
  int abort_after;
  bit det_stopped;

  // memory seen through the write port
  byte unsigned mem[longint];
  longint acc_store[longint];
  int records_seen;
  int record_order[$];
  int record_resp_pending;
  int sample_groups_acked;
  bit job_end_seen;
  logic [RF_W-1:0] flags_expected;

  function automatic int group_blocks(input int g);
    int first;
    first = prb_first + g * group_prb;
    return prb_last - first + 1 < group_prb ? prb_last - first + 1 : group_prb;
  endfunction

  function automatic int group_elems(input int g);
    return 12 * group_blocks(g) * symbols;
  endfunction

  // word i of element e of group g, in a layout of width words per element and stride bytes per
  // symbol
  function automatic longint layout_addr(input int g, input int e, input longint stride,
                                         input int width, input int i);
    int run;
    int s;
    int c;
    run = 12 * group_blocks(g);
    s   = e / run;
    c   = e % run;
    return longint'(job.out_addr) + longint'(s) * stride
        + 4 * (width * (12 * (prb_first + g * group_prb) + c) + i);
  endfunction

  function automatic longint elem_addr(input int g, input int e, input int l);
    return layout_addr(g, e, longint'(job.lay_sym_stride), lp, l);
  endfunction

  function automatic longint random_value(input int shift);
    longint value;
    int bits;
    bits = shift + 14 + int'($urandom_range(0, 3));
    if (bits < 2) bits = 2;
    if (bits > 47) bits = 47;
    value = longint'({$urandom, $urandom}) >>> (64 - bits);
    if ($urandom_range(0, 40) == 0) value = longint'({$urandom, $urandom}) >>> 16;
    return value;
  endfunction

  // first read-out of every group, with random gaps
  // with gj_bus set, the next first read-out waits as the engine's single read-out port makes it
  // wait: for the factors of the group and for its 64-beat second read-out
  bit gj_bus;

  // the inverse of one group, stopped by a termination of an aborted job
  task automatic send_readout(input int g, input bit dl, output bit stopped);
    stopped = 1'b0;
    for (int k = 0; k < n_layers; k++) begin
      for (int j = 0; j < n_layers; j++) begin
        @(negedge clk);
        while ($urandom_range(
            0, 99
        ) < stall) begin
          rd_valid = 1'b0;
          @(negedge clk);
        end
        if (abort_run && term) begin
          rd_valid = 1'b0;
          stopped  = 1'b1;
          return;
        end
        rd_valid = 1'b1;
        if (k == 0 && j == 0) fac_first_cycle[g] = cycle;
        rd = '0;
        rd.epoch = job.epoch;
        rd.tag = GTAG_W'(g);
        rd.group = GROUP_W'(g);
        if (dl) rd.mat_slot = MAT_SLOT_W'(g % MAT_SLOTS);
        rd.dim = MAT_DIM_W'(n_layers);
        rd.row = MAT_IDX_W'(k);
        rd.col = MAT_IDX_W'(j);
        rd.value = dl ?
            {tbd_b(g, k, j, 1), tbd_b(g, k, j, 0)} : {tbp_b(g, k, j, 1), tbp_b(g, k, j, 0)};
        rd.row_last = j == n_layers - 1;
        rd.last = k == n_layers - 1 && j == n_layers - 1;
        rd.retried = (dl ? tbd_retried(g) : tbp_retried(g)) != 0;
        rd.singular = (dl ? tbd_singular(g) : tbp_singular(g)) != 0;
        rd.ref_floor = (dl ? tbd_ref_floor(g) : tbp_ref_floor(g)) != 0;
        rd.lambda = dl ? tbd_lambda(g, tbd_attempts(g) - 1) : tbp_lambda(g);
        @(posedge clk);
        while (!rd_ready && !term) @(posedge clk);
      end
    end
  endtask

  task automatic drive_readout();
    bit stopped;
    for (int g = 0; g < groups; g++) begin
      if (gj_bus && g > 0) begin
        @(negedge clk);
        rd_valid = 1'b0;
        while (fac_groups_done < g) @(posedge clk);
        repeat (n_layers * n_layers) @(posedge clk);
      end
      send_readout(g, 1'b0, stopped);
      if (stopped) return;
    end
    @(negedge clk);
    rd_valid = 1'b0;
  endtask

  // factors of an uplink group, column scales of a downlink group
  task automatic sink_factors(input bit dl);
    int g;
    int k;
    factor_t want;
    g = 0;
    k = 0;
    while (g < groups && !(abort_run && term)) begin
      @(negedge clk);
      fac_ready = $urandom_range(0, 99) >= stall;
      @(posedge clk);
      if (fac_valid && fac_ready) begin
        want = '{
            group: GROUP_W'(g),
            row: MAT_IDX_W'(k),
            last: k == n_layers - 1,
            scale: dl ? tbd_scale(g, k) : tbp_scale(g, k),
            filter_exp: dl ? '0 : SHIFT_W'(tbp_filter_exp(g, k))
        };
        check(fac === want, $sformatf(
              "%s %0d,%0d got %h want %h", dl ? "column scale" : "factor", g, k, fac, want));
        k++;
        if (k == n_layers) begin
          fac_last_cycle[g] = cycle;
          k = 0;
          g++;
          fac_groups_done = g;
        end
      end
    end
  endtask

  // drain values of elements e and e + 1, kept for the output check where they are valid
  function automatic void fill_values(input int g, input int e);
    for (int half = 0; half < 2; half++) begin
      for (int l = 0; l < MAX_UL_LAYERS; l++) begin
        longint value_re;
        longint value_im;
        value_re = random_value(tbp_out_shift(g, l < n_layers ? l : 0));
        value_im = random_value(tbp_out_shift(g, l < n_layers ? l : 0));
        det.values[half*8+l] = {value_im[ACC_W-1:0], value_re[ACC_W-1:0]};
        if (det.elem_valid[half] && l < n_layers) begin
          acc_store[elem_addr(g, e+half, l)]   = value_re;
          acc_store[elem_addr(g, e+half, l)+2] = value_im;
        end
      end
    end
  endfunction

  // The last beat ends a pass of another job. Its values are dropped and only its output credit
  // comes back.
  task automatic end_drain(input bit dl);
    @(negedge clk);
    det_valid = 1'b0;
    pre_valid = 1'b0;
    if (dl) begin
      pre_valid = 1'b1;
      pre.epoch = job.epoch + 1'b1;
      pre.pass_last = 1'b1;
    end else begin
      det_valid = 1'b1;
      det.epoch = job.epoch + 1'b1;
      det.pass_last = 1'b1;
    end
    if (!term) begin
      passes_sent++;
    end
    @(negedge clk);
    det_valid   = 1'b0;
    pre_valid   = 1'b0;
    det_stopped = 1'b1;
  endtask

  // a gap of up to six cycles, then a pass that takes an output credit
  task automatic start_pass();
    repeat ($urandom_range(
        0, 6
    )) begin
      @(negedge clk);
      det_valid = 1'b0;
    end
    credits--;
    passes_sent++;
  endtask

  // detection drain: passes of up to sixteen beats, one output credit each
  task automatic drive_detection();
    int g;
    int e;
    int elems;
    int beats_in_pass;
    g = 0;
    e = 0;
    beats_in_pass = 0;
    while (g < groups) begin
      if (beats_in_pass == 0) begin
        while (credits == 0 || fac_groups_done <= g) begin
          @(negedge clk);
          det_valid = 1'b0;
          if (abort_run && term) break;
        end
        if (abort_run && term) break;
        start_pass();
      end
      while (fac_groups_done <= g) begin
        @(negedge clk);
        det_valid = 1'b0;
      end
      if (abort_run && term) break;
      elems = group_elems(g);
      @(negedge clk);
      det_valid = 1'b1;
      det = '0;
      det.epoch = job.epoch;
      det.group = GROUP_W'(g);
      det.elem = ELEM_W'(e);
      det.elem_valid = e + 1 < elems ? 2'b11 : 2'b01;
      fill_values(g, e);
      e += 2;
      beats_in_pass++;
      if (e >= elems) begin
        e = 0;
        g++;
      end
      det.pass_last = beats_in_pass == PASS_BEATS || g == groups;
      if (det.pass_last) beats_in_pass = 0;
      // empty beats, some of them ending a pass
      if (det.pass_last && $urandom_range(0, 3) == 0 || $urandom_range(0, 30) == 0) begin
        bit ends;
        ends = det.pass_last;
        det.pass_last = 1'b0;
        @(negedge clk);
        det.elem_valid = 2'b00;
        det.group = GROUP_W'($urandom);
        det.elem = ELEM_W'($urandom);
        det.pass_last = ends;
      end
      if (abort_run && cycle >= abort_after && !term) begin
        term = 1'b1;
      end
    end
    end_drain(1'b0);
  endtask

  // detection drain as the array shapes it: sixteen beats per pass in four quadrants of eight
  // elements, the rest of a group from quadrant 0 and, in some passes, the first elements of the
  // next group in the quadrants left over
  bit array_passes;
  int markers_in_record;
  int markers_before;

  // up to window elements from element e of group g, and the first elements of group g + 1 in the
  // slices of eight left over once that group's own drain may start (ready above g + 1)
  function automatic void plan_window(input int g, input int e, input int window, input int ready,
                                      output int count, output int slices, output int next_count);
    count = group_elems(g) - e > window ? window : group_elems(g) - e;
    slices = (count + QUAD_ELEMS - 1) / QUAD_ELEMS;
    next_count = 0;
    if ($urandom_range(
            0, 3
        ) != 0 && e + count == group_elems(
            g
        ) && slices * QUAD_ELEMS < window && g + 1 < groups && ready > g + 1) begin
      next_count = window - slices * QUAD_ELEMS;
      if (next_count > group_elems(g + 1)) next_count = group_elems(g + 1);
    end
  endfunction

  function automatic void next_window(inout int g, inout int e, input int count,
                                      input int next_count);
    e += count;
    if (e == group_elems(g)) begin
      g++;
      e = next_count;
      if (next_count > 0 && e == group_elems(g)) begin
        g++;
        e = 0;
      end
    end
  endfunction

  task automatic drive_passes();
    int g;
    int e;
    int count;
    int quads;
    int next_count;
    g = 0;
    e = 0;
    while (g < groups) begin
      while ((credits == 0 || fac_groups_done <= g) && !(abort_run && term)) begin
        @(negedge clk);
        det_valid = 1'b0;
      end
      if (abort_run && term) break;
      start_pass();
      plan_window(g, e, 4 * QUAD_ELEMS, fac_groups_done, count, quads, next_count);
      for (int beat = 0; beat < PASS_BEATS; beat++) begin
        int quad;
        int first;
        int left;
        quad = beat / 4;
        if (quad >= quads && next_count > 0) begin
          first = (quad - quads) * QUAD_ELEMS;
          left  = next_count - first;
        end else begin
          first = e + quad * QUAD_ELEMS;
          left  = count - quad * QUAD_ELEMS;
        end
        @(negedge clk);
        det_valid = 1'b1;
        det = '0;
        det.epoch = job.epoch;
        det.group = GROUP_W'(quad >= quads && next_count > 0 ? g + 1 : g);
        det.elem = ELEM_W'(first + 2 * (beat % 4));
        det.elem_valid = {left > 2 * (beat % 4) + 1, left > 2 * (beat % 4)};
        det.pass_last = beat == PASS_BEATS - 1;
        fill_values(int'(det.group), int'(det.elem));
        if (abort_run && cycle >= abort_after && !term) begin
          term = 1'b1;
        end
      end
      next_window(g, e, count, next_count);
    end
    @(negedge clk);
    det_valid   = 1'b0;
    det_stopped = 1'b1;
  endtask

  // a pass marker that reaches the head of the beat queue while a record is half sent
  always @(posedge clk) begin
    if (rst_n && dut.u_record.phantom_pop && dut.u_record.beat_index_r != '0) begin
      markers_in_record <= markers_in_record + 1;
    end
  end

  always @(posedge clk) begin
    if (out_free) begin
      credits <= credits + 1;
      frees   <= frees + 1;
    end
  end

  // write port: bursts, beats, responses
  typedef struct {
    wr_req_t req;
    int beats_left;
    int beat_index;
    bit after_flush;
  } burst_t;

  // termination records may only be requested once the flush has ended
  bit flush_seen;

  always @(posedge clk) begin
    if (job_start) flush_seen = 1'b0;
    else if (flush_done) flush_seen = 1'b1;
  end

  burst_t burst_q[$];
  int ack_delay_q[$];
  wr_ack_t ack_q[$];
  int group_open;

  // group whose output holds the byte, from the layout of x or of z
  function automatic int owner_group(input longint addr);
    longint offset;
    longint width;
    offset = addr - longint'(job.out_addr);
    if (job.dir == DIR_DL) begin
      offset = offset % longint'(job.ant_sym_stride) % longint'(job.ant_plane_stride);
      width  = job.antennas < ANT_W'(PLANE_ANT) ? longint'(job.antennas) : longint'(PLANE_ANT);
    end else begin
      offset = offset % longint'(job.lay_sym_stride);
      width  = longint'(lp);
    end
    return (int'(offset / (4 * width * 12)) - prb_first) / group_prb;
  endfunction

  task automatic serve_writes();
    burst_t b;
    int beat;
    bit owned;
    int stray;
    longint addr;
    logic [511:0] rec_data[2];
    forever begin
      @(negedge clk);
      wr_req_ready  = $urandom_range(0, 99) >= stall;
      wr_beat_ready = $urandom_range(0, 99) >= stall;
      @(posedge clk);
      if (wr_req_valid && wr_req_ready) begin
        b.req = wr_req;
        b.beats_left = int'(wr_req.len) + 1;
        b.beat_index = 0;
        b.after_flush = flush_seen;
        check(wr_req.addr[5:0] == 0, "write address aligned");
        check(int'(wr_req.len) < MAX_BURST_BEATS, "burst length");
        // a record may straddle a page, the write path splits it into two bursts
        check(
            wr_req.kind == WR_RECORD
              || (wr_req.addr >> 12) == ((wr_req.addr + 64 * (wr_req.len + 1) - 1) >> 12),
            "sample burst inside one 4 KB page");
        if (wr_req.kind == WR_RECORD) begin
          check(wr_req.addr == job.rec_addr + 128 * wr_req.group && wr_req.len == 1,
                "record address and length");
          check(32'(wr_req.group) == records_seen, $sformatf(
                "record order got %0d want %0d", wr_req.group, records_seen));
          records_seen++;
        end else begin
          check(!job_end_seen, "sample write after the job end");
        end
        if ($test$plusargs("trace"))
          $display(
              "req kind %0d group %0d last %0d addr %h len %0d",
              wr_req.kind,
              wr_req.group,
              wr_req.group_last,
              wr_req.addr,
              wr_req.len
          );
        burst_q.push_back(b);
      end
      if (wr_beat_valid && wr_beat_ready) begin
        if (burst_q.size() == 0) begin
          check(0, "beat without a request");
        end else begin
          b = burst_q[0];
          check(wr_beat.last == (b.beats_left == 1), "beat last flag");
          addr = longint'(b.req.addr) + 64 * b.beat_index;
          if (b.req.kind == WR_SAMPLES) begin
            if ($test$plusargs("trace"))
              $display("beat addr %h strb %h data %h", addr, wr_beat.strb, wr_beat.data[127:0]);
            // a burst is acknowledged under its group, so it may not carry bytes of an earlier
            // group, and only a downlink burst may carry bytes of the next one
            owned = 1'b1;
            stray = 0;
            for (int byte_index = 0; byte_index < 64; byte_index++) begin
              if (wr_beat.strb[byte_index]) begin
                int owner;
                check(!mem.exists(addr + byte_index), $sformatf(
                      "byte %h written twice", addr + byte_index));
                mem[addr+byte_index] = wr_beat.data[8*byte_index+:8];
                owner = owner_group(addr + byte_index);
                if (owner != int'(b.req.group) &&
                    !(job.dir == DIR_DL && owner == int'(b.req.group) + 1)) begin
                  owned = 1'b0;
                  stray = owner;
                end
              end
            end
            check(owned, $sformatf(
                  "sample burst of group %0d at %h holds bytes of group %0d",
                  b.req.group,
                  b.req.addr,
                  stray
                  ));
          end else begin
            check(wr_beat.strb == '1, "record strobes");
            rec_data[b.beat_index] = wr_beat.data;
          end
          b.beat_index++;
          b.beats_left--;
          burst_q[0] = b;
          if (b.beats_left == 0) begin
            void'(burst_q.pop_front());
            if (b.req.kind == WR_RECORD) begin
              check_record(int'(b.req.group), rec_data, b.after_flush);
              // an error response to a record changes nothing here, the record is never reissued
              ack_q.push_back('{valid: 1'b1, kind: WR_RECORD, group: b.req.group,
                              resp: $urandom_range(0, 7) == 0 ? AXI_RESP_DECERR : AXI_RESP_OKAY});
              ack_delay_q.push_back(cycle + $urandom_range(2, 40));
            end else if (b.req.group_last) begin
              ack_q.push_back('{valid: 1'b1, kind: WR_SAMPLES, group: b.req.group, resp: 2'b00
                              });
              ack_delay_q.push_back(cycle + $urandom_range(2, 60));
            end
          end
        end
      end
    end
  endtask

  task automatic send_acks();
    forever begin
      @(negedge clk);
      wr_ack = '0;
      for (int index = 0; index < ack_q.size(); index++) begin
        if (ack_delay_q[index] <= cycle) begin
          wr_ack = ack_q[index];
          if (ack_q[index].kind == WR_SAMPLES) sample_groups_acked++;
          ack_q.delete(index);
          ack_delay_q.delete(index);
          break;
        end
      end
    end
  endtask

  int term_from;

  task automatic check_record(input int g, input logic [511:0] data[2], input bit after_flush);
    int unsigned want;
    int unsigned got;
    bit aborted;
    aborted = abort_run && data[0][23:16] != 8'(ST_DONE);
    if (aborted) begin
      if (term_from < 0) term_from = g;
      check(g >= term_from, "done record after a termination record");
      check(after_flush, $sformatf("termination record %0d requested before the flush ended", g));
    end
    for (int word = 0; word < 32; word++) begin
      got = data[word/16][32*(word%16)+:32];
      if (aborted) begin
        want = word == 0 ? {8'h00, 8'(term_status), 16'(g)} : word == 2 ? job.tag : 0;
      end else if (job.dir == DIR_DL) begin
        want = tbd_record_word(g, job.tag, word);
      end else begin
        want = tbp_record_word(g, job.tag, word);
      end
      check(got == want, $sformatf("record %0d word %0d got %h want %h", g, word, got, want));
    end
    if (!aborted) flags_expected |= RF_W'(job.dir == DIR_DL ? tbd_flags(g) : tbp_flags(g));
  endtask

  always @(posedge clk) begin
    if (job_end) begin
      check(!job_end_seen, "one job end");
      job_end_seen <= 1'b1;
    end
  end

  // written outputs against the model
  task automatic check_outputs(input int groups_done);
    int errors;
    int checked;
    longint addr;
    int want;
    errors  = 0;
    checked = 0;
    for (int g = 0; g < groups_done; g++) begin
      for (int e = 0; e < 12 * group_blocks(g) * symbols; e++) begin
        for (int l = 0; l < lp; l++) begin
          for (int half = 0; half < 2; half++) begin
            addr = elem_addr(g, e, l) + 2 * half;
            want = l < n_layers ? tbp_round(acc_store[addr], tbp_out_shift(g, l)) : 0;
            if (!mem.exists(
                    addr
                ) || !mem.exists(
                    addr + 1
                ) || {mem[addr+1], mem[addr]} != 16'(want)) begin
              errors++;
              if (errors < 6)
                $display(
                    "x group %0d elem %0d layer %0d part %0d addr %h exists %0d got %h want %h",
                    g,
                    e,
                    l,
                    half,
                    addr,
                    mem.exists(
                        addr
                    ),
                    {
                      mem[addr+1], mem[addr]
                    },
                    16'(want)
                );
            end
            checked++;
          end
        end
      end
    end
    check(errors == 0, $sformatf("%0d of %0d output values wrong", errors, checked));
    check(mem.size() == 2 * checked || groups_done != groups, $sformatf(
          "bytes written %0d want %0d", mem.size(), 2 * checked));
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    job_start = 1'b0;
    term = 1'b0;
    flush_done = 1'b0;
    rd_valid = 1'b0;
    fac_ready = 1'b0;
    det_valid = 1'b0;
    wr_req_ready = 1'b0;
    wr_beat_ready = 1'b0;
    wr_ack = '0;
    rd = '0;
    det = '0;
    dmax_valid = 1'b0;
    shift_valid = 1'b0;
    norm_valid = 1'b0;
    pre_valid = 1'b0;
    dmax = '0;
    shift = '0;
    norm = '0;
    pre = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // job fields and shape common to both directions, before the strides of the output layout
  task automatic set_shape(input int layers, input mode_e mode, input int unsigned noise,
                           input int first, input int last, input int gsize, input int syms,
                           input int ants, input int stall_pct);
    n_layers = layers;
    lp = layers <= 1 ? 1 : layers <= 2 ? 2 : layers <= 4 ? 4 : layers <= 8 ? 8 : 16;
    prb_first = first;
    prb_last = last;
    group_prb = gsize;
    symbols = syms;
    antennas = ants;
    stall = stall_pct;
    groups = (last - first + gsize) / gsize;
    job = '0;
    job.epoch = EPOCH_W'($urandom_range(0, 15));
    job.mode = mode;
    job.layers = LAYER_W'(layers);
    job.layers_pad = (LAYER_W + 1)'(lp);
    job.prb_first = PRB_W'(first);
    job.prb_last = PRB_W'(last);
    job.group_prb = GSIZE_W'(gsize);
    job.groups = GROUP_W'(groups);
    job.symbols = SYM_W'(syms);
    job.noise = noise;
    job.tag = $urandom;
    job.out_addr = 64'h0000_0012_3400_0000 + 64'(64 * $urandom_range(0, 200));
    job.rec_addr = 64'h0000_0040_0000_0000 + 64'(64 * $urandom_range(0, 200));
  endtask

  // bench state of a new job, after the block reset
  task automatic clear_job(input bit abort, input int abort_min, input int abort_max);
    mem.delete();
    records_seen = 0;
    sample_groups_acked = 0;
    job_end_seen = 0;
    flags_expected = '0;
    fac_groups_done = 0;
    shift_groups = 0;
    credits = OUT_CREDITS;
    passes_sent = 0;
    frees = 0;
    burst_q.delete();
    ack_q.delete();
    ack_delay_q.delete();
    abort_run   = abort;
    abort_after = cycle + $urandom_range(abort_min, abort_max);
    term_status = $urandom_range(0, 1) ? ST_ABORTED : ST_BUS_ERROR;
    term_from   = -1;
    det_stopped = 0;
  endtask

  // start, drive and end one job; a termination is flushed once the unit is idle
  task automatic run_traffic(input bit dl, input bit abort);
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    fork
      begin
        fork
          serve_writes();
          send_acks();
        join_none
        if (dl) begin
          fork
            drive_dl_groups();
            sink_factors(1'b1);
            drive_shifts();
            drive_precode();
          join
        end else begin
          fork
            drive_readout();
            sink_factors(1'b0);
            if (array_passes) drive_passes();
            else drive_detection();
            if (abort && abort_after < 0) begin
              repeat (30) @(posedge clk);
              @(negedge clk);
              term = 1'b1;
            end
          join
        end
        if (abort) begin
          if (!term) begin
            @(negedge clk);
            term = 1'b1;
          end
          rd_valid = 1'b0;
          det_valid = 1'b0;
          norm_valid = 1'b0;
          shift_valid = 1'b0;
          pre_valid = 1'b0;
          fac_ready = 1'b1;
          while (!(idle && burst_q.size() == 0)) @(posedge clk);
          repeat ($urandom_range(1, 20)) @(posedge clk);
          @(negedge clk);
          flush_done = 1'b1;
          @(negedge clk);
          flush_done = 1'b0;
        end
        while (!job_end_seen && cycle < TIMEOUT) @(posedge clk);
        repeat (10) @(posedge clk);
        disable fork;
      end
    join
  endtask

  task automatic check_job_end(input string what, input bit abort);
    check(job_end_seen, what);
    check(records_seen == groups, $sformatf("records %0d of %0d", records_seen, groups));
    check(job_end_flags == flags_expected, $sformatf(
          "job end flags got %h want %h", job_end_flags, flags_expected));
    if (!abort) begin
      check(frees == passes_sent, $sformatf("credits returned %0d of %0d", frees, passes_sent));
    end
  endtask

  task automatic check_term_records();
    check(term_from >= 0, "termination records written");
    $display("terminated: done records 0 to %0d, then status %0d", term_from - 1, term_status);
  endtask

  task automatic run_job(input int layers, input mode_e mode, input int unsigned noise,
                         input int first, input int last, input int gsize, input int syms,
                         input int ants, input int stall_pct, input int special, input bit abort);
    set_shape(layers, mode, noise, first, last, gsize, syms, ants, stall_pct);
    job.lay_sym_stride = 32'(64 * ((lp * 4 * 12 * (last + 1) + 63) / 64 + $urandom_range(0, 3)));
    for (int g = 0; g < groups; g++) begin
      int kind;
      kind = special > 0 && g % 5 == 2 ? special : 0;
      if (tbp_make_group(
              g,
              kind,
              int'(mode),
              ants,
              layers,
              noise,
              cfg.pivot_thresh,
              cfg.retry_load,
              cfg.mmse_floor,
              cfg.ref_floor
          ) != 0) begin
        check(0, "model refused the group");
      end
    end
    reset_dut();
    acc_store.delete();
    clear_job(abort, 200, 2000);
    if (special < 0) abort_after = -1;
    run_traffic(1'b0, abort);
    check_job_end("job end seen", abort);
    if (!abort) check_outputs(groups);
    check(idle, "idle at the end");
    if (stall_pct == 0 && !abort) begin
      int worst;
      worst = 0;
      for (int g = 0; g < groups; g++) begin
        if (fac_last_cycle[g] - fac_first_cycle[g] > worst)
          worst = fac_last_cycle[g] - fac_first_cycle[g];
      end
      $display("factors: %0d groups in %0d cycles, %0d cycles per group, worst latency %0d",
               groups, fac_last_cycle[groups-1] - fac_first_cycle[0],
               (fac_last_cycle[groups-1] - fac_first_cycle[0]) / groups, worst);
    end
    if (abort) check_term_records();
    @(negedge clk);
    term = 1'b0;
    $display(
        "job L=%0d mode=%0d prb %0d-%0d G=%0d S=%0d stall=%0d special=%0d abort=%0d: %0d groups, cycle %0d",
        layers, mode, first, last, gsize, syms, stall_pct, special, abort, groups, cycle);
  endtask

  // downlink jobs: read-out, norm drain, filter shifts and precoding drain of every group
  int planes;
  int plane_ant;
  int dl_kind[64];
  int dl_floored;
  int dl_singular;
  int dl_inf_scaled;
  int unsigned z_expected[longint];
  int edge_cases[3];

  function automatic longint z_addr(input int g, input int e, input int p, input int a);
    return layout_addr(g, e, longint'(job.ant_sym_stride), plane_ant, a) +
        longint'(p) * longint'(job.ant_plane_stride);
  endfunction

  task automatic drive_dl_groups();
    bit stopped;
    for (int g = 0; g < groups; g++) begin
      while (fac_groups_done < g && !(abort_run && term)) @(posedge clk);
      if (abort_run && term) break;
      repeat ($urandom_range(0, 12)) @(negedge clk);
      @(negedge clk);
      dmax_valid = 1'b1;
      dmax = '{mat_slot: MAT_SLOT_W'(g % MAT_SLOTS), group: GROUP_W'(g), dmax: tbd_dmax(g)};
      @(negedge clk);
      dmax_valid = 1'b0;
      send_readout(g, 1'b1, stopped);
      if (stopped) return;
      @(negedge clk);
      rd_valid = 1'b0;
      // the norm drain has no ready; planes follow each other with short or no gaps
      repeat ($urandom_range(1, 8)) @(negedge clk);
      for (int p = 0; p < planes; p++) begin
        for (int j = 0; j < n_layers; j++) begin
          if (abort_run && term) break;
          norm_valid = 1'b1;
          norm = '{
              epoch: job.epoch,
              group: GROUP_W'(g),
              plane: PLANE_W'(p),
              layer: MAT_IDX_W'(j),
              last: p == planes - 1 && j == n_layers - 1,
              exp: NORM_EXP_W'(tbd_word_exp(g, p, j)),
              coef_exp: SHIFT_W'(tbd_e0(g, j)),
              energy: NORM_ENERGY_W'(tbd_energy(g, p, j))
          };
          @(negedge clk);
        end
        norm_valid = 1'b0;
        repeat ($urandom_range(0, 2)) @(negedge clk);
      end
      norm_valid = 1'b0;
    end
  endtask

  // the write load of a group follows its column scale and sends the filter shifts
  task automatic drive_shifts();
    for (int g = 0; g < groups; g++) begin
      while (fac_groups_done <= g && !(abort_run && term)) @(posedge clk);
      if (abort_run && term) break;
      repeat ($urandom_range(3, 30)) @(negedge clk);
      for (int j = 0; j < n_layers; j++) begin
        @(negedge clk);
        shift_valid = 1'b1;
        shift = '{
            group: GROUP_W'(g),
            row: MAT_IDX_W'(j),
            last: j == n_layers - 1,
            shift: SHIFT_W'(tbd_shift(g, j))
        };
        @(negedge clk);
        shift_valid = 1'b0;
      end
      shift_groups = g + 1;
    end
  endtask

  // one precoding beat: the exact sums of one element (N >= 16) or two (N = 8) in one plane
  function automatic void fill_pre(input int g, input int e, input int p, input bit [1:0] valid);
    for (int half = 0; half < 2; half++) begin
      int elem;
      elem = e + half;
      if (plane_ant == 16 && half == 1) break;
      if (!valid[half]) begin
        for (int a = 0; a < plane_ant; a++) pre.values[half*8+a] = {$urandom, $urandom, $urandom};
        continue;
      end
      void'(tbd_precode(g, elem));
      for (int a = 0; a < plane_ant; a++) begin
        longint re;
        longint im;
        re = tbd_zacc(p * plane_ant + a, 0);
        im = tbd_zacc(p * plane_ant + a, 1);
        pre.values[half*8+a] = {im[ACC_W-1:0], re[ACC_W-1:0]};
        z_expected[z_addr(g, elem, p, a)] = tbd_z(p * plane_ant + a);
      end
    end
  endfunction

  // windows of D elements at N >= 16 (straddled by column halves) or 2D at N = 8 (by quadrants),
  // one command of sixteen beats per plane
  task automatic drive_precode();
    int g;
    int e;
    int count;
    int window;
    int slices;
    int next_count;
    g = 0;
    e = 0;
    window = plane_ant == 16 ? 16 : 32;
    while (g < groups) begin
      while (shift_groups <= g && !(abort_run && term)) @(posedge clk);
      if (abort_run && term) break;
      plan_window(g, e, window, shift_groups, count, slices, next_count);
      for (int p = 0; p < planes; p++) begin
        while (credits == 0 && !(abort_run && term)) @(posedge clk);
        if (abort_run && term) break;
        repeat ($urandom_range(0, 4)) @(negedge clk);
        credits--;
        passes_sent++;
        for (int beat = 0; beat < PASS_BEATS; beat++) begin
          int slot;
          int bg;
          int be;
          int left;
          bit [1:0] valid;
          slot = plane_ant == 16 ? beat : 2 * beat;
          if (slot >= slices * QUAD_ELEMS && next_count > 0) begin
            bg   = g + 1;
            be   = slot - slices * QUAD_ELEMS;
            left = next_count - be;
          end else begin
            bg   = g;
            be   = e + slot;
            left = count - slot;
          end
          valid = plane_ant == 16 ? {1'b0, left > 0} : {left > 1, left > 0};
          @(negedge clk);
          pre_valid = 1'b1;
          pre = '0;
          pre.epoch = job.epoch;
          pre.group = GROUP_W'(bg);
          pre.plane = PLANE_W'(p);
          pre.elem = ELEM_W'(be);
          pre.elem_valid = valid;
          pre.pass_last = beat == PASS_BEATS - 1;
          fill_pre(bg, be, p, valid);
          if (abort_run && cycle >= abort_after && !term) term = 1'b1;
        end
        @(negedge clk);
        pre_valid = 1'b0;
      end
      next_window(g, e, count, next_count);
    end
    end_drain(1'b1);
  endtask

  task automatic check_z();
    int errors;
    int checked;
    errors  = 0;
    checked = 0;
    foreach (z_expected[addr]) begin
      int unsigned got;
      bit present;
      present = mem.exists(addr) && mem.exists(addr + 1) && mem.exists(addr + 2) &&
          mem.exists(addr + 3);
      got = present ? {mem[addr+3], mem[addr+2], mem[addr+1], mem[addr]} : 32'hx;
      if (!present || got != z_expected[addr]) begin
        errors++;
        if (errors < 6) $display("z addr %h got %h want %h", addr, got, z_expected[addr]);
      end
      checked++;
    end
    check(errors == 0, $sformatf("%0d of %0d precoded samples wrong", errors, checked));
    $display("precoded samples checked: %0d", checked);
    check(mem.size() == 4 * checked, $sformatf("bytes written %0d want %0d", mem.size(), 4 * checked
          ));
  endtask

  task automatic run_dl_job(input int layers, input mode_e mode, input int unsigned rho,
                            input int first, input int last, input int gsize, input int syms,
                            input int ants, input int stall_pct, input bit abort,
                            input bit floor_edges = 0, input int special = 0);
    plane_ant = ants < 16 ? ants : 16;
    planes = ants / plane_ant;
    set_shape(layers, mode, rho, first, last, gsize, syms, ants, stall_pct);
    job.dir = DIR_DL;
    job.antennas = ANT_W'(ants);
    job.planes = (PLANE_W + 1)'(planes);
    job.ant_plane_stride =
        32'(64 * ((plane_ant * 4 * 12 * (last + 1) + 63) / 64 + $urandom_range(0, 3)));
    job.ant_sym_stride = job.ant_plane_stride * planes + 32'(64 * $urandom_range(0, 5));
    for (int g = 0; g < groups; g++) begin
      int kind;
      kind = g % 7 == 3 ? 1 : g % 7 == 5 ? 4 : g % 9 == 6 ? 2 : 0;
      if (special != 0 && g % 2 == 1) kind = special;
      check(tbd_make(
            g, kind, int'(mode), ants, layers, rho, cfg.pivot_thresh, cfg.retry_load, cfg.ref_floor
            ) == 0, $sformatf("group %0d worked out against the model", g));
      // column energies on and next to the floor, against the numerics rules
      if (floor_edges) begin
        int floored;
        floored = tbd_force_energy(g, g % layers, g % 3);
        if (floored >= 0) edge_cases[g%3] += floored == (g % 3 != 1);
      end
      dl_floored += tbd_floor_mask(g) != 0;
      dl_singular += tbd_singular(g) != 0;
      if (kind == 6 && tbd_singular(g) == 0) dl_inf_scaled += tbd_scale(g, 0) != 0;
    end
    reset_dut();
    z_expected.delete();
    clear_job(abort, 300, 3000);
    run_traffic(1'b1, abort);
    check_job_end("downlink job end seen", abort);
    if (!abort) check_z();
    else check_term_records();
    check(idle, "idle at the end");
    @(negedge clk);
    term = 1'b0;
    $display(
        "downlink job L=%0d N=%0d mode=%0d prb %0d-%0d G=%0d S=%0d stall=%0d abort=%0d: %0d groups, cycle %0d",
        layers, ants, mode, first, last, gsize, syms, stall_pct, abort, groups, cycle);
  endtask

  // reset in the middle of a job; the next job must run cleanly from the first cycle after it
  task automatic run_reset_in_job(input int reset_after);
    fork
      run_job(8, MODE_MMSE, 32'h3a83_126f, 0, 20, 1, 2, 64, 10, 0, 0);
      begin
        repeat (reset_after) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    term = 1'b0;
    rd_valid = 1'b0;
    det_valid = 1'b0;
    wr_ack = '0;
    repeat (2) @(posedge clk);
    $display("reset after %0d cycles of a job, cycle %0d", reset_after, cycle);
  endtask

  // empty drain beats one at a time on an idle unit, each alone in the rounding stages
  task automatic run_lone_beats();
    for (int beat = 0; beat < 4; beat++) begin
      @(negedge clk);
      det_valid = 1'b1;
      det = '0;
      det.epoch = job.epoch;
      @(negedge clk);
      det_valid = 1'b0;
      repeat (8) @(posedge clk);
    end
    check(idle, "idle after lone drain beats");
    $display("lone drain beats on an idle unit, cycle %0d", cycle);
  endtask

  // one-cycle reset while a record reads its SINR values; the next job must run cleanly
  task automatic run_reset_in_record_read();
    bit reading = 1'b0;
    fork
      run_job(8, MODE_MMSE, 32'h3a83_126f, 0, 20, 1, 2, 64, 10, 0, 0);
      begin
        do @(posedge clk); while (!dut.u_record.o_sinr_re);
        repeat (2) @(posedge clk);
        reading = dut.u_record.o_sinr_re;
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 1'b0;
    term = 1'b0;
    rd_valid = 1'b0;
    det_valid = 1'b0;
    wr_ack = '0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    check(reading, "one-cycle reset during a SINR read");
    $display("one-cycle reset during a SINR read, cycle %0d", cycle);
  endtask

  initial begin
    cfg = '0;
    cfg.pivot_thresh = PIVOT_THRESH_RESET;
    cfg.retry_load = RETRY_LOAD_RESET;
    cfg.mmse_floor = MMSE_FLOOR_RESET;
    cfg.ref_floor = REF_FLOOR_RESET;
    void'($urandom(32'd7301));
    tbp_seed(7301);
    gj_bus = 1'b1;
    run_job(8, MODE_MMSE, 32'h3c23_d70a, 0, 9, 1, 2, 64, 0, 0, 0);
    gj_bus = 1'b0;
    run_job(8, MODE_MMSE, 32'h3c23_d70a, 0, 9, 1, 2, 64, 0, 0, 0);
    run_job(8, MODE_MMSE, 32'h3a83_126f, 3, 40, 2, 3, 64, 20, 0, 0);
    run_job(4, MODE_ZF, 32'h3a83_126f, 1, 30, 4, 2, 16, 30, 2, 0);
    run_job(2, MODE_MMSE, 32'h3a83_126f, 5, 36, 1, 3, 8, 10, 1, 0);
    run_job(1, MODE_MMSE, 32'h0, 7, 25, 2, 1, 8, 40, 0, 0);
    run_job(3, MODE_ZF, 32'h0, 0, 20, 4, 5, 32, 15, 3, 0);
    run_job(8, MODE_ZF, 32'h0, 10, 25, 1, 14, 8, 10, 2, 0);
    run_job(5, MODE_MMSE, 32'h3f80_0000, 0, 17, 2, 2, 16, 50, 1, 0);
    run_job(8, MODE_MMSE, 32'h3a83_126f, 0, 40, 1, 2, 64, 20, 0, 1);
    run_job(2, MODE_ZF, 32'h0, 0, 60, 2, 3, 16, 30, 2, 1);
    run_job(8, MODE_MMSE, 32'h3a83_126f, 0, 30, 4, 4, 64, 5, 0, 1);
    run_job(4, MODE_MMSE, 32'h3a83_126f, 0, 20, 1, 2, 16, 5, -1, 1);
    run_reset_in_job(700);
    run_job(8, MODE_MMSE, 32'h3a83_126f, 2, 12, 1, 2, 64, 10, 0, 0);
    run_lone_beats();
    run_reset_in_job(1500);
    run_job(3, MODE_ZF, 32'h0, 0, 15, 2, 3, 16, 20, 0, 1);
    run_reset_in_record_read();
    run_job(8, MODE_MMSE, 32'h3a83_126f, 2, 12, 1, 2, 64, 10, 0, 0);

    // array-shaped passes with markers, one L = 1 group per 48 output bytes and all-zero groups
    array_passes   = 1'b1;
    markers_before = markers_in_record;
    run_job(1, MODE_ZF, 32'h3ab6_a0c6, 83, 89, 1, 4, 8, 20, 1, 0);
    run_job(4, MODE_MMSE, 32'h3b09_e089, 10, 16, 1, 6, 8, 30, 0, 0);
    run_job(4, MODE_ZF, 32'h0, 0, 2, 1, 1, 16, 10, 1, 0);
    run_job(1, MODE_MMSE, 32'h3a83_126f, 0, 150, 1, 1, 8, 50, 1, 0);
    run_job(2, MODE_ZF, 32'h0, 100, 140, 1, 3, 8, 20, 1, 1);
    check(markers_in_record > markers_before, "pass marker returned while a record is half sent");
    $display("pass markers returned during a record: %0d", markers_in_record - markers_before);
    array_passes = 1'b0;

    // downlink jobs at N = 8, 16, 32 and 64
    tbd_seed(11);
    dl_floored  = 0;
    dl_singular = 0;
    run_dl_job(4, MODE_ZF, 32'h0, 0, 9, 1, 2, 16, 0, 0);
    run_dl_job(1, MODE_RZF, 32'h3800_0000, 3, 14, 1, 3, 64, 20, 0);
    run_dl_job(4, MODE_RZF, 32'h3a00_0000, 0, 11, 2, 2, 8, 30, 0);
    run_dl_job(8, MODE_ZF, 32'h0, 5, 25, 1, 1, 16, 25, 0);
    run_dl_job(9, MODE_RZF, 32'h3800_0000, 0, 7, 1, 2, 32, 10, 0);
    run_dl_job(16, MODE_ZF, 32'h0, 0, 10, 1, 1, 64, 30, 0);
    run_dl_job(16, MODE_RZF, 32'h3c00_0000, 2, 13, 4, 1, 16, 10, 0);
    run_dl_job(2, MODE_ZF, 32'h0, 20, 59, 1, 1, 8, 50, 0);
    run_dl_job(8, MODE_RZF, 32'h3800_0000, 0, 40, 1, 2, 64, 15, 1);
    run_dl_job(16, MODE_ZF, 32'h0, 0, 20, 2, 1, 32, 20, 1);
    run_dl_job(4, MODE_ZF, 32'h0, 0, 9, 1, 2, 16, 10, 0);
    edge_cases = '{0, 0, 0};
    run_dl_job(4, MODE_RZF, 32'h3800_0000, 0, 23, 1, 1, 32, 10, 0, 1);
    run_dl_job(16, MODE_ZF, 32'h0, 0, 11, 1, 1, 64, 10, 0, 1);
    $display("floor edges: %0d on the floor, %0d just above, %0d at three quarters", edge_cases[0],
             edge_cases[1], edge_cases[2]);
    check(edge_cases[0] > 0 && edge_cases[1] > 0 && edge_cases[2] > 0, "floor edges reached");
    // read-outs with infinite and NaN parts, whose norm exponent reaches the -128 clamp
    dl_inf_scaled = 0;
    run_dl_job(4, MODE_ZF, 32'h0, 0, 9, 1, 2, 16, 10, 0, 0, 6);
    run_dl_job(16, MODE_RZF, 32'h3800_0000, 0, 7, 1, 1, 64, 10, 0, 0, 6);
    check(dl_inf_scaled > 0, "an infinite part with a nonzero column scale");
    $display("downlink groups: %0d singular, %0d with a floored column", dl_singular, dl_floored);
    check(dl_singular > 0 && dl_floored > 0, "downlink corner cases reached");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_post failed");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("idle parts: factor %0d pack %0d record %0d det %0d round %0d term %0d bursts %0d",
             dut.factor_idle, dut.pack_idle, dut.record_idle, dut.det_valid_r, dut.round_valid,
             term, burst_q.size());
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_post timed out");
  end

endmodule
