module tb_array_dl;

  import sq_pkg::*;

  parameter int unsigned D = 16;
  parameter int unsigned SEED = 3;

  localparam int FAILS_SHOWN = 400;
  localparam string BENCH_NAME = "array downlink test";
  localparam string FILTER_NAME = "write";

  `include "sq_tb_array_cmd.svh"
  `include "sq_tb_array_dut.svh"
  `include "sq_tb_array_shape.svh"

  int layers_slots;
  cint_t bn_ref[MAX_GROUPS][MAX_DL_LAYERS][MAX_DL_LAYERS];
  cint_t bw_ref[MAX_GROUPS][MAX_DL_LAYERS][MAX_DL_LAYERS];
  int e0_ref[MAX_GROUPS][MAX_DL_LAYERS];
  int nexp_ref[MAX_GROUPS][MAX_PLANES][MAX_DL_LAYERS];
  longint energy_ref[MAX_GROUPS][MAX_PLANES][MAX_DL_LAYERS];
  cint_t s_ref[MAX_GROUPS][MAX_E][MAX_DL_LAYERS];
  bit norm_loaded[MAX_GROUPS];
  bit write_loaded[MAX_GROUPS];

  int norm_beats_seen;
  int pre_beats_seen;
  int norm_beats_exp;
  int pre_beats_exp;
  int norm_group_q[$];
  int norm_index;
  int pre_beat_index;
  int pre_len_q[$];
  int owned_group[MAX_GROUPS];
  int filter_cmds;
  int pre_cmds;

  // smallest n with -2^n <= v < 2^n
  function automatic int part_bits(longint v);
    int n;
    n = 0;
    while (v < -(longint'(1) <<< n) || v >= (longint'(1) <<< n)) n++;
    return n;
  endfunction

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

  // coefficients, references and layer symbols of one group
  task automatic setup_group(int g, int ring);
    norm_loaded[g]  = 1'b0;
    write_loaded[g] = 1'b0;

    // norm and write coefficients, a small norm row in group 1 and extreme shifts
    for (int j = 0; j < sh.layers; j++) begin
      for (int l = 0; l < sh.layers; l++) begin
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
        0: shift_ref[g][j] = -16;
        1: shift_ref[g][j] = 63;
        2: shift_ref[g][j] = rand_range(0, 12);
        default: shift_ref[g][j] = rand_range(17, 32);
      endcase
    end
    if (g == 2) begin
      for (int l = 0; l < sh.layers; l++) begin
        bn_ref[g][sh.layers-1][l].re = 0;
        bn_ref[g][sh.layers-1][l].im = 0;
      end
    end

    // norm words: exponent and energy per plane and layer
    for (int p = 0; p < planes; p++) begin
      for (int j = 0; j < sh.layers; j++) begin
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
    for (int a = 0; a < sh.ants; a++) begin
      for (int j = 0; j < sh.layers; j++) begin
        longint re, im;
        filter_acc(g, a, j, 1'b1, re, im);
        w_ref[g][j][a].re = round_ref(re, shift_ref[g][j]);
        w_ref[g][j][a].im = round_ref(im, shift_ref[g][j]);
      end
    end

    // layer symbols in the ring, Ls lanes per element, padding lanes left random
    for (int e = 0; e < elems[g]; e++) begin
      for (int l = 0; l < sh.layers; l++) begin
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
  endtask

  function automatic int elem_words(int count);
    return layers_slots * count / 16;
  endfunction

  task automatic setup_shape(shape_t s);
    int lp;
    start_shape(s);
    lp = 1;
    while (lp < s.layers) lp = lp * 2;
    layers_slots = (lp < 4) ? 4 : lp;
    job.dir = DIR_DL;
    job.mode = MODE_ZF;
    job.layers_pad = (LAYER_W + 1)'(lp);
    for (int w = 0; w < int'(SMP_WORDS); w++) begin
      for (int lane = 0; lane < 16; lane++) begin
        smp_mem[w][lane*CPLX16_W+:CPLX16_W] = CPLX16_W'($urandom);
      end
    end
    setup_groups();
  endtask

  // norm and precoding drains
  always @(posedge clk) begin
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
                wr = w_ref[g][j][16*p+a].re;
                wi = w_ref[g][j][16*p+a].im;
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
                    r2 += longint'(w_ref[g][j][16*p].re) * s_ref[g][alt][j].re -
                        longint'(w_ref[g][j][16*p].im) * s_ref[g][alt][j].im;
                  end
                  if (r2 == acc_re(pre.values[lane])) $display("elem %0d matches elem %0d", e, alt);
                end
                for (int j = 0; j < sh.layers; j++) begin
                  logic [CPLX16_W-1:0] staged;
                  staged = e % 2 == 0 ? u_array.u_stage.g_sample[0].u_sample.smp_r[0][e/2][j] :
                      u_array.u_stage.g_sample[1].u_sample.smp_r[0][e/2][j];
                  $display("  e %0d j %0d smp_r %h exp %h", e, j, staged, pack16(s_ref[g][e][j]));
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

    // the issue slot counts for the group of the command that owns it, as in the cost monitor
    if (rst_n && u_array.u_seq.slot_v && int'(u_array.u_seq.slot_cmd.group) < MAX_GROUPS) begin
      owned_group[int'(u_array.u_seq.slot_cmd.group)]++;
    end
  end

  // coefficient stream, the norm load of a group first
  function automatic coef_t coef_beat(int g, int pass, int k, int l);
    coef_t c;
    c = '0;
    c.value = pack16((pass == 0) ? bn_ref[g][k][l] : bw_ref[g][k][l]);
    c.row_shift = SHIFT_W'((pass == 0) ? e0_ref[g][k] : shift_ref[g][k]);
    return c;
  endfunction

  task automatic drive_coef();
    for (int g = 0; g < sh.groups; g++) begin
      send_coefs(g, 0);
      norm_loaded[g] = 1'b1;
      send_coefs(g, 1);
      write_loaded[g] = 1'b1;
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
    issue(c, d);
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

  task automatic send_window(array_cmd_t c);
    array_dl_cmd_t d;
    d = '0;
    c.phase = PH_PRECODE;
    for (int p = 0; p < planes; p++) begin
      d.plane = PLANE_W'(p);
      send(c, d);
    end
  endtask

  // the first two groups, then precoding windows of D elements (2D at N = 8), one command per
  // plane
  task automatic run_commands();
    send_group(0);
    if (sh.groups > 1) send_group(1);
    run_windows((sh.ants == 8) ? 2 * int'(D) : int'(D));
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
    int base_phase[8];
    int gram_cycles;
    int filter_cycles;
    int pre_cycles;
    int pre_adm;
    setup_shape(s);
    clear_counts();
    norm_beats_seen = 0;
    pre_beats_seen = 0;
    norm_beats_exp = 0;
    pre_beats_exp = 0;
    filter_cmds = 0;
    pre_cmds = 0;
    norm_index = 0;
    pre_beat_index = 0;
    pre_len_q.delete();
    norm_group_q.delete();
    base_phase = cycles_phase;
    for (int g = 0; g < MAX_GROUPS; g++) owned_group[g] = 0;
    run_traffic();
    check(norm_beats_seen == norm_beats_exp, $sformatf(
          "norm beats %0d of %0d", norm_beats_seen, norm_beats_exp));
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

  initial begin
    start_bench();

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

    finish_bench();
  end

endmodule
