// datapath units with ports only, the proof script makes their outputs free

module sq_fp_cmsub
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [CPLX_FP_W-1:0] i_c,
    input logic [CPLX_FP_W-1:0] i_a,
    input logic [CPLX_FP_W-1:0] i_b,
    output logic o_valid,
    output logic [CPLX_FP_W-1:0] o_y
);
endmodule

module sq_gj_store
  import sq_pkg::*;
  import sq_gj_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_lane_re,
    input logic [MAT_SLOT_W-1:0] i_lane_rslot,
    input logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] i_lane_raddr,
    output logic [LANES-1:0][CPLX_FP_W-1:0] o_lane_rdata,
    input logic i_lane_we,
    input logic [MAT_SLOT_W-1:0] i_lane_wslot,
    input logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] i_lane_waddr,
    input logic [LANES-1:0] i_lane_wmask,
    input logic [LANES-1:0][CPLX_FP_W-1:0] i_lane_wdata,
    input logic i_load_we,
    input logic [MAT_SLOT_W-1:0] i_load_slot,
    input logic [$clog2(LANES)-1:0] i_load_bank,
    input logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] i_load_addr,
    input logic [CPLX_FP_W-1:0] i_load_data,
    input logic i_out_re,
    input logic [MAT_SLOT_W-1:0] i_out_slot,
    input logic [$clog2(LANES)-1:0] i_out_bank,
    input logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] i_out_addr,
    output logic [CPLX_FP_W-1:0] o_out_rdata
);
endmodule

module sq_gj_mag2
  import sq_pkg::*;
#(
    parameter int unsigned SIDE_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_valid,
    input logic [CPLX_FP_W-1:0] i_value,
    input logic [SIDE_W-1:0] i_side,
    output logic o_valid,
    output logic [FP_W-1:0] o_mag,
    output logic [CPLX_FP_W-1:0] o_value,
    output logic [SIDE_W-1:0] o_side
);
endmodule

module sq_gj_pivot
  import sq_pkg::*;
  import sq_gj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic [GJ_SLOTS-1:0] i_req,
    input logic [GJ_SLOTS-1:0][FP_W-1:0] i_mag,
    input logic [GJ_SLOTS-1:0][FP_W-1:0] i_thresh,
    input logic [GJ_SLOTS-1:0][CPLX_FP_W-1:0] i_value,
    output logic [GJ_SLOTS-1:0] o_grant,
    output logic o_fail_valid,
    output logic [MAT_SLOT_W-1:0] o_fail_slot,
    output logic o_inv_valid,
    output logic [MAT_SLOT_W-1:0] o_inv_slot,
    output logic [CPLX_FP_W-1:0] o_inv
);
endmodule
