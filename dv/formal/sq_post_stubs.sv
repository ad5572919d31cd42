// datapath unit with ports only, the proof script makes its outputs free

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
endmodule
