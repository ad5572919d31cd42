module sq_fp_round
  import sq_pkg::*;
#(
    parameter int unsigned EXP_W = FP_EXP_W + 2
) (
    input logic i_nan,
    input logic i_inf,
    input logic i_inf_sign,
    input logic i_zero,
    input logic i_zero_sign,
    input logic i_sign,
    input logic signed [EXP_W-1:0] i_exp,
    input logic [FP_MANT_W-1:0] i_mant,
    input logic i_guard,
    input logic i_sticky,
    output logic [FP_W-1:0] o_y
);

  // round to nearest even
  logic round_up;
  logic [FP_MANT_W:0] mant_rounded;
  logic signed [EXP_W-1:0] exp_rounded;

  assign round_up = i_guard && (i_sticky || i_mant[0]);
  assign mant_rounded = {1'b0, i_mant} + (FP_MANT_W + 1)'(round_up);
  assign exp_rounded = i_exp + EXP_W'(mant_rounded[FP_MANT_W]);

  // specials, flush before rounding, overflow, pack
  always_comb begin
    if (i_nan) begin
      o_y = FP_QNAN;
    end else if (i_inf) begin
      o_y = {i_inf_sign, FP_POS_INF[FP_W-2:0]};
    end else if (i_zero) begin
      o_y = {i_zero_sign, {(FP_W - 1) {1'b0}}};
    end else if (i_exp <= 0) begin
      o_y = {i_sign, {(FP_W - 1) {1'b0}}};
    end else if (exp_rounded >= EXP_W'(FP_EXP_MAX)) begin
      o_y = {i_sign, FP_POS_INF[FP_W-2:0]};
    end else if (mant_rounded[FP_MANT_W]) begin
      o_y = {i_sign, exp_rounded[FP_EXP_W-1:0], {FP_FRAC_W{1'b0}}};
    end else begin
      o_y = {i_sign, exp_rounded[FP_EXP_W-1:0], mant_rounded[FP_FRAC_W-1:0]};
    end
  end

endmodule
