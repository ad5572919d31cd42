package sq_gj_pkg;

  import sq_pkg::*;

  localparam int unsigned GJ_MAX_N = MAX_LAYERS;
  localparam int unsigned GJ_SLOTS = MAT_SLOTS;
  localparam int unsigned GJ_MAG2_LAT = 1 + FP_MUL_LAT + FP_ADD_LAT;

  localparam logic [CPLX_FP_W-1:0] GJ_CPLX_ZERO = '0;
  localparam logic [CPLX_FP_W-1:0] GJ_CPLX_NEG_ZERO = {
    1'b1, {(FP_W - 1) {1'b0}}, 1'b1, {(FP_W - 1) {1'b0}}
  };

  typedef enum logic [3:0] {
    SLOT_FREE   = 4'd0,
    SLOT_LOAD   = 4'd1,
    SLOT_PIVOT  = 4'd2,
    SLOT_RECIP  = 4'd3,
    SLOT_NORM   = 4'd4,
    SLOT_ELIM   = 4'd5,
    SLOT_FAIL   = 4'd6,
    SLOT_RELOAD = 4'd7,
    SLOT_DONE   = 4'd8,
    SLOT_READ   = 4'd9,
    SLOT_RETRY  = 4'd10
  } gj_slot_state_e;

  // the sign bit takes no part in the test
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp_is_nan(input logic [FP_W-1:0] x);
    return (x[30:23] == 8'hff) && (x[22:0] != '0);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // sign flip that leaves the canonical nan alone
  function automatic logic [FP_W-1:0] fp_neg(input logic [FP_W-1:0] x);
    return fp_is_nan(x) ? x : {~x[31], x[30:0]};
  endfunction

  function automatic logic [CPLX_FP_W-1:0] cplx_neg(input logic [CPLX_FP_W-1:0] x);
    return {fp_neg(x[63:32]), fp_neg(x[31:0])};
  endfunction

  // binary32 a <= b with subnormals read as zeros of their sign and nan unordered
  function automatic logic fp_le(input logic [FP_W-1:0] a, input logic [FP_W-1:0] b);
    logic a_zero;
    logic b_zero;
    logic [FP_W-1:0] a_key;
    logic [FP_W-1:0] b_key;
    a_zero = (a[30:23] == 8'h00);
    b_zero = (b[30:23] == 8'h00);
    a_key  = a_zero ? 32'h8000_0000 : (a[31] ? ~a : {1'b1, a[30:0]});
    b_key  = b_zero ? 32'h8000_0000 : (b[31] ? ~b : {1'b1, b[30:0]});
    if (fp_is_nan(a) || fp_is_nan(b)) begin
      return 1'b0;
    end
    return a_key <= b_key;
  endfunction

endpackage
