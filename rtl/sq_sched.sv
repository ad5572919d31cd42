module sq_sched
  import sq_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // addresses, strides and the noise of the job belong to other units
    input  job_t i_job,
    // verilator lint_on UNUSEDSIGNAL
    input  logic i_job_start,
    input  logic i_job_active,
    input  logic i_term,
    output logic o_flush_done,

    output logic o_fetch_valid,
    output fetch_req_t o_fetch,
    input logic i_fetch_ready,
    input logic i_fetch_done_valid,
    input fetch_kind_e i_fetch_done_kind,

    output logic o_cmd_valid,
    output array_cmd_t o_cmd,
    output array_dl_cmd_t o_cmd_dl,
    input logic i_cmd_ready,
    // verilator lint_off UNUSEDSIGNAL
    // completions are matched in issue order, so their group and count fields are not needed
    input pass_done_t i_pass_done,
    // verilator lint_on UNUSEDSIGNAL

    input logic i_retry_valid,
    input gj_retry_t i_retry,
    output logic o_retry_ready,
    input logic i_mat_free_valid,
    input logic [MAT_SLOT_W-1:0] i_mat_free_slot,
    input logic i_coef_done_valid,
    input logic [GROUP_W-1:0] i_coef_done_group,
    input logic i_out_free,

    input  logic   i_dma_idle,
    input  logic   i_array_idle,
    input  logic   i_cvt_idle,
    input  logic   i_gj_idle,
    input  logic   i_post_idle,
    output phase_e o_array_phase,
    output logic   o_idle
);

  localparam int unsigned Q = D / 2;
  localparam int unsigned PASS_ELEMS = 2 * D;
  localparam int unsigned CH_LEAD = 4;
  // the longest commands grow with the cell count at the smaller array
  localparam int unsigned RETRY_BOUND = 256 * (16 / D) * (16 / D);
  localparam int unsigned PASS_FIFO = 8;
  localparam int unsigned PASS_PTR_W = $clog2(PASS_FIFO);
  localparam int unsigned WORDS_W = SMP_ADDR_W + 1;
  localparam int unsigned CREDIT_W = $clog2(DL_OUT_CREDITS + 1);
  // sample words per resource block and symbol of a full plane and of an 8-antenna plane
  localparam int unsigned PLANE_RB_WORDS = SC_PER_PRB * PLANE_ANT * CPLX16_W / SMP_DATA_W;
  localparam int unsigned HALF_PLANE_RB_WORDS = PLANE_RB_WORDS / 2;

  typedef enum logic [1:0] {
    RUN_IDLE  = 2'd0,
    RUN_JOB   = 2'd1,
    RUN_FLUSH = 2'd2,
    RUN_ENDED = 2'd3
  } run_e;

  typedef struct packed {
    logic [WORDS_W-1:0] words;
    logic [1:0] groups_ended;
    logic write_pass;
  } pass_rec_t;

  run_e run_r;

  // job shape, fixed at job start
  logic dl_r;
  logic n8_r;
  logic [1:0] ls_shift_r;
  logic [PLANE_W:0] planes_r;
  logic [GROUP_W-1:0] groups_r;
  logic [GSIZE_W-1:0] gsize_r;
  logic [GSIZE_W-1:0] gsize_last_r;
  logic [SYM_W-1:0] symbols_r;
  logic [ELEM_W-1:0] elems_full_r;
  logic [ELEM_W-1:0] elems_last_r;

  // stage pointers, all in group order
  logic [GROUP_W-1:0] ch_fetch_g_r;
  logic [GROUP_W-1:0] ch_landed_g_r;
  logic [GROUP_W-1:0] gram_g_r;
  logic [GROUP_W-1:0] coef_g_r;
  logic [GROUP_W-1:0] norm_coef_g_r;
  logic [GROUP_W-1:0] norm_g_r;
  logic coef_half_r;
  logic [GROUP_W-1:0] flt_g_r;
  logic [GROUP_W-1:0] flt_done_g_r;
  logic [GROUP_W-1:0] det_g_r;
  logic [ELEM_W-1:0] det_e_r;
  logic [SMP_ADDR_W-1:0] det_ptr_r;
  logic [GROUP_W-1:0] det_done_g_r;

  // sample fetches and landed samples
  logic [GROUP_W-1:0] smp_fetch_g_r;
  logic [SYM_W-1:0] smp_fetch_s_r;
  logic [SMP_ADDR_W-1:0] smp_fetch_ptr_r;
  logic [WORDS_W-1:0] smp_free_r;
  logic [GROUP_W-1:0] smp_landed_g_r;
  logic [ELEM_W-1:0] smp_landed_e_r;

  // credits
  logic [MAT_SLOTS-1:0] mat_busy_r;
  logic [CREDIT_W-1:0] out_cred_r;

  // issue registers
  logic cmd_v_r;
  array_cmd_t cmd_r;
  array_dl_cmd_t cmd_dl_r;
  logic fetch_v_r;
  fetch_req_t fetch_r;
  logic flush_done_r;
  logic [$clog2(RETRY_BOUND+1)-1:0] retry_wait_r;

  // detection passes in the array
  pass_rec_t pass_q_r[PASS_FIFO];
  logic [PASS_PTR_W:0] pass_wr_r;
  logic [PASS_PTR_W:0] pass_rd_r;
  logic [PASS_PTR_W:0] pass_count;
  logic pass_retire;
  logic pass_room;

  // downlink window, planes 1 to P-1 issued from the copy taken at plane 0
  logic [PLANE_W-1:0] win_plane_r;
  array_cmd_t win_cmd_r;
  logic [WORDS_W-1:0] win_words_r;
  logic [1:0] win_ends_r;

  function automatic logic [SMP_ADDR_W-1:0] ring(input logic [WORDS_W-1:0] addr);
    logic [SMP_ADDR_W-1:0] wrapped;
    wrapped = SMP_ADDR_W'(addr - WORDS_W'(SMP_WORDS));
    return (addr >= WORDS_W'(SMP_WORDS)) ? wrapped : SMP_ADDR_W'(addr);
  endfunction

  function automatic logic [ELEM_W-1:0] group_elems(input logic [GROUP_W-1:0] group);
    return (group == groups_r - 1) ? elems_last_r : elems_full_r;
  endfunction

  function automatic logic [GSIZE_W-1:0] group_prbs(input logic [GROUP_W-1:0] group);
    return (group == groups_r - 1) ? gsize_last_r : gsize_r;
  endfunction

  // sample words of a run of elements, Ls / 16 words per element in the downlink
  function automatic logic [WORDS_W-1:0] elem_words(input logic [ELEM_W-1:0] elems);
    if (dl_r) begin
      return WORDS_W'(((ELEM_W + 2)'(elems) << ls_shift_r) >> 2);
    end
    return n8_r ? WORDS_W'(elems >> 1) : WORDS_W'(elems) * WORDS_W'(planes_r);
  endfunction

  function automatic logic samples_landed(input logic [GROUP_W-1:0] group,
                                          input logic [ELEM_W-1:0] upto);
    return smp_landed_g_r > group || (smp_landed_g_r == group && smp_landed_e_r >= upto);
  endfunction

  logic running;
  assign running = run_r == RUN_JOB && i_job_active && !i_term;
  assign pass_count = pass_wr_r - pass_rd_r;
  assign pass_retire = i_pass_done.valid &&
      i_pass_done.phase inside {PH_DETECT, PH_PRECODE, PH_DL_FILTER} && pass_count != '0;
  assign pass_room = pass_count < (PASS_PTR_W + 1)'(PASS_FIFO);

  // detection pass shape, three register stages recomputed every cycle from the pointers
  localparam int unsigned SHAPE_STAGES = 3;

  logic [GROUP_W-1:0] next_g;
  logic [ELEM_W-1:0] win_elems;
  logic [ELEM_W-1:0] s1_rest_r;
  logic [ELEM_W-1:0] s1_count_r;
  logic [ELEM_W-1:0] s1_next_elems_r;
  logic s1_next_exists_r;
  logic [ELEM_W-1:0] s2_rest_r;
  logic [ELEM_W-1:0] s2_count_r;
  logic [ELEM_W-1:0] s2_next_elems_r;
  logic [ELEM_W-1:0] s2_next_count_r;
  logic s2_landed_r;
  logic [ELEM_W-1:0] det_rest_r;
  logic [ELEM_W-1:0] det_count_r;
  logic [ELEM_W-1:0] next_elems_r;
  logic [ELEM_W-1:0] next_count_r;
  logic next_ok_r;
  logic next_late_r;
  logic det_landed_r;
  logic [SMP_ADDR_W-1:0] det_ptr_mid_r;
  logic [SMP_ADDR_W-1:0] det_ptr_end;
  logic [1:0] det_ends;
  logic [$clog2(SHAPE_STAGES+1)-1:0] shape_wait_r;

  assign next_g = det_g_r + 1;
  assign win_elems = (dl_r && !n8_r) ? ELEM_W'(D) : ELEM_W'(PASS_ELEMS);

  always_ff @(posedge i_clk) begin
    logic [ELEM_W-1:0] rest;
    logic [ELEM_W-1:0] room;
    logic [ELEM_W-1:0] quads;

    if (!i_rst_n) begin
      s1_rest_r <= '0;
      s1_count_r <= '0;
      s1_next_elems_r <= '0;
      s1_next_exists_r <= '0;
      s2_rest_r <= '0;
      s2_count_r <= '0;
      s2_next_elems_r <= '0;
      s2_next_count_r <= '0;
      s2_landed_r <= '0;
      next_ok_r <= '0;
      next_late_r <= '0;
      next_count_r <= '0;
      det_rest_r <= '0;
      det_count_r <= '0;
      next_elems_r <= '0;
      det_landed_r <= '0;
      det_ptr_mid_r <= '0;
    end else begin
      // stage 1: what is left of the group
      rest = group_elems(det_g_r) - det_e_r;
      s1_rest_r <= rest;
      s1_count_r <= (rest > win_elems) ? win_elems : rest;
      s1_next_elems_r <= group_elems(next_g);
      s1_next_exists_r <= next_g < groups_r && flt_g_r > next_g;

      // stage 2: quadrants left for the next group
      quads = (s1_count_r + ELEM_W'(Q - 1)) >> $clog2(Q);
      room  = win_elems - quads * ELEM_W'(Q);
      s2_rest_r <= s1_rest_r;
      s2_count_r <= s1_count_r;
      s2_next_elems_r <= s1_next_elems_r;
      s2_next_count_r <= '0;
      if (s1_next_exists_r && s1_count_r == s1_rest_r && room != '0) begin
        s2_next_count_r <= (s1_next_elems_r > room) ? room : s1_next_elems_r;
      end
      s2_landed_r <= samples_landed(det_g_r, det_e_r + s1_count_r);

      // stage 3: sample readiness and ring pointers
      next_ok_r <= s2_next_count_r != '0 && samples_landed(next_g, s2_next_count_r);
      next_late_r <= s2_next_count_r != '0 && !samples_landed(next_g, s2_next_count_r);
      next_count_r <= (s2_next_count_r != '0 && samples_landed(
          next_g, s2_next_count_r
      )) ? s2_next_count_r : '0;
      det_rest_r <= s2_rest_r;
      det_count_r <= s2_count_r;
      next_elems_r <= s2_next_elems_r;
      det_landed_r <= s2_landed_r;
      det_ptr_mid_r <= ring(WORDS_W'(det_ptr_r) + elem_words(s2_count_r));
    end
  end

  assign det_ptr_end = ring(WORDS_W'(det_ptr_mid_r) + elem_words(next_count_r));
  assign det_ends = 2'(det_count_r == det_rest_r) + 2'(next_ok_r && next_count_r == next_elems_r);

  // issue conditions
  logic can_retry;
  logic can_gram;
  logic can_norm;
  logic can_flt;
  logic can_det;
  logic can_det_first;
  logic win_holds_slot;
  logic det_last_plane;
  logic hold_short;
  logic [MAT_SLOT_W-1:0] mat_pick;
  logic mat_any;
  logic flt_slot_free;
  logic cmd_load;
  logic pick_retry;
  logic pick_gram;
  logic pick_norm;
  logic pick_flt;
  logic pick_det;
  array_cmd_t det_cmd;

  always_comb begin
    mat_pick = '0;
    mat_any  = 1'b0;
    for (int s = MAT_SLOTS - 1; s >= 0; s--) begin
      if (!mat_busy_r[s]) begin
        mat_pick = MAT_SLOT_W'(s);
        mat_any  = 1'b1;
      end
    end
  end

  // a filter slot frees when the last pass of its previous group is issued, not completed,
  // because the array runs commands in order and a pass reads its filters before any later
  // filter command drains
  assign flt_slot_free = flt_g_r < GROUP_W'(2) || (det_g_r >= flt_g_r - 1 && !win_holds_slot);
  assign can_retry = running && i_retry_valid;
  assign can_gram = running && gram_g_r < ch_landed_g_r && mat_any;
  assign can_norm = running && dl_r && norm_g_r < norm_coef_g_r && pass_room;
  assign can_flt = running && flt_g_r < coef_g_r && flt_slot_free && (!dl_r || pass_room);
  // hold a pass that would end its group short of the next group's samples while the array has
  // queued work, because the samples usually land before the queue drains
  assign hold_short = next_late_r && (cmd_v_r || !i_cmd_ready);
  assign can_det_first = det_g_r < groups_r && flt_g_r > det_g_r && shape_wait_r == '0 &&
      det_landed_r && !hold_short && out_cred_r != '0 && pass_room;
  // a window's later planes only wait for the credit and the queue
  assign can_det = running && (win_plane_r != '0 ? out_cred_r != '0 && pass_room : can_det_first);
  assign cmd_load = !cmd_v_r || i_cmd_ready;
  assign pick_retry = cmd_load && can_retry;
  assign pick_gram = cmd_load && !can_retry && can_gram;
  assign pick_norm = cmd_load && !can_retry && !can_gram && can_norm;
  assign pick_flt = cmd_load && !can_retry && !can_gram && !can_norm && can_flt;
  assign pick_det = cmd_load && !can_retry && !can_gram && !can_norm && !can_flt && can_det;
  assign o_retry_ready = pick_retry || i_term;

  // planes of a downlink window
  assign det_last_plane = !dl_r || 32'(win_plane_r) == 32'(planes_r) - 1;

  // the last window of group g - 2 still owns the filter slot until its last plane is issued
  assign win_holds_slot = win_plane_r != '0 && (win_cmd_r.group == flt_g_r - 2 ||
      (win_cmd_r.elem_count_next != '0 && win_cmd_r.group_next == flt_g_r - 2));

  always_comb begin
    det_cmd = '0;
    det_cmd.phase = dl_r ? PH_PRECODE : PH_DETECT;
    det_cmd.epoch = i_job.epoch;
    det_cmd.group = det_g_r;
    det_cmd.group_next = next_g;
    det_cmd.elem_first = det_e_r;
    det_cmd.elem_count = det_count_r;
    det_cmd.elem_count_next = next_count_r;
    det_cmd.smp_base = det_ptr_r;
    det_cmd.smp_base_next = det_ptr_mid_r;
  end

  // array commands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_v_r  <= 1'b0;
      cmd_r    <= '0;
      cmd_dl_r <= '0;
    end else begin
      if (cmd_v_r && i_cmd_ready) begin
        cmd_v_r <= 1'b0;
      end
      if (pick_retry || pick_gram || pick_norm || pick_flt || pick_det) begin
        cmd_v_r <= 1'b1;
        cmd_r <= '0;
        cmd_r.epoch <= i_job.epoch;
        cmd_dl_r <= '0;
        if (pick_retry) begin
          cmd_r.phase <= dl_r ? PH_DL_GRAM : PH_GRAM;
          cmd_r.retry <= 1'b1;
          cmd_r.group <= i_retry.group;
          cmd_r.ch_slot <= CH_SLOT_W'(i_retry.group);
          cmd_r.mat_slot <= i_retry.mat_slot;
        end else if (pick_gram) begin
          cmd_r.phase <= dl_r ? PH_DL_GRAM : PH_GRAM;
          cmd_r.group <= gram_g_r;
          cmd_r.ch_slot <= CH_SLOT_W'(gram_g_r);
          cmd_r.mat_slot <= mat_pick;
        end else if (pick_norm) begin
          cmd_r.phase <= PH_DL_FILTER;
          cmd_r.group <= norm_g_r;
          cmd_r.ch_slot <= CH_SLOT_W'(norm_g_r);
          cmd_dl_r.flt_pass <= DLF_NORM;
        end else if (pick_flt) begin
          cmd_r.phase <= dl_r ? PH_DL_FILTER : PH_FILTER;
          cmd_r.group <= flt_g_r;
          cmd_r.ch_slot <= CH_SLOT_W'(flt_g_r);
          cmd_dl_r.flt_pass <= dl_r ? DLF_WRITE : DLF_NORM;
        end else if (win_plane_r != '0) begin
          cmd_r <= win_cmd_r;
          cmd_dl_r.plane <= win_plane_r;
        end else begin
          cmd_r <= det_cmd;
        end
      end
    end
  end

  // downlink window copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_plane_r <= '0;
      win_cmd_r   <= '0;
      win_words_r <= '0;
      win_ends_r  <= '0;
    end else if (i_job_start || i_term) begin
      win_plane_r <= '0;
    end else if (pick_det && win_plane_r == '0 && !det_last_plane) begin
      win_plane_r <= PLANE_W'(1);
      win_cmd_r   <= det_cmd;
      win_words_r <= elem_words(det_count_r) + elem_words(next_count_r);
      win_ends_r  <= det_ends;
    end else if (pick_det && win_plane_r != '0) begin
      win_plane_r <= det_last_plane ? '0 : win_plane_r + 1'b1;
    end
  end

  // fetch requests, channel kept a few groups ahead of the samples
  logic can_chan_fetch;
  logic can_smp_fetch;
  logic [WORDS_W-1:0] smp_fetch_words;
  logic fetch_load;
  logic pick_chan_fetch;
  logic pick_smp_fetch;

  // layer symbols take 3 * Ls / 4 words per resource block and symbol
  assign smp_fetch_words = dl_r ? (WORDS_W'(3) * WORDS_W'(group_prbs(
      smp_fetch_g_r
  ))) << ls_shift_r : n8_r ? WORDS_W'(HALF_PLANE_RB_WORDS) * WORDS_W'(group_prbs(
      smp_fetch_g_r
  )) : WORDS_W'(PLANE_RB_WORDS) * WORDS_W'(group_prbs(
      smp_fetch_g_r
  )) * WORDS_W'(planes_r);
  assign can_chan_fetch = running && ch_fetch_g_r < groups_r &&
      ch_fetch_g_r - flt_done_g_r < GROUP_W'(CH_SLOTS);
  assign can_smp_fetch = running && smp_fetch_g_r < groups_r && smp_free_r >= smp_fetch_words;
  assign fetch_load = !fetch_v_r || i_fetch_ready;
  assign pick_chan_fetch = fetch_load && can_chan_fetch &&
      (!can_smp_fetch || ch_fetch_g_r < smp_fetch_g_r + GROUP_W'(CH_LEAD));
  assign pick_smp_fetch = fetch_load && can_smp_fetch && !pick_chan_fetch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_v_r <= 1'b0;
      fetch_r   <= '0;
    end else begin
      if (fetch_v_r && i_fetch_ready) begin
        fetch_v_r <= 1'b0;
      end
      if (pick_chan_fetch || pick_smp_fetch) begin
        fetch_v_r <= 1'b1;
        fetch_r   <= '0;
        if (pick_chan_fetch) begin
          fetch_r.kind <= FETCH_CHAN;
          fetch_r.group <= ch_fetch_g_r;
          fetch_r.ch_slot <= CH_SLOT_W'(ch_fetch_g_r);
        end else begin
          fetch_r.kind <= FETCH_SMP;
          fetch_r.group <= smp_fetch_g_r;
          fetch_r.symbol <= smp_fetch_s_r;
          fetch_r.smp_base <= smp_fetch_ptr_r;
        end
      end
    end
  end

  // job state and pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= RUN_IDLE;
      dl_r <= 1'b0;
      n8_r <= 1'b0;
      ls_shift_r <= '0;
      planes_r <= '0;
      groups_r <= '0;
      gsize_r <= '0;
      gsize_last_r <= '0;
      symbols_r <= '0;
      elems_full_r <= '0;
      elems_last_r <= '0;
      ch_fetch_g_r <= '0;
      ch_landed_g_r <= '0;
      gram_g_r <= '0;
      coef_g_r <= '0;
      norm_coef_g_r <= '0;
      norm_g_r <= '0;
      coef_half_r <= 1'b0;
      flt_g_r <= '0;
      flt_done_g_r <= '0;
      det_g_r <= '0;
      det_e_r <= '0;
      det_ptr_r <= '0;
      det_done_g_r <= '0;
      smp_fetch_g_r <= '0;
      smp_fetch_s_r <= '0;
      smp_fetch_ptr_r <= '0;
      smp_free_r <= WORDS_W'(SMP_WORDS);
      smp_landed_g_r <= '0;
      smp_landed_e_r <= '0;
      mat_busy_r <= '0;
      out_cred_r <= CREDIT_W'(OUT_CREDITS);
      pass_wr_r <= '0;
      pass_rd_r <= '0;
      flush_done_r <= 1'b0;
    end else begin
      flush_done_r <= 1'b0;

      if (i_job_start) begin
        logic [PRB_W:0] prbs;
        logic [PRB_W:0] prbs_before_last;
        prbs = (PRB_W + 1)'(i_job.prb_last) - (PRB_W + 1)'(i_job.prb_first) + 1;
        prbs_before_last = (PRB_W + 1)'(i_job.groups - 1) * (PRB_W + 1)'(i_job.group_prb);
        run_r <= (i_job.groups != '0) ? RUN_JOB : RUN_ENDED;
        dl_r <= i_job.dir == DIR_DL;
        n8_r <= i_job.antennas == ANT_W'(8);
        ls_shift_r <= (i_job.layers_pad > (LAYER_W + 1)'(8)) ? 2'd2 :
            (i_job.layers_pad > (LAYER_W + 1)'(4)) ? 2'd1 : 2'd0;
        planes_r <= i_job.planes;
        groups_r <= i_job.groups;
        gsize_r <= i_job.group_prb;
        gsize_last_r <= GSIZE_W'(prbs - prbs_before_last);
        symbols_r <= i_job.symbols;
        elems_full_r <= ELEM_W'(int'(SC_PER_PRB) * int'(i_job.group_prb) * int'(i_job.symbols));
        elems_last_r <= ELEM_W'(int'(SC_PER_PRB) * (int'(prbs) - int'(prbs_before_last))
            * int'(i_job.symbols));
        ch_fetch_g_r <= '0;
        ch_landed_g_r <= '0;
        gram_g_r <= '0;
        coef_g_r <= '0;
        norm_coef_g_r <= '0;
        norm_g_r <= '0;
        coef_half_r <= 1'b0;
        flt_g_r <= '0;
        flt_done_g_r <= '0;
        det_g_r <= '0;
        det_e_r <= '0;
        det_ptr_r <= '0;
        det_done_g_r <= '0;
        smp_fetch_g_r <= '0;
        smp_fetch_s_r <= '0;
        smp_fetch_ptr_r <= '0;
        smp_free_r <= WORDS_W'(SMP_WORDS);
        smp_landed_g_r <= '0;
        smp_landed_e_r <= '0;
        mat_busy_r <= '0;

        // A job starts only on an idle array, so no pass is outstanding. The credit count moves
        // by the difference between the two jobs' credit totals.
        for (int entry = 0; entry < PASS_FIFO; entry++) begin
          pass_q_r[entry] <= '0;
        end
        out_cred_r <= out_cred_r + CREDIT_W'(i_out_free)
            + CREDIT_W'(i_job.dir == DIR_DL ? DL_OUT_CREDITS : OUT_CREDITS)
            - CREDIT_W'(dl_r ? DL_OUT_CREDITS : OUT_CREDITS);
      end else begin
        logic [WORDS_W-1:0] free_next;
        free_next = smp_free_r;

        // fetches
        if (pick_chan_fetch) begin
          ch_fetch_g_r <= ch_fetch_g_r + 1;
        end
        if (pick_smp_fetch) begin
          free_next = free_next - smp_fetch_words;
          smp_fetch_ptr_r <= ring(WORDS_W'(smp_fetch_ptr_r) + smp_fetch_words);
          if (smp_fetch_s_r == symbols_r - 1) begin
            smp_fetch_s_r <= '0;
            smp_fetch_g_r <= smp_fetch_g_r + 1;
          end else begin
            smp_fetch_s_r <= smp_fetch_s_r + 1;
          end
        end
        if (i_fetch_done_valid && i_fetch_done_kind == FETCH_CHAN) begin
          ch_landed_g_r <= ch_landed_g_r + 1;
        end
        if (i_fetch_done_valid && i_fetch_done_kind == FETCH_SMP) begin
          logic [ELEM_W-1:0] landed;
          landed = smp_landed_e_r + ELEM_W'(SC_PER_PRB) * ELEM_W'(group_prbs(smp_landed_g_r));
          if (landed >= group_elems(smp_landed_g_r)) begin
            smp_landed_g_r <= smp_landed_g_r + 1;
            smp_landed_e_r <= '0;
          end else begin
            smp_landed_e_r <= landed;
          end
        end

        // array commands
        if (pick_gram) begin
          gram_g_r <= gram_g_r + 1;
        end
        if (pick_norm) begin
          norm_g_r <= norm_g_r + 1;
        end
        if (pick_flt) begin
          flt_g_r <= flt_g_r + 1;
        end

        // completions of detection, precoding and downlink filter commands return in issue order
        if (pick_det || pick_norm || (pick_flt && dl_r)) begin
          pass_rec_t record;
          record = '0;
          record.write_pass = pick_flt;
          if (pick_det && det_last_plane) begin
            record.words = (win_plane_r != '0) ? win_words_r :
                elem_words(det_count_r) + elem_words(next_count_r);
            record.groups_ended = (win_plane_r != '0) ? win_ends_r : det_ends;
          end
          pass_q_r[pass_wr_r[PASS_PTR_W-1:0]] <= record;
          pass_wr_r <= pass_wr_r + 1;
        end
        if (pick_det && win_plane_r == '0) begin
          if (det_count_r != det_rest_r) begin
            det_e_r   <= det_e_r + det_count_r;
            det_ptr_r <= det_ptr_mid_r;
          end else if (next_ok_r && next_count_r != next_elems_r) begin
            det_g_r   <= next_g;
            det_e_r   <= next_count_r;
            det_ptr_r <= det_ptr_end;
          end else begin
            det_g_r   <= det_g_r + GROUP_W'(det_ends);
            det_e_r   <= '0;
            det_ptr_r <= det_ptr_end;
          end
        end
        // a downlink group loads twice, the norm coefficients first
        if (i_coef_done_valid) begin
          if (dl_r && !coef_half_r) begin
            norm_coef_g_r <= norm_coef_g_r + 1;
          end else begin
            coef_g_r <= coef_g_r + 1;
          end
          coef_half_r <= dl_r && !coef_half_r;
        end

        // completions
        if (i_pass_done.valid && i_pass_done.phase == PH_FILTER) begin
          flt_done_g_r <= flt_done_g_r + 1;
        end
        if (pass_retire) begin
          pass_rec_t done;
          done = pass_q_r[pass_rd_r[PASS_PTR_W-1:0]];
          free_next = free_next + done.words;
          det_done_g_r <= det_done_g_r + GROUP_W'(done.groups_ended);
          pass_rd_r <= pass_rd_r + 1;
          if (done.write_pass) begin
            flt_done_g_r <= flt_done_g_r + 1;
          end
        end
        smp_free_r <= free_next;

        // matrix slots and output credits
        for (int s = 0; s < MAT_SLOTS; s++) begin
          if (pick_gram && mat_pick == MAT_SLOT_W'(s)) begin
            mat_busy_r[s] <= 1'b1;
          end else if (i_mat_free_valid && i_mat_free_slot == MAT_SLOT_W'(s)) begin
            mat_busy_r[s] <= 1'b0;
          end
        end
        out_cred_r <= out_cred_r - CREDIT_W'(pick_det) + CREDIT_W'(i_out_free);

        // end of job and termination
        if (run_r == RUN_JOB && !i_term && det_done_g_r == groups_r && pass_count == '0 &&
            !cmd_v_r) begin
          run_r <= RUN_ENDED;
        end
        if (i_term && (run_r == RUN_JOB || run_r == RUN_ENDED)) begin
          run_r <= RUN_FLUSH;
        end
        if (run_r == RUN_FLUSH && !cmd_v_r && !fetch_v_r && i_dma_idle && i_array_idle &&
            i_cvt_idle && i_gj_idle && i_post_idle) begin
          run_r <= RUN_IDLE;
          flush_done_r <= 1'b1;
          mat_busy_r <= '0;
          out_cred_r <= CREDIT_W'(dl_r ? DL_OUT_CREDITS : OUT_CREDITS);
          smp_free_r <= WORDS_W'(SMP_WORDS);
          pass_wr_r <= '0;
          pass_rd_r <= '0;
        end
      end
    end
  end

  // the shape stages refill after every pass and at job start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shape_wait_r <= ($clog2(SHAPE_STAGES + 1))'(SHAPE_STAGES);
    end else if (pick_det || i_job_start) begin
      shape_wait_r <= ($clog2(SHAPE_STAGES + 1))'(SHAPE_STAGES);
    end else if (shape_wait_r != '0) begin
      shape_wait_r <= shape_wait_r - 1;
    end
  end

  // retry wait bound
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_wait_r <= '0;
    end else if (i_retry_valid && !o_retry_ready) begin
      if (retry_wait_r != '1) begin
        retry_wait_r <= retry_wait_r + 1;
      end
    end else begin
      retry_wait_r <= '0;
    end
  end

  assign o_cmd_valid = cmd_v_r;
  assign o_cmd = cmd_r;
  assign o_cmd_dl = cmd_dl_r;
  assign o_fetch_valid = fetch_v_r;
  assign o_fetch = fetch_r;
  assign o_flush_done = flush_done_r;
  assign o_array_phase = i_pass_done.owner;
  assign o_idle = (run_r == RUN_IDLE || run_r == RUN_ENDED) && !cmd_v_r && !fetch_v_r &&
      i_array_idle;

  // ownership helpers, kept to one expression each so that the proof can use them
  logic cmd_free_r;
  logic restart_r;
  logic retry_taken_r;
  logic [GROUP_W-1:0] gram_seen_r;
  logic [GROUP_W-1:0] norm_seen_r;
  logic [GROUP_W-1:0] flt_seen_r;
  logic [GROUP_W-1:0] det_g_seen_r;
  logic [ELEM_W-1:0] det_e_seen_r;
  logic [PLANE_W-1:0] win_seen_r;
  logic loaded;
  logic [4:0] moved;
  logic loaded_gram;
  logic [4:0] loaded_kind;
  logic load_in_stage;
  logic cmd_in_dir;
  logic window_in_dir;
  logic owner_in_dir;
  logic owner_ok;

  // stage pointers and the retry handshake of the previous cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_free_r <= 1'b0;
      restart_r <= 1'b1;
      retry_taken_r <= 1'b0;
      gram_seen_r <= '0;
      norm_seen_r <= '0;
      flt_seen_r <= '0;
      det_g_seen_r <= '0;
      det_e_seen_r <= '0;
      win_seen_r <= '0;
    end else begin
      cmd_free_r <= !cmd_v_r || i_cmd_ready;
      restart_r <= i_job_start || i_term;
      retry_taken_r <= i_retry_valid && o_retry_ready && !i_term;
      gram_seen_r <= gram_g_r;
      norm_seen_r <= norm_g_r;
      flt_seen_r <= flt_g_r;
      det_g_seen_r <= det_g_r;
      det_e_seen_r <= det_e_r;
      win_seen_r <= win_plane_r;
    end
  end

  // A command loaded into the register has moved exactly the stage of its own phase, and no
  // stage moves without one, so two phases picked in one cycle would leave a stage moved.
  assign loaded = cmd_v_r && cmd_free_r;
  assign moved = {
    retry_taken_r,
    gram_g_r != gram_seen_r,
    norm_g_r != norm_seen_r,
    flt_g_r != flt_seen_r,
    {det_g_r, det_e_r, win_plane_r} != {det_g_seen_r, det_e_seen_r, win_seen_r}
  };
  assign loaded_gram = cmd_r.phase == PH_GRAM || cmd_r.phase == PH_DL_GRAM;
  assign loaded_kind = {
    loaded_gram && cmd_r.retry,
    loaded_gram && !cmd_r.retry,
    cmd_r.phase == PH_DL_FILTER && cmd_dl_r.flt_pass == DLF_NORM,
    cmd_r.phase == PH_FILTER || cmd_r.phase == PH_DL_FILTER && cmd_dl_r.flt_pass == DLF_WRITE,
    cmd_r.phase == PH_DETECT || cmd_r.phase == PH_PRECODE
  };
  assign load_in_stage = restart_r || moved == (loaded ? loaded_kind : '0);
  assign cmd_in_dir = !cmd_v_r || (dl_r ? (cmd_r.phase == PH_DL_GRAM ||
      cmd_r.phase == PH_DL_FILTER || cmd_r.phase == PH_PRECODE) : (cmd_r.phase == PH_GRAM ||
      cmd_r.phase == PH_FILTER || cmd_r.phase == PH_DETECT));
  assign owner_in_dir = i_pass_done.owner == PH_IDLE || (dl_r ? (i_pass_done.owner == PH_DL_GRAM ||
      i_pass_done.owner == PH_DL_FILTER || i_pass_done.owner == PH_PRECODE) :
      (i_pass_done.owner == PH_GRAM || i_pass_done.owner == PH_FILTER ||
      i_pass_done.owner == PH_DETECT));
  assign window_in_dir = (win_plane_r == '0) || (dl_r && win_cmd_r.phase == PH_PRECODE);
  assign owner_ok = load_in_stage && cmd_in_dir && window_in_dir;

`ifdef FORMAL
  formal_one_owner :
  assert property (@(posedge i_clk) !i_rst_n || owner_ok);
  formal_owner_in_direction :
  assert property (@(posedge i_clk) !i_rst_n || owner_in_dir);
`endif

`ifndef SYNTHESIS
  one_owner :
  assert property (@(posedge i_clk) !i_rst_n || owner_ok)
  else $error("command loaded outside its stage or a command of the other direction held");

  // the owner comes from the array, so this one holds only with a correct neighbour
  owner_in_direction :
  assert property (@(posedge i_clk) !i_rst_n || owner_in_dir)
  else $error("array owned by a phase of the other direction");

  one_phase_issues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_in_stage)
  else $error("array command loaded without moving exactly the stage of its phase");

  cmd_phase_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid |-> o_cmd.phase inside {PH_GRAM, PH_FILTER, PH_DETECT, PH_DL_GRAM,
      PH_DL_FILTER, PH_PRECODE})
  else $error("array command without a phase");

  plane_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && o_cmd.phase == PH_PRECODE |-> 32'(o_cmd_dl.plane) < 32'(planes_r))
  else $error("precoding command for a plane the job does not have");

  cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmd_valid && !i_cmd_ready |=> o_cmd_valid && $stable(
      o_cmd
  ))
  else $error("array command changed before it was accepted");

  fetch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      o_fetch
  ))
  else $error("fetch request changed before it was accepted");

  retry_served_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(retry_wait_r) < RETRY_BOUND)
  else $error("retry request waited past its bound");

  coef_done_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_coef_done_valid && run_r == RUN_JOB |->
      i_coef_done_group == ((dl_r && !coef_half_r) ? norm_coef_g_r : coef_g_r))
  else $error("filter coefficients completed out of group order");

  stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gram_g_r <= ch_landed_g_r && flt_g_r <= coef_g_r && det_done_g_r <= flt_g_r &&
      flt_done_g_r <= flt_g_r && ch_landed_g_r <= ch_fetch_g_r)
  else $error("a group passed a stage out of order");

  downlink_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dl_r)
      norm_coef_g_r <= gram_g_r && norm_g_r <= norm_coef_g_r && coef_g_r <= norm_g_r)
  else $error("a downlink group passed its norm pass out of order");

  channel_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ch_fetch_g_r - flt_done_g_r <= GROUP_W'(CH_SLOTS))
  else $error("more channel blocks in flight than slots");

  sample_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(smp_free_r) <= SMP_WORDS)
  else $error("sample space returned twice");

  sample_space_back_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      run_r == RUN_ENDED |-> 32'(smp_free_r) == SMP_WORDS)
  else $error("sample words still reserved after the job end");

  output_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(out_cred_r) <= (dl_r ? DL_OUT_CREDITS : OUT_CREDITS))
  else $error("output credit returned twice");

  // no pass in the command register, the array or sq_post, between jobs or inside one
  logic settled;
  logic settled_r;

  assign settled = run_r != RUN_FLUSH && !i_term && !i_job_start && !cmd_v_r && i_array_idle &&
      i_post_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= settled;
    end
  end

  // a credit returns up to two cycles after sq_post has emptied
  credits_home_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      settled_r && settled && !i_out_free |->
      32'(out_cred_r) == (dl_r ? DL_OUT_CREDITS : OUT_CREDITS))
  else $error("output credits missing with no pass in flight");

  pass_fifo_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_pass_done.valid && i_pass_done.phase inside {PH_DETECT, PH_PRECODE, PH_DL_FILTER} |->
      pass_count != '0)
  else $error("detection pass completed that was never issued");
`endif

endmodule
