module sq_cvt_load
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // job and configuration carry fields of every unit
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_term,

    input logic i_gram_valid,
    input gram_row_t i_gram,

    output logic o_mat_valid,
    output gj_mat_t o_mat,
    input logic i_mat_ready,
    output logic o_elem_valid,
    output gj_elem_t o_elem,
    input logic i_elem_ready,

    output logic o_fpu_req_valid,
    output fpu_req_t o_fpu_req,
    input logic i_fpu_req_ready,
    input fpu_rsp_t i_fpu_rsp,

    output logic o_dmax_valid,
    output dl_dmax_t o_dmax,
    output logic o_idle
);

  localparam int unsigned MAT_WORDS = MAT_SLOTS * MAX_LAYERS;
  localparam int unsigned MAT_ADDR_W = MAT_SLOT_W + MAT_IDX_W;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned PAIR_BANKS = MAX_LAYERS / 2;
  localparam int unsigned PAIR_W = 2 * CPLX_ACC_W;
  localparam int unsigned FOLD_WORDS = MAX_LAYERS / 2;
  localparam int unsigned FOLD_W = $clog2(FOLD_WORDS);
  localparam int unsigned STORE_WORDS = MAT_SLOTS * FOLD_WORDS;
  localparam int unsigned STORE_ADDR_W = MAT_SLOT_W + FOLD_W;
  localparam int unsigned MAT_COUNT_W = $clog2(MAT_SLOTS + 2);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 2);
  // gram entries are sums of products of two Q1.15 parts
  localparam int unsigned GRAM_FRAC = 2 * (SAMPLE_W - 1);
  localparam int unsigned DIAG_AHEAD = CVT_FIX2F_LAT - 1;
  // the diagonal pass of one matrix has the most operator requests in flight
  localparam int unsigned OUTSTANDING_MAX = MAX_LAYERS;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic retry;
    logic [GROUP_W-1:0] group;
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [MAT_IDX_W-1:0] row;
    logic last;
  } diag_meta_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic retry;
    logic [GROUP_W-1:0] group;
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [FP_W-1:0] dmax;
  } mat_entry_t;

  typedef struct packed {
    logic [MAT_IDX_W-1:0] row;
    logic [MAT_IDX_W-1:0] col;
    logic last;
    logic conj;
    logic diag;
    logic [FP_W-1:0] loaded;
  } elem_meta_t;

  // where a gram row lands in the folded store
  typedef struct packed {
    logic reversed;
    logic [FOLD_W-1:0] word;
    logic [PAIR_BANKS-1:0] banks;
  } row_place_t;

  typedef enum logic [3:0] {
    HDR_IDLE,
    HDR_RETRY_MUL,
    HDR_RETRY_MUL_WAIT,
    HDR_RETRY_ADD,
    HDR_RETRY_ADD_WAIT,
    HDR_DIAG_READ,
    HDR_DIAG,
    HDR_DIAG_WAIT,
    HDR_REF2,
    HDR_REF2_WAIT,
    HDR_THRESH,
    HDR_THRESH_WAIT,
    HDR_DONE
  } hdr_state_e;

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_HEADER,
    STREAM_ELEMS,
    STREAM_DRAIN
  } stream_state_e;

  // Rows of the upper half sit in word r from column r on. Rows of the lower half are stored
  // reversed (column c at position 15 - c) in the banks an upper row leaves free. An even row keeps
  // its raw diagonal and an odd row starts right of it, so every row writes whole bank pairs and
  // never overwrites its partner.
  function automatic row_place_t row_place(input logic [MAT_IDX_W-1:0] row);
    row_place_t  place;
    int unsigned r;
    r = 32'(row);
    place = '{reversed: r >= FOLD_WORDS, word: '0, banks: '0};
    if (r < FOLD_WORDS) begin
      place.word = FOLD_W'(r);
    end else if (r == FOLD_WORDS) begin
      place.word = FOLD_W'(FOLD_WORDS - 1);
    end else if (r < MAX_LAYERS - 1) begin
      place.word = FOLD_W'(r % 2 == 1 ? MAX_LAYERS - 2 - r : MAX_LAYERS - r);
    end
    for (int unsigned bank = 0; bank < PAIR_BANKS; bank++) begin
      if (r < FOLD_WORDS) begin
        place.banks[bank] = 2 * bank >= r;
      end else begin
        place.banks[bank] = 2 * bank + r + 2 + r % 2 <= MAX_LAYERS;
      end
    end
    return place;
  endfunction

  if (MAX_LAYERS % 2 != 0) begin : g_fold_check
    $error("sq_cvt_load: the folded gram store needs an even MAX_LAYERS");
  end

  if (CVT_FIX2F_LAT < 2) begin : g_diag_latency_check
    $error("sq_cvt_load: the idle tracker needs a diagonal converter of two stages or more");
  end

  // gram rows of the running job
  logic gram_take;

  assign gram_take = i_gram_valid && !i_term && i_gram.epoch == i_job.epoch;

  // raw accumulator banks, strict upper triangle folded into half the rows
  logic [PAIR_BANKS-1:0] bank_re;
  logic [STORE_ADDR_W-1:0] bank_raddr;
  logic [PAIR_BANKS-1:0][PAIR_W-1:0] bank_rdata;
  logic [STORE_ADDR_W-1:0] gram_addr;
  row_place_t gram_place;

  assign gram_place = row_place(i_gram.row);
  assign gram_addr  = {i_gram.mat_slot, gram_place.word};

  for (genvar bank = 0; bank < PAIR_BANKS; bank++) begin : g_bank
    logic bank_we;
    logic [PAIR_W-1:0] bank_wdata;

    assign bank_we = gram_take && gram_place.banks[bank];
    assign bank_wdata = gram_place.reversed
        ? {i_gram.values[MAX_LAYERS-2-2*bank], i_gram.values[MAX_LAYERS-1-2*bank]}
        : {i_gram.values[2*bank+1], i_gram.values[2*bank]};

    sq_ram_1r1w #(
        .WORDS(STORE_WORDS),
        .WIDTH(PAIR_W)
    ) u_bank (
        .i_clk(i_clk),
        .i_re(bank_re[bank]),
        .i_raddr(bank_raddr),
        .o_rdata(bank_rdata[bank]),
        .i_we(bank_we),
        .i_waddr(gram_addr),
        .i_wdata(bank_wdata)
    );
  end

  // diagonal conversion
  diag_meta_t diag_meta_in;
  diag_meta_t diag_meta_out;
  logic diag_valid;
  logic [FP_W-1:0] diag_value;

  assign diag_meta_in = '{
          epoch: i_gram.epoch,
          retry: i_gram.retry,
          group: i_gram.group,
          mat_slot: i_gram.mat_slot,
          row: i_gram.row,
          last: i_gram.last
      };

  sq_cvt_fix2f #(
      .IN_W  (ACC_W),
      .FRAC  (GRAM_FRAC),
      .META_W($bits(diag_meta_t))
  ) u_diag_fix2f (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gram_take),
      .i_value(i_gram.values[i_gram.row][ACC_W-1:0]),
      .i_meta(diag_meta_in),
      .o_valid(diag_valid),
      .o_y(diag_value),
      .o_meta(diag_meta_out)
  );

  // largest diagonal of the matrix being drained
  logic [FP_W-1:0] dmax_r;
  logic [FP_W-1:0] dmax_nxt;

  assign dmax_nxt = diag_meta_out.row == '0 || fp_lt(dmax_r, diag_value) ? diag_value : dmax_r;

  always_ff @(posedge i_clk) begin
    if (diag_valid) begin
      dmax_r <= dmax_nxt;
    end
  end

  // converted diagonal, read by the header engine
  logic diag_ram_re;
  logic [MAT_ADDR_W-1:0] diag_ram_raddr;
  logic [FP_W-1:0] diag_ram_rdata;

  sq_ram_1r1w #(
      .WORDS(MAT_WORDS),
      .WIDTH(FP_W)
  ) u_diag_ram (
      .i_clk(i_clk),
      .i_re(diag_ram_re),
      .i_raddr(diag_ram_raddr),
      .o_rdata(diag_ram_rdata),
      .i_we(diag_valid && !i_term),
      .i_waddr({diag_meta_out.mat_slot, diag_meta_out.row}),
      .i_wdata(diag_value)
  );

  // matrices waiting for their header
  logic mat_push;
  mat_entry_t mat_push_entry;
  logic mat_pop;
  logic mat_head_valid;
  mat_entry_t mat_head;
  logic [MAT_COUNT_W-1:0] mat_count;

  assign mat_push = diag_valid && diag_meta_out.last && !i_term;
  assign mat_push_entry = '{
          epoch: diag_meta_out.epoch,
          retry: diag_meta_out.retry,
          group: diag_meta_out.group,
          mat_slot: diag_meta_out.mat_slot,
          dmax: dmax_nxt
      };

  sq_fifo #(
      .DEPTH(MAT_SLOTS),
      .WIDTH($bits(mat_entry_t))
  ) u_mat_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_push (mat_push),
      .i_data (mat_push_entry),
      .i_pop  (mat_pop),
      .o_valid(mat_head_valid),
      .o_data (mat_head),
      .o_count(mat_count)
  );

  // header engine
  hdr_state_e hdr_state_r;
  hdr_state_e hdr_state_nxt;
  mat_entry_t hdr_mat_r;
  logic [MAT_DIM_W-1:0] hdr_dim_r;
  logic [FP_W-1:0] lambda0;
  logic [FP_W-1:0] lambda_r;
  logic [FP_W-1:0] product_r;
  logic [FP_W-1:0] ref_r;
  logic [FP_W-1:0] ref2_r;
  logic [FP_W-1:0] thresh_r;
  logic [MAT_IDX_W-1:0] diag_issue_r;
  logic [MAT_DIM_W-1:0] diag_done_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic fpu_fire;
  logic rsp_take;
  logic hdr_take;
  logic load_we;

  assign lambda0  = i_job.mode == MODE_ZF ? FP_ZERO : fp_flush(i_job.noise);
  assign fpu_fire = o_fpu_req_valid && i_fpu_req_ready;
  assign rsp_take = i_fpu_rsp.valid && !i_term && hdr_state_r != HDR_IDLE;
  assign mat_pop  = hdr_state_r == HDR_IDLE && mat_head_valid && !i_term;
  assign load_we  = rsp_take && hdr_state_r == HDR_DIAG_WAIT || rsp_take && hdr_state_r == HDR_DIAG;

  always_comb begin
    o_fpu_req_valid = 1'b0;
    o_fpu_req = '{op: FOP_ADD, tag: '0, a: FP_ZERO, b: FP_ZERO};
    case (hdr_state_r)
      HDR_RETRY_MUL: begin
        o_fpu_req_valid = 1'b1;
        o_fpu_req = '{op: FOP_MUL, tag: '0, a: i_cfg.retry_load, b: hdr_mat_r.dmax};
      end
      HDR_RETRY_ADD: begin
        o_fpu_req_valid = 1'b1;
        o_fpu_req = '{op: FOP_ADD, tag: '0, a: lambda0, b: product_r};
      end
      HDR_DIAG: begin
        o_fpu_req_valid = 32'(diag_issue_r) < 32'(hdr_dim_r);
        o_fpu_req = '{
            op: FOP_ADD,
            tag: FPU_TAG_W'(diag_issue_r),
            a: diag_ram_rdata,
            b: lambda_r
        };
      end
      HDR_REF2: begin
        o_fpu_req_valid = 1'b1;
        o_fpu_req = '{op: FOP_MUL, tag: '0, a: ref_r, b: ref_r};
      end
      HDR_THRESH: begin
        o_fpu_req_valid = 1'b1;
        o_fpu_req = '{op: FOP_MUL, tag: '0, a: i_cfg.pivot_thresh, b: ref2_r};
      end
      default: ;
    endcase
  end

  assign diag_ram_re = hdr_state_r == HDR_DIAG_READ || hdr_state_r == HDR_DIAG && fpu_fire;
  assign diag_ram_raddr = {
    hdr_mat_r.mat_slot, hdr_state_r == HDR_DIAG_READ ? MAT_IDX_W'(0) : diag_issue_r + 1'b1
  };

  always_comb begin
    hdr_state_nxt = hdr_state_r;
    case (hdr_state_r)
      HDR_IDLE: begin
        if (mat_pop) begin
          hdr_state_nxt = mat_head.retry ? HDR_RETRY_MUL : HDR_DIAG_READ;
        end
      end
      HDR_RETRY_MUL: if (fpu_fire) hdr_state_nxt = HDR_RETRY_MUL_WAIT;
      HDR_RETRY_MUL_WAIT: if (rsp_take) hdr_state_nxt = HDR_RETRY_ADD;
      HDR_RETRY_ADD: if (fpu_fire) hdr_state_nxt = HDR_RETRY_ADD_WAIT;
      HDR_RETRY_ADD_WAIT: if (rsp_take) hdr_state_nxt = HDR_DIAG_READ;
      HDR_DIAG_READ: hdr_state_nxt = HDR_DIAG;
      HDR_DIAG: begin
        if (fpu_fire && 32'(diag_issue_r) + 1 == 32'(hdr_dim_r)) begin
          hdr_state_nxt = HDR_DIAG_WAIT;
        end
      end
      HDR_DIAG_WAIT: begin
        if (rsp_take && 32'(diag_done_r) + 1 == 32'(hdr_dim_r)) begin
          hdr_state_nxt = HDR_REF2;
        end
      end
      HDR_REF2: if (fpu_fire) hdr_state_nxt = HDR_REF2_WAIT;
      HDR_REF2_WAIT: if (rsp_take) hdr_state_nxt = HDR_THRESH;
      HDR_THRESH: if (fpu_fire) hdr_state_nxt = HDR_THRESH_WAIT;
      HDR_THRESH_WAIT: if (rsp_take) hdr_state_nxt = HDR_DONE;
      HDR_DONE: if (hdr_take) hdr_state_nxt = HDR_IDLE;
      default: hdr_state_nxt = HDR_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      hdr_state_r <= HDR_IDLE;
    end else begin
      hdr_state_r <= hdr_state_nxt;
    end
  end

  // responses may still arrive after a termination, so they are counted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(fpu_fire) - OUTSTANDING_W'(i_fpu_rsp.valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mat_pop) begin
      hdr_mat_r <= mat_head;
      hdr_dim_r <= i_job.layers;
      lambda_r  <= lambda0;
    end
    if (hdr_state_r == HDR_RETRY_MUL_WAIT && rsp_take) begin
      product_r <= i_fpu_rsp.y;
    end
    if (hdr_state_r == HDR_RETRY_ADD_WAIT && rsp_take) begin
      lambda_r <= i_fpu_rsp.y;
    end
    if (hdr_state_r == HDR_DIAG_READ) begin
      diag_issue_r <= '0;
      diag_done_r  <= '0;
    end else begin
      if (hdr_state_r == HDR_DIAG && fpu_fire) begin
        diag_issue_r <= diag_issue_r + 1'b1;
      end
      if (load_we) begin
        diag_done_r <= diag_done_r + 1'b1;
        if (diag_done_r == '0 || fp_lt(ref_r, i_fpu_rsp.y)) begin
          ref_r <= i_fpu_rsp.y;
        end
      end
    end
    if (hdr_state_r == HDR_REF2_WAIT && rsp_take) begin
      ref2_r <= i_fpu_rsp.y;
    end
    if (hdr_state_r == HDR_THRESH_WAIT && rsp_take) begin
      thresh_r <= i_fpu_rsp.y;
    end
  end

  // loaded diagonal
  logic load_re;
  logic [MAT_ADDR_W-1:0] load_raddr;
  logic [FP_W-1:0] load_rdata;

  sq_ram_1r1w #(
      .WORDS(MAT_WORDS),
      .WIDTH(FP_W)
  ) u_load_ram (
      .i_clk(i_clk),
      .i_re(load_re),
      .i_raddr(load_raddr),
      .o_rdata(load_rdata),
      .i_we(load_we),
      .i_waddr({hdr_mat_r.mat_slot, i_fpu_rsp.tag[MAT_IDX_W-1:0]}),
      .i_wdata(i_fpu_rsp.y)
  );

  // header hand-off
  gj_mat_t header;
  logic ref_floor;

  assign ref_floor = fp_le(ref_r, i_cfg.ref_floor);
  assign header = '{
          epoch: hdr_mat_r.epoch,
          tag: hdr_mat_r.group[GTAG_W-1:0],
          group: hdr_mat_r.group,
          mat_slot: hdr_mat_r.mat_slot,
          dim: hdr_dim_r,
          retry: hdr_mat_r.retry,
          singular: ref_floor,
          ref_floor: ref_floor,
          thresh: thresh_r,
          lambda: lambda_r
      };

  // element streamer
  stream_state_e stream_state_r;
  gj_mat_t stream_mat_r;
  logic [MAT_IDX_W-1:0] stream_row_r;
  logic [MAT_IDX_W-1:0] stream_col_r;
  logic stream_issue;
  logic stream_last;
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W-1:0] inflight_r;
  logic out_push;
  logic out_pop;

  assign hdr_take = stream_state_r == STREAM_IDLE && hdr_state_r == HDR_DONE && !i_term;
  assign stream_last = 32'(stream_row_r) + 1 == 32'(stream_mat_r.dim)
      && 32'(stream_col_r) + 1 == 32'(stream_mat_r.dim);
  assign stream_issue = stream_state_r == STREAM_ELEMS && !i_term
      && 32'(out_count) + 32'(inflight_r) < OUT_DEPTH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      stream_state_r <= STREAM_IDLE;
    end else begin
      case (stream_state_r)
        STREAM_IDLE: if (hdr_take) stream_state_r <= STREAM_HEADER;
        STREAM_HEADER: if (i_mat_ready) stream_state_r <= STREAM_ELEMS;
        STREAM_ELEMS: if (stream_issue && stream_last) stream_state_r <= STREAM_DRAIN;
        STREAM_DRAIN: if (out_pop && o_elem.last) stream_state_r <= STREAM_IDLE;
        default: stream_state_r <= STREAM_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_take) begin
      stream_mat_r <= header;
      stream_row_r <= '0;
      stream_col_r <= '0;
    end else if (stream_issue) begin
      if (32'(stream_col_r) + 1 == 32'(stream_mat_r.dim)) begin
        stream_col_r <= '0;
        stream_row_r <= stream_row_r + 1'b1;
      end else begin
        stream_col_r <= stream_col_r + 1'b1;
      end
    end
  end

  assign o_mat_valid = stream_state_r == STREAM_HEADER;
  assign o_mat = stream_mat_r;

  // lower triangle reads the mirrored upper element
  logic stream_lower;
  logic [MAT_IDX_W-1:0] upper_row;
  logic [MAT_IDX_W-1:0] upper_col;
  // the read side needs only the word and the direction
  /* verilator lint_off UNUSEDSIGNAL */
  row_place_t read_place;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAT_IDX_W-1:0] read_pos;

  assign stream_lower = stream_col_r < stream_row_r;
  assign upper_row = stream_lower ? stream_col_r : stream_row_r;
  assign upper_col = stream_lower ? stream_row_r : stream_col_r;
  assign read_place = row_place(upper_row);
  assign read_pos = read_place.reversed ? MAT_IDX_W'(MAX_LAYERS - 1) - upper_col : upper_col;
  assign bank_raddr = {stream_mat_r.mat_slot, read_place.word};
  assign load_re = stream_issue;
  assign load_raddr = {stream_mat_r.mat_slot, stream_row_r};

  always_comb begin
    bank_re = '0;
    bank_re[read_pos[MAT_IDX_W-1:1]] = stream_issue;
  end

  // read stage
  logic read_valid_r;
  logic [MAT_IDX_W-1:0] read_pos_r;
  logic [MAT_IDX_W-1:0] read_row_r;
  logic [MAT_IDX_W-1:0] read_col_r;
  logic read_last_r;
  logic read_lower_r;
  logic [PAIR_W-1:0] read_pair;
  logic [CPLX_ACC_W-1:0] read_value;
  elem_meta_t read_meta;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= stream_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    read_pos_r   <= read_pos;
    read_row_r   <= stream_row_r;
    read_col_r   <= stream_col_r;
    read_last_r  <= stream_last;
    read_lower_r <= stream_lower;
  end

  assign read_pair = bank_rdata[read_pos_r[MAT_IDX_W-1:1]];
  assign read_value = read_pos_r[0] ? read_pair[PAIR_W-1:CPLX_ACC_W] : read_pair[CPLX_ACC_W-1:0];
  assign read_meta = '{
          row: read_row_r,
          col: read_col_r,
          last: read_last_r,
          conj: read_lower_r,
          diag: read_row_r == read_col_r,
          loaded: load_rdata
      };

  // element conversion
  logic conv_valid;
  logic conv_imag_valid;
  logic [FP_W-1:0] conv_real;
  logic [FP_W-1:0] conv_imag;
  elem_meta_t conv_meta;
  // the imaginary converter carries no metadata
  /* verilator lint_off UNUSEDSIGNAL */
  logic conv_imag_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  gj_elem_t conv_elem;

  sq_cvt_fix2f #(
      .IN_W  (ACC_W),
      .FRAC  (GRAM_FRAC),
      .META_W($bits(elem_meta_t))
  ) u_real_fix2f (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r),
      .i_value(read_value[ACC_W-1:0]),
      .i_meta(read_meta),
      .o_valid(conv_valid),
      .o_y(conv_real),
      .o_meta(conv_meta)
  );

  sq_cvt_fix2f #(
      .IN_W  (ACC_W),
      .FRAC  (GRAM_FRAC),
      .META_W(1)
  ) u_imag_fix2f (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(read_valid_r),
      .i_value(read_value[CPLX_ACC_W-1:ACC_W]),
      .i_meta(1'b0),
      .o_valid(conv_imag_valid),
      .o_y(conv_imag),
      .o_meta(conv_imag_meta)
  );

  always_comb begin
    conv_elem = '{
        mat_slot: stream_mat_r.mat_slot,
        row: conv_meta.row,
        col: conv_meta.col,
        value: {conv_meta.conj ? {~conv_imag[FP_W-1], conv_imag[FP_W-2:0]} : conv_imag, conv_real},
        last: conv_meta.last
    };
    if (conv_meta.diag) begin
      conv_elem.value = {FP_ZERO, conv_meta.loaded};
    end
  end

  assign out_push = conv_valid && !i_term;

  // An element read before a termination is still converted and dropped at the queue, so the
  // count runs to the converter output and a termination does not clear it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + OUT_COUNT_W'(stream_issue) - OUT_COUNT_W'(conv_valid);
    end
  end

  sq_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(gj_elem_t))
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_push (out_push),
      .i_data (conv_elem),
      .i_pop  (out_pop),
      .o_valid(o_elem_valid),
      .o_data (o_elem),
      .o_count(out_count)
  );

  assign out_pop = o_elem_valid && i_elem_ready;

  // idle, with the converter stages ahead of diag_valid
  logic [DIAG_AHEAD-1:0] diag_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diag_busy_r <= '0;
    end else begin
      diag_busy_r <= (diag_busy_r << 1) | DIAG_AHEAD'(gram_take);
    end
  end

  assign o_idle = !gram_take && diag_busy_r == '0 && !diag_valid && mat_count == '0
      && hdr_state_r == HDR_IDLE && stream_state_r == STREAM_IDLE && !read_valid_r
      && inflight_r == '0 && out_count == '0 && outstanding_r == '0;

  // the column-scale floor of the downlink reads dmax by matrix slot
  assign o_dmax_valid = mat_push;
  assign o_dmax = '{
          mat_slot: mat_push_entry.mat_slot,
          group: mat_push_entry.group,
          dmax: dmax_nxt
      };

`ifndef SYNTHESIS
  mat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_mat_valid && !i_mat_ready |=> o_mat_valid && $stable(
      o_mat
  ))
  else $error("sq_cvt_load: header changed while waiting");
  elem_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_elem_valid && !i_elem_ready |=> o_elem_valid && $stable(
      o_elem
  ))
  else $error("sq_cvt_load: element changed while waiting");
  fpu_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_fpu_req_valid && !i_fpu_req_ready |=> o_fpu_req_valid && $stable(
      o_fpu_req
  ))
  else $error("sq_cvt_load: operator request changed while waiting");
  converters_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) conv_imag_valid == conv_valid)
  else $error("sq_cvt_load: element converters out of step");
  mat_queue_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      mat_push |-> 32'(mat_count) < MAT_SLOTS)
  else $error("sq_cvt_load: more matrices than slots");
  gram_dim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      gram_take |-> 32'(i_gram.row) < 32'(i_job.layers)
      && (i_gram.last == (32'(i_gram.row) + 1 == 32'(i_job.layers))))
  else $error("sq_cvt_load: gram row outside the matrix");
  diag_busy_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> diag_valid == $past(
      diag_busy_r[DIAG_AHEAD-1]
  ))
  else $error("sq_cvt_load: idle tracker out of step with the diagonal converter");
  inflight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r) <= OUT_DEPTH)
  else $error("sq_cvt_load: more elements in flight than the output queue holds");
  no_result_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !conv_valid && !conv_imag_valid && !diag_valid)
  else $error("sq_cvt_load: converter result while idle");
  response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fpu_rsp.valid |-> outstanding_r != '0)
  else $error("sq_cvt_load: operator response without a request");
  outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("sq_cvt_load: more operator requests in flight than rows of one matrix");
  responses_back_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_term |=> i_term || outstanding_r == '0)
  else $error("sq_cvt_load: termination released with operator responses outstanding");
`endif

endmodule
