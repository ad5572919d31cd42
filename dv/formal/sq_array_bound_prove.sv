module sq_array_bound_prove
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned D = 4,
    // consecutive cycles a command may wait in the sequencer queue
    parameter int unsigned ACCEPT_MAX = 1050,
    // cycles from the last command taken to an idle array
    parameter int unsigned IDLE_MAX = 2118
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_cmd_valid,
    input array_cmd_t i_cmd,
    input array_dl_cmd_t i_dl_cmd,
    input logic i_term,
    input logic [SMP_DATA_W-1:0] i_ch_rd_data,
    input logic [1:0][SMP_DATA_W-1:0] i_smp_rd_data,
    input logic [1:0][SMP_DATA_W-1:0] i_flt_rd_data,
    input logic i_coef_valid,
    input coef_t i_coef
);

  localparam int unsigned Q = D / 2;
  // the longest command, a downlink gram or filter pass of 16 layers over four planes
  localparam int unsigned CMD_MAX = (D < 16) ? 16 * 4 * 16 : 4 * 16;
  localparam int unsigned DRAIN_MAX = D;
  localparam int unsigned FLT_TAIL = ARRAY_FLT_TAIL;
  localparam int unsigned STAGE_HOLD = OP_TAP - HBUF_RD_LAT;
  localparam int unsigned W = 16;

  // the operand line and the drain follow the sequencer by at most this many cycles
  localparam int unsigned LINE_TAIL = DRAIN_TAP + 1 + 16 + 7;

  logic cmd_ready;
  pass_done_t pass_done;
  logic ch_rd_en;
  logic [CH_SLOT_W-1:0] ch_rd_slot;
  logic [CH_WORD_W-1:0] ch_rd_word;
  logic [1:0] smp_rd_en;
  logic [1:0][SMP_ADDR_W-1:0] smp_rd_addr;
  logic flt_wr_en;
  logic flt_wr_slot;
  logic [FLT_WORD_W-1:0] flt_wr_word;
  logic [SMP_DATA_W-1:0] flt_wr_data;
  logic [1:0] flt_rd_en;
  logic [1:0] flt_rd_slot;
  logic [1:0][FLT_WORD_W-1:0] flt_rd_word;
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
  ) u_array (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_term(i_term),
      .i_cmd_valid(i_cmd_valid),
      .i_cmd(i_cmd),
      .i_dl_cmd(i_dl_cmd),
      .o_cmd_ready(cmd_ready),
      .o_pass_done(pass_done),
      .o_ch_rd_en(ch_rd_en),
      .o_ch_rd_slot(ch_rd_slot),
      .o_ch_rd_word(ch_rd_word),
      .i_ch_rd_data(i_ch_rd_data),
      .o_smp_rd_en(smp_rd_en),
      .o_smp_rd_addr(smp_rd_addr),
      .i_smp_rd_data(i_smp_rd_data),
      .o_flt_wr_en(flt_wr_en),
      .o_flt_wr_slot(flt_wr_slot),
      .o_flt_wr_word(flt_wr_word),
      .o_flt_wr_data(flt_wr_data),
      .o_flt_rd_en(flt_rd_en),
      .o_flt_rd_slot(flt_rd_slot),
      .o_flt_rd_word(flt_rd_word),
      .i_flt_rd_data(i_flt_rd_data),
      .i_coef_valid(i_coef_valid),
      .i_coef(i_coef),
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

  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // A command is held until it is taken (cmd_handshake_stable in sq_array_seq).
  logic held_r;
  array_cmd_t cmd_r;
  array_dl_cmd_t dl_cmd_r;
  job_t job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= i_cmd_valid && !cmd_ready;
    end
    cmd_r <= i_cmd;
    dl_cmd_r <= i_dl_cmd;
    job_r <= i_job;
  end

  cmd_held :
  assume property (@(posedge i_clk) !(i_rst_n && held_r) ||
                   (i_cmd_valid && i_cmd == cmd_r && i_dl_cmd == dl_cmd_r && i_job == job_r));

  // A command comes with a job that passed the field check of sq_jobq_check, and it is a phase
  // of the job's direction (proved by the ownership proof). A detection pass fills at most the
  // four quadrants and a precoding pass at most the array, and a precoding plane is one of the
  // job (det_fold_in_range, det_pass_fits, precode_fits and plane_in_range in simulation).
  function automatic int unsigned quads(input logic [ELEM_W-1:0] count);
    return (32'(count) + Q - 1) >> $clog2(Q);
  endfunction

  logic [PLANE_W:0] job_planes;
  logic job_ok;
  logic cmd_ok;

  assign job_planes = (i_job.antennas == 7'd64) ? 3'd4 : (i_job.antennas == 7'd32) ? 3'd2 : 3'd1;
  assign job_ok = (i_job.antennas == 7'd8 || i_job.antennas == 7'd16 ||
                   i_job.antennas == 7'd32 || i_job.antennas == 7'd64) &&
      i_job.planes == job_planes &&
      i_job.layers != '0 && 7'(i_job.layers) <= i_job.antennas &&
      i_job.layers <= (i_job.dir == DIR_DL ? LAYER_W'(MAX_DL_LAYERS) : LAYER_W'(MAX_UL_LAYERS));

  always_comb begin
    cmd_ok = 1'b0;
    unique case (i_cmd.phase)
      PH_GRAM, PH_FILTER: cmd_ok = i_job.dir == DIR_UL;
      PH_DETECT:
      cmd_ok = i_job.dir == DIR_UL && i_cmd.elem_count != '0 &&
          32'(i_cmd.elem_count) + 32'(i_cmd.elem_count_next) <= 2 * D &&
          quads(i_cmd.elem_count) + quads(i_cmd.elem_count_next) <= 4;
      PH_DL_GRAM, PH_DL_FILTER: cmd_ok = i_job.dir == DIR_DL;
      PH_PRECODE:
      cmd_ok = i_job.dir == DIR_DL && i_cmd.elem_count != '0 &&
          32'(i_cmd.elem_count) + 32'(i_cmd.elem_count_next) <=
          (i_job.antennas == 7'd8 ? 2 * D : D) &&
          {1'b0, i_dl_cmd.plane} < i_job.planes;
      default: cmd_ok = 1'b0;
    endcase
  end

  cmd_supported :
  assume property (@(posedge i_clk) !(i_rst_n && i_cmd_valid) || (job_ok && cmd_ok));

  // consecutive cycles with a command in the queue, that is with o_cmd_ready low
  logic [W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cmd_ready) begin
      wait_r <= '0;
    end else if (wait_r != '1) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  formal_accept_in_bound :
  assert property (@(posedge i_clk) !i_rst_n || wait_r <= W'(ACCEPT_MAX));

  // position of the active command, and what is left of it
  logic active;
  logic queued;
  phase_e phase;
  logic fold_outer;
  logic [W-1:0] len;
  logic [W-1:0] folds;
  logic [W-1:0] planes;
  logic [W-1:0] step;
  logic [W-1:0] plane;
  logic [W-1:0] fold;
  logic [W-1:0] index;
  logic [W-1:0] total;
  logic [W-1:0] offset;
  logic [W-1:0] copy;

  assign active = u_array.u_seq.active_v_r;
  assign queued = u_array.u_seq.queued_v_r;
  assign phase = u_array.u_seq.slot_phase;
  assign fold_outer = phase == PH_GRAM || phase == PH_DETECT || phase == PH_DL_GRAM;
  assign step = W'(u_array.u_seq.active_pos_r.step);
  assign plane = W'(u_array.u_seq.active_pos_r.plane);
  assign fold = W'(u_array.u_seq.active_pos_r.fold);
  assign copy = W'(u_array.u_seq.slot_copy);

  always_comb begin
    len = W'(u_array.u_seq.layers);
    folds = W'(u_array.u_seq.flt_folds);
    planes = W'(u_array.u_seq.planes);
    unique case (phase)
      PH_GRAM: begin
        len   = W'(u_array.u_seq.gram_plane_len);
        folds = W'(u_array.u_seq.gram_folds);
      end
      PH_DETECT: begin
        len   = W'(DET_PLANE_SLOTS);
        folds = W'(u_array.u_seq.slot_shape.det_last_fold) + 1'b1;
      end
      PH_DL_GRAM: begin
        len   = W'(PLANE_ANT);
        folds = (D < 16) ? W'(u_array.u_seq.dl_gram_folds) : W'(1);
      end
      PH_DL_FILTER: begin
        folds = (D < 16) ? W'(u_array.u_seq.flt_folds) : W'(1);
      end
      PH_PRECODE: begin
        folds  = (D < 16) ? W'(4) : W'(1);
        planes = W'(1);
      end
      default: begin
      end
    endcase
  end

  assign index = fold_outer ? (fold * planes + plane) * len + step :
      (plane * folds + fold) * len + step;
  assign total = folds * planes * len;
  assign offset = fold_outer ? plane * len + step : step;

  // shape of the held commands, laid out as the shape register of sq_array_seq
  typedef struct packed {
    logic n8;
    logic [2:0] ls_shift;
    logic [PLANE_W:0] planes;
    logic [LAYER_W-1:0] layers;
    logic [9:0] dl_plane_len;
    logic [FOLD_W-1:0] det_last_fold;
  } shape_t;

  function automatic logic shape_ok(input array_cmd_t cmd, input shape_t shape);
    logic [1:0] shift;
    shift = (shape.layers <= LAYER_W'(Q)) ? 2'd0 : (shape.layers <= LAYER_W'(2 * Q)) ? 2'd1 : 2'd2;
    return (shape.planes == 3'd1 || shape.planes == 3'd2 || shape.planes == 3'd4) &&
        shape.layers != '0 && (!shape.n8 || (shape.planes == 3'd1 && shape.layers <= 5'd8)) &&
        ((cmd.phase == PH_GRAM || cmd.phase == PH_FILTER || cmd.phase == PH_DETECT) ?
         shape.layers <= 5'd8 : (cmd.phase == PH_DL_GRAM || cmd.phase == PH_DL_FILTER ||
                                 cmd.phase == PH_PRECODE) && shape.layers <= 5'd16) &&
        (cmd.phase != PH_DETECT || 32'(shape.det_last_fold) < (1 << shift));
  endfunction

  formal_shape_held :
  assert property (@(posedge i_clk) !i_rst_n || ((!queued || shape_ok(
      u_array.u_seq.queued_r, u_array.u_seq.queued_shape_r
  )) && (!active || shape_ok(
      u_array.u_seq.active_r, u_array.u_seq.active_shape_r
  ))));

  // Slots that the active command waits at its own gate. Only a folded precoding command of one
  // layer waits, one cycle per fold, because its drain outlasts its one-slot window.
  logic [W-1:0] stalls_r;
  logic stall_case;
  logic [W-1:0] drain;
  logic [W-1:0] gap;
  logic [W-1:0] busy_max;

  logic [1:0][W-1:0] flt_busy;
  logic [1:0][W-1:0] stage_busy;

  for (genvar s = 0; s < 2; s++) begin : g_busy
    assign flt_busy[s]   = W'(u_array.u_seq.formal_flt_busy[s]);
    assign stage_busy[s] = W'(u_array.u_seq.formal_stage_busy[s]);
  end

  assign drain = W'(u_array.u_seq.slot_drain);
  assign gap = W'(u_array.u_seq.gap_r);
  assign stall_case = D < 16 && phase == PH_PRECODE && drain > copy + 1'b1;

  always_ff @(posedge i_clk) begin
    if (u_array.u_seq.emit && u_array.u_seq.slot_new) begin
      stalls_r <= '0;
    end else if (active && !u_array.u_seq.emit) begin
      stalls_r <= stalls_r + 1'b1;
    end
  end

  always_comb begin
    busy_max = gap;
    for (int s = 0; s < 2; s++) begin
      if (flt_busy[s] > busy_max) begin
        busy_max = flt_busy[s];
      end
      if (stage_busy[s] > busy_max) begin
        busy_max = stage_busy[s];
      end
    end
  end

  // an active command sits inside its shape, past its first slot, and its gates hold
  formal_active_position :
  assert property (@(posedge i_clk) !(i_rst_n && active) ||
                   (step < len && plane < planes && fold < folds && index != '0 &&
                    total + stalls_r <= W'(CMD_MAX) &&
                    (stall_case ? stalls_r + gap == fold && gap <= W'(1) && step == '0 :
                     stalls_r == '0 && (offset == '0 ? gap <= copy :
                                        gap == '0 || gap + offset <= copy + drain)) &&
                    (phase != PH_DETECT ||
                     (flt_busy[u_array.u_seq.active_r.group[0]] <= W'(u_array.u_seq.flt_window) &&
                      (u_array.u_seq.active_qnext_r == QUAD_W'(NO_NEXT_QUAD) ||
                       flt_busy[u_array.u_seq.active_r.group_next[0]] <=
                       W'(u_array.u_seq.flt_window))))));

  // the gate counters
  formal_gates_bounded :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (32'(flt_busy[0]) <= FLT_TAIL && 32'(flt_busy[1]) <= FLT_TAIL &&
                    32'(stage_busy[0]) <= STAGE_HOLD && 32'(stage_busy[1]) <= STAGE_HOLD &&
                    (active || 32'(gap) < DRAIN_MAX)));

  // the wait of a queued command, behind an active one or at its own gate
  formal_accept_rank :
  assert property (@(posedge i_clk) !(i_rst_n && queued) ||
                   (active ? wait_r + W'(2) <= index + stalls_r :
                    wait_r + busy_max + W'(2) <= W'(CMD_MAX + FLT_TAIL)));

  // cycles since the last command was taken and since the sequencer last issued
  localparam int unsigned T = 20;

  logic [T-1:0] quiet_r;
  logic [T-1:0] since_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_cmd_valid && cmd_ready)) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 1'b1;
    end
    if (!i_rst_n) begin
      since_op_r <= '1;
    end else if (u_array.u_seq.emit) begin
      since_op_r <= '0;
    end else if (since_op_r != '1) begin
      since_op_r <= since_op_r + 1'b1;
    end
  end

  formal_idle_in_bound :
  assert property (@(posedge i_clk) !i_rst_n || quiet_r < T'(IDLE_MAX) || idle);

  // the time since the last command taken is covered by the sequencer's work and its tail
  formal_idle_rank :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (queued ? quiet_r == T'(wait_r) :
                    active ? 32'(quiet_r) + 1 <= ACCEPT_MAX + 32'(index) + 32'(stalls_r) :
                    32'(quiet_r) <= ACCEPT_MAX - 1 + CMD_MAX + 32'(since_op_r)));

  // operations in the operand line and the drain are younger than the line tail
  arr_op_t [DRAIN_TAP-1:0] line;
  logic line_ok;
  logic [T-1:0] drain_age;

  assign line = u_array.op_taps;

  always_comb begin
    line_ok = u_array.op0.valid == (since_op_r == '0) &&
        (!u_array.op0.valid || (u_array.op0.beats != '0 && u_array.op0.beats <= BEAT_W'(16))) &&
        (!u_array.u_seq.emit ||
         (u_array.u_seq.op.beats != '0 && u_array.u_seq.op.beats <= BEAT_W'(16)));
    for (int tap = 0; tap < DRAIN_TAP; tap++) begin
      if (line[tap].valid && (since_op_r > T'(tap + 1) || line[tap].beats == '0 ||
                              line[tap].beats > BEAT_W'(16))) begin
        line_ok = 1'b0;
      end
    end
    drain_age = T'(DRAIN_TAP + 1) + T'(u_array.u_drain.beat_r);
  end

  formal_line_age :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (line_ok && 32'(u_array.line_cnt_r) <= DRAIN_TAP &&
                    (u_array.line_cnt_r == '0 || since_op_r == '0 ||
                     32'(u_array.line_cnt_r) + 32'(since_op_r) == DRAIN_TAP + 1) &&
                    (!u_array.u_seq.stage_v_r ||
                     (u_array.u_seq.stage_pair_r <= u_array.u_seq.stage_pairs &&
                      since_op_r < T'(u_array.u_seq.stage_pair_r)))));

  formal_drain_age :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_array.u_drain.active_r ||
                     (since_op_r <= drain_age && u_array.u_drain.job_r.beats != '0 &&
                      u_array.u_drain.job_r.beats <= BEAT_W'(16) &&
                      u_array.u_drain.beat_r < u_array.u_drain.job_r.beats)) &&
                    (!(u_array.u_drain.gram_v_r || u_array.u_drain.flt_sel_v_r ||
                       u_array.u_drain.o_det_valid || u_array.u_drain.o_pre_valid) ||
                     since_op_r <= T'(DRAIN_TAP + 1 + 16)) &&
                    (!(u_array.u_drain.o_gram_valid || u_array.u_drain.flt_v_r ||
                       u_array.u_drain.norm_v_r[0]) || since_op_r <= T'(DRAIN_TAP + 1 + 17)) &&
                    (!(u_array.u_drain.o_flt_wr_en || u_array.u_drain.norm_v_r[1]) ||
                     since_op_r <= T'(DRAIN_TAP + 1 + 18)) &&
                    (!u_array.u_drain.norm_v_r[2] || since_op_r <= T'(DRAIN_TAP + 1 + 19)) &&
                    (!u_array.u_drain.norm_v_r[3] || since_op_r <= T'(DRAIN_TAP + 1 + 20)) &&
                    (!u_array.u_drain.norm_v_r[4] || since_op_r <= T'(DRAIN_TAP + 1 + 21)) &&
                    (!u_array.u_drain.o_norm_valid || since_op_r <= T'(LINE_TAIL - 1))));

endmodule
