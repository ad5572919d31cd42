module sq_cvt_f2fix
  import sq_pkg::*;
#(
    parameter int unsigned SHIFT_IN_W = 10,
    parameter int unsigned META_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [FP_W-1:0] i_x,
    input logic signed [SHIFT_IN_W-1:0] i_shift,
    input logic [META_W-1:0] i_meta,
    output logic o_valid,
    output logic signed [SAMPLE_W-1:0] o_y,
    output logic [META_W-1:0] o_meta
);

  localparam int unsigned POS_W = SHIFT_IN_W + 3;
  localparam int unsigned SHIFT_CAP = FP_MANT_W;
  localparam int unsigned SHAMT_W = $clog2(SHIFT_CAP + 1);
  localparam int unsigned SM_W = FP_MANT_W + 1;
  localparam int unsigned SUM_W = SM_W + 1;
  localparam logic signed [SAMPLE_W-1:0] SAT_POS = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAT_NEG = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    CLS_ZERO  = 2'd0,
    CLS_SAT   = 2'd1,
    CLS_SHIFT = 2'd2
  } class_e;

  // stage 1: decode and classify
  logic sign;
  logic [FP_EXP_W-1:0] exponent;
  logic [FP_FRAC_W-1:0] frac;
  logic [FP_MANT_W-1:0] mant;
  logic signed [POS_W-1:0] position;
  class_e cls;

  assign sign = i_x[FP_W-1];
  assign exponent = i_x[FP_W-2-:FP_EXP_W];
  assign frac = i_x[FP_FRAC_W-1:0];
  assign mant = {1'b1, frac};
  assign position = POS_W'($signed(
      {1'b0, exponent}
  )) - POS_W'(FP_BIAS + FP_FRAC_W) + POS_W'(i_shift);

  always_comb begin
    if (exponent == '0) begin
      cls = CLS_ZERO;
    end else if (exponent == FP_EXP_MAX) begin
      cls = frac == '0 ? CLS_SAT : CLS_ZERO;
    end else if (position >= 0) begin
      cls = CLS_SAT;
    end else if (position < -POS_W'(SHIFT_CAP)) begin
      cls = CLS_ZERO;
    end else begin
      cls = CLS_SHIFT;
    end
  end

  logic s1_valid_r;
  class_e s1_cls_r;
  logic s1_sign_r;
  logic signed [SM_W-1:0] s1_mant_r;
  logic [SHAMT_W-1:0] s1_shift_r;
  logic [META_W-1:0] s1_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_cls_r   <= cls;
    s1_sign_r  <= sign;
    s1_mant_r  <= sign ? -$signed({1'b0, mant}) : $signed({1'b0, mant});
    s1_shift_r <= SHAMT_W'(-position);
    s1_meta_r  <= i_meta;
  end

  // stage 2: round half up by the right shift
  logic signed [SUM_W-1:0] half;
  logic signed [SUM_W-1:0] sum;

  assign half = SUM_W'(1) <<< (s1_shift_r - 1'b1);
  assign sum  = SUM_W'(s1_mant_r) + half;

  logic s2_valid_r;
  class_e s2_cls_r;
  logic s2_sign_r;
  logic signed [SUM_W-1:0] s2_value_r;
  logic [META_W-1:0] s2_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_cls_r   <= s1_cls_r;
    s2_sign_r  <= s1_sign_r;
    s2_value_r <= sum >>> s1_shift_r;
    s2_meta_r  <= s1_meta_r;
  end

  // stage 3: saturate
  logic signed [SAMPLE_W-1:0] result;

  always_comb begin
    case (s2_cls_r)
      CLS_SAT: result = s2_sign_r ? SAT_NEG : SAT_POS;
      CLS_SHIFT: begin
        if (s2_value_r > SUM_W'(SAT_POS)) begin
          result = SAT_POS;
        end else if (s2_value_r < SUM_W'(SAT_NEG)) begin
          result = SAT_NEG;
        end else begin
          result = SAMPLE_W'(s2_value_r);
        end
      end
      default: result = '0;
    endcase
  end

  logic s3_valid_r;
  logic signed [SAMPLE_W-1:0] s3_y_r;
  logic [META_W-1:0] s3_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_y_r    <= result;
    s3_meta_r <= s2_meta_r;
  end

  assign o_valid = s3_valid_r;
  assign o_y = s3_y_r;
  assign o_meta = s3_meta_r;

endmodule
