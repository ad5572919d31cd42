module sq_fp_recip
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [FP_W-1:0] i_x,
    output logic o_valid,
    output logic [FP_W-1:0] o_y
);

  localparam logic [FP_EXP_W-1:0] SEED_EXP_BASE = 8'd253;
  localparam int unsigned STEP_LAT = 2 * FP_MUL_LAT + FP_ADD_LAT;
  localparam int unsigned SEED_HOLD = FP_MUL_LAT + FP_ADD_LAT;
  localparam int unsigned SIDE_HOLD = STEP_LAT + SEED_HOLD;

  // decode and seed
  logic x_sign;
  logic [FP_EXP_W-1:0] x_exp;
  logic [FP_SEED_W-1:0] seed;
  logic special;
  logic [FP_W-1:0] special_y;

  assign x_sign = i_x[FP_W-1];
  assign x_exp  = i_x[FP_W-2-:FP_EXP_W];

  sq_fp_recip_seed u_seed (
      .i_index(i_x[FP_FRAC_W-1-:FP_SEED_IDX_W]),
      .o_seed (seed)
  );

  always_comb begin
    special = 1'b1;
    if (x_exp == '0) begin
      special_y = {x_sign, FP_POS_INF[FP_W-2:0]};
    end else if (x_exp == FP_EXP_MAX && i_x[FP_FRAC_W-1:0] != '0) begin
      special_y = FP_QNAN;
    end else if (x_exp >= SEED_EXP_BASE) begin
      special_y = {x_sign, {(FP_W - 1) {1'b0}}};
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
  side_t seed_side_r;
  logic [FP_W-1:0] seed_y_r;
  logic [FP_W-1:0] seed_mag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_valid_r <= 1'b0;
    end else begin
      seed_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    seed_mag_r <= {1'b0, i_x[FP_W-2:0]};
    seed_y_r <= {1'b0, SEED_EXP_BASE - x_exp, seed, {(FP_FRAC_W - FP_SEED_W) {1'b0}}};
    seed_side_r.special <= special;
    seed_side_r.y <= special ? special_y : {x_sign, {(FP_W - 1) {1'b0}}};
  end

  // the sign and special result travel beside the iterations
  side_t side_r[SIDE_HOLD];
  logic [FP_W-1:0] mag_r[STEP_LAT];
  logic [FP_W-1:0] seed_hold_r[SEED_HOLD];
  logic [FP_W-1:0] first_hold_r[SEED_HOLD];

  // first step
  logic [FP_W-1:0] prod_a;
  logic prod_a_valid;
  logic [FP_W-1:0] corr_a;
  logic corr_a_valid;
  logic [FP_W-1:0] first;
  logic first_valid;

  sq_fp_mul u_mul_a (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(seed_valid_r),
      .i_a(seed_mag_r),
      .i_b(seed_y_r),
      .o_valid(prod_a_valid),
      .o_y(prod_a)
  );

  sq_fp_add u_sub_a (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(prod_a_valid),
      .i_a(FP_TWO),
      .i_b(prod_a),
      .i_sub(1'b1),
      .o_valid(corr_a_valid),
      .o_y(corr_a)
  );

  sq_fp_mul u_mul_b (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(corr_a_valid),
      .i_a(seed_hold_r[SEED_HOLD-1]),
      .i_b(corr_a),
      .o_valid(first_valid),
      .o_y(first)
  );

  // second step
  logic [FP_W-1:0] prod_c;
  logic prod_c_valid;
  logic [FP_W-1:0] corr_c;
  logic corr_c_valid;
  logic [FP_W-1:0] final_a;
  logic [FP_W-1:0] final_b;

  sq_fp_mul u_mul_c (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(first_valid),
      .i_a(mag_r[STEP_LAT-1]),
      .i_b(first),
      .o_valid(prod_c_valid),
      .o_y(prod_c)
  );

  sq_fp_add u_sub_c (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(prod_c_valid),
      .i_a(FP_TWO),
      .i_b(prod_c),
      .i_sub(1'b1),
      .o_valid(corr_c_valid),
      .o_y(corr_c)
  );

  // A special input is multiplied by one on the last multiplier, so every result leaves from
  // its output register.
  assign final_a = side_r[SIDE_HOLD-1].special ? side_r[SIDE_HOLD-1].y :
      {side_r[SIDE_HOLD-1].y[FP_W-1], first_hold_r[SEED_HOLD-1][FP_W-2:0]};
  assign final_b = side_r[SIDE_HOLD-1].special ? FP_ONE : corr_c;

  sq_fp_mul u_mul_d (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(corr_c_valid),
      .i_a(final_a),
      .i_b(final_b),
      .o_valid(o_valid),
      .o_y(o_y)
  );

  // operand delay lines
  always_ff @(posedge i_clk) begin
    side_r[0] <= seed_side_r;
    for (int i = 1; i < SIDE_HOLD; i++) begin
      side_r[i] <= side_r[i-1];
    end
    mag_r[0] <= seed_mag_r;
    for (int i = 1; i < STEP_LAT; i++) begin
      mag_r[i] <= mag_r[i-1];
    end
    seed_hold_r[0]  <= seed_y_r;
    first_hold_r[0] <= first;
    for (int i = 1; i < SEED_HOLD; i++) begin
      seed_hold_r[i]  <= seed_hold_r[i-1];
      first_hold_r[i] <= first_hold_r[i-1];
    end
  end

`ifndef SYNTHESIS
  logic [FP_RECIP_LAT-1:0] valid_shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_shadow_r <= '0;
    end else begin
      valid_shadow_r <= {valid_shadow_r[FP_RECIP_LAT-2:0], i_valid};
    end
  end

  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid == valid_shadow_r[FP_RECIP_LAT-1])
  else $error("sq_fp_recip result count differs from operand count");
`endif

endmodule
