module tb_array_dl;

  import sq_pkg::*;

  parameter int unsigned D = 16;
  parameter int unsigned SEED = 3;

  localparam int unsigned MAX_GROUPS = 8;
  localparam int unsigned MAX_E = 96;
  localparam int unsigned TIMEOUT = 200000;

  typedef struct {
    int re;
    int im;
  } cint_t;

  typedef struct {
    string name;
    int ants;
    int layers;
    int gsize;
    int symbols;
    int groups;
    int last_gsize;
    int smp_start;
    bit random_valid;
  } shape_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  job_t job;
  logic term;
  logic cmd_valid;
  array_cmd_t cmd;
  array_dl_cmd_t dl_cmd;
  logic cmd_ready;
  pass_done_t pass_done;
  logic ch_rd_en;
  logic [CH_SLOT_W-1:0] ch_rd_slot;
  logic [CH_WORD_W-1:0] ch_rd_word;
  logic [SMP_DATA_W-1:0] ch_rd_data;
  logic [1:0] smp_rd_en;
  logic [1:0][SMP_ADDR_W-1:0] smp_rd_addr;
  logic [1:0][SMP_DATA_W-1:0] smp_rd_data;
  logic flt_wr_en;
  logic flt_wr_slot;
  logic [FLT_WORD_W-1:0] flt_wr_word;
  logic [SMP_DATA_W-1:0] flt_wr_data;
  logic [1:0] flt_rd_en;
  logic [1:0] flt_rd_slot;
  logic [1:0][FLT_WORD_W-1:0] flt_rd_word;
  logic [1:0][SMP_DATA_W-1:0] flt_rd_data;
  logic coef_valid;
  coef_t coef;
  logic coef_ready;
  logic gram_valid;
  gram_row_t gram;
  logic det_valid;
  det_drain_t det;
  logic norm_valid;
  norm_beat_t norm;
  logic pre_valid;
  pre_drain_t pre;
  logic idle;

  sq_array #(
      .D(D)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job(job),
      .i_term(term),
      .i_cmd_valid(cmd_valid),
      .i_cmd(cmd),
      .i_dl_cmd(dl_cmd),
      .o_cmd_ready(cmd_ready),
      .o_pass_done(pass_done),
      .o_ch_rd_en(ch_rd_en),
      .o_ch_rd_slot(ch_rd_slot),
      .o_ch_rd_word(ch_rd_word),
      .i_ch_rd_data(ch_rd_data),
      .o_smp_rd_en(smp_rd_en),
      .o_smp_rd_addr(smp_rd_addr),
      .i_smp_rd_data(smp_rd_data),
      .o_flt_wr_en(flt_wr_en),
      .o_flt_wr_slot(flt_wr_slot),
      .o_flt_wr_word(flt_wr_word),
      .o_flt_wr_data(flt_wr_data),
      .o_flt_rd_en(flt_rd_en),
      .o_flt_rd_slot(flt_rd_slot),
      .o_flt_rd_word(flt_rd_word),
      .i_flt_rd_data(flt_rd_data),
      .i_coef_valid(coef_valid),
      .i_coef(coef),
      .o_coef_ready(coef_ready),
      .o_gram_valid(gram_valid),
      .o_gram(gram),
      .o_det_valid(det_valid),
      .o_det(det),
      .o_norm_valid(norm_valid),
      .o_norm(norm),
      .o_pre_valid(pre_valid),
      .o_pre(pre),
      .o_idle(idle)
  );

  // buffer models with the fixed read latency of the buffer unit
  logic [SMP_DATA_W-1:0] ch_mem[CH_SLOTS][CH_SLOT_WORDS];
  logic [SMP_DATA_W-1:0] smp_mem[SMP_WORDS];
  logic [SMP_DATA_W-1:0] flt_mem[FLT_SLOTS][FLT_SLOT_WORDS];
  logic [HBUF_RD_LAT-1:0][SMP_DATA_W-1:0] ch_pipe;
  logic [HBUF_RD_LAT-1:0][1:0][SMP_DATA_W-1:0] smp_pipe;
  logic [HBUF_RD_LAT-1:0][1:0][SMP_DATA_W-1:0] flt_pipe;

  always_ff @(posedge clk) begin
    ch_pipe[0] <= ch_rd_en ? ch_mem[ch_rd_slot][ch_rd_word] : 'x;
    for (int p = 0; p < 2; p++) begin
      smp_pipe[0][p] <= smp_rd_en[p] ? smp_mem[smp_rd_addr[p]] : 'x;
      flt_pipe[0][p] <= flt_rd_en[p] ? flt_mem[flt_rd_slot[p]][flt_rd_word[p]] : 'x;
    end
    for (int i = 1; i < HBUF_RD_LAT; i++) begin
      ch_pipe[i]  <= ch_pipe[i-1];
      smp_pipe[i] <= smp_pipe[i-1];
      flt_pipe[i] <= flt_pipe[i-1];
    end
    if (flt_wr_en) begin
      flt_mem[flt_wr_slot][flt_wr_word] <= flt_wr_data;
    end
  end

  assign ch_rd_data  = ch_pipe[HBUF_RD_LAT-1];
  assign smp_rd_data = smp_pipe[HBUF_RD_LAT-1];
  assign flt_rd_data = flt_pipe[HBUF_RD_LAT-1];

  // reference data of the running shape
  shape_t sh;
  int planes;
  int lanes_a;
  int layers_slots;
  cint_t h_ref[MAX_GROUPS][MAX_ANT][MAX_DL_LAYERS];
  cint_t bn_ref[MAX_GROUPS][MAX_DL_LAYERS][MAX_DL_LAYERS];
  cint_t bw_ref[MAX_GROUPS][MAX_DL_LAYERS][MAX_DL_LAYERS];
  int e0_ref[MAX_GROUPS][MAX_DL_LAYERS];
  int sh_ref[MAX_GROUPS][MAX_DL_LAYERS];
  int nexp_ref[MAX_GROUPS][MAX_PLANES][MAX_DL_LAYERS];
  longint energy_ref[MAX_GROUPS][MAX_PLANES][MAX_DL_LAYERS];
  cint_t w_ref[MAX_GROUPS][MAX_ANT][MAX_DL_LAYERS];
  cint_t s_ref[MAX_GROUPS][MAX_E][MAX_DL_LAYERS];
  int elems[MAX_GROUPS];
  int smp_base[MAX_GROUPS];
  bit norm_loaded[MAX_GROUPS];
  bit write_loaded[MAX_GROUPS];

  int passed;
  int failed;
  int gram_rows_seen;
  int norm_beats_seen;
  int flt_words_seen;
  int pre_beats_seen;
  int gram_rows_exp;
  int norm_beats_exp;
  int flt_words_exp;
  int pre_beats_exp;
  int gram_group_q[$];
  int norm_group_q[$];
  int flt_group_q[$];
  int norm_index;
  int pre_beat_index;
  int pre_len_q[$];
  int cycles_phase[8];
  int owned_group[MAX_GROUPS];
  int gram_cmds;
  int filter_cmds;
  int pre_cmds;
  string msg;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int rand16();
    return rand_range(-32768, 32767);
  endfunction

  function automatic int round_ref(longint value, int shift);
    longint r;
    if (shift <= 0) begin
      r = value <<< (-shift);
    end else if (shift >= 48) begin
      r = 0;
    end else begin
      r = (value + (longint'(1) <<< (shift - 1))) >>> shift;
    end
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return int'(r);
  endfunction

  // smallest n with -2^n <= v < 2^n
  function automatic int part_bits(longint v);
    int n;
    n = 0;
    while (v < -(longint'(1) <<< n) || v >= (longint'(1) <<< n)) n++;
    return n;
  endfunction

  function automatic logic [CPLX16_W-1:0] pack16(cint_t v);
    return {v.im[15:0], v.re[15:0]};
  endfunction

  function automatic longint acc_re(logic [CPLX_ACC_W-1:0] v);
    return longint'($signed(v[ACC_W-1:0]));
  endfunction

  function automatic longint acc_im(logic [CPLX_ACC_W-1:0] v);
    return longint'($signed(v[CPLX_ACC_W-1:ACC_W]));
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 400) $display("FAIL %s: %s", sh.name, what);
    end
  endtask

  // h times conj(b), row j of b
  function automatic void filter_acc(int g, int a, int j, bit write, output longint re,
                                     output longint im);
    re = 0;
    im = 0;
    for (int l = 0; l < sh.layers; l++) begin
      longint hr, hi, br, bi;
      hr = h_ref[g][a][l].re;
      hi = h_ref[g][a][l].im;
      br = write ? bw_ref[g][j][l].re : bn_ref[g][j][l].re;
      bi = write ? bw_ref[g][j][l].im : bn_ref[g][j][l].im;
      re += hr * br + hi * bi;
      im += hi * br - hr * bi;
    end
  endfunction

  // shape setup, buffer contents and references
  task automatic setup_shape(shape_t s);
    int ring;
    int lp;
    sh = s;
    planes = (s.ants >= 16) ? s.ants / 16 : 1;
    lanes_a = (s.ants >= 16) ? 16 : 8;
    lp = 1;
    while (lp < s.layers) lp = lp * 2;
    layers_slots = (lp < 4) ? 4 : lp;
    job = '0;
    job.epoch = EPOCH_W'(s.groups);
    job.dir = DIR_DL;
    job.mode = MODE_ZF;
    job.antennas = ANT_W'(s.ants);
    job.planes = (PLANE_W + 1)'(planes);
    job.layers = LAYER_W'(s.layers);
    job.layers_pad = (LAYER_W + 1)'(lp);
    for (int w = 0; w < int'(SMP_WORDS); w++) begin
      for (int lane = 0; lane < 16; lane++) begin
        smp_mem[w][lane*CPLX16_W+:CPLX16_W] = CPLX16_W'($urandom);
      end
    end
    ring = s.smp_start;
    for (int g = 0; g < s.groups; g++) begin
      int gs;
      gs = (g == s.groups - 1) ? s.last_gsize : s.gsize;
      elems[g] = 12 * gs * s.symbols;
      smp_base[g] = ring;
      norm_loaded[g] = 1'b0;
      write_loaded[g] = 1'b0;

      // channel block in its slot, a full-scale negative antenna in every third group
      for (int a = 0; a < s.ants; a++) begin
        for (int l = 0; l < s.layers; l++) begin
          h_ref[g][a][l].re = rand16();
          h_ref[g][a][l].im = rand16();
          if (g % 3 == 2 && a == 0) begin
            h_ref[g][a][l].re = -32768;
            h_ref[g][a][l].im = -32768;
          end
        end
      end
      for (int w = 0; w < int'(CH_SLOT_WORDS); w++) begin
        ch_mem[g%CH_SLOTS][w] = '0;
      end
      for (int a = 0; a < s.ants; a++) begin
        for (int l = 0; l < s.layers; l++) begin
          int word;
          int lane;
          if (s.ants == 8) begin
            word = l / 2;
            lane = 8 * (l % 2) + a;
          end else begin
            word = (a / 16) * s.layers + l;
            lane = a % 16;
          end
          ch_mem[g%CH_SLOTS][word][lane*CPLX16_W+:CPLX16_W] = pack16(h_ref[g][a][l]);
        end
      end

      // norm and write coefficients, a small norm row in group 1 and extreme shifts
      for (int j = 0; j < s.layers; j++) begin
        for (int l = 0; l < s.layers; l++) begin
          bn_ref[g][j][l].re = rand16();
          bn_ref[g][j][l].im = rand16();
          bw_ref[g][j][l].re = rand16();
          bw_ref[g][j][l].im = rand16();
          if (g == 1 && j == 0) begin
            bn_ref[g][j][l].re = rand_range(-3, 3);
            bn_ref[g][j][l].im = rand_range(-3, 3);
          end
          if (g % 3 == 1 && l == 0) begin
            bw_ref[g][j][l].re = -32768;
            bw_ref[g][j][l].im = -32768;
          end
        end
        e0_ref[g][j] = rand_range(-20, 40);
        case ($urandom % 8)
          0: sh_ref[g][j] = -16;
          1: sh_ref[g][j] = 63;
          2: sh_ref[g][j] = rand_range(0, 12);
          default: sh_ref[g][j] = rand_range(17, 32);
        endcase
      end
      if (g == 2) begin
        for (int l = 0; l < s.layers; l++) begin
          bn_ref[g][s.layers-1][l].re = 0;
          bn_ref[g][s.layers-1][l].im = 0;
        end
      end

      // norm words: exponent and energy per plane and layer
      for (int p = 0; p < planes; p++) begin
        for (int j = 0; j < s.layers; j++) begin
          int m;
          m = 0;
          for (int a = 16 * p; a < 16 * p + lanes_a; a++) begin
            longint re, im;
            filter_acc(g, a, j, 1'b0, re, im);
            if (part_bits(re) > m) m = part_bits(re);
            if (part_bits(im) > m) m = part_bits(im);
          end
          nexp_ref[g][p][j]   = (m > 15) ? m - 15 : 0;
          energy_ref[g][p][j] = 0;
          for (int a = 16 * p; a < 16 * p + lanes_a; a++) begin
            longint re, im, ur, ui;
            filter_acc(g, a, j, 1'b0, re, im);
            ur = round_ref(re, nexp_ref[g][p][j]);
            ui = round_ref(im, nexp_ref[g][p][j]);
            energy_ref[g][p][j] += ur * ur + ui * ui;
          end
        end
      end

      // written precoder
      for (int a = 0; a < s.ants; a++) begin
        for (int j = 0; j < s.layers; j++) begin
          longint re, im;
          filter_acc(g, a, j, 1'b1, re, im);
          w_ref[g][a][j].re = round_ref(re, sh_ref[g][j]);
          w_ref[g][a][j].im = round_ref(im, sh_ref[g][j]);
        end
      end

      // layer symbols in the ring, Ls lanes per element, padding lanes left random
      for (int e = 0; e < elems[g]; e++) begin
        for (int l = 0; l < s.layers; l++) begin
          int offset;
          int word;
          s_ref[g][e][l].re = rand16();
          s_ref[g][e][l].im = rand16();
          if (g % 3 == 1 && e == 1) begin
            s_ref[g][e][l].re = -32768;
            s_ref[g][e][l].im = -32768;
          end
          offset = layers_slots * e;
          word = (ring + offset / 16) % int'(SMP_WORDS);
          smp_mem[word][(offset%16+l)*CPLX16_W+:CPLX16_W] = pack16(s_ref[g][e][l]);
        end
      end
      ring = (ring + layers_slots * elems[g] / 16) % int'(SMP_WORDS);
    end
  endtask

  // output checks
  always @(posedge clk) begin
    if (rst_n && gram_valid) begin
      int g;
      int i;
      bit ok;
      g  = (gram_group_q.size() != 0) ? gram_group_q[0] : 0;
      i  = int'(gram.row);
      ok = gram_group_q.size() != 0 && int'(gram.group) == g && gram.last == (i == sh.layers - 1);
      for (int j = 0; j < int'(MAX_LAYERS); j++) begin
        longint re, im;
        re = 0;
        im = 0;
        if (j < sh.layers) begin
          for (int a = 0; a < sh.ants; a++) begin
            longint ir, ii, jr, ji;
            ir = h_ref[g][a][i].re;
            ii = h_ref[g][a][i].im;
            jr = h_ref[g][a][j].re;
            ji = h_ref[g][a][j].im;
            re += ir * jr + ii * ji;
            im += ir * ji - ii * jr;
          end
        end
        if (acc_re(gram.values[j]) != re || acc_im(gram.values[j]) != im) ok = 1'b0;
      end
      $sformat(msg, "gram group %0d row %0d", g, i);
      check(ok, msg);
      gram_rows_seen++;
      if (gram.last && gram_group_q.size() != 0) void'(gram_group_q.pop_front());
    end

    if (rst_n && norm_valid) begin
      int g;
      int p;
      int j;
      bit ok;
      g = (norm_group_q.size() != 0) ? norm_group_q[0] : 0;
      p = norm_index / sh.layers;
      j = norm_index % sh.layers;
      ok = norm_group_q.size() != 0 && int'(norm.group) == g && int'(norm.plane) == p &&
          int'(norm.layer) == j && norm.last == (p == planes - 1 && j == sh.layers - 1) &&
          norm.epoch == job.epoch;
      ok = ok && int'(norm.exp) == nexp_ref[g][p][j] && longint'(norm.energy) == energy_ref[g][p][j]
          && int'(norm.coef_exp) == e0_ref[g][j];
      $sformat(msg, "norm group %0d plane %0d layer %0d exp %0d (%0d) energy %0d (%0d)", g, p, j,
               norm.exp, nexp_ref[g][p][j], norm.energy, energy_ref[g][p][j]);
      check(ok, msg);
      norm_beats_seen++;
      norm_index++;
      if (norm_index == planes * sh.layers) begin
        norm_index = 0;
        if (norm_group_q.size() != 0) void'(norm_group_q.pop_front());
      end
    end

    if (rst_n && flt_wr_en) begin
      int g;
      int p;
      int j;
      bit ok;
      g  = (flt_group_q.size() != 0) ? flt_group_q[0] : 0;
      p  = int'(flt_wr_word) / sh.layers;
      j  = int'(flt_wr_word) % sh.layers;
      ok = flt_group_q.size() != 0 && flt_wr_slot == 1'(g);
      for (int a = 0; a < 16; a++) begin
        cint_t expv;
        expv.re = 0;
        expv.im = 0;
        if (a < lanes_a) expv = w_ref[g][16*p+a][j];
        if (flt_wr_data[a*CPLX16_W+:CPLX16_W] != pack16(expv)) ok = 1'b0;
      end
      $sformat(msg, "write group %0d word %0d lane0 %h exp %h sh %0d", g, flt_wr_word,
               flt_wr_data[31:0], pack16(w_ref[g][16*p][j]), sh_ref[g][j]);
      check(ok, msg);
      flt_words_seen++;
      if (p == planes - 1 && j == sh.layers - 1 && flt_group_q.size() != 0) begin
        void'(flt_group_q.pop_front());
      end
    end

    if (rst_n && pre_valid) begin
      bit ok;
      ok = pre_len_q.size() != 0 && pre.epoch == job.epoch &&
          pre.pass_last == (pre_len_q.size() != 0 && pre_beat_index == pre_len_q[0] - 1);
      for (int x = 0; x < 2; x++) begin
        if (pre.elem_valid[x]) begin
          int g;
          int e;
          int p;
          g = int'(pre.group);
          e = int'(pre.elem) + x;
          p = int'(pre.plane);
          if (g >= sh.groups || e >= elems[g] || (x == 1 && sh.ants != 8)) begin
            ok = 1'b0;
          end else begin
            for (int a = 0; a < lanes_a; a++) begin
              longint re, im;
              int lane;
              re = 0;
              im = 0;
              for (int j = 0; j < sh.layers; j++) begin
                longint wr, wi, sr, si;
                wr = w_ref[g][16*p+a][j].re;
                wi = w_ref[g][16*p+a][j].im;
                sr = s_ref[g][e][j].re;
                si = s_ref[g][e][j].im;
                re += wr * sr - wi * si;
                im += wr * si + wi * sr;
              end
              lane = 8 * x + a;
              if (acc_re(pre.values[lane]) != re || acc_im(pre.values[lane]) != im) ok = 1'b0;
`ifdef TB_TRACE
              if (a == 0 && (acc_re(pre.values[lane]) != re)) begin
                for (int alt = 0; alt < 16; alt++) begin
                  longint r2;
                  r2 = 0;
                  for (int j = 0; j < sh.layers; j++) begin
                    r2 += longint'(w_ref[g][16*p][j].re) * s_ref[g][alt][j].re -
                        longint'(w_ref[g][16*p][j].im) * s_ref[g][alt][j].im;
                  end
                  if (r2 == acc_re(pre.values[lane])) $display("elem %0d matches elem %0d", e, alt);
                end
                for (int j = 0; j < sh.layers; j++) begin
                  $display("  e %0d j %0d smp_r %h exp %h", e, j, u_dut.u_stage.smp_r[0][e][j],
                           pack16(s_ref[g][e][j]));
                end
              end
`endif
            end
          end
        end
      end
      $sformat(msg, "precode group %0d elem %0d plane %0d", pre.group, pre.elem, pre.plane);
      check(ok, msg);
      pre_beats_seen++;
      pre_beat_index++;
      if (pre_len_q.size() != 0 && pre_beat_index == pre_len_q[0]) begin
        pre_beat_index = 0;
        void'(pre_len_q.pop_front());
      end
    end

    if (rst_n && det_valid) check(1'b0, "detection beat in a downlink job");

    if (rst_n) begin
      cycles_phase[int'(pass_done.owner)]++;
    end
    // the issue slot counts for the group of the command that owns it, as in the cost monitor
    if (rst_n && u_dut.u_seq.slot_v && int'(u_dut.u_seq.slot_cmd.group) < MAX_GROUPS) begin
      owned_group[int'(u_dut.u_seq.slot_cmd.group)]++;
    end
  end

  // coefficient stream, the norm load of a group first, one element per beat
  task automatic drive_coef();
    for (int g = 0; g < sh.groups; g++) begin
      for (int pass = 0; pass < 2; pass++) begin
        for (int k = 0; k < sh.layers; k++) begin
          for (int l = 0; l < sh.layers; l++) begin
            @(negedge clk);
            while (sh.random_valid && ($urandom % 4) == 0) begin
              coef_valid = 1'b0;
              @(negedge clk);
            end
            coef_valid = 1'b1;
            coef.group = GROUP_W'(g);
            coef.row = MAT_IDX_W'(k);
            coef.col = MAT_IDX_W'(l);
            coef.value = pack16((pass == 0) ? bn_ref[g][k][l] : bw_ref[g][k][l]);
            coef.row_shift = SHIFT_W'((pass == 0) ? e0_ref[g][k] : sh_ref[g][k]);
            coef.last = k == sh.layers - 1 && l == sh.layers - 1;
            #1;
            while (!coef_ready) begin
              @(negedge clk);
              #1;
            end
            @(posedge clk);
          end
        end
        @(negedge clk);
        coef_valid = 1'b0;
        if (pass == 0) norm_loaded[g] = 1'b1;
        else write_loaded[g] = 1'b1;
      end
    end
  endtask

  task automatic send(array_cmd_t c, array_dl_cmd_t d);
    @(negedge clk);
    while (c.phase == PH_DL_FILTER && d.flt_pass == DLF_NORM && !norm_loaded[c.group]) begin
      @(negedge clk);
    end
    while (c.phase == PH_DL_FILTER && d.flt_pass == DLF_WRITE && !write_loaded[c.group]) begin
      @(negedge clk);
    end
    if (sh.random_valid && ($urandom % 3) == 0) begin
      repeat ($urandom % 40) @(negedge clk);
    end
    cmd_valid = 1'b1;
    cmd = c;
    dl_cmd = d;
    #1;
    while (!cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
    if (c.phase == PH_DL_GRAM) begin
      gram_group_q.push_back(int'(c.group));
      gram_rows_exp += sh.layers;
      gram_cmds++;
    end
    if (c.phase == PH_DL_FILTER && d.flt_pass == DLF_NORM) begin
      norm_group_q.push_back(int'(c.group));
      norm_beats_exp += planes * sh.layers;
      filter_cmds++;
    end
    if (c.phase == PH_DL_FILTER && d.flt_pass == DLF_WRITE) begin
      flt_group_q.push_back(int'(c.group));
      flt_words_exp += planes * sh.layers;
      filter_cmds++;
    end
    if (c.phase == PH_PRECODE) begin
      pre_len_q.push_back(int'(D));
      pre_beats_exp += int'(D);
      pre_cmds++;
    end
  endtask

  task automatic send_group(int g);
    array_cmd_t c;
    array_dl_cmd_t d;
    c = '0;
    d = '0;
    c.epoch = job.epoch;
    c.group = GROUP_W'(g);
    c.ch_slot = CH_SLOT_W'(g % CH_SLOTS);
    c.mat_slot = MAT_SLOT_W'(g % MAT_SLOTS);
    c.phase = PH_DL_GRAM;
    send(c, d);
    c.phase = PH_DL_FILTER;
    d.flt_pass = DLF_NORM;
    send(c, d);
    d.flt_pass = DLF_WRITE;
    send(c, d);
  endtask

  // command order of the scheduler: group filters one group ahead, windows straddle groups
  task automatic run_commands();
    int g;
    int e;
    int window;
    window = (sh.ants == 8) ? 2 * int'(D) : int'(D);
    send_group(0);
    if (sh.groups > 1) send_group(1);
    g = 0;
    e = 0;
    while (g < sh.groups) begin
      array_cmd_t c;
      array_dl_cmd_t d;
      int rest;
      int count;
      int halves;
      int count_next;
      int ended;
      int slot_elems;
      // windows straddle at column halves of D / 2 elements, quadrants at N = 8
      slot_elems = int'(D) / 2;
      rest = elems[g] - e;
      count = (rest > window) ? window : rest;
      halves = (count + slot_elems - 1) / slot_elems;
      count_next = 0;
      if (count == rest && halves < window / slot_elems && g + 1 < sh.groups) begin
        count_next = (window / slot_elems - halves) * slot_elems;
        if (count_next > elems[g+1]) count_next = elems[g+1];
      end
      c = '0;
      d = '0;
      c.phase = PH_PRECODE;
      c.epoch = job.epoch;
      c.group = GROUP_W'(g);
      c.group_next = GROUP_W'(g + 1);
      c.elem_first = ELEM_W'(e);
      c.elem_count = ELEM_W'(count);
      c.elem_count_next = ELEM_W'(count_next);
      c.smp_base = SMP_ADDR_W'((smp_base[g] + layers_slots * e / 16) % int'(SMP_WORDS));
      c.smp_base_next = (g + 1 < sh.groups) ? SMP_ADDR_W'(smp_base[g+1]) : '0;
      for (int p = 0; p < planes; p++) begin
        d.plane = PLANE_W'(p);
        send(c, d);
      end
      ended = 0;
      if (count < rest) begin
        e += count;
      end else if (count_next != 0 && count_next < elems[g+1]) begin
        ended = 1;
        g += 1;
        e = count_next;
      end else begin
        ended = (count_next != 0) ? 2 : 1;
        g += ended;
        e = 0;
      end
      for (int x = ended; x > 0; x--) begin
        if (g - x + 2 < sh.groups) send_group(g - x + 2);
      end
    end
  endtask

  // admitted array cycles of one group at D = 4, written from the interface chapter
  function automatic int row_tiles4();
    return (sh.layers + 1) / 2;
  endfunction

  function automatic int adm4_gram();
    int folds;
    int reduce;
    int words;
    int window;
    if (sh.layers > 8) return 32 * row_tiles4() * planes;
    folds  = (sh.layers > 2) ? row_tiles4() : 1;
    reduce = (sh.layers > 2) ? lanes_a : lanes_a / 4;
    words  = (sh.ants == 8) ? (sh.layers + 1) / 2 : sh.layers;
    window = (sh.layers > 4) ? sh.layers : 4;
    if (reduce + ((words > 4) ? words - 4 : 0) > window) begin
      window = reduce + ((words > 4) ? words - 4 : 0);
    end
    return folds * planes * window;
  endfunction

  function automatic int adm4_filter();
    int halves;
    halves = (sh.ants == 8) ? 1 : 2;
    return 2 * (halves * row_tiles4() * sh.layers * planes + 1);
  endfunction

  function automatic int adm4_precode(int count);
    int window;
    int command;
    window  = (sh.ants == 8) ? 8 : 4;
    command = (4 * sh.layers > 16) ? 4 * sh.layers : 16;
    return (count + window - 1) / window * planes * command;
  endfunction

  localparam int ADM4_GATE = 2 * (int'(ARRAY_FLT_TAIL) - 17);

  // admitted array cycles of the downlink cost table
  function automatic int adm_gram();
    if (D != 16) return adm4_gram();
    if (sh.ants == 8) return 16;
    if (sh.layers > 8) return sh.ants;
    return (planes * sh.layers > 16) ? planes * sh.layers : 16;
  endfunction

  function automatic int adm_filter();
    if (D != 16) return adm4_filter();
    if (sh.ants == 8) return 32;
    return 2 * ((planes - 1) * sh.layers + 16);
  endfunction

  // whole windows of 16 elements (32 at N = 8) per group, and the filter-store gate
  function automatic int adm_precode(int count);
    if (D != 16) return adm4_precode(count) + ADM4_GATE;
    return ((sh.ants == 8) ? (count + 31) / 32 * 16 : (count + 15) / 16 * planes * 16) + ADM4_GATE;
  endfunction

  task automatic run_shape(shape_t s);
    int wait_cycles;
    int base_phase[8];
    int gram_cycles;
    int filter_cycles;
    int pre_cycles;
    int pre_adm;
    setup_shape(s);
    gram_rows_seen = 0;
    norm_beats_seen = 0;
    flt_words_seen = 0;
    pre_beats_seen = 0;
    gram_rows_exp = 0;
    norm_beats_exp = 0;
    flt_words_exp = 0;
    pre_beats_exp = 0;
    gram_cmds = 0;
    filter_cmds = 0;
    pre_cmds = 0;
    norm_index = 0;
    pre_beat_index = 0;
    pre_len_q.delete();
    gram_group_q.delete();
    norm_group_q.delete();
    flt_group_q.delete();
    base_phase = cycles_phase;
    for (int g = 0; g < MAX_GROUPS; g++) owned_group[g] = 0;
    fork
      drive_coef();
      run_commands();
    join
    wait_cycles = 0;
    while (!idle && wait_cycles < TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (4) @(posedge clk);
    check(idle, "array returns to idle");
    check(gram_rows_seen == gram_rows_exp, $sformatf(
          "gram rows %0d of %0d", gram_rows_seen, gram_rows_exp));
    check(norm_beats_seen == norm_beats_exp, $sformatf(
          "norm beats %0d of %0d", norm_beats_seen, norm_beats_exp));
    check(flt_words_seen == flt_words_exp, $sformatf(
          "filter words %0d of %0d", flt_words_seen, flt_words_exp));
    check(pre_beats_seen == pre_beats_exp, $sformatf(
          "precoding beats %0d of %0d", pre_beats_seen, pre_beats_exp));

    // array cycles against the admitted figures
    gram_cycles = cycles_phase[PH_DL_GRAM] - base_phase[PH_DL_GRAM];
    filter_cycles = cycles_phase[PH_DL_FILTER] - base_phase[PH_DL_FILTER];
    pre_cycles = cycles_phase[PH_PRECODE] - base_phase[PH_PRECODE];
    pre_adm = 0;
    for (int g = 0; g < s.groups; g++) pre_adm += adm_precode(elems[g]);
    for (int g = 0; g < s.groups; g++) begin
      int bound;
      bound = adm_gram() + adm_filter() + adm_precode(elems[g]);
      check(owned_group[g] <= bound, $sformatf(
            "group %0d owns %0d array cycles, admitted %0d", g, owned_group[g], bound));
    end
    $display(
        "shape %s: gram %0d cycles for %0d passes (admitted %0d each), filter %0d for %0d (admitted %0d per pair), precode %0d for %0d commands (admitted %0d)",
        s.name, gram_cycles, gram_cmds, adm_gram(), filter_cycles, filter_cmds, adm_filter(),
        pre_cycles, pre_cmds, pre_adm);
    check(gram_cycles <= gram_cmds * adm_gram(), $sformatf(
          "gram within %0d cycles per pass", adm_gram()));
    check(filter_cycles <= filter_cmds / 2 * adm_filter(), $sformatf(
          "filter passes within %0d cycles per group", adm_filter()));
    check(pre_cycles <= pre_adm, $sformatf("precoding within %0d cycles", pre_adm));
    check(
        gram_cycles + filter_cycles + pre_cycles <=
          gram_cmds * adm_gram() + filter_cmds / 2 * adm_filter() + pre_adm,
        "downlink array cycles within the admitted cost");
  endtask

  function automatic shape_t make_shape(string name, int ants, int layers, int gsize, int symbols,
                                        int groups, int last_gsize, int smp_start,
                                        bit random_valid);
    shape_t s;
    s.name = name;
    s.ants = ants;
    s.layers = layers;
    s.gsize = gsize;
    s.symbols = symbols;
    s.groups = groups;
    s.last_gsize = last_gsize;
    s.smp_start = smp_start;
    s.random_valid = random_valid;
    return s;
  endfunction

  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    term = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    dl_cmd = '0;
    coef_valid = 1'b0;
    coef = '0;
    job = '0;
    for (int i = 0; i < 8; i++) cycles_phase[i] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (D == 4) begin
      run_shape(make_shape("dl_n64_l16", 64, 16, 1, 2, 3, 1, 700, 1'b0));
      run_shape(make_shape("dl_n64_l9", 64, 9, 1, 1, 3, 1, 100, 1'b1));
      run_shape(make_shape("dl_n16_l12", 16, 12, 2, 1, 3, 1, 760, 1'b1));
      run_shape(make_shape("dl_n16_l16", 16, 16, 1, 1, 3, 1, 10, 1'b0));
      run_shape(make_shape("dl_n64_l8", 64, 8, 1, 1, 3, 1, 300, 1'b0));
      run_shape(make_shape("dl_n32_l3", 32, 3, 1, 1, 4, 1, 740, 1'b1));
      run_shape(make_shape("dl_n32_l2", 32, 2, 4, 1, 3, 2, 500, 1'b1));
      run_shape(make_shape("dl_n16_l1", 16, 1, 1, 1, 4, 1, 500, 1'b1));
      run_shape(make_shape("dl_n64_l1", 64, 1, 1, 2, 3, 1, 20, 1'b0));
      run_shape(make_shape("dl_n8_l8", 8, 8, 1, 2, 3, 1, 740, 1'b0));
      run_shape(make_shape("dl_n8_l1", 8, 1, 1, 1, 5, 1, 3, 1'b1));
      run_shape(make_shape("dl_n8_l3", 8, 3, 2, 1, 3, 1, 600, 1'b1));
    end

    if (D == 16) begin
      run_shape(make_shape("dl_n64_l16", 64, 16, 1, 2, 5, 1, 700, 1'b0));
      run_shape(make_shape("dl_n64_l9", 64, 9, 1, 1, 5, 1, 100, 1'b1));
      run_shape(make_shape("dl_n16_l12", 16, 12, 2, 1, 4, 1, 760, 1'b1));
      run_shape(make_shape("dl_n16_l16", 16, 16, 1, 1, 5, 1, 10, 1'b0));
      run_shape(make_shape("dl_n64_l8", 64, 8, 1, 2, 5, 1, 300, 1'b0));
      run_shape(make_shape("dl_n64_l4", 64, 4, 2, 1, 4, 1, 740, 1'b1));
      run_shape(make_shape("dl_n16_l1", 16, 1, 1, 1, 5, 1, 500, 1'b1));
      run_shape(make_shape("dl_n64_l1", 64, 1, 1, 3, 3, 1, 20, 1'b0));
      run_shape(make_shape("dl_n8_l8", 8, 8, 1, 3, 5, 1, 740, 1'b0));
      run_shape(make_shape("dl_n8_l1", 8, 1, 1, 1, 5, 1, 3, 1'b1));
      run_shape(make_shape("dl_n8_l4", 8, 4, 2, 2, 4, 1, 600, 1'b0));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "array downlink test failed");
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "array downlink test timed out");
  end

endmodule
