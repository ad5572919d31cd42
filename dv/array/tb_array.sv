module tb_array;

  import sq_pkg::*;

  parameter int unsigned D = 16;
  parameter int unsigned SEED = 1;

  localparam int unsigned Q = D / 2;
  localparam int unsigned MAX_GROUPS = 8;
  localparam int unsigned MAX_E = 96;
  localparam int unsigned TIMEOUT = 200000;

  typedef struct {
    int re;
    int im;
  } cint_t;

  typedef struct {
    longint re;
    longint im;
  } cacc_t;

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
    bit exact;
  } shape_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  job_t job;
  logic term;
  logic cmd_valid;
  array_cmd_t cmd;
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
  cint_t h_ref[MAX_GROUPS][MAX_ANT][MAX_UL_LAYERS];
  cint_t b_ref[MAX_GROUPS][MAX_UL_LAYERS][MAX_UL_LAYERS];
  int shift_ref[MAX_GROUPS][MAX_UL_LAYERS];
  cint_t w_ref[MAX_GROUPS][MAX_UL_LAYERS][MAX_ANT];
  cint_t y_ref[MAX_GROUPS][MAX_E][MAX_ANT];
  int elems[MAX_GROUPS];
  int smp_base[MAX_GROUPS];
  bit coef_loaded[MAX_GROUPS];

  int passed;
  int failed;
  int gram_rows_seen;
  int flt_words_seen;
  int det_beats_seen;
  int gram_rows_exp;
  int flt_words_exp;
  int det_beats_exp;
  int flt_group_q[$];
  int gram_group_q[$];
  int cycles_phase[8];
  int det_passes;
  int gram_cmds;
  int flt_cmds;
  string msg;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int rand16(int bits);
    int lim;
    lim = 1 << (bits - 1);
    return rand_range(-lim, lim - 1);
  endfunction

  function automatic int round_ref(longint value, int shift);
    longint r;
    if (shift <= 0) begin
      r = value <<< (-shift);
    end else if (shift >= 63) begin
      r = 0;
    end else begin
      r = (value + (longint'(1) <<< (shift - 1))) >>> shift;
    end
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return int'(r);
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

  function automatic longint trunc48(longint v);
    logic [ACC_W-1:0] t;
    t = v[ACC_W-1:0];
    return longint'($signed(t));
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %s: %s", sh.name, what);
    end
  endtask

  // shape setup and buffer contents
  task automatic setup_shape(shape_t s);
    int ring;
    sh = s;
    planes = (s.ants >= 16) ? s.ants / 16 : 1;
    lanes_a = (s.ants >= 16) ? 16 : 8;
    job = '0;
    job.epoch = EPOCH_W'(s.groups);
    job.antennas = ANT_W'(s.ants);
    job.planes = (PLANE_W + 1)'(planes);
    job.layers = LAYER_W'(s.layers);
    ring = s.smp_start;
    for (int g = 0; g < s.groups; g++) begin
      int gs;
      gs = (g == s.groups - 1) ? s.last_gsize : s.gsize;
      elems[g] = 12 * gs * s.symbols;
      smp_base[g] = ring;
      coef_loaded[g] = 1'b0;

      // channel block in its slot
      for (int a = 0; a < s.ants; a++) begin
        for (int l = 0; l < s.layers; l++) begin
          h_ref[g][a][l].re = rand16(16);
          h_ref[g][a][l].im = rand16(16);
        end
      end
      if (g % 3 == 2) begin
        for (int l = 0; l < s.layers; l++) begin
          h_ref[g][0][l].re = -32768;
          h_ref[g][0][l].im = -32768;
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

      // coefficients and row shifts
      for (int k = 0; k < s.layers; k++) begin
        for (int l = 0; l < s.layers; l++) begin
          b_ref[g][k][l].re = rand16(16);
          b_ref[g][k][l].im = rand16(16);
          if (g % 3 == 1 && l == 0) begin
            b_ref[g][k][l].re = -32768;
            b_ref[g][k][l].im = -32768;
          end
        end
        case ($urandom % 8)
          0: shift_ref[g][k] = -16;
          1: shift_ref[g][k] = 63;
          2: shift_ref[g][k] = rand_range(0, 12);
          default: shift_ref[g][k] = rand_range(17, 30);
        endcase
      end

      // filter reference
      for (int k = 0; k < s.layers; k++) begin
        for (int a = 0; a < s.ants; a++) begin
          cacc_t acc;
          acc.re = 0;
          acc.im = 0;
          for (int l = 0; l < s.layers; l++) begin
            longint br, bi, hr, hi;
            br = b_ref[g][k][l].re;
            bi = b_ref[g][k][l].im;
            hr = h_ref[g][a][l].re;
            hi = h_ref[g][a][l].im;
            acc.re += br * hr + bi * hi;
            acc.im += bi * hr - br * hi;
          end
          w_ref[g][k][a].re = round_ref(acc.re, shift_ref[g][k]);
          w_ref[g][k][a].im = round_ref(acc.im, shift_ref[g][k]);
        end
      end

      // samples in the ring, contiguous across groups
      for (int e = 0; e < elems[g]; e++) begin
        for (int a = 0; a < s.ants; a++) begin
          int word;
          int lane;
          y_ref[g][e][a].re = rand16(16);
          y_ref[g][e][a].im = rand16(16);
          if (g % 3 == 1 && e == 1) begin
            y_ref[g][e][a].re = -32768;
            y_ref[g][e][a].im = -32768;
          end
          if (s.ants == 8) begin
            word = (ring + e / 2) % int'(SMP_WORDS);
            lane = 8 * (e % 2) + a;
          end else begin
            word = (ring + e * planes + a / 16) % int'(SMP_WORDS);
            lane = a % 16;
          end
          smp_mem[word][lane*CPLX16_W+:CPLX16_W] = pack16(y_ref[g][e][a]);
        end
      end
      ring = (ring + ((s.ants == 8) ? elems[g] / 2 : elems[g] * planes)) % int'(SMP_WORDS);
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
        if (acc_re(gram.values[j]) != trunc48(re) || acc_im(gram.values[j]) != trunc48(im)) begin
          ok = 1'b0;
        end
      end
      $sformat(msg, "gram group %0d row %0d", g, i);
      check(ok, msg);
      gram_rows_seen++;
      if (gram.last && gram_group_q.size() != 0) void'(gram_group_q.pop_front());
    end

    if (rst_n && flt_wr_en) begin
      int g;
      int p;
      int k;
      bit ok;
      g  = (flt_group_q.size() != 0) ? flt_group_q[0] : 0;
      p  = int'(flt_wr_word) / sh.layers;
      k  = int'(flt_wr_word) % sh.layers;
      ok = flt_group_q.size() != 0 && flt_wr_slot == 1'(g);
      for (int a = 0; a < 16; a++) begin
        cint_t expv;
        expv.re = 0;
        expv.im = 0;
        if (a < lanes_a) expv = w_ref[g][k][16*p+a];
        if (flt_wr_data[a*CPLX16_W+:CPLX16_W] != pack16(expv)) ok = 1'b0;
      end
      $sformat(msg, "filter group %0d word %0d slot %0d lane0 %h exp %h sh %0d", g, flt_wr_word,
               flt_wr_slot, flt_wr_data[31:0], pack16(w_ref[g][k][16*p]), shift_ref[g][k]);
      check(ok, msg);
      flt_words_seen++;
      if (p == planes - 1 && k == sh.layers - 1 && flt_group_q.size() != 0) begin
        void'(flt_group_q.pop_front());
      end
    end

    if (rst_n && det_valid) begin
      bit ok;
      ok = 1'b1;
      for (int x = 0; x < 2; x++) begin
        if (det.elem_valid[x]) begin
          int g;
          int e;
          g = int'(det.group);
          e = int'(det.elem) + x;
          if (g >= sh.groups || e >= elems[g]) begin
            ok = 1'b0;
          end else begin
            for (int k = 0; k < int'(MAX_UL_LAYERS); k++) begin
              longint re, im;
              re = 0;
              im = 0;
              if (k < sh.layers) begin
                for (int a = 0; a < sh.ants; a++) begin
                  longint wr, wi, yr, yi;
                  wr = w_ref[g][k][a].re;
                  wi = w_ref[g][k][a].im;
                  yr = y_ref[g][e][a].re;
                  yi = y_ref[g][e][a].im;
                  re += wr * yr - wi * yi;
                  im += wr * yi + wi * yr;
                end
              end
              if (acc_re(det.values[8*x+k]) != re || acc_im(det.values[8*x+k]) != im) begin
                ok = 1'b0;
              end
            end
          end
        end
      end
      $sformat(msg, "detect group %0d elem %0d", det.group, det.elem);
      check(ok, msg);
      det_beats_seen++;
    end

    if (rst_n) begin
      cycles_phase[int'(pass_done.owner)]++;
    end
`ifdef TB_TRACE
    if (rst_n && coef_valid && coef.group < 2 && coef.row == 0) begin
      $display("%0t coef g%0d r%0d c%0d ready %0d full %b", $time, coef.group, coef.row, coef.col,
               coef_ready, u_dut.u_coef.full_r);
    end
    if (rst_n && (pass_done.valid || cmd_valid && cmd_ready)) begin
      $display("%0t owner %0d done %0d phase %0d group %0d | cmd %0d %0d", $time, pass_done.owner,
               pass_done.valid, pass_done.phase, pass_done.group, cmd_valid && cmd_ready,
               cmd.phase);
    end
`endif
  end

  // coefficient stream, one element per beat in group order
  task automatic drive_coef();
    for (int g = 0; g < sh.groups; g++) begin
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
          coef.value = pack16(b_ref[g][k][l]);
          coef.row_shift = SHIFT_W'(shift_ref[g][k]);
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
      coef_loaded[g] = 1'b1;
    end
  endtask

  task automatic send(array_cmd_t c);
    @(negedge clk);
    while (c.phase == PH_FILTER && !coef_loaded[c.group]) @(negedge clk);
    if (sh.random_valid && ($urandom % 3) == 0) begin
      repeat ($urandom % 40) @(negedge clk);
    end
    cmd_valid = 1'b1;
    cmd = c;
    #1;
    while (!cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
    if (c.phase == PH_GRAM) begin
      gram_group_q.push_back(int'(c.group));
      gram_rows_exp += sh.layers;
      gram_cmds++;
    end
    if (c.phase == PH_FILTER) begin
      flt_group_q.push_back(int'(c.group));
      flt_words_exp += planes * sh.layers;
      flt_cmds++;
    end
    if (c.phase == PH_DETECT) begin
      det_beats_exp += D;
      det_passes++;
    end
  endtask

  function automatic array_cmd_t gram_cmd(int g);
    array_cmd_t c;
    c = '0;
    c.phase = PH_GRAM;
    c.epoch = job.epoch;
    c.group = GROUP_W'(g);
    c.ch_slot = CH_SLOT_W'(g % CH_SLOTS);
    c.mat_slot = MAT_SLOT_W'(g % MAT_SLOTS);
    return c;
  endfunction

  function automatic array_cmd_t filter_cmd(int g);
    array_cmd_t c;
    c = '0;
    c.phase = PH_FILTER;
    c.epoch = job.epoch;
    c.group = GROUP_W'(g);
    c.ch_slot = CH_SLOT_W'(g % CH_SLOTS);
    return c;
  endfunction

  function automatic int words_of(int count);
    return (sh.ants == 8) ? count / 2 : count * planes;
  endfunction

  // command order of the scheduler: gram and filter one group ahead, passes straddle groups
  task automatic run_commands();
    int g;
    int e;
    send(gram_cmd(0));
    if (sh.groups > 1) send(gram_cmd(1));
    send(filter_cmd(0));
    if (sh.groups > 1) send(filter_cmd(1));
    g = 0;
    e = 0;
    while (g < sh.groups) begin
      array_cmd_t c;
      int rest;
      int count;
      int quads;
      int count_next;
      int ended;
      rest = elems[g] - e;
      count = (rest > int'(2 * D)) ? 2 * D : rest;
      quads = (count + int'(Q) - 1) / int'(Q);
      count_next = 0;
      if (count == rest && quads < 4 && g + 1 < sh.groups) begin
        count_next = (4 - quads) * int'(Q);
        if (count_next > elems[g+1]) count_next = elems[g+1];
      end
      c = '0;
      c.phase = PH_DETECT;
      c.epoch = job.epoch;
      c.group = GROUP_W'(g);
      c.group_next = GROUP_W'(g + 1);
      c.elem_first = ELEM_W'(e);
      c.elem_count = ELEM_W'(count);
      c.elem_count_next = ELEM_W'(count_next);
      c.smp_base = SMP_ADDR_W'((smp_base[g] + words_of(e)) % int'(SMP_WORDS));
      c.smp_base_next = (g + 1 < sh.groups) ? SMP_ADDR_W'(smp_base[g+1]) : '0;
      send(c);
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
        int done;
        done = g - x;
        if (done + 2 < sh.groups) begin
          send(gram_cmd(done + 2));
          send(filter_cmd(done + 2));
        end
      end
    end
  endtask

  task automatic run_shape(shape_t s);
    int wait_cycles;
    int base_phase  [8];
    int gram_cycles;
    int det_cycles;
    setup_shape(s);
    gram_rows_seen = 0;
    flt_words_seen = 0;
    det_beats_seen = 0;
    gram_rows_exp = 0;
    flt_words_exp = 0;
    det_beats_exp = 0;
    det_passes = 0;
    gram_cmds = 0;
    flt_cmds = 0;
    flt_group_q.delete();
    gram_group_q.delete();
    base_phase = cycles_phase;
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
    check(flt_words_seen == flt_words_exp, $sformatf(
          "filter words %0d of %0d", flt_words_seen, flt_words_exp));
    check(det_beats_seen == det_beats_exp, $sformatf(
          "detect beats %0d of %0d", det_beats_seen, det_beats_exp));
    $display(
        "shape %s: gram %0d cycles for %0d commands, filter %0d for %0d, detect %0d for %0d passes",
        s.name, cycles_phase[PH_GRAM] - base_phase[PH_GRAM], gram_cmds,
        cycles_phase[PH_FILTER] - base_phase[PH_FILTER], flt_cmds,
        cycles_phase[PH_DETECT] - base_phase[PH_DETECT], det_passes);

    // pass lengths, exact where the command stream never waits on a gate
    gram_cycles = cycles_phase[PH_GRAM] - base_phase[PH_GRAM];
    det_cycles  = cycles_phase[PH_DETECT] - base_phase[PH_DETECT];
    check(gram_cycles >= gram_cmds * gram_len(s), $sformatf(
          "gram pass length at least %0d", gram_len(s)));
    check(det_cycles >= det_passes * det_len(s), $sformatf(
          "detection pass length at least %0d", det_len(s)));
    if (s.exact) begin
      check(gram_cycles == gram_cmds * gram_len(s), $sformatf("gram pass length is %0d", gram_len(s)
            ));
      check(det_cycles == det_passes * det_len(s), $sformatf(
            "detection pass length is %0d", det_len(s)));
    end
  endtask

  // stall-free pass lengths of the array chapter
  function automatic int gram_len(shape_t s);
    int ants;
    int words;
    int reduce;
    int window;
    int folds;
    ants   = (s.ants == 8) ? 8 : 16;
    words  = (s.ants == 8) ? (s.layers + 1) / 2 : s.layers;
    reduce = (s.layers > int'(Q)) ? ants : ants / 4;
    window = (s.layers > 4) ? s.layers : 4;
    if (reduce + ((words > 4) ? words - 4 : 0) > window)
      window = reduce + ((words > 4) ? words - 4 : 0);
    folds = (s.layers > int'(Q)) ? (s.layers + int'(Q) - 1) / int'(Q) : 1;
    return folds * planes * window;
  endfunction

  function automatic int det_len(shape_t s);
    int folds;
    folds = (s.layers <= int'(Q)) ? 1 : (s.layers <= 2 * int'(Q)) ? 2 : 4;
    return folds * 16 * planes;
  endfunction

  function automatic shape_t make_shape(string name, int ants, int layers, int gsize, int symbols,
                                        int groups, int last_gsize, int smp_start, bit random_valid,
                                        bit exact = 1'b0);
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
    s.exact = exact;
    return s;
  endfunction

  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    term = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    coef_valid = 1'b0;
    coef = '0;
    job = '0;
    for (int i = 0; i < 8; i++) cycles_phase[i] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if (D >= 16) begin
      run_shape(make_shape("n64_l8", 64, 8, 1, 2, 6, 1, 700, 1'b0));
      run_shape(make_shape("n64_l5", 64, 5, 1, 1, 5, 1, 100, 1'b1));
      run_shape(make_shape("n32_l3_partial", 32, 3, 2, 1, 4, 1, 760, 1'b1));
      run_shape(make_shape("n16_l4", 16, 4, 2, 3, 5, 2, 0, 1'b0));
      run_shape(make_shape("n16_l1", 16, 1, 4, 1, 3, 1, 500, 1'b1));
      run_shape(make_shape("n8_l8", 8, 8, 1, 5, 6, 1, 740, 1'b0, 1'b1));
      run_shape(make_shape("n8_l1", 8, 1, 1, 1, 4, 1, 3, 1'b1));
      run_shape(make_shape("n64_l8_s7", 64, 8, 1, 7, 2, 1, 40, 1'b0, 1'b1));
    end else begin
      run_shape(make_shape("n8_l2", 8, 2, 1, 2, 5, 1, 750, 1'b0));
      run_shape(make_shape("n8_l1", 8, 1, 2, 1, 4, 1, 10, 1'b1));
      run_shape(make_shape("n8_l2_s3", 8, 2, 1, 3, 3, 1, 300, 1'b1));
      run_shape(make_shape("n64_l8", 64, 8, 1, 2, 3, 1, 700, 1'b0));
      run_shape(make_shape("n64_l5", 64, 5, 1, 1, 3, 1, 100, 1'b1));
      run_shape(make_shape("n32_l3_partial", 32, 3, 2, 1, 3, 1, 760, 1'b1));
      run_shape(make_shape("n16_l4", 16, 4, 2, 2, 3, 2, 0, 1'b0));
      run_shape(make_shape("n16_l7", 16, 7, 1, 1, 3, 1, 500, 1'b1));
      run_shape(make_shape("n8_l8", 8, 8, 1, 3, 3, 1, 740, 1'b0, 1'b1));
      run_shape(make_shape("n32_l1", 32, 1, 4, 1, 2, 1, 3, 1'b1));
      run_shape(make_shape("n64_l8_s7", 64, 8, 1, 7, 2, 1, 40, 1'b0, 1'b1));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "array unit test failed");
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "array unit test timed out");
  end

endmodule
