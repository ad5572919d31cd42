module tb_array;

  import sq_pkg::*;

  parameter int unsigned D = 16;
  parameter int unsigned SEED = 1;

  localparam int FAILS_SHOWN = 20;
  localparam string BENCH_NAME = "array unit test";
  localparam string FILTER_NAME = "filter";

  typedef struct {
    longint re;
    longint im;
  } cacc_t;

  `include "sq_tb_array_cmd.svh"
  `include "sq_tb_array_dut.svh"
  `include "sq_tb_array_shape.svh"

cint_t b_ref[MAX_GROUPS][MAX_UL_LAYERS][MAX_UL_LAYERS];
  cint_t y_ref[MAX_GROUPS][MAX_E][MAX_ANT];
  bit coef_loaded[MAX_GROUPS];
  int det_beats_seen;
  int det_beats_exp;
  int det_cycles_exp;
  int det_passes;
  int flt_cmds;

  // coefficients, filter reference and samples of one group
  task automatic setup_group(int g, int ring);
    coef_loaded[g] = 1'b0;

    // coefficients and row shifts
    for (int k = 0; k < sh.layers; k++) begin
      for (int l = 0; l < sh.layers; l++) begin
        b_ref[g][k][l].re = rand16();
        b_ref[g][k][l].im = rand16();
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
    for (int k = 0; k < sh.layers; k++) begin
      for (int a = 0; a < sh.ants; a++) begin
        cacc_t acc;
        acc.re = 0;
        acc.im = 0;
        for (int l = 0; l < sh.layers; l++) begin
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

    // samples in the ring
    for (int e = 0; e < elems[g]; e++) begin
      for (int a = 0; a < sh.ants; a++) begin
        y_ref[g][e][a].re = rand16();
        y_ref[g][e][a].im = rand16();
        if (g % 3 == 1 && e == 1) begin
          y_ref[g][e][a].re = -32768;
          y_ref[g][e][a].im = -32768;
        end
        put_sample(ring, sh.ants, planes, e, a, y_ref[g][e][a]);
      end
    end
  endtask

  function automatic int elem_words(int count);
    return (sh.ants == 8) ? count / 2 : count * planes;
  endfunction

  // detection drain
  always @(posedge clk) begin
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
`ifdef TB_TRACE
    if (rst_n && coef_valid && coef.group < 2 && coef.row == 0) begin
      $display("%0t coef g%0d r%0d c%0d ready %0d full %b", $time, coef.group, coef.row, coef.col,
               coef_ready, u_array.u_coef.full_r);
    end
    if (rst_n && (pass_done.valid || cmd_valid && cmd_ready)) begin
      $display("%0t owner %0d done %0d phase %0d group %0d | cmd %0d %0d", $time, pass_done.owner,
               pass_done.valid, pass_done.phase, pass_done.group, cmd_valid && cmd_ready,
               cmd.phase);
    end
`endif
  end

  // coefficient stream in group order
  function automatic coef_t coef_beat(int g, int pass, int k, int l);
    coef_t c;
    c = '0;
    c.value = pack16(b_ref[g][k][l]);
    c.row_shift = SHIFT_W'(shift_ref[g][k]);
    return c;
  endfunction

  task automatic drive_coef();
    for (int g = 0; g < sh.groups; g++) begin
      send_coefs(g, 0);
      coef_loaded[g] = 1'b1;
    end
  endtask

  task automatic send(array_cmd_t c);
    @(negedge clk);
    while (c.phase == PH_FILTER && !coef_loaded[c.group]) @(negedge clk);
    issue(c, '0);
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
      int folds = det_folds(sh);
      int held = det_held_folds(c, folds);
      det_beats_exp += held * D / folds;
      det_cycles_exp += held * 16 * planes;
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

  task automatic send_group(int g);
    send(gram_cmd(g));
    send(filter_cmd(g));
  endtask

  task automatic send_window(array_cmd_t c);
    c.phase = PH_DETECT;
    send(c);
  endtask

  // gram and filter of the first two groups, then detection passes of 2D elements
  task automatic run_commands();
    send(gram_cmd(0));
    if (sh.groups > 1) send(gram_cmd(1));
    send(filter_cmd(0));
    if (sh.groups > 1) send(filter_cmd(1));
    run_windows(2 * D);
  endtask

  task automatic run_shape(shape_t s);
    int base_phase  [8];
    int gram_cycles;
    int det_cycles;
    start_shape(s);
    setup_groups();
    clear_counts();
    det_beats_seen = 0;
    det_beats_exp = 0;
    det_cycles_exp = 0;
    det_passes = 0;
    flt_cmds = 0;
    base_phase = cycles_phase;
    run_traffic();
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
    check(det_cycles >= det_cycles_exp, $sformatf(
          "detection passes at least %0d cycles", det_cycles_exp));
    if (s.exact) begin
      check(gram_cycles == gram_cmds * gram_len(s), $sformatf("gram pass length is %0d", gram_len(s)
            ));
      check(det_cycles == det_cycles_exp, $sformatf(
            "detection passes take %0d cycles", det_cycles_exp));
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

  function automatic int det_folds(shape_t s);
    return (s.layers <= int'(Q)) ? 1 : (s.layers <= 2 * int'(Q)) ? 2 : 4;
  endfunction

  // a pass runs the folds up to the last one that holds an element slot
  function automatic int det_held_folds(array_cmd_t c, int folds);
    int slots;
    slots = (int'(c.elem_count) + int'(Q) - 1) / int'(Q);
    if (c.elem_count_next != 0 && slots < 4) slots += (int'(c.elem_count_next) + int'(Q) - 1) / int'(Q);
    if (slots > 4) slots = 4;
    return (slots * folds + 3) / 4;
  endfunction

  initial begin
    start_bench();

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

    finish_bench();
  end

endmodule
