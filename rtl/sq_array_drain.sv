module sq_array_drain
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input arr_op_t i_op,
    input logic [3:0][D/2-1:0][D/2-1:0][CPLX_ACC_W-1:0] i_shadow,

    output logic o_shift_slot,
    input logic signed [MAX_LAYERS-1:0][SHIFT_W-1:0] i_shift,
    output logic o_coef_release,
    output logic o_coef_release_slot,

    output logic o_gram_valid,
    output gram_row_t o_gram,

    output logic o_flt_wr_en,
    output logic o_flt_wr_slot,
    output logic [FLT_WORD_W-1:0] o_flt_wr_word,
    output logic [SMP_DATA_W-1:0] o_flt_wr_data,

    output logic o_det_valid,
    output det_drain_t o_det,

    output logic o_norm_valid,
    output norm_beat_t o_norm,

    output logic o_pre_valid,
    output pre_drain_t o_pre,

    output logic o_busy
);

  localparam int unsigned Q = D / 2;
  localparam int unsigned Q_SHIFT = $clog2(Q);
  localparam int unsigned Q_MASK = Q - 1;
  localparam int unsigned PRE_W = ACC_W + 17;
  localparam int unsigned FOLD_ANT = 4 * Q;
  localparam bit COL_SPLIT = PLANE_ANT > FOLD_ANT;
  localparam int unsigned HOLD_LANES = COL_SPLIT ? FOLD_ANT : 1;
  localparam bit FOLDED_DL = D < 16;
  localparam int unsigned HALF_LANES = PLANE_ANT / 2;

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PRE_W-1:0] pre_t;

  logic start;
  logic active_r;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] beats;
  // verilator lint_off UNUSEDSIGNAL
  // the drain keeps the whole operand word of its pass, some fields only steer the cells
  arr_op_t job_r;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [MAX_LAYERS-1:0][SHIFT_W-1:0] shift_r;
  logic beat_last;

  // first column half of a folded downlink tile
  logic [Q-1:0][HALF_LANES-1:0][CPLX_ACC_W-1:0] half_r;
  logic half_full_r;
  logic uses_half;
  logic half_hidden;

  // shadow row and columns of the beat
  logic [3:0][Q-1:0][CPLX_ACC_W-1:0] shadow_row;
  logic [3:0][Q-1:0][CPLX_ACC_W-1:0] shadow_col;
  logic [3:0][Q-1:0][CPLX_ACC_W-1:0] shadow_col_odd;

  // gram stage
  logic gram_v_r;
  logic [EPOCH_W-1:0] gram_epoch_r;
  logic gram_retry_r;
  logic [GROUP_W-1:0] gram_group_r;
  logic [MAT_SLOT_W-1:0] gram_mat_slot_r;
  logic [MAT_IDX_W-1:0] gram_row_r;
  logic gram_last_r;
  logic [3:0][Q-1:0][CPLX_ACC_W-1:0] gram_sel_r;
  logic gram_upper_r;
  logic gram_tiled_r;
  logic gram_wide_r;
  logic gram_folded_r;
  logic [HALF_LANES-1:0][CPLX_ACC_W-1:0] gram_low_r;

  // filter stage
  logic flt_sel_v_r;
  logic flt_sel_write_r;
  logic flt_sel_col_r;
  logic [BEAT_W-1:0] flt_sel_row_r;
  logic flt_sel_slot_r;
  logic [FLT_WORD_W-1:0] flt_sel_word_r;
  acc_t flt_sel_re_r[PLANE_ANT];
  acc_t flt_sel_im_r[PLANE_ANT];
  logic signed [SHIFT_W-1:0] flt_sel_shift_r;
  logic flt_v_r;
  logic flt_write_r;
  logic flt_col_r;
  logic [BEAT_W-1:0] flt_row_r;
  logic flt_slot_r;
  logic [FLT_WORD_W-1:0] flt_word_r;
  pre_t flt_pre_re_r[PLANE_ANT];
  pre_t flt_pre_im_r[PLANE_ANT];
  logic [PLANE_ANT-1:0] flt_inc_r;
  logic [Q-1:0][HOLD_LANES-1:0][CPLX16_W-1:0] flt_hold_r;

  // norm stage, one word per beat
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [GROUP_W-1:0] group;
    logic [PLANE_W-1:0] plane;
    logic [MAT_IDX_W-1:0] layer;
    logic last;
    logic signed [SHIFT_W-1:0] coef_exp;
  } norm_tag_t;

  localparam int unsigned SQ_W = 2 * SAMPLE_W + 1;
  localparam int unsigned NORM_STAGES = 5;

  logic flt_sel_norm_r;
  norm_tag_t flt_sel_tag_r;
  logic [NORM_STAGES-1:0] norm_v_r;
  norm_tag_t norm_tag_r[NORM_STAGES];
  acc_t norm_re_r[PLANE_ANT];
  acc_t norm_im_r[PLANE_ANT];
  logic [NORM_EXP_W-1:0] norm_exp_r;
  logic [NORM_EXP_W-1:0] norm_exp_pre_r;
  logic [NORM_EXP_W-1:0] norm_exp_sat_r;
  logic [NORM_EXP_W-1:0] norm_exp_sq_r;
  logic [NORM_EXP_W-1:0] norm_exp_sum_r;
  pre_t norm_pre_re_r[PLANE_ANT];
  pre_t norm_pre_im_r[PLANE_ANT];
  logic norm_inc_r;
  logic signed [SAMPLE_W-1:0] norm_u_re_r[PLANE_ANT];
  logic signed [SAMPLE_W-1:0] norm_u_im_r[PLANE_ANT];
  logic [SQ_W-1:0] norm_sq_r[PLANE_ANT];
  logic [NORM_ENERGY_W-1:0] norm_part_r[4];

  assign start = i_op.valid && i_op.last;
  assign o_shift_slot = i_op.group[0];
  assign o_coef_release = start && (i_op.phase == PH_FILTER || i_op.phase == PH_DL_FILTER) &&
      i_op.cmd_last;
  assign o_coef_release_slot = i_op.group[0] && !i_op.wide;

  assign beats = job_r.beats;

  assign beat_last = beat_r == beats - 1;

  // a first column half drains into the hold and leaves nothing
  assign uses_half = FOLDED_DL && (job_r.phase == PH_DL_GRAM ||
      (job_r.phase == PH_DL_FILTER || job_r.phase == PH_PRECODE) && !job_r.n8);
  assign half_hidden = uses_half && !job_r.half;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      beat_r <= '0;
      job_r <= '0;
    end else begin
      if (start) begin
        active_r <= 1'b1;
        beat_r <= '0;
        job_r <= i_op;
      end else if (active_r) begin
        beat_r <= beat_r + 1;
        if (beat_last) begin
          active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      shift_r <= i_shift;
    end
  end

  function automatic logic [CPLX_ACC_W-1:0] cadd(input logic [CPLX_ACC_W-1:0] a,
                                                 input logic [CPLX_ACC_W-1:0] b);
    return {a[CPLX_ACC_W-1:ACC_W] + b[CPLX_ACC_W-1:ACC_W], a[ACC_W-1:0] + b[ACC_W-1:0]};
  endfunction

  function automatic logic [CPLX_ACC_W-1:0] quad_sum(input logic [3:0][CPLX_ACC_W-1:0] value);
    return cadd(cadd(value[0], value[1]), cadd(value[2], value[3]));
  endfunction

  // owner group and element of a pass element
  function automatic logic [GROUP_W+ELEM_W-1:0] slot_owner(input int slot, input int e);
    if (slot < int'(job_r.quad_next)) begin
      return {job_r.group, job_r.elem_first + ELEM_W'(e)};
    end
    return {job_r.group_next, ELEM_W'(e - int'(job_r.quad_next) * int'(Q))};
  endfunction

  // first rounding step: the shift, leaving the half bit in place
  // A negative shift is a left shift, so the value is placed 17 places up and every shift becomes
  // one arithmetic right shift by 0 to 63.
  function automatic pre_t round_pre(input acc_t value, input logic signed [SHIFT_W-1:0] shift);
    logic signed [PRE_W+16:0] wide;
    logic [5:0] amount;
    wide   = (PRE_W + 17)'(value) <<< 17;
    amount = 6'(shift + SHIFT_W'(16));
    if (shift < -SHIFT_W'(16)) begin
      amount = '0;
    end
    if (shift >= SHIFT_W'(48)) begin
      return '0;
    end
    return PRE_W'(wide >>> amount);
  endfunction

  // second rounding step: add the half, drop it and saturate
  function automatic logic [SAMPLE_W-1:0] round_sat(input pre_t pre, input logic inc);
    logic signed [PRE_W:0] sum;
    sum = ((PRE_W + 1)'(pre) + $signed((PRE_W + 1)'(inc))) >>> 1;
    if (sum > (PRE_W + 1)'(32767)) begin
      return 16'h7fff;
    end else if (sum < -(PRE_W + 1)'(32768)) begin
      return 16'h8000;
    end
    return sum[SAMPLE_W-1:0];
  endfunction

  // bits of the largest part of a word, the sign bit excluded
  function automatic logic [NORM_EXP_W-1:0] word_bits(input acc_t re[PLANE_ANT],
                                                      input acc_t im[PLANE_ANT]);
    logic [ACC_W-1:0] mag;
    logic [NORM_EXP_W-1:0] bits;
    mag = '0;
    for (int a = 0; a < int'(PLANE_ANT); a++) begin
      mag = mag | (re[a] ^ {ACC_W{re[a][ACC_W-1]}}) | (im[a] ^ {ACC_W{im[a][ACC_W-1]}});
    end
    bits = '0;
    for (int b = 0; b < int'(ACC_W); b++) begin
      if (mag[b]) begin
        bits = NORM_EXP_W'(b + 1);
      end
    end
    return bits;
  endfunction

  // shadow row and columns of the beat, shared by every path
  always_comb begin
    int row;
    int col;
    int col_odd;
    row = int'(beat_r) & int'(Q_MASK);
    col = (2 * int'(beat_r)) & int'(Q_MASK);
    col_odd = col + 1;
    if (job_r.phase == PH_PRECODE && !job_r.n8) begin
      col = int'(beat_r) & int'(Q_MASK);
    end else if (FOLDED_DL && job_r.phase == PH_PRECODE) begin
      col = 0;
      col_odd = 1;
    end
    for (int quad = 0; quad < 4; quad++) begin
      for (int i = 0; i < int'(Q); i++) begin
        shadow_row[quad][i] = i_shadow[quad][row][i];
        shadow_col[quad][i] = i_shadow[quad][i][col];
        shadow_col_odd[quad][i] = i_shadow[quad][i][col_odd];
      end
    end
  end

  // shadow read and first drain stage
  always_ff @(posedge i_clk) begin
    int row;
    int pair;
    int tile_row;
    row = int'(beat_r);
    tile_row = int'(job_r.row_base) + row;
    pair = int'(beat_r);
    if (!i_rst_n) begin
      gram_v_r <= 1'b0;
      flt_sel_v_r <= 1'b0;
      o_det_valid <= 1'b0;
      o_pre_valid <= 1'b0;
    end else begin
      gram_v_r <= active_r && (job_r.phase == PH_GRAM || job_r.phase == PH_DL_GRAM) && !half_hidden;
      flt_sel_v_r <= active_r && (job_r.phase == PH_FILTER || job_r.phase == PH_DL_FILTER) &&
          !half_hidden;
      o_det_valid <= active_r && job_r.phase == PH_DETECT;
      o_pre_valid <= active_r && job_r.phase == PH_PRECODE && !half_hidden;
    end

    // gram rows, the row of every quadrant
    // The quadrant sum waits for the next stage, so that no path runs from the shadows through
    // both the row select and a 48-bit addition.
    for (int quad = 0; quad < 4; quad++) begin
      for (int j = 0; j < int'(Q); j++) begin
        gram_sel_r[quad][j] <= shadow_row[quad][j];
      end
    end
    gram_upper_r  <= row >= int'(Q);
    gram_wide_r   <= D == 16 && job_r.phase == PH_DL_GRAM;
    gram_folded_r <= FOLDED_DL && job_r.phase == PH_DL_GRAM;
    if (row < int'(Q)) begin
      gram_low_r <= half_r[row];
    end
    gram_tiled_r <= Q < MAX_ROWS && job_r.tiled;
    gram_epoch_r <= job_r.epoch;
    gram_retry_r <= job_r.retry;
    gram_group_r <= job_r.group;
    gram_mat_slot_r <= job_r.mat_slot;
    gram_row_r <= MAT_IDX_W'(job_r.row_base) + MAT_IDX_W'(beat_r);
    gram_last_r <= beat_last && job_r.fold_last;

    // filter row k, antenna a of the plane, from the column fold that holds it
    for (int a = 0; a < int'(PLANE_ANT); a++) begin
      int   q;
      int   c;
      int   local_ant;
      acc_t re;
      acc_t im;
      local_ant = a - int'(job_r.col_fold) * int'(FOLD_ANT);
      q = local_ant >> Q_SHIFT;
      c = local_ant & int'(Q_MASK);
      re = '0;
      im = '0;
      if (D == 16 && job_r.phase == PH_DL_FILTER) begin
        q = 2 * (row >> Q_SHIFT) + (a >> Q_SHIFT);
        if ((!job_r.n8 || a < PLANE_ANT / 2) && row < int'(MAX_LAYERS)) begin
          re = shadow_row[q][a&int'(Q_MASK)][ACC_W-1:0];
          im = shadow_row[q][a&int'(Q_MASK)][CPLX_ACC_W-1:ACC_W];
        end
      end else if (FOLDED_DL && job_r.phase == PH_DL_FILTER) begin
        // held half in lanes 0 to 7
        local_ant = job_r.n8 ? a : a - int'(HALF_LANES);
        q = local_ant >> Q_SHIFT;
        c = local_ant & int'(Q_MASK);
        if (row < int'(Q)) begin
          if (!job_r.n8 && a < int'(HALF_LANES)) begin
            re = half_r[row][a][ACC_W-1:0];
            im = half_r[row][a][CPLX_ACC_W-1:ACC_W];
          end else if (local_ant >= 0 && local_ant < int'(HALF_LANES)) begin
            re = shadow_row[q][c][ACC_W-1:0];
            im = shadow_row[q][c][CPLX_ACC_W-1:ACC_W];
          end
        end
      end else if (local_ant >= 0 && local_ant < int'(FOLD_ANT) &&
          (!job_r.n8 || a < PLANE_ANT / 2) && row < int'(Q)) begin
        re = shadow_row[q][c][ACC_W-1:0];
        im = shadow_row[q][c][CPLX_ACC_W-1:ACC_W];
      end
      flt_sel_re_r[a] <= re;
      flt_sel_im_r[a] <= im;
    end
    if (int'(job_r.row_base) + row < int'(MAX_LAYERS)) begin
      flt_sel_shift_r <= shift_r[int'(job_r.row_base)+row];
    end
    flt_sel_norm_r <= job_r.phase == PH_DL_FILTER && !job_r.flt_write;
    flt_sel_tag_r <= '{
        epoch: job_r.epoch,
        group: job_r.group,
        plane: job_r.dl_plane,
        layer: MAT_IDX_W'(job_r.row_base) + MAT_IDX_W'(beat_r),
        last: beat_last && job_r.cmd_last,
        coef_exp: (tile_row < int'(MAX_LAYERS)) ? shift_r[tile_row] : '0
    };
    flt_sel_write_r <= job_r.flt_write;
    flt_sel_col_r <= job_r.col_fold;
    flt_sel_row_r <= beat_r;
    flt_sel_slot_r <= job_r.group[0];
    flt_sel_word_r <= job_r.flt_base + FLT_WORD_W'(beat_r);

    // detection, two elements of one quadrant slot and every layer tile of them
    begin
      int tiles;
      int group_slot;
      int slot;
      int quad;
      int c;
      int e;
      tiles = 1 << job_r.tile_shift;
      group_slot = (2 * pair) >> Q_SHIFT;
      c = (2 * pair) & int'(Q_MASK);
      slot = (int'(job_r.fold) << (2 - int'(job_r.tile_shift))) + group_slot;
      e = slot * int'(Q) + c;
      o_det.values <= '0;
      if (pair < int'(D) && slot < 4) begin
        for (int t = 0; t < 4; t++) begin
          quad = (group_slot << job_r.tile_shift) + t;
          for (int k = 0; k < int'(Q); k++) begin
            if (t < tiles && quad < 4 && t * int'(Q) + k < int'(MAX_UL_LAYERS)) begin
              o_det.values[t*Q+k] <= shadow_col[quad][k];
              o_det.values[MAX_UL_LAYERS+t*Q+k] <= shadow_col_odd[quad][k];
            end
          end
        end
        o_det.elem_valid <= {job_r.elem_valid[e+1], job_r.elem_valid[e]};
        {o_det.group, o_det.elem} <= slot_owner(slot, e);
      end
      o_det.epoch <= job_r.epoch;
      o_det.pass_last <= beat_last && job_r.fold_last;
    end

    // precoding, the antennas of one element, or two elements at N = 8
    begin
      int e;
      int slot;
      o_pre.values <= '0;
      e = job_r.n8 ? 2 * pair : pair;
      slot = e >> Q_SHIFT;
      if (D == 16 && pair < int'(PRE_SLOTS)) begin
        for (int a = 0; a < int'(PLANE_ANT); a++) begin
          if (job_r.n8) begin
            if (a < int'(Q)) begin
              o_pre.values[a] <= shadow_col[slot][a];
            end else begin
              o_pre.values[a] <= shadow_col_odd[(e+1)>>Q_SHIFT][a-int'(Q)];
            end
          end else begin
            o_pre.values[a] <= shadow_col[2*(a>>Q_SHIFT)+slot][a&int'(Q_MASK)];
          end
        end
        o_pre.elem_valid <= {job_r.n8 && job_r.elem_valid[(e+1)&31], job_r.elem_valid[e&31]};
      end
      {o_pre.group, o_pre.elem} <= slot_owner(slot, e);
      o_pre.epoch <= job_r.epoch;
      o_pre.plane <= job_r.dl_plane;
      o_pre.pass_last <= beat_last;
      if (FOLDED_DL) begin
        // elements of the fold's slot
        slot = job_r.n8 ? int'(job_r.fold) : int'(job_r.fold) >> 1;
        e = slot * int'(Q) + (job_r.n8 ? 0 : pair);
        for (int a = 0; a < int'(PLANE_ANT); a++) begin
          int local_ant;
          int col;
          local_ant = a & int'(HALF_LANES - 1);
          col = job_r.n8 ? a / int'(HALF_LANES) : pair;
          if (!job_r.n8 && a < int'(HALF_LANES)) begin
            o_pre.values[a] <= (pair < int'(Q)) ? half_r[pair&int'(Q_MASK)][a] : '0;
          end else if (col < int'(Q) && job_r.n8 && a >= int'(HALF_LANES)) begin
            o_pre.values[a] <= shadow_col_odd[local_ant>>Q_SHIFT][local_ant&int'(Q_MASK)];
          end else if (col < int'(Q)) begin
            o_pre.values[a] <= shadow_col[local_ant>>Q_SHIFT][local_ant&int'(Q_MASK)];
          end
        end
        o_pre.elem_valid <= {job_r.n8 && job_r.elem_valid[(e+1)&31], job_r.elem_valid[e&31]};
        {o_pre.group, o_pre.elem} <= slot_owner(slot, e);
        o_pre.pass_last <= beat_last && job_r.fold_last;
      end
    end
  end

  // column half hold
  always_ff @(posedge i_clk) begin
    int row;
    row = int'(beat_r) & int'(Q_MASK);
    if (!i_rst_n) begin
      half_full_r <= 1'b0;
    end else if (active_r && uses_half && beat_last) begin
      half_full_r <= !job_r.half;
    end
    if (active_r && half_hidden) begin
      for (int a = 0; a < int'(HALF_LANES); a++) begin
        if (job_r.phase == PH_PRECODE) begin
          half_r[row][a] <= shadow_col[a>>Q_SHIFT][a&int'(Q_MASK)];
        end else begin
          half_r[row][a] <= shadow_row[a>>Q_SHIFT][a&int'(Q_MASK)];
        end
      end
    end
  end

  // filter shift, the rounding bit kept
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flt_v_r <= 1'b0;
    end else begin
      flt_v_r <= flt_sel_v_r;
    end
    for (int a = 0; a < int'(PLANE_ANT); a++) begin
      flt_pre_re_r[a] <= round_pre(flt_sel_re_r[a], flt_sel_shift_r);
      flt_pre_im_r[a] <= round_pre(flt_sel_im_r[a], flt_sel_shift_r);
      flt_inc_r[a] <= flt_sel_shift_r > 0 && flt_sel_shift_r < SHIFT_W'(48);
    end
    flt_write_r <= flt_sel_write_r;
    flt_col_r   <= flt_sel_col_r;
    flt_row_r   <= flt_sel_row_r;
    flt_slot_r  <= flt_sel_slot_r;
    flt_word_r  <= flt_sel_word_r;
  end

  // gram sum and filter rounding
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gram_valid <= 1'b0;
      o_flt_wr_en  <= 1'b0;
    end else begin
      o_gram_valid <= gram_v_r;
      o_flt_wr_en  <= flt_v_r && flt_write_r;
    end
    o_gram.epoch <= gram_epoch_r;
    o_gram.retry <= gram_retry_r;
    o_gram.group <= gram_group_r;
    o_gram.mat_slot <= gram_mat_slot_r;
    o_gram.row <= gram_row_r;
    o_gram.last <= gram_last_r;
    o_gram.values <= '0;
    for (int j = 0; j < int'(Q); j++) begin
      if (!gram_tiled_r && !gram_wide_r) begin
        o_gram.values[j] <=
            quad_sum({gram_sel_r[3][j], gram_sel_r[2][j], gram_sel_r[1][j], gram_sel_r[0][j]});
      end
    end
    if (gram_wide_r) begin
      // rows 8 to 15 from quadrants 2 and 3
      for (int j = 0; j < int'(Q); j++) begin
        o_gram.values[j] <= gram_sel_r[{gram_upper_r, 1'b0}][j];
        o_gram.values[int'(Q)+j] <= gram_sel_r[{gram_upper_r, 1'b1}][j];
      end
    end else if (gram_folded_r) begin
      // layers 0 to 7 from the held first half, 8 to 15 from the quadrants of this fold
      for (int j = 0; j < int'(HALF_LANES); j++) begin
        o_gram.values[j] <= gram_low_r[j];
      end
      for (int quad = 0; quad < 4; quad++) begin
        for (int j = 0; j < int'(Q); j++) begin
          if (HALF_LANES + quad * int'(Q) + j < int'(MAX_LAYERS)) begin
            o_gram.values[HALF_LANES+quad*int'(Q)+j] <= gram_sel_r[quad][j];
          end
        end
      end
    end else if (gram_tiled_r) begin
      for (int quad = 0; quad < 4; quad++) begin
        for (int j = 0; j < int'(Q); j++) begin
          if (quad * int'(Q) + j < int'(MAX_LAYERS)) begin
            o_gram.values[quad*int'(Q)+j] <= gram_sel_r[quad][j];
          end
        end
      end
    end
    o_flt_wr_slot <= flt_slot_r;
    o_flt_wr_word <= flt_word_r;
    for (int a = 0; a < int'(PLANE_ANT); a++) begin
      o_flt_wr_data[a*CPLX16_W+:CPLX16_W] <= {
        round_sat(flt_pre_im_r[a], flt_inc_r[a]), round_sat(flt_pre_re_r[a], flt_inc_r[a])
      };
      if (COL_SPLIT && flt_col_r && a < int'(HOLD_LANES) && int'(flt_row_r) < int'(Q)) begin
        o_flt_wr_data[a*CPLX16_W+:CPLX16_W] <= flt_hold_r[flt_row_r][a];
      end
    end
  end

  // norm words: exponent, rounding, squares and their sum
  always_ff @(posedge i_clk) begin
    logic [NORM_EXP_W-1:0] bits;
    logic [NORM_ENERGY_W-1:0] sum;
    if (!i_rst_n) begin
      norm_v_r <= '0;
      o_norm_valid <= 1'b0;
    end else begin
      norm_v_r <= {norm_v_r[NORM_STAGES-2:0], flt_sel_v_r && flt_sel_norm_r};
      o_norm_valid <= norm_v_r[NORM_STAGES-1];
    end
    norm_tag_r[0] <= flt_sel_tag_r;
    for (int i = 1; i < int'(NORM_STAGES); i++) begin
      norm_tag_r[i] <= norm_tag_r[i-1];
    end

    bits = word_bits(flt_sel_re_r, flt_sel_im_r);
    norm_exp_r <= (bits > NORM_EXP_W'(NORM_KEEP_BITS)) ? bits - NORM_EXP_W'(NORM_KEEP_BITS) : '0;
    norm_re_r  <= flt_sel_re_r;
    norm_im_r  <= flt_sel_im_r;

    for (int a = 0; a < int'(PLANE_ANT); a++) begin
      norm_pre_re_r[a] <= round_pre(norm_re_r[a], SHIFT_W'(norm_exp_r));
      norm_pre_im_r[a] <= round_pre(norm_im_r[a], SHIFT_W'(norm_exp_r));
    end
    norm_inc_r <= norm_exp_r != '0;
    norm_exp_pre_r <= norm_exp_r;

    for (int a = 0; a < int'(PLANE_ANT); a++) begin
      norm_u_re_r[a] <= round_sat(norm_pre_re_r[a], norm_inc_r);
      norm_u_im_r[a] <= round_sat(norm_pre_im_r[a], norm_inc_r);
    end
    norm_exp_sat_r <= norm_exp_pre_r;

    for (int a = 0; a < int'(PLANE_ANT); a++) begin
      norm_sq_r[a] <= SQ_W'(norm_u_re_r[a] * norm_u_re_r[a]) +
          SQ_W'(norm_u_im_r[a] * norm_u_im_r[a]);
    end
    norm_exp_sq_r <= norm_exp_sat_r;

    for (int i = 0; i < 4; i++) begin
      sum = '0;
      for (int a = 4 * i; a < 4 * i + 4; a++) begin
        sum = sum + NORM_ENERGY_W'(norm_sq_r[a]);
      end
      norm_part_r[i] <= sum;
    end
    norm_exp_sum_r <= norm_exp_sq_r;

    o_norm.epoch <= norm_tag_r[NORM_STAGES-1].epoch;
    o_norm.group <= norm_tag_r[NORM_STAGES-1].group;
    o_norm.plane <= norm_tag_r[NORM_STAGES-1].plane;
    o_norm.layer <= norm_tag_r[NORM_STAGES-1].layer;
    o_norm.last <= norm_tag_r[NORM_STAGES-1].last;
    o_norm.coef_exp <= norm_tag_r[NORM_STAGES-1].coef_exp;
    o_norm.exp <= norm_exp_sum_r;
    o_norm.energy <= norm_part_r[0] + norm_part_r[1] + norm_part_r[2] + norm_part_r[3];
  end

  // The first column fold of a row tile is held here and written with the second, because the
  // filter store has no write mask.
  always_ff @(posedge i_clk) begin
    if (COL_SPLIT && flt_v_r && !flt_col_r && int'(flt_row_r) < int'(Q)) begin
      for (int a = 0; a < int'(HOLD_LANES); a++) begin
        flt_hold_r[flt_row_r][a] <= {
          round_sat(flt_pre_im_r[a], flt_inc_r[a]), round_sat(flt_pre_re_r[a], flt_inc_r[a])
        };
      end
    end
  end

  assign o_busy = active_r || gram_v_r || o_gram_valid || flt_sel_v_r || flt_v_r || o_flt_wr_en ||
      o_det_valid || o_pre_valid || (|norm_v_r) || o_norm_valid;

`ifndef SYNTHESIS
  shadow_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !active_r || beat_last)
  else $error("shadow copied before the previous drain ended");

  half_hold_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r && uses_half && beat_r == '0 |-> half_full_r == job_r.half)
  else $error("column halves of a folded downlink tile drained out of pairs");
`endif

endmodule
