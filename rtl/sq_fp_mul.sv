module sq_fp_mul
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [FP_W-1:0] i_a,
    input logic [FP_W-1:0] i_b,
    output logic o_valid,
    output logic [FP_W-1:0] o_y
);

  localparam int unsigned HALF_W = FP_MANT_W / 2;
  localparam int unsigned PART_W = 2 * HALF_W;
  localparam int unsigned PROD_W = 2 * FP_MANT_W;
  localparam int unsigned EXP_W = FP_EXP_W + 2;

  // operand decode
  logic a_sign;
  logic b_sign;
  logic [FP_EXP_W-1:0] a_exp;
  logic [FP_EXP_W-1:0] b_exp;
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [FP_MANT_W-1:0] a_mant;
  logic [FP_MANT_W-1:0] b_mant;

  assign a_sign = i_a[FP_W-1];
  assign b_sign = i_b[FP_W-1];
  assign a_exp  = i_a[FP_W-2-:FP_EXP_W];
  assign b_exp  = i_b[FP_W-2-:FP_EXP_W];
  assign a_zero = a_exp == '0;
  assign b_zero = b_exp == '0;
  assign a_inf  = a_exp == FP_EXP_MAX && i_a[FP_FRAC_W-1:0] == '0;
  assign b_inf  = b_exp == FP_EXP_MAX && i_b[FP_FRAC_W-1:0] == '0;
  assign a_nan  = a_exp == FP_EXP_MAX && i_a[FP_FRAC_W-1:0] != '0;
  assign b_nan  = b_exp == FP_EXP_MAX && i_b[FP_FRAC_W-1:0] != '0;
  assign a_mant = {1'b1, i_a[FP_FRAC_W-1:0]};
  assign b_mant = {1'b1, i_b[FP_FRAC_W-1:0]};

  // stage 1: special cases, exponent sum, partial products
  logic s1_valid_r;
  logic s1_sign_r;
  logic s1_nan_r;
  logic s1_inf_r;
  logic s1_zero_r;
  logic signed [EXP_W-1:0] s1_exp_r;
  logic [PART_W-1:0] s1_part_hh_r;
  logic [PART_W-1:0] s1_part_hl_r;
  logic [PART_W-1:0] s1_part_lh_r;
  logic [PART_W-1:0] s1_part_ll_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_sign_r <= a_sign ^ b_sign;
    s1_nan_r <= a_nan || b_nan || (a_zero && b_inf) || (a_inf && b_zero);
    s1_inf_r <= a_inf || b_inf;
    s1_zero_r <= a_zero || b_zero;
    s1_exp_r <= EXP_W'($signed({2'b00, a_exp}) + $signed({2'b00, b_exp}) - EXP_W'(FP_BIAS));
    s1_part_hh_r <= PART_W'(a_mant[FP_MANT_W-1:HALF_W]) * PART_W'(b_mant[FP_MANT_W-1:HALF_W]);
    s1_part_hl_r <= PART_W'(a_mant[FP_MANT_W-1:HALF_W]) * PART_W'(b_mant[HALF_W-1:0]);
    s1_part_lh_r <= PART_W'(a_mant[HALF_W-1:0]) * PART_W'(b_mant[FP_MANT_W-1:HALF_W]);
    s1_part_ll_r <= PART_W'(a_mant[HALF_W-1:0]) * PART_W'(b_mant[HALF_W-1:0]);
  end

  // stage 2: product sum, one carry-save level ahead of a single carry-propagate add
  logic [PROD_W-1:0] sum_outer;
  logic [PROD_W-1:0] sum_cross_hl;
  logic [PROD_W-1:0] sum_cross_lh;
  logic [PROD_W-1:0] save_sum;
  logic [PROD_W-1:0] save_carry;
  logic [PROD_W-1:0] prod_nxt;

  assign sum_outer = {s1_part_hh_r, s1_part_ll_r};
  assign sum_cross_hl = PROD_W'(s1_part_hl_r) << HALF_W;
  assign sum_cross_lh = PROD_W'(s1_part_lh_r) << HALF_W;
  assign save_sum = sum_outer ^ sum_cross_hl ^ sum_cross_lh;
  assign save_carry = ((sum_outer & sum_cross_hl) | (sum_outer & sum_cross_lh) |
      (sum_cross_hl & sum_cross_lh)) << 1;
  assign prod_nxt = save_sum + save_carry;

  logic s2_valid_r;
  logic s2_sign_r;
  logic s2_nan_r;
  logic s2_inf_r;
  logic s2_zero_r;
  logic signed [EXP_W-1:0] s2_exp_r;
  logic [PROD_W-1:0] s2_prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_sign_r <= s1_sign_r;
    s2_nan_r  <= s1_nan_r;
    s2_inf_r  <= s1_inf_r;
    s2_zero_r <= s1_zero_r;
    s2_exp_r  <= s1_exp_r;
    s2_prod_r <= prod_nxt;
  end

  // stage 3: normalize, round, pack
  logic prod_high;
  logic signed [EXP_W-1:0] exp_norm;
  logic [FP_W-1:0] y_nxt;

  assign prod_high = s2_prod_r[PROD_W-1];
  assign exp_norm  = s2_exp_r + EXP_W'(prod_high);

  sq_fp_round #(
      .EXP_W(EXP_W)
  ) u_round (
      .i_nan(s2_nan_r),
      .i_inf(s2_inf_r),
      .i_inf_sign(s2_sign_r),
      .i_zero(s2_zero_r),
      .i_zero_sign(s2_sign_r),
      .i_sign(s2_sign_r),
      .i_exp(exp_norm),
      .i_mant(prod_high ? s2_prod_r[PROD_W-1-:FP_MANT_W] : s2_prod_r[PROD_W-2-:FP_MANT_W]),
      .i_guard(prod_high ? s2_prod_r[FP_MANT_W-1] : s2_prod_r[FP_MANT_W-2]),
      .i_sticky(prod_high ? |s2_prod_r[FP_MANT_W-2:0] : |s2_prod_r[FP_MANT_W-3:0]),
      .o_y(y_nxt)
  );

  logic valid_r;
  logic [FP_W-1:0] y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    y_r <= y_nxt;
  end

  assign o_valid = valid_r;
  assign o_y = y_r;

`ifndef SYNTHESIS
  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##FP_MUL_LAT o_valid)
  else $error("sq_fp_mul result missing");
  no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, FP_MUL_LAT))
  else $error("sq_fp_mul result without operands");
  result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_y))
  else $error("sq_fp_mul result unknown");
`endif

endmodule
