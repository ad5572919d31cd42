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

  // sign flip that leaves the canonical nan alone
  function automatic logic [FP_W-1:0] fp_neg(input logic [FP_W-1:0] x);
    return fp_is_nan(x) ? x : {~x[31], x[30:0]};
  endfunction

  function automatic logic [CPLX_FP_W-1:0] cplx_neg(input logic [CPLX_FP_W-1:0] x);
    return {fp_neg(x[63:32]), fp_neg(x[31:0])};
  endfunction

endpackage
