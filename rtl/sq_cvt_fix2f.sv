module sq_cvt_fix2f
  import sq_pkg::*;
#(
    parameter int unsigned IN_W   = ACC_W,
    parameter int unsigned FRAC   = 30,
    parameter int unsigned META_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [IN_W-1:0] i_value,
    input logic [META_W-1:0] i_meta,
    output logic o_valid,
    output logic [FP_W-1:0] o_y,
    output logic [META_W-1:0] o_meta
);

  localparam int unsigned LZ_W = $clog2(IN_W);
  localparam int unsigned TOP_EXP = FP_BIAS + IN_W - 1 - FRAC;
  localparam int unsigned ROUND_W = IN_W - FP_MANT_W;

  // stage 1: sign and magnitude
  logic s1_valid_r;
  logic s1_sign_r;
  logic [IN_W-1:0] s1_mag_r;
  logic [META_W-1:0] s1_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_sign_r <= i_value[IN_W-1];
    s1_mag_r  <= i_value[IN_W-1] ? IN_W'(-$signed(i_value)) : i_value;
    s1_meta_r <= i_meta;
  end

  // stage 2: leading zeros and normalization
  logic [LZ_W-1:0] lead_zeros;
  logic s2_valid_r;
  logic s2_sign_r;
  logic s2_zero_r;
  logic [LZ_W-1:0] s2_lead_zeros_r;
  logic [IN_W-1:0] s2_norm_r;
  logic [META_W-1:0] s2_meta_r;

  always_comb begin
    lead_zeros = '0;
    for (int bit_index = 0; bit_index < IN_W; bit_index++) begin
      if (s1_mag_r[bit_index]) begin
        lead_zeros = LZ_W'(IN_W - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_sign_r <= s1_sign_r;
    s2_zero_r <= s1_mag_r == '0;
    s2_lead_zeros_r <= lead_zeros;
    s2_norm_r <= s1_mag_r << lead_zeros;
    s2_meta_r <= s1_meta_r;
  end

  // stage 3: round to nearest even
  logic [FP_MANT_W-1:0] mant;
  logic guard;
  logic sticky;
  logic round_up;
  logic [FP_MANT_W:0] mant_rounded;
  logic [FP_EXP_W-1:0] exp_biased;
  logic [FP_W-1:0] result;
  logic s3_valid_r;
  logic [FP_W-1:0] s3_y_r;
  logic [META_W-1:0] s3_meta_r;

  assign mant = s2_norm_r[IN_W-1-:FP_MANT_W];
  assign guard = s2_norm_r[ROUND_W-1];
  assign sticky = |s2_norm_r[ROUND_W-2:0];
  assign round_up = guard && (sticky || mant[0]);
  assign mant_rounded = {1'b0, mant} + (FP_MANT_W + 1)'(round_up);
  assign exp_biased = FP_EXP_W'(TOP_EXP) - FP_EXP_W'(s2_lead_zeros_r) + FP_EXP_W'(mant_rounded[FP_MANT_W]);

  always_comb begin
    if (s2_zero_r) begin
      result = FP_ZERO;
    end else if (mant_rounded[FP_MANT_W]) begin
      result = {s2_sign_r, exp_biased, FP_FRAC_W'(0)};
    end else begin
      result = {s2_sign_r, exp_biased, mant_rounded[FP_FRAC_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_y_r <= result;
    s3_meta_r <= s2_meta_r;
  end

  assign o_valid = s3_valid_r;
  assign o_y = s3_y_r;
  assign o_meta = s3_meta_r;

  // the exponent range of the input never leaves the normal range
  if (TOP_EXP > FP_EXP_MAX_FINITE || FP_BIAS <= FRAC || IN_W <= FP_MANT_W + 1) begin : g_range_check
    $error("sq_cvt_fix2f: IN_W and FRAC give results outside the normal range");
  end

`ifndef SYNTHESIS
  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##CVT_FIX2F_LAT o_valid)
  else $error("sq_cvt_fix2f result missing at CVT_FIX2F_LAT");
  no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_valid, CVT_FIX2F_LAT
  ))
  else $error("sq_cvt_fix2f result without operand");
`endif

endmodule
