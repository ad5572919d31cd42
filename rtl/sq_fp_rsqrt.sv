module sq_fp_rsqrt
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [FP_W-1:0] i_x,
    output logic o_valid,
    output logic [FP_W-1:0] o_y
);

  localparam logic [FP_EXP_W-1:0] SEED_EXP_BASE = 8'd190;
  localparam logic [FP_W-1:0] THREE_HALVES = 32'h3fc0_0000;
  localparam int unsigned STEP_LAT = 4 * FP_MUL_LAT + FP_ADD_LAT;
  localparam int unsigned Y_HOLD = STEP_LAT - FP_MUL_LAT;

  // decode and seed
  logic x_sign;
  logic [FP_EXP_W-1:0] x_exp;
  logic [FP_SEED_W-1:0] seed;
  logic special;
  logic [FP_W-1:0] special_y;
  logic [FP_EXP_W-1:0] seed_exp;

  assign x_sign = i_x[FP_W-1];
  assign x_exp  = i_x[FP_W-2-:FP_EXP_W];

  // index {u, f[22:17]} with u = (E - 127) mod 2, and seed exponent 190 - ceil(E / 2)
  sq_fp_rsqrt_seed u_seed (
      .i_index({~x_exp[0], i_x[FP_FRAC_W-1-:FP_SEED_IDX_W-1]}),
      .o_seed (seed)
  );

  assign seed_exp = SEED_EXP_BASE - ({1'b0, x_exp[FP_EXP_W-1:1]} + FP_EXP_W'(x_exp[0]));

  always_comb begin
    special = 1'b1;
    if (x_exp == '0) begin
      special_y = FP_POS_INF;
    end else if (x_exp == FP_EXP_MAX && i_x[FP_FRAC_W-1:0] != '0) begin
      special_y = FP_QNAN;
    end else if (x_sign) begin
      special_y = FP_QNAN;
    end else if (x_exp == FP_EXP_MAX) begin
      special_y = FP_ZERO;
    end else begin
      special   = 1'b0;
      special_y = FP_ZERO;
    end
  end

  typedef struct packed {
    logic special;
    logic [FP_W-1:0] y;
  } side_t;

  logic seed_valid_r;
  logic [FP_W-1:0] seed_x_r;
  logic [FP_W-1:0] seed_y_r;
  side_t seed_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_valid_r <= 1'b0;
    end else begin
      seed_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    seed_x_r <= i_x;
    seed_y_r <= {1'b0, seed_exp, seed, {(FP_FRAC_W - FP_SEED_W) {1'b0}}};
    seed_side_r.special <= special;
    seed_side_r.y <= special_y;
  end

  // two newton-raphson steps
  localparam int unsigned STEPS = 2;
  localparam int unsigned HALF_LAT = FP_MUL_LAT;

  logic [STEPS:0] step_valid;
  logic [FP_W-1:0] step_x[STEPS];
  logic [FP_W-1:0] step_y[STEPS+1];
  side_t step_side[STEPS];

  assign step_valid[0] = seed_valid_r;
  assign step_x[0] = seed_x_r;
  assign step_y[0] = seed_y_r;
  assign step_side[0] = seed_side_r;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    // the last step needs neither x nor the special flag after its final multiply
    localparam int unsigned SIDE_HOLD = step == STEPS - 1 ? Y_HOLD : STEP_LAT;

    logic [FP_W-1:0] y_hold_r[Y_HOLD];
    side_t side_hold_r[SIDE_HOLD];
    logic [FP_W-1:0] half_hold_r[HALF_LAT];
    logic [HALF_LAT-1:0] half_valid_r;

    // t = x * y * y
    logic [FP_W-1:0] prod_xy;
    logic prod_xy_valid;
    logic [FP_W-1:0] prod_xyy;
    logic prod_xyy_valid;

    sq_fp_mul u_mul_xy (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(step_valid[step]),
        .i_a(step_x[step]),
        .i_b(step_y[step]),
        .o_valid(prod_xy_valid),
        .o_y(prod_xy)
    );

    sq_fp_mul u_mul_xyy (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(prod_xy_valid),
        .i_a(prod_xy),
        .i_b(y_hold_r[FP_MUL_LAT-1]),
        .o_valid(prod_xyy_valid),
        .o_y(prod_xyy)
    );

    // For every input that is not special, x * y * y lies within a few percent of one, so
    // fmul(0.5, t) is an exact exponent decrement that cannot leave the normal range.
    logic [FP_EXP_W-1:0] prod_exp;
    logic [FP_W-1:0] half;

    assign prod_exp = prod_xyy[FP_W-2-:FP_EXP_W];
    assign half = {prod_xyy[FP_W-1], prod_exp - FP_EXP_W'(1), prod_xyy[FP_FRAC_W-1:0]};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        half_valid_r <= '0;
      end else begin
        half_valid_r <= {half_valid_r[HALF_LAT-2:0], prod_xyy_valid};
      end
    end

    // correction 1.5 - t / 2
    logic [FP_W-1:0] corr;
    logic corr_valid;

    sq_fp_add u_sub (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(half_valid_r[HALF_LAT-1]),
        .i_a(THREE_HALVES),
        .i_b(half_hold_r[HALF_LAT-1]),
        .i_sub(1'b1),
        .o_valid(corr_valid),
        .o_y(corr)
    );

    // y * correction, where the last step multiplies a special result by one instead
    logic [FP_W-1:0] final_a;
    logic [FP_W-1:0] final_b;

    if (step == STEPS - 1) begin : g_last
      assign final_a = side_hold_r[Y_HOLD-1].special ? side_hold_r[Y_HOLD-1].y : y_hold_r[Y_HOLD-1];
      assign final_b = side_hold_r[Y_HOLD-1].special ? FP_ONE : corr;
    end else begin : g_inner
      assign final_a = y_hold_r[Y_HOLD-1];
      assign final_b = corr;
    end

    sq_fp_mul u_mul_yc (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(corr_valid),
        .i_a(final_a),
        .i_b(final_b),
        .o_valid(step_valid[step+1]),
        .o_y(step_y[step+1])
    );

    always_ff @(posedge i_clk) begin
      side_hold_r[0] <= step_side[step];
      for (int i = 1; i < SIDE_HOLD; i++) begin
        side_hold_r[i] <= side_hold_r[i-1];
      end
      y_hold_r[0] <= step_y[step];
      for (int i = 1; i < Y_HOLD; i++) begin
        y_hold_r[i] <= y_hold_r[i-1];
      end
      half_hold_r[0] <= half;
      for (int i = 1; i < HALF_LAT; i++) begin
        half_hold_r[i] <= half_hold_r[i-1];
      end
    end

    // x and the special flag to the next step
    if (step < STEPS - 1) begin : g_pass
      logic [FP_W-1:0] x_hold_r[STEP_LAT];

      always_ff @(posedge i_clk) begin
        x_hold_r[0] <= step_x[step];
        for (int i = 1; i < STEP_LAT; i++) begin
          x_hold_r[i] <= x_hold_r[i-1];
        end
      end

      assign step_x[step+1] = x_hold_r[STEP_LAT-1];
      assign step_side[step+1] = side_hold_r[STEP_LAT-1];
    end
  end

  assign o_valid = step_valid[STEPS];
  assign o_y = step_y[STEPS];

`ifndef SYNTHESIS
  logic [FP_RSQRT_LAT-1:0] valid_shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_shadow_r <= '0;
    end else begin
      valid_shadow_r <= {valid_shadow_r[FP_RSQRT_LAT-2:0], i_valid};
    end
  end

  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid == valid_shadow_r[FP_RSQRT_LAT-1])
  else $error("sq_fp_rsqrt result count differs from operand count");
  result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_y))
  else $error("sq_fp_rsqrt result unknown");

  for (genvar step = 0; step < STEPS; step++) begin : g_step_check
    halving_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_step[step].prod_xyy_valid && !g_step[step].side_hold_r[2*FP_MUL_LAT-1].special |->
        g_step[step].prod_exp inside {FP_EXP_W'(FP_BIAS - 1), FP_EXP_W'(FP_BIAS)})
    else $error("sq_fp_rsqrt x * y * y is far from one");
  end
`endif

endmodule
