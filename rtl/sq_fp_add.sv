module sq_fp_add
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [FP_W-1:0] i_a,
    input logic [FP_W-1:0] i_b,
    input logic i_sub,
    output logic o_valid,
    output logic [FP_W-1:0] o_y
);

  // mantissa with guard, round and sticky bits, plus a carry bit for the sum
  localparam int unsigned EXT_W = FP_MANT_W + 3;
  localparam int unsigned SUM_W = EXT_W + 1;
  localparam int unsigned SHIFT_CAP = 31;
  localparam int unsigned ALIGN_SHIFT_W = $clog2(SHIFT_CAP + 1);
  localparam int unsigned ALIGN_W = FP_MANT_W + SHIFT_CAP + 1;
  localparam int unsigned LZC_W = $clog2(SUM_W + 1);
  localparam int unsigned LZC_PAD_W = 1 << LZC_W;
  localparam int unsigned EXP_W = FP_EXP_W + 2;

  // operand decode
  logic a_sign;
  logic b_sign;
  logic [FP_EXP_W-1:0] a_exp;
  logic [FP_EXP_W-1:0] b_exp;
  logic [FP_FRAC_W-1:0] a_frac;
  logic [FP_FRAC_W-1:0] b_frac;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;
  logic [FP_W-2:0] a_mag;
  logic [FP_W-2:0] b_mag;
  logic a_bigger;

  assign a_sign = i_a[FP_W-1];
  assign b_sign = i_b[FP_W-1] ^ i_sub;
  assign a_exp = i_a[FP_W-2-:FP_EXP_W];
  assign b_exp = i_b[FP_W-2-:FP_EXP_W];
  assign a_inf = a_exp == FP_EXP_MAX && i_a[FP_FRAC_W-1:0] == '0;
  assign b_inf = b_exp == FP_EXP_MAX && i_b[FP_FRAC_W-1:0] == '0;
  assign a_nan = a_exp == FP_EXP_MAX && i_a[FP_FRAC_W-1:0] != '0;
  assign b_nan = b_exp == FP_EXP_MAX && i_b[FP_FRAC_W-1:0] != '0;

  // subnormal inputs become zeros of the same sign
  assign a_frac = a_exp == '0 ? '0 : i_a[FP_FRAC_W-1:0];
  assign b_frac = b_exp == '0 ? '0 : i_b[FP_FRAC_W-1:0];
  assign a_mag = {a_exp, a_frac};
  assign b_mag = {b_exp, b_frac};
  assign a_bigger = a_mag >= b_mag;

  // stage 1: order by magnitude and align the smaller operand
  logic [FP_EXP_W:0] exp_diff_ab;
  logic [FP_EXP_W-1:0] exp_diff;
  logic [ALIGN_SHIFT_W-1:0] shift;
  logic [FP_MANT_W-1:0] small_mant;
  logic [ALIGN_W-1:0] aligned;

  // the shift comes from the exponents alone, so it does not wait for the magnitude compare
  assign exp_diff_ab = {1'b0, a_exp} - {1'b0, b_exp};
  assign exp_diff = exp_diff_ab[FP_EXP_W] ? b_exp - a_exp : exp_diff_ab[FP_EXP_W-1:0];
  assign shift = exp_diff > FP_EXP_W'(SHIFT_CAP) ? ALIGN_SHIFT_W'(SHIFT_CAP) :
      exp_diff[ALIGN_SHIFT_W-1:0];
  assign small_mant = a_bigger ? {b_exp != '0, b_frac} : {a_exp != '0, a_frac};
  assign aligned = {small_mant, {(ALIGN_W - FP_MANT_W) {1'b0}}} >> shift;

  logic s1_valid_r;
  logic s1_nan_r;
  logic s1_inf_r;
  logic s1_inf_sign_r;
  logic s1_sign_r;
  logic s1_both_neg_r;
  logic s1_eff_sub_r;
  logic [FP_EXP_W-1:0] s1_exp_r;
  logic [EXT_W-1:0] s1_big_r;
  logic [EXT_W-1:0] s1_small_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_nan_r <= a_nan || b_nan || (a_inf && b_inf && a_sign != b_sign);
    s1_inf_r <= a_inf || b_inf;
    s1_inf_sign_r <= a_inf ? a_sign : b_sign;
    s1_sign_r <= a_bigger ? a_sign : b_sign;
    s1_both_neg_r <= a_sign && b_sign;
    s1_eff_sub_r <= a_sign != b_sign;
    s1_exp_r <= a_bigger ? a_exp : b_exp;
    s1_big_r <= a_bigger ? {a_exp != '0, a_frac, 3'b000} : {b_exp != '0, b_frac, 3'b000};
    s1_small_r <= {aligned[ALIGN_W-1-:EXT_W-1], |aligned[ALIGN_W-EXT_W:0]};
  end

  // stage 2: add and count leading zeros
  logic [SUM_W-1:0] sum;
  logic [LZC_PAD_W-1:0] sum_padded;
  logic [LZC_W-1:0] lead_zeros;

  assign sum = s1_eff_sub_r ? {1'b0, s1_big_r} - {1'b0, s1_small_r} :
      {1'b0, s1_big_r} + {1'b0, s1_small_r};
  assign sum_padded = {sum, {(LZC_PAD_W - SUM_W) {1'b1}}};

  // pairwise merge tree, node (zero, count) per group of 2^level bits
  logic [LZC_PAD_W-1:0] group_zero[LZC_W];
  logic [LZC_W-1:0] group_count[LZC_W][LZC_PAD_W];

  always_comb begin
    for (int i = 0; i < LZC_PAD_W; i++) begin
      group_count[0][i] = '0;
      group_zero[0][i]  = 1'b0;
    end
    for (int i = 0; i < LZC_PAD_W / 2; i++) begin
      group_zero[0][i]  = !sum_padded[2*i+1] && !sum_padded[2*i];
      group_count[0][i] = LZC_W'(!sum_padded[2*i+1]);
    end
    for (int level = 1; level < LZC_W; level++) begin
      for (int i = 0; i < LZC_PAD_W; i++) begin
        group_count[level][i] = '0;
        group_zero[level][i]  = 1'b0;
      end
      for (int i = 0; i < (LZC_PAD_W >> (level + 1)); i++) begin
        group_zero[level][i] = group_zero[level-1][2*i+1] && group_zero[level-1][2*i];
        group_count[level][i] = group_zero[level-1][2*i+1] ?
            group_count[level-1][2*i] | LZC_W'(1 << level) : group_count[level-1][2*i+1];
      end
    end
  end

  // the padding ones cap the count at SUM_W, which only a zero sum reaches
  assign lead_zeros = group_count[LZC_W-1][0];

  logic s2_valid_r;
  logic s2_nan_r;
  logic s2_inf_r;
  logic s2_inf_sign_r;
  logic s2_sign_r;
  logic s2_both_neg_r;
  logic s2_zero_r;
  logic [FP_EXP_W-1:0] s2_exp_r;
  logic [SUM_W-1:0] s2_sum_r;
  logic [LZC_W-1:0] s2_lead_zeros_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_nan_r <= s1_nan_r;
    s2_inf_r <= s1_inf_r;
    s2_inf_sign_r <= s1_inf_sign_r;
    s2_sign_r <= s1_sign_r;
    s2_both_neg_r <= s1_both_neg_r;
    s2_zero_r <= sum == '0;
    s2_exp_r <= s1_exp_r;
    s2_sum_r <= sum;
    s2_lead_zeros_r <= lead_zeros;
  end

  // stage 3: normalize, round, pack
  logic [SUM_W-1:0] norm;
  logic signed [EXP_W-1:0] exp_norm;
  logic [FP_W-1:0] y_nxt;

  assign norm = s2_sum_r << s2_lead_zeros_r;
  assign exp_norm = $signed({2'b00, s2_exp_r}) + 1 - $signed(EXP_W'(s2_lead_zeros_r));

  sq_fp_round #(
      .EXP_W(EXP_W)
  ) u_round (
      .i_nan(s2_nan_r),
      .i_inf(s2_inf_r),
      .i_inf_sign(s2_inf_sign_r),
      .i_zero(s2_zero_r),
      .i_zero_sign(s2_both_neg_r),
      .i_sign(s2_sign_r),
      .i_exp(exp_norm),
      .i_mant(norm[SUM_W-1-:FP_MANT_W]),
      .i_guard(norm[SUM_W-1-FP_MANT_W]),
      .i_sticky(|norm[SUM_W-2-FP_MANT_W:0]),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##FP_ADD_LAT o_valid)
  else $error("sq_fp_add result missing");
  no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, FP_ADD_LAT))
  else $error("sq_fp_add result without operands");
  result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_y))
  else $error("sq_fp_add result unknown");
`endif

endmodule
