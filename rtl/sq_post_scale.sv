module sq_post_scale
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // the job carries fields of every unit, only epoch, planes and layers are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_term,

    // norm drain
    input logic i_norm_valid,
    input norm_beat_t i_norm,

    // group being scaled and what the table holds for it
    output logic [GROUP_W-1:0] o_group,
    input logic [FP_W-1:0] i_dmax,
    input logic i_singular,

    // column scales to conversion, in row order
    output logic o_fac_valid,
    output factor_t o_fac,
    input logic i_fac_ready,
    output logic o_floored,

    // binary32 operators
    output logic o_fpu_req_valid,
    output fpu_req_t o_fpu_req,
    input logic i_fpu_req_ready,
    input fpu_rsp_t i_fpu_rsp,

    output logic o_idle
);

  localparam int unsigned LAYERS = MAX_DL_LAYERS;
  localparam int unsigned TERM_DEPTH = MAX_PLANES * LAYERS;
  localparam int unsigned TERM_COUNT_W = $clog2(TERM_DEPTH + 2);
  // one operation per layer in flight, none issued while a termination is high
  localparam int unsigned OUTSTANDING_MAX = LAYERS;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned EXP_ARITH_W = 10;
  localparam int signed SCALE_EXP_BASE = 30;
  localparam int signed FLOOR_EXP = 42;

  typedef enum logic [1:0] {
    OP_ADD   = 2'd0,
    OP_RSQRT = 2'd1,
    OP_MUL   = 2'd2
  } scale_op_e;

  typedef struct packed {
    logic [MAT_IDX_W-1:0] layer;
    logic [PLANE_W-1:0] plane;
    logic [NORM_EXP_W-1:0] exp;
  } conv_meta_t;

  typedef struct packed {
    logic [MAT_IDX_W-1:0] layer;
    logic [FP_W-1:0] value;
  } term_t;

  typedef enum logic [1:0] {
    SC_ACCUM,
    SC_FINAL,
    SC_OUT
  } scale_state_e;

  // 2^k as binary32, zero below the normal range and infinity above it
  function automatic logic [FP_W-1:0] fp_pow2(input logic signed [EXP_ARITH_W-1:0] k);
    logic signed [EXP_ARITH_W-1:0] biased;
    biased = k + EXP_ARITH_W'(FP_BIAS);
    if (biased < 1) begin
      return FP_ZERO;
    end else if (biased > EXP_ARITH_W'(FP_EXP_MAX_FINITE)) begin
      return FP_POS_INF;
    end else begin
      return {1'b0, FP_EXP_W'(biased), FP_FRAC_W'(0)};
    end
  endfunction

  // exact fmul(x, 2^42) for a finite or special x
  function automatic logic [FP_W-1:0] fp_times_floor(input logic [FP_W-1:0] x);
    logic [EXP_ARITH_W-1:0] biased;
    biased = EXP_ARITH_W'(x[FP_W-2-:FP_EXP_W]) + EXP_ARITH_W'(FLOOR_EXP);
    if (x[FP_W-2-:FP_EXP_W] == '0) begin
      return {x[FP_W-1], {(FP_W - 1) {1'b0}}};
    end else if (x[FP_W-2-:FP_EXP_W] == FP_EXP_MAX) begin
      return fp_is_nan(x) ? FP_QNAN : x;
    end else if (biased > EXP_ARITH_W'(FP_EXP_MAX_FINITE)) begin
      return {x[FP_W-1], FP_EXP_MAX, FP_FRAC_W'(0)};
    end else begin
      return {x[FP_W-1], FP_EXP_W'(biased), x[FP_FRAC_W-1:0]};
    end
  endfunction

  // beats of the running job
  logic beat_take;
  conv_meta_t beat_meta;

  assign beat_take = i_norm_valid && !i_term && i_norm.epoch == i_job.epoch;
  assign beat_meta = '{layer: i_norm.layer, plane: i_norm.plane, exp: i_norm.exp};

  // energy to binary32, then the exact scaling by 2^(2x)
  logic conv_valid;
  logic [FP_W-1:0] conv_y;
  conv_meta_t conv_meta;
  logic [EXP_ARITH_W-1:0] term_exp;
  logic [FP_W-1:0] term_value;

  sq_cvt_fix2f #(
      .IN_W  (NORM_ENERGY_W + 1),
      .FRAC  (0),
      .META_W($bits(conv_meta_t))
  ) u_energy_fix2f (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_take),
      .i_value({1'b0, i_norm.energy}),
      .i_meta(beat_meta),
      .o_valid(conv_valid),
      .o_y(conv_y),
      .o_meta(conv_meta)
  );

  assign term_exp = EXP_ARITH_W'(conv_y[FP_W-2-:FP_EXP_W]) + (EXP_ARITH_W'(conv_meta.exp) << 1);
  assign term_value = conv_y[FP_W-2:0] == '0 ? FP_ZERO
      : {1'b0, FP_EXP_W'(term_exp), conv_y[FP_FRAC_W-1:0]};

  // group state
  scale_state_e state_r;
  logic [GROUP_W-1:0] group_r;
  logic [LAYERS-1:0][SHIFT_W-1:0] coef_exp_r;
  logic last_seen_r;
  logic [CVT_FIX2F_LAT-1:0] conv_busy_r;
  logic [FP_W-1:0] value_r[LAYERS];
  logic [LAYERS-1:0] add_busy_r;
  logic [LAYERS-1:0] mul_pending_r;
  logic [LAYERS-1:0] scale_done_r;
  logic [LAYERS-1:0] below_floor_r;
  logic [MAT_IDX_W:0] rsqrt_ptr_r;
  logic [MAT_IDX_W:0] out_ptr_r;
  logic [MAT_IDX_W:0] layer_count;

  assign layer_count = (MAT_IDX_W + 1)'(i_job.layers);
  assign o_group = group_r;

  // plane 0 starts each sum (an add to +0 changes no non-negative term), later planes wait here
  logic term_push;
  logic term_pop;
  logic term_head_valid;
  term_t term_head;
  logic [TERM_COUNT_W-1:0] term_count;
  term_t term_in;

  assign term_in   = '{layer: conv_meta.layer, value: term_value};
  assign term_push = conv_valid && !i_term && conv_meta.plane != '0;

  sq_fifo #(
      .DEPTH(TERM_DEPTH),
      .WIDTH($bits(term_t))
  ) u_term_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_push (term_push),
      .i_data (term_in),
      .i_pop  (term_pop),
      .o_valid(term_head_valid),
      .o_data (term_head),
      .o_count(term_count)
  );

  // one request register, filled by the adds while summing and then by rsqrt and the scale multiply
  logic req_valid_r;
  fpu_req_t req_r;
  logic req_free;
  logic fpu_fire;
  logic add_issue;
  logic rsqrt_issue;
  logic mul_issue;
  logic [MAT_IDX_W-1:0] mul_layer;
  logic mul_found;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [OUTSTANDING_W-1:0] outstanding_nxt;
  logic rsp_take;
  scale_op_e rsp_op;
  logic [MAT_IDX_W-1:0] rsp_layer;
  logic sums_done;

  assign fpu_fire = req_valid_r && i_fpu_req_ready;
  assign req_free = !req_valid_r || i_fpu_req_ready;

  always_comb begin
    mul_found = 1'b0;
    mul_layer = '0;
    for (int layer = LAYERS - 1; layer >= 0; layer--) begin
      if (mul_pending_r[layer]) begin
        mul_found = 1'b1;
        mul_layer = MAT_IDX_W'(layer);
      end
    end
  end

  assign add_issue = state_r == SC_ACCUM && req_free && !i_term && term_head_valid
      && !add_busy_r[term_head.layer];
  assign term_pop = add_issue;
  assign mul_issue = state_r != SC_ACCUM && req_free && !i_term && mul_found;
  assign rsqrt_issue = state_r == SC_FINAL && req_free && !i_term && !mul_found
      && rsqrt_ptr_r < layer_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      req_valid_r <= 1'b0;
    end else if (add_issue || mul_issue || rsqrt_issue) begin
      req_valid_r <= 1'b1;
    end else if (i_fpu_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_issue) begin
      req_r <= '{
          op: FOP_ADD,
          tag: {OP_ADD, 2'b00, term_head.layer},
          a: value_r[term_head.layer],
          b: term_head.value
      };
    end else if (mul_issue) begin
      req_r <= '{
          op: FOP_MUL,
          tag: {OP_MUL, 2'b00, mul_layer},
          a: value_r[mul_layer],
          b: fp_pow2(EXP_ARITH_W'(SCALE_EXP_BASE) + EXP_ARITH_W'($signed(coef_exp_r[mul_layer])))
      };
    end else if (rsqrt_issue) begin
      req_r <= '{
          op: FOP_RSQRT,
          tag: {OP_RSQRT, 2'b00, rsqrt_ptr_r[MAT_IDX_W-1:0]},
          a: value_r[rsqrt_ptr_r[MAT_IDX_W-1:0]],
          b: FP_ZERO
      };
    end
  end

  assign o_fpu_req_valid = req_valid_r;
  assign o_fpu_req = req_r;
  assign rsp_take = i_fpu_rsp.valid && !i_term;
  assign rsp_op = scale_op_e'(i_fpu_rsp.tag[FPU_TAG_W-1-:2]);
  assign rsp_layer = i_fpu_rsp.tag[MAT_IDX_W-1:0];

  // Responses of a terminated group are dropped while i_term is high. i_term stays high until
  // sq_post is idle, so none of them can reach the next job.
  assign outstanding_nxt = outstanding_r + OUTSTANDING_W'(fpu_fire)
      - OUTSTANDING_W'(i_fpu_rsp.valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      conv_busy_r <= '0;
    end else begin
      conv_busy_r <= {conv_busy_r[CVT_FIX2F_LAT-2:0], beat_take};
    end
  end

  assign sums_done = last_seen_r && conv_busy_r == '0 && !conv_valid && term_count == '0
      && add_busy_r == '0 && !(req_valid_r && req_r.op == FOP_ADD);

  // finished column scale of the next row
  logic [MAT_IDX_W-1:0] out_layer;
  logic [FP_W-1:0] out_raw;
  logic out_bad;
  logic out_ready;
  logic out_valid_r;
  logic out_fire;

  assign out_layer = out_ptr_r[MAT_IDX_W-1:0];
  assign out_raw = value_r[out_layer];
  assign out_bad = out_raw[FP_W-2-:FP_EXP_W] == '0 || out_raw[FP_W-2:0] == FP_POS_INF[FP_W-2:0];
  assign out_ready = state_r == SC_OUT && out_ptr_r < layer_count && scale_done_r[out_layer]
      && (!out_valid_r || out_fire) && !i_term;
  assign out_fire = out_valid_r && i_fac_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      out_valid_r <= 1'b0;
    end else if (out_ready) begin
      out_valid_r <= 1'b1;
    end else if (out_fire) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_ready) begin
      o_fac <= '{
          group: group_r,
          row: out_layer,
          last: out_ptr_r + 1'b1 == layer_count,
          scale: i_singular || below_floor_r[out_layer] || out_bad ? FP_ZERO : out_raw,
          filter_exp: '0
      };
      o_floored <= !i_singular && (below_floor_r[out_layer] || out_bad);
    end
  end

  assign o_fac_valid = out_valid_r;

  // engine state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      state_r <= SC_ACCUM;
      last_seen_r <= 1'b0;
      add_busy_r <= '0;
      mul_pending_r <= '0;
      scale_done_r <= '0;
      rsqrt_ptr_r <= '0;
      out_ptr_r <= '0;
    end else begin
      if (beat_take && i_norm.last) begin
        last_seen_r <= 1'b1;
      end
      if (add_issue) begin
        add_busy_r[term_head.layer] <= 1'b1;
      end
      if (mul_issue) begin
        mul_pending_r[mul_layer] <= 1'b0;
      end
      if (rsqrt_issue) begin
        rsqrt_ptr_r <= rsqrt_ptr_r + 1'b1;
      end
      if (rsp_take) begin
        case (rsp_op)
          OP_ADD:   add_busy_r[rsp_layer] <= 1'b0;
          OP_RSQRT: mul_pending_r[rsp_layer] <= 1'b1;
          default:  scale_done_r[rsp_layer] <= 1'b1;
        endcase
      end
      case (state_r)
        SC_ACCUM: begin
          if (sums_done) begin
            state_r <= SC_FINAL;
            rsqrt_ptr_r <= '0;
          end
        end
        SC_FINAL: begin
          if (rsqrt_issue && rsqrt_ptr_r + 1'b1 == layer_count) begin
            state_r   <= SC_OUT;
            out_ptr_r <= '0;
          end
        end
        default: begin
          if (out_ready) begin
            out_ptr_r <= out_ptr_r + 1'b1;
          end
          if (out_ready && out_ptr_r + 1'b1 == layer_count) begin
            state_r <= SC_ACCUM;
            last_seen_r <= 1'b0;
            scale_done_r <= '0;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_take) begin
      coef_exp_r[i_norm.layer] <= i_norm.coef_exp;
      if (i_norm.plane == '0 && i_norm.layer == '0) begin
        group_r <= i_norm.group;
      end
    end
    if (conv_valid && conv_meta.plane == '0) begin
      value_r[conv_meta.layer] <= term_value;
    end
    if (rsp_take) begin
      value_r[rsp_layer] <= i_fpu_rsp.y;
    end
    if (rsqrt_issue) begin
      below_floor_r[rsqrt_ptr_r[MAT_IDX_W-1:0]] <=
          fp_le(value_r[rsqrt_ptr_r[MAT_IDX_W-1:0]], fp_times_floor(i_dmax));
    end
  end

  assign o_idle = state_r == SC_ACCUM && !last_seen_r && conv_busy_r == '0 && !conv_valid
      && term_count == '0 && !req_valid_r && outstanding_r == '0 && !out_valid_r;

`ifndef SYNTHESIS
  fac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_fac_valid && !i_fac_ready |=> o_fac_valid && $stable(
      o_fac
  ))
  else $error("sq_post_scale: column scale changed while waiting");
  fpu_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_fpu_req_valid && !i_fpu_req_ready |=> o_fpu_req_valid && $stable(
      o_fpu_req
  ))
  else $error("sq_post_scale: operator request changed while waiting");
  response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fpu_rsp.valid |-> outstanding_r != '0)
  else $error("sq_post_scale: operator response without a request");
  outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("sq_post_scale: more operator requests in flight than one per layer");
  responses_back_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_term |=> i_term || outstanding_r == '0)
  else $error("sq_post_scale: termination released with operator responses outstanding");
  beats_one_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      beat_take |-> state_r == SC_ACCUM && !last_seen_r
      && (i_norm.plane == '0 && i_norm.layer == '0 || i_norm.group == group_r))
  else $error("sq_post_scale: norm beat while the previous group is being scaled");
  beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      beat_take |-> 32'(i_norm.layer) < 32'(i_job.layers) && 32'(i_norm.plane) < 32'(i_job.planes)
      && i_norm.last == (32'(i_norm.layer) + 1 == 32'(i_job.layers)
      && 32'(i_norm.plane) + 1 == 32'(i_job.planes)))
  else $error("sq_post_scale: norm beat outside the job's planes and layers");
  term_exp_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      conv_valid && conv_y[FP_W-2:0] != '0 |-> term_exp < EXP_ARITH_W'(FP_EXP_MAX))
  else $error("sq_post_scale: scaled energy out of range");
  energy_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term) conv_valid |-> !conv_y[FP_W-1])
  else $error("sq_post_scale: negative energy");
`endif

endmodule
