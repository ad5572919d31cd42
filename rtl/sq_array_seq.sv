module sq_array_seq
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // only the shape fields of the job are used
    input job_t i_job,
    // verilator lint_on UNUSEDSIGNAL

    input logic i_cmd_valid,
    input array_cmd_t i_cmd,
    input array_dl_cmd_t i_dl_cmd,
    output logic o_cmd_ready,

    output arr_det_rd_t o_det_rd,
    output arr_ch_rd_t o_ch_rd,
    output arr_op_t o_op,
    output phase_e o_owner,
    output logic o_busy
);

  localparam int unsigned Q = D / 2;
  localparam int unsigned Q_SHIFT = $clog2(Q);
  localparam int unsigned ELEMS = 2 * D;
  localparam int unsigned PAIRS = D;
  localparam int unsigned CNT_W = SLOT_CNT_W + 1;
  // row k of the last filter plane is presented at tap FLT_TAIL - 2 + k of the last slot
  localparam int unsigned FLT_TAIL = OP_TAP + CELL_STAGES + FLT_DRAIN_LAT + 2;
  localparam bit COL_SPLIT = PLANE_ANT > 4 * Q;
  // below the product size every downlink pass is folded
  localparam bit FOLDED_DL = D < 16;
  localparam int unsigned PRE_FOLDS = FOLDED_DL ? 4 : 1;
  localparam int unsigned PLANE_LEN_W = 10;
  localparam int unsigned PRE_WIN_W = 12;
  // a staging bank is read at the operand tap until this many cycles after the last issue slot
  localparam int unsigned STAGE_HOLD = OP_TAP - HBUF_RD_LAT;
  // one cycle more than the filter write of a word needs to pass its precoding read
  localparam int unsigned PRE_FLT_WINDOW = OP_TAP - HBUF_RD_LAT + 1;

  if (FLT_TAIL != ARRAY_FLT_TAIL) begin : g_tail_check
    $error("ARRAY_FLT_TAIL of sq_pkg does not match the array pipeline");
  end

  typedef struct packed {
    logic [FOLD_W-1:0] fold;
    logic [PLANE_W:0] plane;
    logic [SLOT_CNT_W-1:0] step;
  } pos_t;

  // job shape of a command, taken from the job when the command is accepted
  typedef struct packed {
    logic n8;
    logic [2:0] ls_shift;
    logic [PLANE_W:0] planes;
    logic [LAYER_W-1:0] layers;
    logic [PLANE_LEN_W-1:0] dl_plane_len;
    logic [FOLD_W-1:0] det_last_fold;
  } cmd_shape_t;

  // The last detection fold is the last one that holds an element, so a short pass does not run
  // empty folds. Element slot q is in fold q >> (2 - tile_shift).
  // verilator lint_off UNUSEDSIGNAL
  // only the shape fields of the job and the element counts of the command are used
  function automatic cmd_shape_t shape_of(input job_t job, input array_cmd_t cmd);
    // verilator lint_on UNUSEDSIGNAL
    cmd_shape_t shape;
    logic [FOLD_W-1:0] tiles;
    logic [1:0] shift;
    logic [ELEM_W-1:0] quads;
    shape.n8 = job.antennas == ANT_W'(8);
    shape.ls_shift = (job.layers_pad > (LAYER_W + 1)'(8)) ? 3'd4 :
        (job.layers_pad > (LAYER_W + 1)'(4)) ? 3'd3 : 3'd2;
    shape.planes = job.planes;
    shape.layers = job.layers;
    tiles = FOLD_W'((job.layers + LAYER_W'(Q - 1)) >> Q_SHIFT) << (COL_SPLIT && !shape.n8);
    shape.dl_plane_len = PLANE_LEN_W'(tiles) * PLANE_LEN_W'(job.layers);
    shift = (job.layers <= LAYER_W'(Q)) ? 2'd0 : (job.layers <= LAYER_W'(2 * Q)) ? 2'd1 : 2'd2;
    quads = ((cmd.elem_count + ELEM_W'(Q - 1)) >> Q_SHIFT) +
        ((cmd.elem_count_next + ELEM_W'(Q - 1)) >> Q_SHIFT);
    shape.det_last_fold = FOLD_W'((quads - ELEM_W'(1)) >> (2'd2 - shift));
    return shape;
  endfunction

  // job shape
  cmd_shape_t slot_shape;
  logic n8;
  logic wide;
  logic [2:0] ls_shift;
  logic [PLANE_W:0] planes;
  logic [LAYER_W-1:0] layers;
  logic [LAYER_W-1:0] plane_ants;
  logic tiled;
  logic col_split;
  logic [1:0] tile_shift;
  logic [FOLD_W-1:0] row_tiles;
  logic [FOLD_W-1:0] gram_folds;
  logic [FOLD_W-1:0] flt_folds;
  logic [FOLD_W-1:0] det_folds;
  logic [LAYER_W-1:0] gram_plane_len;
  logic [LAYER_W-1:0] gram_words;
  logic [LAYER_W-1:0] gram_red;
  logic [LAYER_W-1:0] gram_late;
  logic [CNT_W-1:0] gram_len;
  logic [CNT_W-1:0] det_copy;
  logic [CNT_W-1:0] flt_plane_len;
  logic [CNT_W-1:0] flt_window;
  logic [FOLD_W-1:0] dl_gram_folds;
  logic [PLANE_LEN_W-1:0] pre_plane_len;

  // rows of one row tile of Q layers
  function automatic logic [BEAT_W-1:0] tile_rows(input logic [FOLD_W-1:0] tile);
    int rest;
    rest = int'(layers) - (int'(tile) << Q_SHIFT);
    return BEAT_W'((rest > int'(Q)) ? int'(Q) : rest);
  endfunction

  // Above D / 2 layers the quadrants split the output into row and column tiles of D / 2 and the
  // pass runs once per row tile (a fold), instead of splitting the reduction four ways.
  assign n8 = slot_shape.n8;
  assign wide = slot_shape.layers > LAYER_W'(MAX_ROWS);
  assign ls_shift = slot_shape.ls_shift;
  assign planes = slot_shape.planes;
  assign layers = slot_shape.layers;
  assign plane_ants = n8 ? LAYER_W'(PLANE_ANT / 2) : LAYER_W'(PLANE_ANT);
  assign tiled = layers > LAYER_W'(Q);
  assign col_split = COL_SPLIT && !n8;
  assign tile_shift = (layers <= LAYER_W'(Q)) ? 2'd0 : (layers <= LAYER_W'(2 * Q)) ? 2'd1 : 2'd2;
  assign row_tiles = FOLD_W'((layers + LAYER_W'(Q - 1)) >> Q_SHIFT);
  assign gram_folds = tiled ? row_tiles : FOLD_W'(1);
  assign flt_folds = row_tiles << col_split;
  assign det_folds = FOLD_W'(1) << tile_shift;
  assign gram_words = n8 ? (layers + LAYER_W'(1)) >> 1 : layers;
  assign gram_red = tiled ? plane_ants : n8 ? LAYER_W'(2) : LAYER_W'(4);
  assign gram_late = (gram_words > LAYER_W'(GRAM_LEAD)) ? gram_words - LAYER_W'(GRAM_LEAD) : '0;

  // a plane window reads L words and reduces in its last slots, after the last word has landed
  always_comb begin
    gram_plane_len = (layers > LAYER_W'(4)) ? layers : LAYER_W'(4);
    if (gram_red + gram_late > gram_plane_len) begin
      gram_plane_len = gram_red + gram_late;
    end
  end

  assign gram_len = CNT_W'(gram_plane_len) * CNT_W'(planes);
  assign det_copy = CNT_W'(DET_PLANE_SLOTS) * (CNT_W'(planes) - 1) + (n8 ? CNT_W'(7) : CNT_W'(15));
  assign flt_plane_len = CNT_W'(flt_folds) * CNT_W'(layers);
  assign flt_window = (CNT_W'(planes) - 1) * ((flt_plane_len < CNT_W'(DET_PLANE_SLOTS)) ?
      flt_plane_len : CNT_W'(DET_PLANE_SLOTS));
  assign dl_gram_folds = row_tiles << 1;

  // plane length of a folded write pass, from the shape register because of the multiply
  assign pre_plane_len = FOLDED_DL ? slot_shape.dl_plane_len : PLANE_LEN_W'(layers);

  // pending and active commands
  logic queued_v_r;
  array_cmd_t queued_r;
  array_dl_cmd_t queued_dl_r;
  cmd_shape_t queued_shape_r;
  logic active_v_r;
  array_cmd_t active_r;
  array_dl_cmd_t active_dl_r;
  cmd_shape_t active_shape_r;
  pos_t active_pos_r;
  logic [MAX_PASS_ELEMS-1:0] active_valid_r;
  logic [QUAD_W-1:0] active_qnext_r;
  logic [CNT_W-1:0] gap_r;
  logic gram_bank_r;
  logic det_bank_r;
  logic [CNT_W-1:0] flt_busy_r[FLT_SLOTS];
  logic [CNT_W-1:0] stage_busy_r[2];

  // candidate slot of this cycle
  logic slot_v;
  logic slot_new;
  array_cmd_t slot_cmd;
  array_dl_cmd_t slot_dl;
  phase_e slot_phase;
  logic [PRE_WIN_W-1:0] pre_window;
  logic [1:0] planes_after;
  pos_t pos;
  logic [MAX_PASS_ELEMS-1:0] slot_valid;
  logic [QUAD_W-1:0] slot_qnext;
  logic [QUAD_W-1:0] queued_qnext;
  logic at_start;
  logic [CNT_W-1:0] slot_copy;
  logic [CNT_W-1:0] slot_drain;
  logic gate_ok;
  logic emit;
  logic pass_end;
  logic cmd_end;
  pos_t pos_nxt;

  arr_det_rd_t det_rd;
  arr_ch_rd_t ch_rd;
  arr_op_t op;

  // element mask and quadrant split of a detection pass
  function automatic logic [QUAD_W-1:0] first_next_quad(input logic [ELEM_W-1:0] count,
                                                        input logic [ELEM_W-1:0] count_next);
    int quads;
    quads = (int'(count) + int'(Q) - 1) >> Q_SHIFT;
    if (count_next == '0 || quads >= 4) begin
      return QUAD_W'(NO_NEXT_QUAD);
    end
    return QUAD_W'(quads);
  endfunction

  function automatic logic [MAX_PASS_ELEMS-1:0] elem_mask(input logic [ELEM_W-1:0] count,
                                                          input logic [ELEM_W-1:0] count_next,
                                                          input logic [QUAD_W-1:0] qnext);
    logic [MAX_PASS_ELEMS-1:0] mask;
    mask = '0;
    for (int e = 0; e < int'(ELEMS); e++) begin
      if ((e >> Q_SHIFT) < int'(qnext)) begin
        mask[e] = e < int'(count);
      end else begin
        mask[e] = e - int'(qnext) * int'(Q) < int'(count_next);
      end
    end
    return mask;
  endfunction

  function automatic logic [SMP_ADDR_W-1:0] ring(input logic [SMP_ADDR_W:0] addr);
    return (addr >= (SMP_ADDR_W + 1)'(SMP_WORDS)) ? SMP_ADDR_W'(addr - (SMP_ADDR_W + 1)'(SMP_WORDS))
                                                 : SMP_ADDR_W'(addr);
  endfunction

  // candidate selection
  always_comb begin
    slot_new = !active_v_r && queued_v_r;
    slot_v = active_v_r || queued_v_r;
    slot_cmd = active_v_r ? active_r : queued_r;
    slot_dl = active_v_r ? active_dl_r : queued_dl_r;
    slot_shape = active_v_r ? active_shape_r : queued_shape_r;
    // below nine layers the downlink gram is the uplink pass
    slot_phase = (slot_cmd.phase == PH_DL_GRAM && !wide) ? PH_GRAM : slot_cmd.phase;
    pos = active_v_r ? active_pos_r : '0;
    queued_qnext = first_next_quad(queued_r.elem_count, queued_r.elem_count_next);
    slot_qnext = active_v_r ? active_qnext_r : queued_qnext;
    slot_valid = active_v_r ? active_valid_r :
        elem_mask(queued_r.elem_count, queued_r.elem_count_next, queued_qnext);
  end

  // start gates of every pass and filter plane
  // A pass must not copy into the shadows before the previous drain has read them. A detection
  // pass reads its filters one plane ahead of its operands, so it also waits until row 0 of the
  // last plane of each filter it reads is at most one window of (P - 1) planes from being written.
  // Every later word then comes as much later as the pass reads it.
  always_comb begin
    at_start   = 1'b0;
    slot_copy  = '0;
    slot_drain = '0;
    unique case (slot_phase)
      PH_GRAM: begin
        at_start   = pos.plane == '0 && pos.step == '0;
        slot_copy  = gram_len - 1;
        slot_drain = CNT_W'(tile_rows(pos.fold));
      end
      PH_FILTER: begin
        at_start   = pos.step == '0;
        slot_copy  = CNT_W'(layers) - 1;
        slot_drain = CNT_W'(tile_rows(pos.fold >> col_split));
      end
      PH_DETECT: begin
        at_start   = pos.plane == '0 && pos.step == '0;
        slot_copy  = det_copy;
        slot_drain = CNT_W'(D >> tile_shift);
      end
      PH_DL_GRAM: begin
        at_start   = pos.plane == '0 && pos.step == '0;
        slot_copy  = CNT_W'(PLANE_ANT) * CNT_W'(planes) - 1;
        slot_drain = FOLDED_DL ? CNT_W'(tile_rows(pos.fold >> 1)) : CNT_W'(layers);
      end
      PH_DL_FILTER: begin
        at_start   = pos.step == '0;
        slot_copy  = CNT_W'(layers) - 1;
        slot_drain = FOLDED_DL ? CNT_W'(tile_rows(pos.fold >> col_split)) : CNT_W'(layers);
      end
      PH_PRECODE: begin
        at_start   = pos.step == '0;
        slot_copy  = CNT_W'(layers) - 1;
        slot_drain = !FOLDED_DL ? CNT_W'(PRE_SLOTS) : col_split ? CNT_W'(Q) : CNT_W'(1);
      end
      default: begin
      end
    endcase
    gate_ok = !at_start || slot_copy >= gap_r;
    // Precoding reads the filter store two cycles before its operand tap. A plane that the write
    // pass wrote last must wait until the write of each word has passed that read.
    planes_after = 2'(planes - (PLANE_W + 1)'(1) - (PLANE_W + 1)'(slot_dl.plane));
    pre_window = PRE_WIN_W'(PRE_FLT_WINDOW) +
        (planes_after[0] ? PRE_WIN_W'(pre_plane_len) : '0) +
        (planes_after[1] ? PRE_WIN_W'(pre_plane_len) << 1 : '0);
    if (at_start && slot_phase == PH_PRECODE && pos.fold == '0) begin
      if (slot_qnext != '0 && PRE_WIN_W'(flt_busy_r[slot_cmd.group[0]]) > pre_window) begin
        gate_ok = 1'b0;
      end
      if (slot_qnext != QUAD_W'(NO_NEXT_QUAD) &&
          PRE_WIN_W'(flt_busy_r[slot_cmd.group_next[0]]) > pre_window) begin
        gate_ok = 1'b0;
      end
      // The staging of this command overwrites the bank that the precoding command two before
      // still reads at the operand tap. At D = 16 the drain gate alone keeps them apart.
      if (FOLDED_DL && stage_busy_r[det_bank_r] != '0) begin
        gate_ok = 1'b0;
      end
    end
    if (at_start && slot_cmd.phase == PH_DETECT) begin
      if (flt_busy_r[slot_cmd.group[0]] > flt_window) begin
        gate_ok = 1'b0;
      end
      if (slot_qnext != QUAD_W'(NO_NEXT_QUAD) &&
          flt_busy_r[slot_cmd.group_next[0]] > flt_window) begin
        gate_ok = 1'b0;
      end
    end
    emit = slot_v && gate_ok;
  end

  // slot contents
  always_comb begin
    logic [PLANE_W:0] last_plane;
    logic plane_end;
    logic last_fold;
    logic bank_flip;
    logic [FOLD_W-1:0] flt_tile;
    logic [SLOT_CNT_W-1:0] red_first;
    int pair;
    int elem;
    int rel;
    logic [SMP_ADDR_W:0] addr;
    last_plane = planes - 1;
    last_fold = 1'b0;
    flt_tile = '0;
    // plane windows alternate between the two staging banks, also across folds of one plane
    bank_flip = pos.plane[0] ^ (pos.fold[0] && planes == (PLANE_W + 1)'(1));
    red_first = '0;
    pair = 0;
    elem = 0;
    rel = 0;
    addr = '0;
    det_rd = '0;
    ch_rd = '0;
    op = '0;
    plane_end = 1'b0;
    cmd_end = 1'b0;
    pass_end = 1'b0;

    op.phase = slot_phase;
    op.cmd_phase = slot_cmd.phase;
    op.wide = wide;
    op.dl_plane = slot_dl.plane;
    op.epoch = slot_cmd.epoch;
    op.retry = slot_cmd.retry;
    op.group = slot_cmd.group;
    op.group_next = slot_cmd.group_next;
    op.mat_slot = slot_cmd.mat_slot;
    op.elem_first = slot_cmd.elem_first;
    op.elem_count = slot_cmd.elem_count + slot_cmd.elem_count_next;
    op.quad_next = slot_qnext;
    op.elem_valid = slot_valid;
    op.n8 = n8;
    op.layers = layers;
    op.index = INDEX_W'(pos.step);
    op.flt_base = FLT_WORD_W'(pos.plane * layers);
    op.fold = pos.fold;
    op.tiled = tiled;
    op.tile_shift = tile_shift;

    unique case (slot_phase)
      PH_GRAM: begin
        red_first = SLOT_CNT_W'(gram_plane_len - gram_red);
        plane_end = pos.step == SLOT_CNT_W'(gram_plane_len - 1);
        last_fold = pos.fold == gram_folds - 1;
        pass_end = plane_end && pos.plane == last_plane;
        cmd_end = pass_end && last_fold;
        ch_rd.en = pos.step < SLOT_CNT_W'(gram_words);
        ch_rd.gram = 1'b1;
        ch_rd.slot = slot_cmd.ch_slot;
        ch_rd.word = n8 ? CH_WORD_W'(pos.step) : CH_WORD_W'(pos.plane * layers + pos.step);
        ch_rd.bank = gram_bank_r ^ bank_flip;
        ch_rd.index = INDEX_W'(pos.step);
        ch_rd.n8 = n8;
        op.acc = pos.step >= red_first;
        op.index = INDEX_W'(pos.step - red_first);
        op.first = pos.plane == '0 && pos.step == red_first;
        op.last = pass_end;
        op.bank = gram_bank_r ^ bank_flip;
        op.row_base = LAYER_W'(pos.fold) << Q_SHIFT;
        op.beats = tiled ? tile_rows(pos.fold) : BEAT_W'(layers);
      end
      PH_FILTER: begin
        flt_tile = pos.fold >> col_split;
        plane_end = pos.step == SLOT_CNT_W'(layers - 1);
        last_fold = pos.fold == flt_folds - 1;
        pass_end = plane_end;
        cmd_end = plane_end && pos.plane == last_plane && last_fold;
        ch_rd.en = 1'b1;
        ch_rd.slot = slot_cmd.ch_slot;
        ch_rd.word = n8 ? CH_WORD_W'(pos.step >> 1) : CH_WORD_W'(pos.plane * layers + pos.step);
        ch_rd.index = INDEX_W'(pos.step);
        ch_rd.n8 = n8;
        op.acc = 1'b1;
        op.first = pos.step == '0;
        op.last = plane_end;
        op.row_base = LAYER_W'(flt_tile) << Q_SHIFT;
        op.col_fold = col_split && pos.fold[0];
        op.flt_write = !col_split || pos.fold[0];
        op.flt_base = FLT_WORD_W'(pos.plane * layers) + (FLT_WORD_W'(flt_tile) << Q_SHIFT);
        op.beats = tile_rows(flt_tile);
      end
      PH_DETECT: begin
        pair = int'(pos.step);
        plane_end = pos.step == SLOT_CNT_W'(DET_PLANE_SLOTS - 1);
        last_fold = pos.fold == slot_shape.det_last_fold;
        pass_end = plane_end && pos.plane == last_plane;
        cmd_end = pass_end && last_fold;
        det_rd.bank = det_bank_r ^ bank_flip;
        det_rd.index = INDEX_W'(pos.step);
        det_rd.n8 = n8;
        if (pair < int'(PAIRS)) begin
          for (int port = 0; port < 2; port++) begin
            elem = 2 * pair + port;
            if ((elem >> Q_SHIFT) < int'(slot_qnext)) begin
              rel  = elem;
              addr = (SMP_ADDR_W + 1)'(slot_cmd.smp_base);
            end else begin
              rel  = elem - int'(slot_qnext) * int'(Q);
              addr = (SMP_ADDR_W + 1)'(slot_cmd.smp_base_next);
            end
            if (n8) begin
              addr = addr + (SMP_ADDR_W + 1)'(rel >> 1);
              if (port == 0) begin
                det_rd.smp_en[0]   = slot_valid[elem] || slot_valid[elem+1];
                det_rd.smp_addr[0] = ring(addr);
              end
            end else begin
              addr = addr + (SMP_ADDR_W + 1)'(rel * int'(planes) + int'(pos.plane));
              det_rd.smp_en[port] = slot_valid[elem];
              det_rd.smp_addr[port] = ring(addr);
            end
          end
        end
        det_rd.flt_en[0] = pos.step < SLOT_CNT_W'(layers) && slot_qnext != '0;
        det_rd.flt_en[1] = pos.step < SLOT_CNT_W'(layers) && slot_qnext != QUAD_W'(NO_NEXT_QUAD);
        det_rd.flt_slot[0] = slot_cmd.group[0];
        det_rd.flt_slot[1] = slot_cmd.group_next[0];
        det_rd.flt_word[0] = FLT_WORD_W'(pos.plane * layers + pos.step);
        det_rd.flt_word[1] = FLT_WORD_W'(pos.plane * layers + pos.step);
        op.acc = pos.step < (n8 ? SLOT_CNT_W'(8) : SLOT_CNT_W'(16));
        op.first = pos.plane == '0 && pos.step == '0;
        op.last = pos.plane == last_plane && pos.step == (n8 ? SLOT_CNT_W'(7) : SLOT_CNT_W'(15));
        op.bank = det_bank_r ^ bank_flip;
        op.beats = BEAT_W'(D >> tile_shift);
      end
      PH_DL_GRAM: begin
        // one antenna per slot on every quadrant, the next plane read into the other bank
        plane_end = pos.step == SLOT_CNT_W'(PLANE_ANT - 1);
        last_fold = 1'b1;
        pass_end = plane_end && pos.plane == last_plane;
        cmd_end = pass_end;
        ch_rd.en = pos.step < SLOT_CNT_W'(layers);
        ch_rd.early = 1'b1;
        ch_rd.gram = 1'b1;
        ch_rd.slot = slot_cmd.ch_slot;
        ch_rd.word = CH_WORD_W'(pos.plane * layers + pos.step);
        ch_rd.bank = gram_bank_r ^ bank_flip;
        ch_rd.index = INDEX_W'(pos.step);
        op.acc = 1'b1;
        op.first = pos.plane == '0 && pos.step == '0;
        op.last = pass_end;
        op.bank = gram_bank_r ^ bank_flip;
        op.beats = BEAT_W'(layers);
        if (FOLDED_DL) begin
          // fold 2t + c: rows of tile t, column half c, the first half held in the drain
          last_fold = pos.fold == dl_gram_folds - 1;
          cmd_end = pass_end && last_fold;
          op.row_base = LAYER_W'(pos.fold >> 1) << Q_SHIFT;
          op.half = pos.fold[0];
          op.beats = tile_rows(pos.fold >> 1);
        end
      end
      PH_DL_FILTER: begin
        plane_end = pos.step == SLOT_CNT_W'(layers - 1);
        last_fold = 1'b1;
        pass_end = plane_end;
        cmd_end = plane_end && pos.plane == last_plane;
        ch_rd.en = 1'b1;
        ch_rd.early = wide;
        ch_rd.slot = slot_cmd.ch_slot;
        ch_rd.word = n8 ? CH_WORD_W'(pos.step >> 1) : CH_WORD_W'(pos.plane * layers + pos.step);
        ch_rd.index = INDEX_W'(pos.step);
        ch_rd.n8 = n8;
        op.acc = 1'b1;
        op.first = pos.step == '0;
        op.last = plane_end;
        op.dl_plane = PLANE_W'(pos.plane);
        op.flt_write = slot_dl.flt_pass == DLF_WRITE;
        op.beats = BEAT_W'(layers);
        if (FOLDED_DL) begin
          // fold C * t + c inside the plane, as the uplink filter
          flt_tile = pos.fold >> col_split;
          last_fold = pos.fold == flt_folds - 1;
          cmd_end = plane_end && pos.plane == last_plane && last_fold;
          op.row_base = LAYER_W'(flt_tile) << Q_SHIFT;
          op.half = col_split && pos.fold[0];
          op.flt_write = slot_dl.flt_pass == DLF_WRITE && (!col_split || pos.fold[0]);
          op.flt_base = FLT_WORD_W'(pos.plane * layers) + (FLT_WORD_W'(flt_tile) << Q_SHIFT);
          op.beats = tile_rows(flt_tile);
        end
      end
      PH_PRECODE: begin
        // one layer per slot, the symbols staged from slot 0 on
        plane_end = pos.step == SLOT_CNT_W'(layers - 1);
        last_fold = 1'b1;
        pass_end = plane_end;
        cmd_end = plane_end;
        op.acc = 1'b1;
        op.first = pos.step == '0;
        op.last = plane_end;
        op.bank = det_bank_r;
        op.flt_base = FLT_WORD_W'(slot_dl.plane * layers);
        op.beats = BEAT_W'(PRE_SLOTS);
        if (FOLDED_DL) begin
          // element slot s and column half c in fold 2s + c, or slot s in fold s at N = 8
          last_fold = pos.fold == FOLD_W'(PRE_FOLDS - 1);
          cmd_end   = plane_end && last_fold;
          op.half   = col_split && pos.fold[0];
          op.beats  = col_split ? BEAT_W'(Q) : BEAT_W'(1);
        end
      end
      default: begin
      end
    endcase

    op.valid = 1'b1;
    op.cmd_last = cmd_end;
    op.fold_last = last_fold;

    // folds run inside a plane for the filter and around all planes otherwise
    pos_nxt = pos;
    if (!plane_end) begin
      pos_nxt.step = pos.step + 1;
    end else if (slot_phase == PH_FILTER || slot_phase == PH_DL_FILTER ||
                 slot_phase == PH_PRECODE) begin
      pos_nxt.step  = '0;
      pos_nxt.fold  = last_fold ? '0 : pos.fold + 1;
      pos_nxt.plane = last_fold ? pos.plane + 1 : pos.plane;
    end else begin
      pos_nxt.step  = '0;
      pos_nxt.plane = (pos.plane == last_plane) ? '0 : pos.plane + 1;
      pos_nxt.fold  = (pos.plane == last_plane) ? pos.fold + 1 : pos.fold;
    end
  end

  // Symbol staging of a precoding command. The reads of the window run from its first slot on,
  // two elements per cycle, and go on after its last slot while the next command issues.
  logic stage_start;
  logic stage_v_r;
  logic [INDEX_W-1:0] stage_pair_r;
  array_cmd_t stage_cmd_r;
  logic [MAX_PASS_ELEMS-1:0] stage_valid_r;
  logic [QUAD_W-1:0] stage_qnext_r;
  logic stage_bank_r;
  logic stage_n8_r;
  logic [2:0] stage_ls_shift_r;
  logic [INDEX_W-1:0] stage_pairs;
  arr_det_rd_t pre_rd;

  assign stage_start = emit && slot_phase == PH_PRECODE && pos.step == '0 && pos.fold == '0;
  assign stage_pairs = stage_n8_r ? INDEX_W'(ELEMS / 2 - 1) : INDEX_W'(D / 2 - 1);

  always_comb begin
    // only the group, element and sample fields of the command select staging words
    // verilator lint_off UNUSEDSIGNAL
    array_cmd_t source;
    // verilator lint_on UNUSEDSIGNAL
    logic [MAX_PASS_ELEMS-1:0] valid;
    logic [QUAD_W-1:0] qnext;
    int pair;
    int elem;
    int offset;
    logic [SMP_ADDR_W:0] addr;
    logic stage_n8;
    logic [2:0] stage_ls_shift;
    source = stage_start ? slot_cmd : stage_cmd_r;
    stage_n8 = stage_start ? n8 : stage_n8_r;
    stage_ls_shift = stage_start ? ls_shift : stage_ls_shift_r;
    valid = stage_start ? slot_valid : stage_valid_r;
    qnext = stage_start ? slot_qnext : stage_qnext_r;
    pair = stage_start ? 0 : int'(stage_pair_r);
    pre_rd = '0;
    pre_rd.pre = 1'b1;
    pre_rd.bank = stage_start ? det_bank_r : stage_bank_r;
    pre_rd.index = INDEX_W'(pair);
    pre_rd.n8 = stage_n8;
    for (int port = 0; port < 2; port++) begin
      elem = 2 * pair + port;
      if ((elem >> Q_SHIFT) < int'(qnext)) begin
        offset = ((int'(source.elem_first) << stage_ls_shift) & 15) + (elem << stage_ls_shift);
        addr   = (SMP_ADDR_W + 1)'(source.smp_base);
      end else begin
        offset = (elem - int'(qnext) * int'(Q)) << stage_ls_shift;
        addr   = (SMP_ADDR_W + 1)'(source.smp_base_next);
      end
      addr = addr + (SMP_ADDR_W + 1)'(offset >> 4);
      pre_rd.smp_en[port] = (stage_start || stage_v_r) && valid[elem];
      pre_rd.smp_addr[port] = ring(addr);
      pre_rd.lane[port] = LANE_W'(offset);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_v_r <= 1'b0;
      stage_pair_r <= '0;
      stage_cmd_r <= '0;
      stage_valid_r <= '0;
      stage_qnext_r <= '0;
      stage_bank_r <= 1'b0;
      stage_n8_r <= 1'b0;
      stage_ls_shift_r <= '0;
    end else if (stage_start) begin
      stage_v_r <= 1'b1;
      stage_pair_r <= INDEX_W'(1);
      stage_cmd_r <= slot_cmd;
      stage_valid_r <= slot_valid;
      stage_qnext_r <= slot_qnext;
      stage_bank_r <= det_bank_r;
      stage_n8_r <= n8;
      stage_ls_shift_r <= ls_shift;
    end else if (stage_v_r) begin
      stage_pair_r <= stage_pair_r + 1;
      stage_v_r <= stage_pair_r != stage_pairs;
    end
  end

  assign o_cmd_ready = !queued_v_r;

  // command registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_v_r <= 1'b0;
      active_v_r <= 1'b0;
      queued_r <= '0;
      active_r <= '0;
      queued_dl_r <= '0;
      active_dl_r <= '0;
      queued_shape_r <= '0;
      active_shape_r <= '0;
      active_pos_r <= '0;
      active_valid_r <= '0;
      active_qnext_r <= '0;
    end else begin
      if (emit && slot_new) begin
        queued_v_r <= 1'b0;
        active_r <= queued_r;
        active_valid_r <= slot_valid;
        active_qnext_r <= slot_qnext;
      end
      if (emit && slot_new) begin
        active_dl_r <= queued_dl_r;
        active_shape_r <= queued_shape_r;
      end
      if (i_cmd_valid && o_cmd_ready) begin
        queued_v_r <= 1'b1;
        queued_r <= i_cmd;
        queued_dl_r <= i_dl_cmd;
        queued_shape_r <= shape_of(i_job, i_cmd);
      end
      if (emit) begin
        active_v_r   <= !cmd_end;
        active_pos_r <= pos_nxt;
      end
    end
  end

  // copy gate, staging banks and filter store write tails
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= '0;
      gram_bank_r <= 1'b0;
      det_bank_r <= 1'b0;
      for (int s = 0; s < int'(FLT_SLOTS); s++) begin
        flt_busy_r[s] <= '0;
      end
      stage_busy_r[0] <= '0;
      stage_busy_r[1] <= '0;
    end else begin
      if (emit && at_start) begin
        gap_r <= slot_copy + slot_drain - 1;
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1;
      end
      if (emit && cmd_end && (slot_phase == PH_GRAM || slot_phase == PH_DL_GRAM)) begin
        gram_bank_r <= !op.bank;
      end
      if (emit && cmd_end && (slot_phase == PH_DETECT || slot_phase == PH_PRECODE)) begin
        det_bank_r <= !op.bank;
      end
      for (int b = 0; b < 2; b++) begin
        if (FOLDED_DL && emit && cmd_end && slot_phase == PH_PRECODE && op.bank == 1'(b)) begin
          stage_busy_r[b] <= CNT_W'(STAGE_HOLD);
        end else if (stage_busy_r[b] != '0) begin
          stage_busy_r[b] <= stage_busy_r[b] - 1;
        end
      end
      for (int s = 0; s < int'(FLT_SLOTS); s++) begin
        if (emit && cmd_end && (slot_phase == PH_FILTER || slot_phase == PH_DL_FILTER && op.flt_write)
            && slot_cmd.group[0] == 1'(s)) begin
          flt_busy_r[s] <= CNT_W'(FLT_TAIL);
        end else if (flt_busy_r[s] != '0) begin
          flt_busy_r[s] <= flt_busy_r[s] - 1;
        end
      end
    end
  end

  // slot outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_det_rd <= '0;
      o_ch_rd <= '0;
      o_op <= '0;
      o_owner <= PH_IDLE;
    end else begin
      o_det_rd <= (stage_start || stage_v_r) ? pre_rd : emit && slot_phase == PH_DETECT ? det_rd : '0;
      o_ch_rd <= emit && (slot_phase == PH_GRAM || slot_phase == PH_FILTER ||
          slot_phase == PH_DL_GRAM || slot_phase == PH_DL_FILTER) ? ch_rd : '0;
      o_op <= emit ? op : '0;
      o_owner <= slot_v ? slot_cmd.phase : PH_IDLE;
    end
  end

  assign o_busy = active_v_r || queued_v_r || stage_v_r;

`ifdef FORMAL
  // packed views of the gate counters, which a proof cannot reach inside the unpacked arrays
  logic [FLT_SLOTS-1:0][CNT_W-1:0] formal_flt_busy;
  logic [1:0][CNT_W-1:0] formal_stage_busy;

  always_comb begin
    for (int s = 0; s < int'(FLT_SLOTS); s++) begin
      formal_flt_busy[s] = flt_busy_r[s];
    end
    for (int b = 0; b < 2; b++) begin
      formal_stage_busy[b] = stage_busy_r[b];
    end
  end
`endif

`ifndef SYNTHESIS
  // Staging writes and precoding operand reads replayed at the cycles in which the staging bank
  // sees them, HBUF_RD_LAT and OP_TAP cycles after they leave the output registers, each with
  // the number of the command that made it.
  localparam int unsigned LAND_AGE = HBUF_RD_LAT;
  localparam int unsigned READ_AGE = OP_TAP;

  int unsigned cmd_number_r;
  int unsigned stage_owner_r;
  int unsigned land_owner_r[LAND_AGE+1];
  logic [LAND_AGE:0] land_v_r;
  logic [LAND_AGE:0] land_bank_r;
  int unsigned read_owner_r[READ_AGE+1];
  logic [READ_AGE:0] read_v_r;
  logic [READ_AGE:0] read_bank_r;
  int unsigned bank_writer_r[2];
  logic [ANT_W+PLANE_W+2*LAYER_W+1:0] job_shape;

  assign job_shape = {i_job.antennas, i_job.planes, i_job.layers, i_job.layers_pad};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_number_r <= 0;
      stage_owner_r <= 0;
      land_v_r <= '0;
      read_v_r <= '0;
      for (int age = 0; age <= int'(LAND_AGE); age++) begin
        land_owner_r[age] <= 0;
      end
      for (int age = 0; age <= int'(READ_AGE); age++) begin
        read_owner_r[age] <= 0;
      end
      bank_writer_r[0] <= 0;
      bank_writer_r[1] <= 0;
    end else begin
      if (emit && cmd_end) begin
        cmd_number_r <= cmd_number_r + 1;
      end
      if (stage_start) begin
        stage_owner_r <= cmd_number_r;
      end

      land_v_r <= {land_v_r[LAND_AGE-1:0], (stage_start || stage_v_r) && pre_rd.smp_en != '0};
      land_bank_r <= {land_bank_r[LAND_AGE-1:0], pre_rd.bank};
      land_owner_r[0] <= stage_start ? cmd_number_r : stage_owner_r;
      for (int age = 1; age <= int'(LAND_AGE); age++) begin
        land_owner_r[age] <= land_owner_r[age-1];
      end

      read_v_r <= {read_v_r[READ_AGE-1:0], emit && slot_phase == PH_PRECODE && op.acc};
      read_bank_r <= {read_bank_r[READ_AGE-1:0], op.bank};
      read_owner_r[0] <= cmd_number_r;
      for (int age = 1; age <= int'(READ_AGE); age++) begin
        read_owner_r[age] <= read_owner_r[age-1];
      end

      if (land_v_r[LAND_AGE]) begin
        bank_writer_r[land_bank_r[LAND_AGE]] <= land_owner_r[LAND_AGE];
      end
    end
  end

  cmd_handshake_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready |=> i_cmd_valid && $stable(
      i_cmd
  ))
  else $error("array command changed before it was accepted");

  cmd_phase_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_cmd.phase inside {PH_GRAM, PH_FILTER, PH_DETECT, PH_DL_GRAM, PH_DL_FILTER,
      PH_PRECODE})
  else $error("array command with a phase the array does not run");

  // at D = 16 the banks share one array, which sample_lane_in_place checks
  stage_bank_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_v_r[READ_AGE] |->
      !FOLDED_DL || bank_writer_r[read_bank_r[READ_AGE]] == read_owner_r[READ_AGE])
  else $error("precoding operands read from a bank that another command staged");

  staging_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(stage_start && stage_v_r) && !(stage_v_r && emit && slot_phase == PH_DETECT))
  else $error("symbol staging of a precoding command still running");

  precode_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && i_cmd.phase == PH_PRECODE |->
      32'(i_cmd.elem_count) + 32'(i_cmd.elem_count_next) <= (n8 ? ELEMS : D) &&
      i_cmd.elem_count != '0)
  else $error("precoding command larger than the array");

  // the gram transposes take the index of a channel word as its layer
  ch_index_is_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ch_rd.en |-> 32'(o_ch_rd.index) < 32'(o_op.layers) && (o_ch_rd.n8 ||
      32'(o_ch_rd.word) == 32'($past(
      pos.plane
  )) * 32'(o_op.layers) + 32'(o_ch_rd.index)))
  else $error("channel read index is not the layer of its word");

  det_pass_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && i_cmd.phase == PH_DETECT |->
      32'(i_cmd.elem_count) + 32'(i_cmd.elem_count_next) <= ELEMS && i_cmd.elem_count != '0)
  else $error("detection pass larger than the array");

  // a job starts only on an idle array, so every command runs under the job it was accepted with
  job_held_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy || i_cmd_valid |=> $stable(
      job_shape
  ))
  else $error("job shape changed while the array held a command");

  det_fold_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit && slot_phase == PH_DETECT |->
      pos.fold <= slot_shape.det_last_fold && slot_shape.det_last_fold < det_folds)
  else $error("detection fold beyond the pass");

  shape_supported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> i_job.dir == DIR_DL ? 32'(i_job.layers) <= MAX_DL_LAYERS :
      32'(i_job.layers) <= 4 * Q && 32'(i_job.layers) <= MAX_ROWS)
  else $error("job shape not supported at this array size");
`endif

endmodule
