module tb_cvt;
  import sq_pkg::*;

  import "DPI-C" function int unsigned sq_fadd(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned sq_fmul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned sq_fix2f(
    input longint value,
    input int frac_bits
  );
  import "DPI-C" function shortint sq_f2fix(
    input int unsigned x,
    input int shift
  );
  import "DPI-C" function int sq_fle(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int sq_flt(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned sq_flush(input int unsigned x);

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
  import "DPI-C" function longint tbd_acc(
    input int g,
    input int i,
    input int j,
    input int imag
  );
  import "DPI-C" function int tbd_attempts(input int g);
  import "DPI-C" function int unsigned tbd_lambda(
    input int g,
    input int attempt
  );
  import "DPI-C" function int unsigned tbd_thresh(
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
  import "DPI-C" function int unsigned tbd_bq0(
    input int g,
    input int j,
    input int l
  );
  import "DPI-C" function int unsigned tbd_scale(
    input int g,
    input int j
  );
  import "DPI-C" function int tbd_shift(
    input int g,
    input int j
  );
  import "DPI-C" function int unsigned tbd_bq1(
    input int g,
    input int j,
    input int l
  );
  import "DPI-C" function int unsigned tbd_floor_mask(input int g);

  localparam int MAX_N = MAX_LAYERS;
  localparam int TIMEOUT = 400000;

  logic clk = 1'b0;
  logic rst_n;
  int   cycle = 0;
  int   passed = 0;
  int   failed = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  job_t job;
  cfg_t cfg;
  logic term;
  logic gram_valid;
  gram_row_t gram;
  logic mat_valid;
  gj_mat_t mat;
  logic mat_ready;
  logic elem_valid;
  gj_elem_t elem;
  logic elem_ready;
  logic rd_valid;
  gj_rd_t rd;
  logic rd_ready;
  logic fac_valid;
  factor_t fac;
  logic fac_ready;
  logic coef_valid;
  coef_t coef;
  logic coef_ready;
  logic coef_done_valid;
  logic [GROUP_W-1:0] coef_done_group;
  logic job_start;
  logic dmax_valid;
  dl_dmax_t dmax;
  logic shift_valid;
  dl_shift_t shift;
  logic [FPU_CLIENTS-1:0] fpu_req_valid;
  fpu_req_t [FPU_CLIENTS-1:0] fpu_req;
  logic [FPU_CLIENTS-1:0] fpu_req_ready;
  fpu_rsp_t [FPU_CLIENTS-1:0] fpu_rsp;
  logic idle;

  // the other client of the operator unit keeps it busy at random
  logic other_valid;
  fpu_req_t other_req;

  assign fpu_req_valid[1] = other_valid;
  assign fpu_req[1] = other_req;

  always @(negedge clk) begin
    if (!rst_n) begin
      other_valid = 1'b0;
    end else if (!other_valid || fpu_req_ready[1]) begin
      other_valid = $urandom_range(0, 99) < 40;
      other_req.op = $urandom_range(0, 2) == 0 ? FOP_RECIP :
          $urandom_range(0, 1) ? FOP_MUL : FOP_ADD;
      other_req.tag = FPU_TAG_W'($urandom);
      other_req.a = $urandom;
      other_req.b = $urandom;
    end
  end

  sq_cvt dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job(job),
      .i_job_start(job_start),
      .i_cfg(cfg),
      .i_term(term),
      .i_gram_valid(gram_valid),
      .i_gram(gram),
      .o_mat_valid(mat_valid),
      .o_mat(mat),
      .i_mat_ready(mat_ready),
      .o_elem_valid(elem_valid),
      .o_elem(elem),
      .i_elem_ready(elem_ready),
      .i_rd_valid(rd_valid),
      .i_rd(rd),
      .o_rd_ready(rd_ready),
      .i_fac_valid(fac_valid),
      .i_fac(fac),
      .o_fac_ready(fac_ready),
      .o_coef_valid(coef_valid),
      .o_coef(coef),
      .i_coef_ready(coef_ready),
      .o_coef_done_valid(coef_done_valid),
      .o_coef_done_group(coef_done_group),
      .o_fpu_req_valid(fpu_req_valid[0]),
      .o_fpu_req(fpu_req[0]),
      .i_fpu_req_ready(fpu_req_ready[0]),
      .i_fpu_rsp(fpu_rsp[0]),
      .o_dmax_valid(dmax_valid),
      .o_dmax(dmax),
      .o_shift_valid(shift_valid),
      .o_shift(shift),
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

  // checking
  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // random binary32 of moderate range, with zeros and subnormals now and then
  function automatic int unsigned random_float(input int spread, input int centre);
    int unsigned pick;
    int exponent;
    pick = $urandom_range(0, 99);
    if (pick < 3) return 32'h0;
    if (pick < 5) return 32'h8000_0000;
    if (pick < 7) return $urandom_range(1, 32'h7f_ffff) | ($urandom_range(0, 1) << 31);
    exponent = centre + int'($urandom_range(0, 2 * spread)) - spread;
    if (exponent < 1) exponent = 1;
    if (exponent > 254) exponent = 254;
    return {1'($urandom_range(0, 1)), 8'(exponent), 23'($urandom)};
  endfunction

  function automatic longint random_acc(input int bits);
    longint value;
    value = longint'({$urandom, $urandom}) >>> (64 - bits);
    return value;
  endfunction

  // one gram matrix with its expected loaded form
  typedef struct {
    int n;
    int slot;
    int group;
    bit retry;
    int unsigned dmax;
    longint acc_re[MAX_N][MAX_N];
    longint acc_im[MAX_N][MAX_N];
    gj_mat_t header;
    logic [CPLX_FP_W-1:0] value[MAX_N][MAX_N];
  } gram_case_t;

  gram_case_t gram_q  [$];
  gram_case_t expect_q[$];
  dl_dmax_t   dmax_q  [$];
  dl_shift_t  shift_q [$];

  // dmax leaves with the last row of every matrix, in drain order
  always @(posedge clk) begin
    if (rst_n && !term && dmax_valid) begin
      if (dmax_q.size() == 0) begin
        check(0, "dmax without a gram");
      end else begin
        check(dmax === dmax_q[0], $sformatf("dmax got %h want %h", dmax, dmax_q[0]));
        void'(dmax_q.pop_front());
      end
    end
    if (rst_n && !term && shift_valid) begin
      if (shift_q.size() == 0) begin
        check(0, "filter shift without a write load");
      end else begin
        check(shift === shift_q[0], $sformatf("filter shift got %h want %h", shift, shift_q[0]));
        void'(shift_q.pop_front());
      end
    end
  end
  int mats_out;
  int mats_done;
  int drained_at[1024];
  int readout_at[1024];
  int header_min;
  int header_max;
  int tail_min;
  int tail_max;

  // the unit must not report idle from the first row of a matrix until its last element is taken
  bit idle_watch;
  int mats_started;

  always @(posedge clk) begin
    if (!rst_n || term) begin
      idle_watch = 1'b0;
    end else if (idle_watch) begin
      if (gram_valid && gram.epoch == job.epoch && gram.row == '0) mats_started++;
      if (mats_started > mats_done) check(!idle, "idle while a matrix is in flight");
    end
  end

  task automatic build_gram(input int n, input int group, input int slot, input bit retry,
                            input int kind, output gram_case_t gc);
    int unsigned g_re[MAX_N][MAX_N];
    int unsigned g_im[MAX_N][MAX_N];
    int unsigned dmax;
    int unsigned lambda0;
    int unsigned lambda;
    int unsigned ref_value;
    int unsigned loaded;
    int unsigned ref2;
    int unsigned thresh;
    bit floor_hit;
    int antennas;
    int amplitude;
    shortint h_re[64][MAX_N];
    shortint h_im[64][MAX_N];

    gc.n = n;
    gc.slot = slot;
    gc.group = group;
    gc.retry = retry;
    antennas = 8 << $urandom_range(0, 3);
    amplitude = $urandom_range(0, 15);
    for (int a = 0; a < antennas; a++) begin
      for (int l = 0; l < n; l++) begin
        h_re[a][l] = kind == 1 ? 16'sd0 : shortint'($signed(16'($urandom)) >>> amplitude);
        h_im[a][l] = kind == 1 ? 16'sd0 : shortint'($signed(16'($urandom)) >>> amplitude);
        if (kind == 3 && l == 1) begin
          h_re[a][l] = h_re[a][0];
          h_im[a][l] = h_im[a][0];
        end
      end
    end
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < MAX_N; j++) begin
        gc.acc_re[i][j] = random_acc(48);
        gc.acc_im[i][j] = random_acc(48);
        if (j >= i && j < n && kind == 8) begin
          gc.acc_re[i][j] = tbd_acc(group, i, j, 0);
          gc.acc_im[i][j] = tbd_acc(group, i, j, 1);
        end else if (j >= i && j < n) begin
          if (kind == 2 && j != i) begin
            gc.acc_re[i][j] = random_acc($urandom_range(1, 48));
            gc.acc_im[i][j] = random_acc($urandom_range(1, 48));
          end else begin
            gc.acc_re[i][j] = 0;
            gc.acc_im[i][j] = 0;
            for (int a = 0; a < antennas; a++) begin
              gc.acc_re[i][j] += longint'(h_re[a][i]) * h_re[a][j] + longint'(h_im[a][i]) * h_im[a][j];
              gc.acc_im[i][j] += longint'(h_re[a][i]) * h_im[a][j] - longint'(h_im[a][i]) * h_re[a][j];
            end
          end
        end
      end
    end

    for (int i = 0; i < n; i++) begin
      for (int j = i; j < n; j++) begin
        g_re[i][j] = sq_fix2f(gc.acc_re[i][j], 30);
        g_im[i][j] = i == j ? 0 : sq_fix2f(gc.acc_im[i][j], 30);
        g_re[j][i] = g_re[i][j];
        g_im[j][i] = i == j ? 0 : g_im[i][j] ^ 32'h8000_0000;
      end
    end
    dmax = g_re[0][0];
    for (int i = 1; i < n; i++) if (sq_flt(dmax, g_re[i][i]) != 0) dmax = g_re[i][i];
    gc.dmax = dmax;
    lambda0 = job.mode == MODE_ZF ? 0 : sq_flush(job.noise);
    lambda = retry ? sq_fadd(lambda0, sq_fmul(cfg.retry_load, dmax)) : lambda0;
    ref_value = 0;
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n; j++) begin
        gc.value[i][j] = {g_im[i][j], g_re[i][j]};
      end
      loaded = sq_fadd(g_re[i][i], lambda);
      gc.value[i][i] = {32'h0, loaded};
      if (i == 0 || sq_flt(ref_value, loaded) != 0) ref_value = loaded;
    end
    ref2 = sq_fmul(ref_value, ref_value);
    thresh = sq_fmul(cfg.pivot_thresh, ref2);
    floor_hit = sq_fle(ref_value, cfg.ref_floor) != 0;
    gc.header = '{
        epoch: job.epoch,
        tag: GTAG_W'(group),
        group: GROUP_W'(group),
        mat_slot: MAT_SLOT_W'(slot),
        dim: MAT_DIM_W'(n),
        retry: retry,
        singular: floor_hit,
        ref_floor: floor_hit,
        thresh: thresh,
        lambda: lambda
    };
    if (kind == 8) begin
      check(dmax == tbd_dmax(group), "model dmax");
      check(lambda == tbd_lambda(group, int'(retry)) && thresh == tbd_thresh(group, int'(retry)),
            $sformatf("group %0d loading against the model", group));
      check(floor_hit == (tbd_ref_floor(group) != 0 && int'(retry) + 1 == tbd_attempts(group)),
            $sformatf("group %0d reference floor against the model", group));
    end
  endtask

  // gram rows, one per cycle, at most eight matrices between drain and read-out
  task automatic drive_grams(input int count, input int n, input int burst, input bit dl = 0);
    gram_case_t gc;
    int kind;
    int group;
    int attempt;
    group   = 0;
    attempt = 0;
    for (int m = 0; m < count; m++) begin
      kind = $urandom_range(0, 9) == 0 ? 1 :
          $urandom_range(0, 4) == 0 ? 2 : $urandom_range(0, 9) == 0 ? 3 : 0;
      if (dl) begin
        build_gram(n, group, group % MAT_SLOTS, attempt == 1, 8, gc);
        if (attempt + 1 < tbd_attempts(group)) begin
          attempt++;
        end else begin
          attempt = 0;
          group++;
        end
      end else begin
        build_gram(n, m, m % MAT_SLOTS, $urandom_range(0, 3) == 0, kind, gc);
      end
      while (mats_out - mats_done >= MAT_SLOTS) @(posedge clk);
      // a retry gram reuses its matrix slot, so it comes only after the failed matrix has left
      if (gc.retry) begin
        while (mats_out != mats_done) @(posedge clk);
      end
      if (!burst) repeat ($urandom_range(0, 60)) @(posedge clk);
      expect_q.push_back(gc);
      dmax_q.push_back('{mat_slot: MAT_SLOT_W'(gc.slot), group: GROUP_W'(gc.group), dmax: gc.dmax
                       });
      mats_out++;
      for (int i = 0; i < n; i++) begin
        @(negedge clk);
        gram_valid = 1'b1;
        gram.epoch = job.epoch;
        gram.retry = gc.retry;
        gram.group = GROUP_W'(gc.group);
        gram.mat_slot = MAT_SLOT_W'(gc.slot);
        gram.row = MAT_IDX_W'(i);
        gram.last = i == n - 1;
        for (int j = 0; j < MAX_N; j++) begin
          gram.values[j] = {gc.acc_im[i][j][ACC_W-1:0], gc.acc_re[i][j][ACC_W-1:0]};
        end
      end
      drained_at[gc.group] = cycle;
      @(negedge clk);
      gram_valid = 1'b0;
      // a row of another job is dropped
      if ($urandom_range(0, 5) == 0) begin
        gram_valid = 1'b1;
        gram.epoch = job.epoch + 1'b1;
        gram.row   = '0;
        @(negedge clk);
        gram_valid = 1'b0;
      end
    end
  endtask

  task automatic sink_grams(input int count, input int stall);
    gram_case_t gc;
    int got;
    got = 0;
    while (got < count) begin
      @(negedge clk);
      mat_ready  = $urandom_range(0, 99) >= stall;
      elem_ready = $urandom_range(0, 99) >= stall;
      @(posedge clk);
      if (mat_valid && mat_ready) begin
        if (expect_q.size() == 0) begin
          check(0, "header without a gram");
        end else begin
          gc = expect_q[0];
          if (cycle - drained_at[gc.group] < header_min) header_min = cycle - drained_at[gc.group];
          if (cycle - drained_at[gc.group] > header_max) header_max = cycle - drained_at[gc.group];
          check(mat === gc.header, $sformatf(
                "header group %0d got %h want %h", gc.group, mat, gc.header));
        end
      end
      if (elem_valid && elem_ready && expect_q.size() != 0) begin
        gc = expect_q[0];
        check(elem.mat_slot == MAT_SLOT_W'(gc.slot), "element slot");
        check(elem.value === gc.value[elem.row][elem.col], $sformatf(
              "group %0d element %0d,%0d got %h want %h",
              gc.group,
              elem.row,
              elem.col,
              elem.value,
              gc.value[elem.row][elem.col]
              ));
        check(elem.last == (32'(elem.row) == gc.n - 1 && 32'(elem.col) == gc.n - 1),
              "element last");
        if (elem.last) begin
          void'(expect_q.pop_front());
          got++;
          mats_done++;
        end
      end
    end
  endtask

  // coefficient path
  typedef struct {
    int n;
    int group;
    bit singular;
    bit takes_factor;
    int unsigned scale[MAX_N];
    int filter_exp[MAX_N];
    int unsigned b_re[MAX_N][MAX_N];
    int unsigned b_im[MAX_N][MAX_N];
    logic [CPLX16_W-1:0] coef[MAX_N][MAX_N];
    int row_shift[MAX_N];
  } coef_case_t;

  coef_case_t coef_cases[$];

  task automatic build_coef(input int n, input int group, output coef_case_t cc);
    int emax;
    int e;
    int sh;
    int unsigned s_re;
    int unsigned s_im;
    int centre;
    cc.n = n;
    cc.group = group;
    cc.singular = $urandom_range(0, 7) == 0;
    cc.takes_factor = 1'b1;
    centre = $urandom_range(100, 150);
    for (int k = 0; k < n; k++) begin
      cc.scale[k] = $urandom_range(0, 9) == 0 ? 0 : random_float(3, 127);
      if ($urandom_range(0, 30) == 0) cc.scale[k] = 32'h7f80_0000;
      cc.filter_exp[k] = int'($urandom_range(0, 127)) - 64;
      for (int j = 0; j < n; j++) begin
        cc.b_re[k][j] = random_float(12, centre);
        cc.b_im[k][j] = random_float(12, centre);
      end
    end
    for (int k = 0; k < n; k++) begin
      int unsigned scaled_re[MAX_N];
      int unsigned scaled_im[MAX_N];
      emax = 0;
      for (int j = 0; j < n; j++) begin
        s_re = cc.singular ? 0 : sq_fmul(cc.b_re[k][j], cc.scale[k]);
        s_im = cc.singular ? 0 : sq_fmul(cc.b_im[k][j], cc.scale[k]);
        scaled_re[j] = s_re;
        scaled_im[j] = s_im;
        if (int'(s_re[30:23]) > emax) emax = int'(s_re[30:23]);
        if (int'(s_im[30:23]) > emax) emax = int'(s_im[30:23]);
      end
      e = emax == 0 ? 0 : 126 - emax;
      for (int j = 0; j < n; j++) begin
        cc.coef[k][j] = {sq_f2fix(scaled_im[j], e + 15), sq_f2fix(scaled_re[j], e + 15)};
      end
      sh = 15 + e - cc.filter_exp[k];
      if (sh < -16) sh = -16;
      if (sh > 63) sh = 63;
      cc.row_shift[k] = sh;
    end
  endtask

  // a downlink group loads twice: Bq0 without a factor, then Bq1 with the column scale
  task automatic build_dl_loads(input int n, input int group);
    coef_case_t norm;
    coef_case_t write;
    norm.n = n;
    norm.group = group;
    norm.singular = tbd_singular(group) != 0;
    norm.takes_factor = 1'b0;
    for (int j = 0; j < n; j++) begin
      int e0;
      e0 = tbd_e0(group, j);
      norm.row_shift[j] = e0 < -128 ? -128 : e0 > 127 ? 127 : e0;
      norm.scale[j] = 0;
      norm.filter_exp[j] = 0;
      for (int l = 0; l < n; l++) begin
        norm.b_re[j][l] = tbd_b(group, j, l, 0);
        norm.b_im[j][l] = tbd_b(group, j, l, 1);
        norm.coef[j][l] = tbd_bq0(group, j, l);
      end
    end
    write = norm;
    write.takes_factor = 1'b1;
    for (int j = 0; j < n; j++) begin
      write.row_shift[j] = tbd_shift(group, j);
      write.scale[j] = tbd_scale(group, j);
      for (int l = 0; l < n; l++) begin
        write.coef[j][l] = tbd_bq1(group, j, l);
      end
      shift_q.push_back('{group: GROUP_W'(group), row: MAT_IDX_W'(j), last: j == n - 1,
                        shift: SHIFT_W'(tbd_shift(group, j))});
    end
    coef_cases.push_back(norm);
    coef_cases.push_back(write);
  endtask

  task automatic drive_factors(input int count);
    for (int g = 0; g < count; g++) begin
      while (coef_cases.size() <= g) @(posedge clk);
      if (!coef_cases[g].takes_factor) continue;
      for (int k = 0; k < coef_cases[g].n; k++) begin
        @(negedge clk);
        while ($urandom_range(
            0, 3
        ) == 0) begin
          fac_valid = 1'b0;
          @(negedge clk);
        end
        fac_valid = 1'b1;
        fac = '{
            group: GROUP_W'(coef_cases[g].group),
            row: MAT_IDX_W'(k),
            last: k == coef_cases[g].n - 1,
            scale: coef_cases[g].scale[k],
            filter_exp: SHIFT_W'(coef_cases[g].filter_exp[k])
        };
        @(posedge clk);
        while (!fac_ready) @(posedge clk);
      end
      @(negedge clk);
      fac_valid = 1'b0;
    end
  endtask

  task automatic drive_readout(input int count);
    int n;
    for (int g = 0; g < count; g++) begin
      while (coef_cases.size() <= g) @(posedge clk);
      n = coef_cases[g].n;
      for (int k = 0; k < n; k++) begin
        for (int j = 0; j < n; j++) begin
          @(negedge clk);
          while ($urandom_range(
              0, 4
          ) == 0) begin
            rd_valid = 1'b0;
            @(negedge clk);
          end
          rd_valid = 1'b1;
          rd = '0;
          rd.epoch = job.epoch;
          rd.tag = GTAG_W'(coef_cases[g].group);
          rd.group = GROUP_W'(coef_cases[g].group);
          rd.dim = MAT_DIM_W'(n);
          rd.row = MAT_IDX_W'(k);
          rd.col = MAT_IDX_W'(j);
          rd.value = {coef_cases[g].b_im[k][j], coef_cases[g].b_re[k][j]};
          rd.row_last = j == n - 1;
          rd.last = k == n - 1 && j == n - 1;
          rd.singular = coef_cases[g].singular;
          @(posedge clk);
          while (!rd_ready) @(posedge clk);
        end
      end
      readout_at[g] = cycle;
      @(negedge clk);
      rd_valid = 1'b0;
    end
  endtask

  task automatic sink_coefs(input int count, input int stall);
    int g;
    int dones;
    coef_t want;
    g = 0;
    dones = 0;
    while (g < count || dones < count) begin
      @(negedge clk);
      coef_ready = $urandom_range(0, 99) >= stall;
      @(posedge clk);
      if (coef_done_valid) begin
        check(dones < g && 32'(coef_done_group) == coef_cases[dones].group, "coef done group");
        dones++;
      end
      if (coef_valid && coef_ready) begin
        if (g >= count) begin
          check(0, "coefficient beyond the last group");
        end else begin
          want = '{
              group: GROUP_W'(coef_cases[g].group),
              row: coef.row,
              col: coef.col,
              value: coef_cases[g].coef[coef.row][coef.col],
              row_shift: SHIFT_W'(coef_cases[g].row_shift[coef.row]),
              last: 32'(coef.row) == coef_cases[g].n - 1 && 32'(coef.col) == coef_cases[g].n - 1
          };
          check(coef === want, $sformatf(
                "group %0d coef %0d,%0d got %h want %h",
                coef_cases[g].group,
                coef.row,
                coef.col,
                coef,
                want
                ));
          if (coef.last) begin
            if (cycle - readout_at[g] < tail_min) tail_min = cycle - readout_at[g];
            if (cycle - readout_at[g] > tail_max) tail_max = cycle - readout_at[g];
            g++;
          end
        end
      end
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    term = 1'b0;
    job_start = 1'b0;
    dmax_q.delete();
    shift_q.delete();
    gram_valid = 1'b0;
    rd_valid = 1'b0;
    fac_valid = 1'b0;
    mat_ready = 1'b0;
    elem_ready = 1'b0;
    coef_ready = 1'b0;
    gram = '0;
    rd = '0;
    fac = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start_run(input logic [EPOCH_W-1:0] epoch, input dir_e dir, input mode_e mode,
                           input int n, input int antennas, input int unsigned noise);
    job = '0;
    job.epoch = epoch;
    job.dir = dir;
    job.mode = mode;
    job.layers = LAYER_W'(n);
    job.antennas = ANT_W'(antennas);
    job.noise = noise;
    reset_dut();
  endtask

  task automatic clear_counts();
    mats_out = 0;
    mats_done = 0;
    mats_started = 0;
    header_min = 1 << 30;
    header_max = 0;
    tail_min = 1 << 30;
    tail_max = 0;
    expect_q.delete();
    coef_cases.delete();
    dmax_q.delete();
    shift_q.delete();
  endtask

  // termination after the drivers have run for a while; the caller stops them
  task automatic raise_term();
    @(negedge clk);
    term = 1'b1;
    repeat (40) @(posedge clk);
  endtask

  task automatic drop_inputs();
    @(negedge clk);
    gram_valid = 1'b0;
    rd_valid   = 1'b0;
    fac_valid  = 1'b0;
  endtask

  task automatic run_config(input int n, input mode_e mode, input int unsigned noise,
                            input int count, input int stall, input int burst);
    start_run(EPOCH_W'($urandom_range(0, 15)), DIR_UL, mode, n, 0, noise);
    clear_counts();
    idle_watch = 1'b1;
    for (int g = 0; g < count; g++) begin
      coef_case_t cc;
      build_coef(n, g, cc);
      coef_cases.push_back(cc);
    end
    fork
      drive_grams(count, n, burst);
      sink_grams(count, stall);
      drive_factors(count);
      drive_readout(count);
      sink_coefs(count, stall);
    join
    repeat (20) @(posedge clk);
    check(idle, "idle after the run");
    $display("config n=%0d mode=%0d stall=%0d burst=%0d done at cycle %0d", n, mode, stall, burst,
             cycle);
    $display(
        "  header %0d to %0d cycles after the last gram row, coefficients %0d to %0d cycles after the last read-out",
        header_min, header_max, tail_min, tail_max);
  endtask

  // downlink groups from the reference model; every layer count and kind is checked against the
  // model's loading, norm and write coefficients and filter shifts
  int dl_retried;
  int dl_singular;
  int dl_floored;
  int dl_zero;
  int dl_inf_scaled;

  task automatic run_dl(input int n, input int antennas, input mode_e mode, input int unsigned rho,
                        input int count, input int stall, input int burst, input bit fresh = 1,
                        input int special = 0);
    int mats;
    int kind;
    if (fresh) begin
      start_run(EPOCH_W'($urandom_range(0, 15)), DIR_DL, mode, n, antennas, rho);
      @(negedge clk);
      job_start = 1'b1;
      @(negedge clk);
      job_start = 1'b0;
    end
    clear_counts();
    idle_watch = 1'b1;
    mats = 0;
    for (int g = 0; g < count; g++) begin
      kind = g % 7 == 3 ? 1 : g % 7 == 5 ? 4 : g % 7 == 6 ? 2 : g % 11 == 9 ? 5 : 0;
      if (special != 0 && g % 2 == 1) kind = special;
      check(tbd_make(
            g, kind, int'(mode), antennas, n, rho, cfg.pivot_thresh, cfg.retry_load, cfg.ref_floor
            ) == 0, $sformatf("group %0d worked out against the model", g));
      // the infinite part must leave a nonzero scale, so that e0 = -128 is seen in c_0
      if (kind == 6 && tbd_singular(g) == 0) dl_inf_scaled += tbd_scale(g, 0) != 0;
      mats += tbd_attempts(g);
      dl_retried += tbd_retried(g);
      dl_singular += tbd_singular(g) != 0 && tbd_ref_floor(g) == 0;
      dl_zero += kind == 1;
      dl_floored += tbd_floor_mask(g) != 0;
      build_dl_loads(n, g);
    end
    fork
      drive_grams(mats, n, burst, 1'b1);
      sink_grams(mats, stall);
      drive_factors(2 * count);
      drive_readout(2 * count);
      sink_coefs(2 * count, stall);
    join
    repeat (20) @(posedge clk);
    check(idle, "idle after the downlink run");
    check(dmax_q.size() == 0 && shift_q.size() == 0, "every dmax and filter shift seen");
    $display("downlink n=%0d N=%0d mode=%0d stall=%0d burst=%0d done at cycle %0d", n, antennas,
             mode, stall, burst, cycle);
  endtask

  // termination between the two loads of a group; the next group must start with a norm load
  task automatic run_dl_term(input int n);
    run_dl(n, 16, MODE_RZF, 32'h3800_0000, 0, 0, 1);
    for (int g = 0; g < 3; g++) begin
      check(tbd_make(
            g,
            0,
            int'(MODE_RZF),
            16,
            n,
            32'h3800_0000,
            cfg.pivot_thresh,
            cfg.retry_load,
            cfg.ref_floor
            ) == 0, "terminated group");
      build_dl_loads(n, g);
    end
    fork
      begin
        fork
          drive_factors(6);
          drive_readout(6);
        join_none
        @(negedge clk);
        coef_ready = 1'b1;
        while (!(rd_valid && rd_ready && rd.last)) @(posedge clk);
        repeat ($urandom_range(0, 3 * n)) @(posedge clk);
        raise_term();
        disable fork;
      end
    join
    drop_inputs();
    coef_ready = 1'b1;
    repeat (40) @(posedge clk);
    check(idle && !coef_valid, "idle after a downlink termination");
    @(negedge clk);
    term = 1'b0;
    run_dl(n, 16, MODE_RZF, 32'h3800_0000, 4, 10, 1, 1'b0);
    $display("downlink termination n=%0d done at cycle %0d", n, cycle);
  endtask

  // isolated matrices without coefficient traffic, so the idle flag is seen between them
  task automatic run_grams_alone(input int n, input int count);
    start_run(4'd9, DIR_UL, MODE_MMSE, n, 0, 32'h3a83_126f);
    clear_counts();
    idle_watch = 1'b1;
    fork
      drive_grams(count, n, 0);
      sink_grams(count, 0);
    join
    repeat (20) @(posedge clk);
    check(idle, "idle after isolated matrices");
    $display("isolated matrices n=%0d done at cycle %0d", n, cycle);
  endtask

  // termination in mid-run empties the unit
  task automatic run_term(input int n);
    start_run(4'd3, DIR_UL, MODE_MMSE, n, 0, 32'h3c00_0000);
    clear_counts();
    for (int g = 0; g < 4; g++) begin
      coef_case_t cc;
      build_coef(n, g, cc);
      coef_cases.push_back(cc);
    end
    fork
      begin
        fork
          drive_grams(4, n, 1);
          drive_factors(4);
          drive_readout(4);
        join_none
        repeat (n + 6) @(posedge clk);
        raise_term();
        disable fork;
      end
    join
    drop_inputs();
    repeat (40) @(posedge clk);
    check(idle, "idle after a termination");
    check(!mat_valid && !elem_valid && !coef_valid, "no output after a termination");
    @(negedge clk);
    term = 1'b0;
    $display("termination n=%0d done at cycle %0d", n, cycle);
  endtask

  // reset in mid-traffic; the next configuration must run cleanly right after it
  task automatic run_reset_in_traffic(input int n, input int reset_after);
    fork
      run_config(n, MODE_MMSE, 32'h3a83_126f, 20, 10, 1);
      begin
        repeat (reset_after) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    drop_inputs();
    $display("reset in traffic after %0d cycles, cycle %0d", reset_after, cycle);
  endtask

  initial begin
    cfg = '0;
    cfg.pivot_thresh = PIVOT_THRESH_RESET;
    cfg.retry_load = RETRY_LOAD_RESET;
    cfg.mmse_floor = MMSE_FLOOR_RESET;
    cfg.ref_floor = REF_FLOOR_RESET;
    void'($urandom(32'd20261));
    run_config(8, MODE_MMSE, 32'h3a83_126f, 40, 20, 0);
    run_config(8, MODE_ZF, 32'h3a83_126f, 40, 0, 1);
    run_config(8, MODE_MMSE, 32'h3a83_126f, 24, 60, 1);
    run_config(1, MODE_MMSE, 32'h0000_0001, 30, 30, 1);
    run_config(2, MODE_ZF, 32'h0, 30, 10, 0);
    run_config(3, MODE_MMSE, 32'h8000_0000, 30, 30, 1);
    run_config(5, MODE_MMSE, 32'h3f80_0000, 30, 0, 0);
    run_config(16, MODE_ZF, 32'h0, 12, 25, 1);
    run_config(16, MODE_MMSE, 32'h3800_0000, 12, 0, 0);
    cfg.ref_floor = 32'h3f00_0000;
    run_config(4, MODE_ZF, 32'h0, 30, 20, 1);
    run_grams_alone(1, 12);
    run_grams_alone(2, 12);
    run_term(8);
    run_term(3);
    run_reset_in_traffic(8, 300);
    run_config(8, MODE_MMSE, 32'h3a83_126f, 16, 10, 1);
    run_reset_in_traffic(16, 500);
    run_config(4, MODE_ZF, 32'h0, 16, 10, 0);
    tbd_seed(7);
    cfg.ref_floor = REF_FLOOR_RESET;
    dl_retried = 0;
    dl_singular = 0;
    dl_floored = 0;
    dl_zero = 0;
    run_dl(1, 8, MODE_ZF, 32'h0, 14, 20, 0);
    run_dl(1, 64, MODE_RZF, 32'h3800_0000, 14, 0, 1);
    run_dl(4, 8, MODE_RZF, 32'h3a00_0000, 14, 20, 1);
    run_dl(4, 32, MODE_ZF, 32'h0, 14, 40, 0);
    run_dl(8, 16, MODE_ZF, 32'h0, 14, 10, 1);
    run_dl(8, 64, MODE_RZF, 32'h3400_0000, 14, 30, 0);
    run_dl(9, 16, MODE_RZF, 32'h3800_0000, 10, 0, 1);
    run_dl(9, 32, MODE_ZF, 32'h0, 10, 25, 0);
    run_dl(16, 16, MODE_ZF, 32'h0, 10, 20, 1);
    run_dl(16, 64, MODE_RZF, 32'h3c00_0000, 10, 0, 0);
    // without retry loading two identical users fail twice and the group is singular
    cfg.retry_load = 32'h0;
    run_dl(4, 16, MODE_ZF, 32'h0, 7, 10, 1);
    cfg.retry_load = RETRY_LOAD_RESET;
    run_dl_term(8);
    run_dl_term(16);
    // read-outs with infinite and NaN parts
    dl_inf_scaled = 0;
    run_dl(1, 8, MODE_ZF, 32'h0, 6, 10, 1, 1, 6);
    run_dl(4, 16, MODE_ZF, 32'h0, 8, 10, 1, 1, 6);
    run_dl(16, 64, MODE_RZF, 32'h3800_0000, 6, 0, 0, 1, 6);
    check(dl_inf_scaled > 0, "an infinite part with a nonzero column scale");
    run_config(8, MODE_MMSE, 32'h3a83_126f, 8, 10, 1);
    $display(
        "downlink groups: %0d retried, %0d singular after the retry, %0d all-zero, %0d with a floored column",
        dl_retried, dl_singular, dl_zero, dl_floored);
    check(dl_retried > 0 && dl_singular > 0 && dl_zero > 0 && dl_floored > 0,
          "downlink corner cases reached");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "tb_cvt failed");
    $finish;
  end

  initial begin
    #(2 * TIMEOUT);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_cvt timed out");
  end

endmodule
