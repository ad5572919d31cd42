  localparam int unsigned Q = D / 2;
  localparam int unsigned MAX_GROUPS = 8;
  localparam int unsigned MAX_E = 96;
  localparam int unsigned TIMEOUT = 200000;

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

  // reference data of the running shape
  shape_t sh;
  int planes;
  int lanes_a;
  cint_t h_ref[MAX_GROUPS][MAX_ANT][MAX_DL_LAYERS];
  cint_t w_ref[MAX_GROUPS][MAX_DL_LAYERS][MAX_ANT];
  int shift_ref[MAX_GROUPS][MAX_DL_LAYERS];
  int elems[MAX_GROUPS];
  int smp_base[MAX_GROUPS];

  int passed;
  int failed;
  int gram_rows_seen;
  int flt_words_seen;
  int gram_rows_exp;
  int flt_words_exp;
  int gram_group_q[$];
  int flt_group_q[$];
  int cycles_phase[8];
  int gram_cmds;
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
    end else if (shift >= 63) begin
      r = 0;
    end else begin
      r = (value + (longint'(1) <<< (shift - 1))) >>> shift;
    end
    if (r > 32767) r = 32767;
    if (r < -32768) r = -32768;
    return int'(r);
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
      if (failed < FAILS_SHOWN) $display("FAIL %s: %s", sh.name, what);
    end
  endtask

  // shape setup: job fields, then per group the channel block in its slot, the bench's own
  // coefficients, references and ring contents, contiguous across groups
  task automatic start_shape(shape_t s);
    sh = s;
    planes = (s.ants >= 16) ? s.ants / 16 : 1;
    lanes_a = (s.ants >= 16) ? 16 : 8;
    job = '0;
    job.epoch = EPOCH_W'(s.groups);
    job.antennas = ANT_W'(s.ants);
    job.planes = (PLANE_W + 1)'(planes);
    job.layers = LAYER_W'(s.layers);
  endtask

  task automatic setup_groups();
    int ring;
    ring = sh.smp_start;
    for (int g = 0; g < sh.groups; g++) begin
      int gs;
      gs = (g == sh.groups - 1) ? sh.last_gsize : sh.gsize;
      elems[g] = 12 * gs * sh.symbols;
      smp_base[g] = ring;

      // a full-scale negative antenna in every third group
      for (int a = 0; a < sh.ants; a++) begin
        for (int l = 0; l < sh.layers; l++) begin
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
      for (int a = 0; a < sh.ants; a++) begin
        for (int l = 0; l < sh.layers; l++) begin
          put_chan(g % CH_SLOTS, sh.ants, sh.layers, a, l, h_ref[g][a][l]);
        end
      end

      setup_group(g, ring);
      ring = (ring + elem_words(elems[g])) % int'(SMP_WORDS);
    end
  endtask

  // gram rows and filter words of the groups in command order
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
      $sformat(msg, "%s group %0d word %0d slot %0d lane0 %h exp %h sh %0d", FILTER_NAME, g,
               flt_wr_word, flt_wr_slot, flt_wr_data[31:0], pack16(w_ref[g][k][16*p]),
               shift_ref[g][k]);
      check(ok, msg);
      flt_words_seen++;
      if (p == planes - 1 && k == sh.layers - 1 && flt_group_q.size() != 0) begin
        void'(flt_group_q.pop_front());
      end
    end

    if (rst_n) begin
      cycles_phase[int'(pass_done.owner)]++;
    end
  end

  // one coefficient matrix, one element per beat
  task automatic send_coefs(int g, int pass);
    for (int k = 0; k < sh.layers; k++) begin
      for (int l = 0; l < sh.layers; l++) begin
        @(negedge clk);
        while (sh.random_valid && ($urandom % 4) == 0) begin
          coef_valid = 1'b0;
          @(negedge clk);
        end
        coef_valid = 1'b1;
        coef = coef_beat(g, pass, k, l);
        coef.group = GROUP_W'(g);
        coef.row = MAT_IDX_W'(k);
        coef.col = MAT_IDX_W'(l);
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
  endtask

  task automatic issue(array_cmd_t c, array_dl_cmd_t d);
    if (sh.random_valid && ($urandom % 3) == 0) begin
      repeat ($urandom % 40) @(negedge clk);
    end
    cmd_valid = 1'b1;
    cmd = c;
    cmd_dl = d;
    #1;
    while (!cmd_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  // windows in the command order of the scheduler, the groups' own passes one group ahead and
  // windows straddling into the next group at whole slices of D / 2 elements
  task automatic run_windows(int window);
    int g;
    int e;
    g = 0;
    e = 0;
    while (g < sh.groups) begin
      array_cmd_t c;
      int rest;
      int count;
      int slices;
      int count_next;
      int ended;
      rest = elems[g] - e;
      count = (rest > window) ? window : rest;
      slices = (count + int'(Q) - 1) / int'(Q);
      count_next = 0;
      if (count == rest && slices < window / int'(Q) && g + 1 < sh.groups) begin
        count_next = (window / int'(Q) - slices) * int'(Q);
        if (count_next > elems[g+1]) count_next = elems[g+1];
      end
      c = '0;
      c.epoch = job.epoch;
      c.group = GROUP_W'(g);
      c.group_next = GROUP_W'(g + 1);
      c.elem_first = ELEM_W'(e);
      c.elem_count = ELEM_W'(count);
      c.elem_count_next = ELEM_W'(count_next);
      c.smp_base = SMP_ADDR_W'((smp_base[g] + elem_words(e)) % int'(SMP_WORDS));
      c.smp_base_next = (g + 1 < sh.groups) ? SMP_ADDR_W'(smp_base[g+1]) : '0;
      send_window(c);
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

  task automatic clear_counts();
    gram_rows_seen = 0;
    flt_words_seen = 0;
    gram_rows_exp = 0;
    flt_words_exp = 0;
    gram_cmds = 0;
    gram_group_q.delete();
    flt_group_q.delete();
  endtask

  task automatic run_traffic();
    int wait_cycles;
    fork
      drive_coef();
      run_commands();
    join
    wait_cycles = 0;
    while (!array_idle && wait_cycles < TIMEOUT) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (4) @(posedge clk);
    check(array_idle, "array returns to idle");
    check(gram_rows_seen == gram_rows_exp, $sformatf(
          "gram rows %0d of %0d", gram_rows_seen, gram_rows_exp));
    check(flt_words_seen == flt_words_exp, $sformatf(
          "filter words %0d of %0d", flt_words_seen, flt_words_exp));
  endtask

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

  task automatic start_bench();
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    term = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    cmd_dl = '0;
    coef_valid = 1'b0;
    coef = '0;
    job = '0;
    for (int i = 0; i < 8; i++) cycles_phase[i] = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic finish_bench();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%s failed", BENCH_NAME);
    $finish;
  endtask

  initial begin
    #(64'd200_000_000);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "%s timed out", BENCH_NAME);
  end
