// operand build, cells and coefficient store with ports only, the proof script makes their outputs
// free

module sq_array_stage
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input arr_det_rd_t i_det_land,
    input logic [1:0][SMP_DATA_W-1:0] i_smp_data,
    input logic [1:0][SMP_DATA_W-1:0] i_flt_data,

    input arr_ch_rd_t i_ch_land,
    input arr_ch_rd_t i_ch_land_early,
    input logic [SMP_DATA_W-1:0] i_ch_data,

    input arr_op_t i_op,
    input logic [D/2-1:0][CPLX16_W-1:0] i_coef_col,
    input logic [D/2-1:0][CPLX16_W-1:0] i_coef_col_high,
    output logic [3:0][D/2-1:0][CPLX16_W-1:0] o_row,
    output logic [3:0][D/2-1:0][CPLX16_W-1:0] o_col,
    output logic o_acc,
    output logic o_first,
    output logic o_last,
    output logic o_conj_row,
    output logic o_conj_out
);
endmodule

module sq_array_quad
  import sq_pkg::*;
#(
    parameter int unsigned Q = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [Q-1:0][CPLX16_W-1:0] i_row,
    input logic [Q-1:0][CPLX16_W-1:0] i_col,
    input logic i_acc,
    input logic i_first,
    input logic i_last,
    input logic i_conj_row,
    input logic i_conj_out,
    output logic [Q-1:0][Q-1:0][CPLX_ACC_W-1:0] o_shadow
);
endmodule

module sq_array_coef
  import sq_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_wide,

    input  logic  i_coef_valid,
    input  coef_t i_coef,
    output logic  o_coef_ready,

    input logic i_rd_slot,
    input logic [LAYER_W-1:0] i_rd_row,
    input logic [MAT_IDX_W-1:0] i_rd_col,
    output logic [D/2-1:0][CPLX16_W-1:0] o_col,
    output logic [D/2-1:0][CPLX16_W-1:0] o_col_high,

    input logic i_shift_slot,
    output logic signed [MAX_LAYERS-1:0][SHIFT_W-1:0] o_shift,

    input logic i_release,
    input logic i_release_slot
);
endmodule
