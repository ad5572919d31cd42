module sq_post_factor
  import sq_pkg::*;
#(
    parameter int unsigned TABLE_ENTRIES = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    // job and configuration carry fields of every unit
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_term,

    // first read-out of the inverse
    input  logic   i_rd_valid,
    // the read-out carries the fields of both read-outs
    /* verilator lint_off UNUSEDSIGNAL */
    input  gj_rd_t i_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   o_rd_ready,

    // group table entries in use
    input logic [TABLE_ENTRIES-1:0] i_table_busy,
    output logic o_group_start,
    output logic [$clog2(TABLE_ENTRIES)-1:0] o_group_start_index,

    // factors of one layer
    output logic o_fac_valid,
    output factor_t o_fac,
    input logic i_fac_ready,
    output logic signed [SHIFT_W-1:0] o_out_shift,
    output logic [FP_W-1:0] o_sinr,
    output logic o_floored,
    output logic o_sinr_sat,
    output logic [FP_W-1:0] o_lambda,
    output logic [RF_W-1:0] o_group_flags,

    // binary32 operators
    output logic o_fpu_req_valid,
    output fpu_req_t o_fpu_req,
    input logic i_fpu_req_ready,
    input fpu_rsp_t i_fpu_rsp,

    output logic o_idle
);

  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned CTX_W = $clog2(CONTEXTS);
  localparam int unsigned PARTIALS = 4;
  localparam int unsigned PARTIAL_W = $clog2(PARTIALS);
  localparam int unsigned OPS = 19;
  localparam int unsigned OP_W = $clog2(OPS);
  localparam int unsigned REGS = 8 + OPS;
  localparam int unsigned REG_W = $clog2(REGS);
  localparam int unsigned TABLE_W = $clog2(TABLE_ENTRIES);
  localparam int unsigned MAG2_LAT = FP_MUL_LAT + FP_ADD_LAT;
  localparam logic [FP_W-1:0] SINR_MAX = 32'h4980_0000;
  localparam int signed OUT_SHIFT_BASE = 18;
  localparam logic signed [FP_EXP_W:0] FILTER_EXP_OFFSET = 1;

  // register file of a row context: inputs, constants, then one result per operation
  localparam logic [REG_W-1:0] R_P0 = REG_W'(0);
  localparam logic [REG_W-1:0] R_P1 = REG_W'(1);
  localparam logic [REG_W-1:0] R_P2 = REG_W'(2);
  localparam logic [REG_W-1:0] R_P3 = REG_W'(3);
  localparam logic [REG_W-1:0] R_BKK = REG_W'(4);
  localparam logic [REG_W-1:0] R_LAMBDA = REG_W'(5);
  localparam logic [REG_W-1:0] R_SIGMA2 = REG_W'(6);
  localparam logic [REG_W-1:0] R_ONE = REG_W'(7);
  localparam logic [REG_W-1:0] R_HALF01 = REG_W'(8);
  localparam logic [REG_W-1:0] R_HALF23 = REG_W'(9);
  localparam logic [REG_W-1:0] R_S = REG_W'(10);
  localparam logic [REG_W-1:0] R_A = REG_W'(11);
  localparam logic [REG_W-1:0] R_C = REG_W'(12);
  localparam logic [REG_W-1:0] R_E = REG_W'(13);
  localparam logic [REG_W-1:0] R_MU = REG_W'(14);
  localparam logic [REG_W-1:0] R_B = REG_W'(15);
  localparam logic [REG_W-1:0] R_T1 = REG_W'(16);
  localparam logic [REG_W-1:0] R_F = REG_W'(17);
  localparam logic [REG_W-1:0] R_H = REG_W'(18);
  localparam logic [REG_W-1:0] R_I = REG_W'(19);
  localparam logic [REG_W-1:0] R_DEN = REG_W'(20);
  localparam logic [REG_W-1:0] R_D = REG_W'(21);
  localparam logic [REG_W-1:0] R_MU2 = REG_W'(22);
  localparam logic [REG_W-1:0] R_RD = REG_W'(23);
  localparam logic [REG_W-1:0] R_Q = REG_W'(24);
  localparam logic [REG_W-1:0] R_DD = REG_W'(25);
  localparam logic [REG_W-1:0] R_V = REG_W'(26);

  typedef struct packed {
    fop_e op;
    logic [REG_W-1:0] src_a;
    logic [REG_W-1:0] src_b;
  } prog_op_t;

  // operation k writes register 8 + k
  localparam prog_op_t PROGRAM[OPS] = '{
      '{FOP_ADD, R_P0, R_P1},
      '{FOP_ADD, R_P2, R_P3},
      '{FOP_ADD, R_HALF01, R_HALF23},
      '{FOP_MUL, R_LAMBDA, R_BKK},
      '{FOP_MUL, R_LAMBDA, R_LAMBDA},
      '{FOP_MUL, R_BKK, R_BKK},
      '{FOP_SUB, R_ONE, R_A},
      '{FOP_MUL, R_LAMBDA, R_S},
      '{FOP_SUB, R_BKK, R_B},
      '{FOP_SUB, R_S, R_E},
      '{FOP_MUL, R_SIGMA2, R_T1},
      '{FOP_MUL, R_C, R_F},
      '{FOP_ADD, R_H, R_I},
      '{FOP_RECIP, R_MU, R_ONE},
      '{FOP_MUL, R_MU, R_MU},
      '{FOP_RECIP, R_DEN, R_ONE},
      '{FOP_MUL, R_MU2, R_RD},
      '{FOP_MUL, R_D, R_D},
      '{FOP_MUL, R_DD, R_T1}
  };

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [PARTIAL_W-1:0] partial;
    logic first_pass;
    logic row_last;
  } acc_meta_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [PARTIAL_W-1:0] partial;
    logic row_last;
  } sum_meta_t;

  // row contexts
  logic [CONTEXTS-1:0] ctx_busy_r;
  logic [CONTEXTS-1:0] ctx_sums_r;
  logic [CONTEXTS-1:0][OPS-1:0] ctx_issued_r;
  logic [CONTEXTS-1:0][REGS-1:0] ctx_ready_r;
  logic [FP_W-1:0] ctx_reg_r[CONTEXTS][REGS];
  logic [GROUP_W-1:0] ctx_group_r[CONTEXTS];
  logic [MAT_IDX_W-1:0] ctx_row_r[CONTEXTS];
  logic [CONTEXTS-1:0] ctx_last_r;
  logic [RF_W-1:0] ctx_flags_r[CONTEXTS];
  logic [CTX_W-1:0] alloc_ptr_r;
  logic [CTX_W-1:0] final_ptr_r;
  logic [CTX_W-1:0] row_ctx_r;
  logic [CTX_W-1:0] row_ctx;
  logic [FP_W-1:0] sigma2;

  assign sigma2 = fp_flush(i_job.noise);

  // intake
  logic row_start;
  logic group_start;
  logic rd_fire;
  logic [TABLE_W-1:0] table_index;

  assign row_start = i_rd.col == '0;
  assign group_start = row_start && i_rd.row == '0;
  assign table_index = i_rd.group[TABLE_W-1:0];
  assign o_rd_ready = !i_term && (!row_start || !ctx_busy_r[alloc_ptr_r])
      && (!group_start || !i_table_busy[table_index]);
  assign rd_fire = i_rd_valid && o_rd_ready;
  assign row_ctx = row_start ? alloc_ptr_r : row_ctx_r;
  assign o_group_start = rd_fire && group_start;
  assign o_group_start_index = table_index;

  // magnitude squared of each element
  logic sq_re_valid;
  logic sq_im_valid;
  logic [FP_W-1:0] sq_re;
  logic [FP_W-1:0] sq_im;
  logic mag2_valid;
  logic [FP_W-1:0] mag2;
  acc_meta_t intake_meta;
  acc_meta_t mag2_meta_r[MAG2_LAT];

  assign intake_meta = '{
          ctx: row_ctx,
          partial: i_rd.col[PARTIAL_W-1:0],
          first_pass: i_rd.col < MAT_IDX_W'(PARTIALS),
          row_last: i_rd.row_last
      };

  sq_fp_mul u_square_re (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_fire),
      .i_a(i_rd.value[FP_W-1:0]),
      .i_b(i_rd.value[FP_W-1:0]),
      .o_valid(sq_re_valid),
      .o_y(sq_re)
  );

  sq_fp_mul u_square_im (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_fire),
      .i_a(i_rd.value[CPLX_FP_W-1:FP_W]),
      .i_b(i_rd.value[CPLX_FP_W-1:FP_W]),
      .o_valid(sq_im_valid),
      .o_y(sq_im)
  );

  sq_fp_add u_mag2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(sq_re_valid),
      .i_a(sq_re),
      .i_b(sq_im),
      .i_sub(1'b0),
      .o_valid(mag2_valid),
      .o_y(mag2)
  );

  always_ff @(posedge i_clk) begin
    mag2_meta_r[0] <= intake_meta;
    for (int stage = 1; stage < MAG2_LAT; stage++) begin
      mag2_meta_r[stage] <= mag2_meta_r[stage-1];
    end
  end

  // Four interleaved partial sums per row. The elements of one partial sum are at least
  // PARTIALS cycles apart, longer than the adder takes, so an element always finds its partial
  // sum written back and needs no forwarding.
  acc_meta_t mag2_meta;
  sum_meta_t acc_meta_r[FP_ADD_LAT];
  sum_meta_t acc_meta;
  logic acc_valid;
  logic [FP_W-1:0] acc_sum;
  logic [FP_W-1:0] acc_addend;

  assign mag2_meta = mag2_meta_r[MAG2_LAT-1];
  assign acc_meta = acc_meta_r[FP_ADD_LAT-1];
  assign acc_addend = mag2_meta.first_pass ? FP_ZERO
      : ctx_reg_r[mag2_meta.ctx][R_P0+REG_W'(mag2_meta.partial)];

  sq_fp_add u_accumulate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mag2_valid),
      .i_a(acc_addend),
      .i_b(mag2),
      .i_sub(1'b0),
      .o_valid(acc_valid),
      .o_y(acc_sum)
  );

  always_ff @(posedge i_clk) begin
    acc_meta_r[0] <= '{
        ctx: mag2_meta.ctx,
        partial: mag2_meta.partial,
        row_last: mag2_meta.row_last
    };
    for (int stage = 1; stage < FP_ADD_LAT; stage++) begin
      acc_meta_r[stage] <= acc_meta_r[stage-1];
    end
  end

  // operation issue, oldest context first, one multiply and one add or subtract per cycle on the
  // unit's own operators and one reciprocal on the shared port
  typedef enum logic [1:0] {
    UNIT_MUL  = 2'd0,
    UNIT_ADD  = 2'd1,
    UNIT_PORT = 2'd2
  } unit_e;

  localparam int unsigned UNITS = 3;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [OP_W-1:0]  op;
  } op_ref_t;

  function automatic unit_e unit_of(input fop_e op);
    case (op)
      FOP_MUL: return UNIT_MUL;
      FOP_ADD, FOP_SUB: return UNIT_ADD;
      default: return UNIT_PORT;
    endcase
  endfunction

  // each context has at most its port operations in flight
  function automatic int unsigned port_ops();
    int unsigned count;
    count = 0;
    for (int op = 0; op < OPS; op++) begin
      if (unit_of(PROGRAM[op].op) == UNIT_PORT) begin
        count++;
      end
    end
    return count;
  endfunction

  localparam int unsigned OUTSTANDING_MAX = CONTEXTS * port_ops();
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);

  logic [UNITS-1:0] issue_found;
  op_ref_t issue_ref[UNITS];
  logic fpu_fire;
  logic rsp_take;
  logic [CTX_W-1:0] rsp_ctx;
  logic [OP_W-1:0] rsp_op;
  logic [OUTSTANDING_W-1:0] outstanding_r;

  always_comb begin
    issue_found = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      issue_ref[unit] = '0;
    end
    for (int age = 0; age < CONTEXTS; age++) begin
      for (int op = 0; op < OPS; op++) begin
        logic [CTX_W-1:0] ctx;
        unit_e unit;
        ctx  = final_ptr_r + CTX_W'(age);
        unit = unit_of(PROGRAM[op].op);
        if (!issue_found[unit] && ctx_busy_r[ctx] && ctx_sums_r[ctx] && !ctx_issued_r[ctx][op]
            && ctx_ready_r[ctx][PROGRAM[op].src_a] && ctx_ready_r[ctx][PROGRAM[op].src_b]) begin
          issue_found[unit] = 1'b1;
          issue_ref[unit]   = '{ctx: ctx, op: OP_W'(op)};
        end
      end
    end
  end

  // own multiplier and adder, operands registered after the selection to keep it off the
  // operators' first stage
  logic mul_issue;
  logic add_issue;
  logic mul_done;
  logic add_done;
  logic [FP_W-1:0] mul_result;
  logic [FP_W-1:0] add_result;
  op_ref_t mul_ref;
  op_ref_t add_ref;
  logic mul_valid_r;
  logic add_valid_r;
  op_ref_t mul_start_r;
  op_ref_t add_start_r;
  logic [FP_W-1:0] mul_a_r;
  logic [FP_W-1:0] mul_b_r;
  logic [FP_W-1:0] add_a_r;
  logic [FP_W-1:0] add_b_r;
  logic add_sub_r;
  op_ref_t mul_ref_r[FP_MUL_LAT];
  op_ref_t add_ref_r[FP_ADD_LAT];
  logic [FP_MUL_LAT-1:0] mul_busy_r;
  logic [FP_ADD_LAT-1:0] add_busy_r;

  assign mul_issue = issue_found[UNIT_MUL] && !i_term;
  assign add_issue = issue_found[UNIT_ADD] && !i_term;
  assign mul_ref   = issue_ref[UNIT_MUL];
  assign add_ref   = issue_ref[UNIT_ADD];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      mul_valid_r <= 1'b0;
      add_valid_r <= 1'b0;
    end else begin
      mul_valid_r <= mul_issue;
      add_valid_r <= add_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_start_r <= mul_ref;
    mul_a_r <= ctx_reg_r[mul_ref.ctx][PROGRAM[mul_ref.op].src_a];
    mul_b_r <= ctx_reg_r[mul_ref.ctx][PROGRAM[mul_ref.op].src_b];
    add_start_r <= add_ref;
    add_a_r <= ctx_reg_r[add_ref.ctx][PROGRAM[add_ref.op].src_a];
    add_b_r <= ctx_reg_r[add_ref.ctx][PROGRAM[add_ref.op].src_b];
    add_sub_r <= PROGRAM[add_ref.op].op == FOP_SUB;
  end

  sq_fp_mul u_prog_mul (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid_r),
      .i_a(mul_a_r),
      .i_b(mul_b_r),
      .o_valid(mul_done),
      .o_y(mul_result)
  );

  sq_fp_add u_prog_add (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(add_valid_r),
      .i_a(add_a_r),
      .i_b(add_b_r),
      .i_sub(add_sub_r),
      .o_valid(add_done),
      .o_y(add_result)
  );

  always_ff @(posedge i_clk) begin
    mul_ref_r[0] <= mul_start_r;
    add_ref_r[0] <= add_start_r;
    for (int stage = 1; stage < FP_MUL_LAT; stage++) begin
      mul_ref_r[stage] <= mul_ref_r[stage-1];
    end
    for (int stage = 1; stage < FP_ADD_LAT; stage++) begin
      add_ref_r[stage] <= add_ref_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_busy_r <= '0;
      add_busy_r <= '0;
    end else begin
      mul_busy_r <= {mul_busy_r[FP_MUL_LAT-2:0], mul_valid_r};
      add_busy_r <= {add_busy_r[FP_ADD_LAT-2:0], add_valid_r};
    end
  end

  // the port request is held in a register, so a newly ready operation never replaces it
  logic req_valid_r;
  logic port_issue;
  fpu_req_t req_r;
  op_ref_t port_ref;

  assign port_ref   = issue_ref[UNIT_PORT];
  assign port_issue = issue_found[UNIT_PORT] && !i_term && (!req_valid_r || i_fpu_req_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      req_valid_r <= 1'b0;
    end else if (port_issue) begin
      req_valid_r <= 1'b1;
    end else if (i_fpu_req_ready) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (port_issue) begin
      req_r <= '{
          op: PROGRAM[port_ref.op].op,
          tag: FPU_TAG_W'(port_ref),
          a: ctx_reg_r[port_ref.ctx][PROGRAM[port_ref.op].src_a],
          b: ctx_reg_r[port_ref.ctx][PROGRAM[port_ref.op].src_b]
      };
    end
  end

  assign o_fpu_req_valid = req_valid_r;
  assign o_fpu_req = req_r;
  assign fpu_fire = o_fpu_req_valid && i_fpu_req_ready;
  assign rsp_ctx = i_fpu_rsp.tag[OP_W+:CTX_W];
  assign rsp_op = i_fpu_rsp.tag[OP_W-1:0];
  assign rsp_take = i_fpu_rsp.valid && !i_term;

  // Responses of a terminated group are dropped while i_term is high. i_term stays high until
  // sq_post is idle, so none of them can reach the next job.
  logic [OUTSTANDING_W-1:0] outstanding_nxt;

  assign outstanding_nxt = outstanding_r + OUTSTANDING_W'(fpu_fire)
      - OUTSTANDING_W'(i_fpu_rsp.valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
    end
  end

  // finalization in row order
  logic [CTX_W-1:0] fin_ctx;
  logic fin_ready;
  logic fin_take;
  logic [FP_W-1:0] fin_mu;
  logic [FP_W-1:0] fin_den;
  logic [FP_W-1:0] fin_q;
  logic [FP_W-1:0] fin_v;
  logic fin_singular;
  logic fin_floored;
  logic fin_sat;
  logic [FP_W-1:0] fin_scale;
  logic [FP_W-1:0] fin_sinr;
  logic signed [SHIFT_W-1:0] fin_filter_exp;
  logic [FP_EXP_W-1:0] v_exp;
  logic signed [FP_EXP_W:0] v_unbiased;
  logic out_valid_r;
  logic out_fire;

  assign fin_ctx = final_ptr_r;
  assign fin_ready = ctx_busy_r[fin_ctx] && ctx_ready_r[fin_ctx][REGS-1:REGS-OPS] == '1;
  assign fin_take = fin_ready && (!out_valid_r || out_fire) && !i_term;
  assign fin_mu = ctx_reg_r[fin_ctx][R_MU];
  assign fin_den = ctx_reg_r[fin_ctx][R_DEN];
  assign fin_q = ctx_reg_r[fin_ctx][R_Q];
  assign fin_v = ctx_reg_r[fin_ctx][R_V];
  assign fin_singular = ctx_flags_r[fin_ctx][RF_SINGULAR];
  assign fin_floored = !fin_singular && (fp_is_nan(fin_mu) || fp_le(fin_mu, i_cfg.mmse_floor));
  assign fin_sat = !fin_singular && !fin_floored && (fp_is_nan(
      fin_den
  ) || fp_le(
      fin_den, FP_ZERO
  ) || fp_is_nan(
      fin_q
  ) || fp_lt(
      SINR_MAX, fin_q
  ));
  assign v_exp = fin_v[FP_W-2-:FP_EXP_W];
  assign v_unbiased = $signed({1'b0, v_exp}) - $signed((FP_EXP_W + 1)'(FP_BIAS));

  always_comb begin
    if (fin_singular || fin_floored) begin
      fin_scale = FP_ZERO;
      fin_sinr  = FP_ZERO;
    end else begin
      fin_scale = ctx_reg_r[fin_ctx][R_D];
      fin_sinr  = fin_sat ? SINR_MAX : fin_q;
    end
    if (fin_singular || fin_floored || fin_v[FP_W-1] || v_exp == '0 || v_exp == FP_EXP_MAX) begin
      fin_filter_exp = '0;
    end else begin
      fin_filter_exp = -SHIFT_W'((v_unbiased >>> 1) + FILTER_EXP_OFFSET);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      out_valid_r <= 1'b0;
    end else if (fin_take) begin
      out_valid_r <= 1'b1;
    end else if (out_fire) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fin_take) begin
      o_fac <= '{
          group: ctx_group_r[fin_ctx],
          row: ctx_row_r[fin_ctx],
          last: ctx_last_r[fin_ctx],
          scale: fin_scale,
          filter_exp: fin_filter_exp
      };
      o_out_shift <= SHIFT_W'(OUT_SHIFT_BASE) + fin_filter_exp;
      o_sinr <= fin_sinr;
      o_floored <= fin_floored;
      o_sinr_sat <= fin_sat;
      o_lambda <= ctx_reg_r[fin_ctx][R_LAMBDA];
      o_group_flags <= ctx_flags_r[fin_ctx];
    end
  end

  assign o_fac_valid = out_valid_r;
  assign out_fire = out_valid_r && i_fac_ready;

  // context state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      ctx_busy_r  <= '0;
      ctx_sums_r  <= '0;
      alloc_ptr_r <= '0;
      final_ptr_r <= '0;
    end else begin
      if (rd_fire && row_start) begin
        ctx_busy_r[alloc_ptr_r] <= 1'b1;
        ctx_sums_r[alloc_ptr_r] <= 1'b0;
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
      end
      if (acc_valid && acc_meta.row_last) begin
        ctx_sums_r[acc_meta.ctx] <= 1'b1;
      end
      if (fin_take) begin
        ctx_busy_r[fin_ctx] <= 1'b0;
        final_ptr_r <= final_ptr_r + 1'b1;
      end
    end
  end

  // issued operations and ready registers of each context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_issued_r <= '0;
      ctx_ready_r  <= '0;
    end else begin
      if (rd_fire && row_start) begin
        ctx_issued_r[alloc_ptr_r] <= '0;
        ctx_ready_r[alloc_ptr_r]  <= '0;
      end
      if (acc_valid && acc_meta.row_last) begin
        ctx_ready_r[acc_meta.ctx][R_ONE:R_P0] <= '1;
      end
      if (mul_issue) begin
        ctx_issued_r[mul_ref.ctx][mul_ref.op] <= 1'b1;
      end
      if (add_issue) begin
        ctx_issued_r[add_ref.ctx][add_ref.op] <= 1'b1;
      end
      if (port_issue) begin
        ctx_issued_r[port_ref.ctx][port_ref.op] <= 1'b1;
      end
      if (rsp_take) begin
        ctx_ready_r[rsp_ctx][REG_W'(rsp_op)+R_HALF01] <= 1'b1;
      end
      if (mul_done && !i_term) begin
        ctx_ready_r[mul_ref_r[FP_MUL_LAT-1].ctx][REG_W'(mul_ref_r[FP_MUL_LAT-1].op)+R_HALF01] <= 1'b1;
      end
      if (add_done && !i_term) begin
        ctx_ready_r[add_ref_r[FP_ADD_LAT-1].ctx][REG_W'(add_ref_r[FP_ADD_LAT-1].op)+R_HALF01] <= 1'b1;
      end
    end
  end

  // context contents
  always_ff @(posedge i_clk) begin
    if (rd_fire && row_start) begin
      ctx_group_r[alloc_ptr_r] <= i_rd.group;
      ctx_row_r[alloc_ptr_r] <= i_rd.row;
      ctx_last_r[alloc_ptr_r] <= i_rd.last || 32'(i_rd.row) + 1 == 32'(i_rd.dim);
      ctx_flags_r[alloc_ptr_r] <= '0;
      ctx_flags_r[alloc_ptr_r][RF_RETRIED] <= i_rd.retried;
      ctx_flags_r[alloc_ptr_r][RF_SINGULAR] <= i_rd.singular;
      ctx_flags_r[alloc_ptr_r][RF_REF_FLOOR] <= i_rd.ref_floor;
      for (int partial = 0; partial < PARTIALS; partial++) begin
        ctx_reg_r[alloc_ptr_r][partial] <= FP_ZERO;
      end
      ctx_reg_r[alloc_ptr_r][R_LAMBDA] <= i_rd.lambda;
      ctx_reg_r[alloc_ptr_r][R_SIGMA2] <= sigma2;
      ctx_reg_r[alloc_ptr_r][R_ONE] <= FP_ONE;
    end
    if (rd_fire && i_rd.col == i_rd.row) begin
      ctx_reg_r[row_ctx][R_BKK] <= i_rd.value[FP_W-1:0];
    end
    if (acc_valid) begin
      ctx_reg_r[acc_meta.ctx][R_P0+REG_W'(acc_meta.partial)] <= acc_sum;
    end
    if (rsp_take) begin
      ctx_reg_r[rsp_ctx][REG_W'(rsp_op)+R_HALF01] <= i_fpu_rsp.y;
    end
    if (mul_done && !i_term) begin
      ctx_reg_r[mul_ref_r[FP_MUL_LAT-1].ctx][REG_W'(mul_ref_r[FP_MUL_LAT-1].op)+R_HALF01] <= mul_result;
    end
    if (add_done && !i_term) begin
      ctx_reg_r[add_ref_r[FP_ADD_LAT-1].ctx][REG_W'(add_ref_r[FP_ADD_LAT-1].op)+R_HALF01] <= add_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_ctx_r <= '0;
    end else if (rd_fire) begin
      row_ctx_r <= row_ctx;
    end
  end

  // the sums of a context are ready only once its last element has left the adder
  logic mag2_busy;
  logic [MAG2_LAT+FP_ADD_LAT-1:0] pipe_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[MAG2_LAT+FP_ADD_LAT-2:0], rd_fire};
    end
  end

  assign mag2_busy = pipe_valid_r != '0;
  assign o_idle = ctx_busy_r == '0 && !out_valid_r && !req_valid_r && !mag2_busy
      && outstanding_r == '0 && !mul_valid_r && !add_valid_r && mul_busy_r == '0
      && add_busy_r == '0;

  if (FP_ADD_LAT >= PARTIALS) begin : g_latency_check
    $error("sq_post_factor: a partial sum does not leave the adder before its next element");
  end

  if (PARTIALS != 1 << PARTIAL_W) begin : g_partials_check
    $error("sq_post_factor: the partial sums are not selected by low column bits");
  end

  if (CTX_W + OP_W > FPU_TAG_W) begin : g_tag_check
    $error("sq_post_factor: the operator tag does not hold a context and an operation");
  end

`ifndef SYNTHESIS
  logic [FP_ADD_LAT-1:0] partial_in_adder;
  logic was_reset_r;

  always_ff @(posedge i_clk) begin
    was_reset_r <= !i_rst_n;
  end

  always_comb begin
    for (int stage = 0; stage < FP_ADD_LAT; stage++) begin
      partial_in_adder[stage] = pipe_valid_r[MAG2_LAT+stage]
          && acc_meta_r[stage].ctx == mag2_meta.ctx && acc_meta_r[stage].partial == mag2_meta.partial;
    end
  end

  fac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_fac_valid && !i_fac_ready |=> o_fac_valid && $stable(
      o_fac
  ))
  else $error("sq_post_factor: factor changed while waiting");
  fpu_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_fpu_req_valid && !i_fpu_req_ready |=> o_fpu_req_valid && $stable(
      o_fpu_req
  ))
  else $error("sq_post_factor: operator request changed while waiting");
  response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fpu_rsp.valid |-> outstanding_r != '0)
  else $error("sq_post_factor: operator response without a request");
  response_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_fpu_rsp.valid |-> ctx_issued_r[rsp_ctx][rsp_op]
      && !ctx_ready_r[rsp_ctx][REG_W'(rsp_op)+R_HALF01])
  else $error("sq_post_factor: operator answered twice or unasked");
  outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= OUTSTANDING_W'(OUTSTANDING_MAX))
  else $error("sq_post_factor: more operator requests in flight than the contexts can issue");
  responses_back_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_term |=> i_term || outstanding_r == '0)
  else $error("sq_post_factor: termination released with operator responses outstanding");
  rows_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      rd_fire && !row_start |-> i_rd.row == ctx_row_r[row_ctx])
  else $error("sq_post_factor: read-out row interleaved");
  squares_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_re_valid == sq_im_valid)
  else $error("sq_post_factor: square multipliers out of step");
  accumulate_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      acc_valid == pipe_valid_r[MAG2_LAT+FP_ADD_LAT-1])
  else $error("sq_post_factor: idle tracker out of step with the accumulating adder");
  context_state_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      was_reset_r |-> ctx_issued_r == '0 && ctx_ready_r == '0 && row_ctx_r == '0)
  else $error("sq_post_factor: context state not reset");
  partial_written_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mag2_valid && !mag2_meta.first_pass |-> partial_in_adder == '0)
  else $error("sq_post_factor: an element reached the adder before its partial sum left it");
`endif

endmodule
