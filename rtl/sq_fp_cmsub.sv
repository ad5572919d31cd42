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

  localparam int unsigned C_DELAY = FP_MUL_LAT + FP_ADD_LAT;

  // products
  logic [FP_W-1:0] prod_rr;
  logic [FP_W-1:0] prod_ii;
  logic [FP_W-1:0] prod_ri;
  logic [FP_W-1:0] prod_ir;
  logic [3:0] prod_valid;

  sq_fp_mul u_mul_rr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_a(i_a[FP_W-1:0]),
      .i_b(i_b[FP_W-1:0]),
      .o_valid(prod_valid[0]),
      .o_y(prod_rr)
  );

  sq_fp_mul u_mul_ii (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_a(i_a[CPLX_FP_W-1:FP_W]),
      .i_b(i_b[CPLX_FP_W-1:FP_W]),
      .o_valid(prod_valid[1]),
      .o_y(prod_ii)
  );

  sq_fp_mul u_mul_ri (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_a(i_a[FP_W-1:0]),
      .i_b(i_b[CPLX_FP_W-1:FP_W]),
      .o_valid(prod_valid[2]),
      .o_y(prod_ri)
  );

  sq_fp_mul u_mul_ir (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_a(i_a[CPLX_FP_W-1:FP_W]),
      .i_b(i_b[FP_W-1:0]),
      .o_valid(prod_valid[3]),
      .o_y(prod_ir)
  );

  // complex product
  logic [FP_W-1:0] ab_re;
  logic [FP_W-1:0] ab_im;
  logic [1:0] ab_valid;

  sq_fp_add u_add_re (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(prod_valid[0]),
      .i_a(prod_rr),
      .i_b(prod_ii),
      .i_sub(1'b1),
      .o_valid(ab_valid[0]),
      .o_y(ab_re)
  );

  sq_fp_add u_add_im (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(prod_valid[2]),
      .i_a(prod_ri),
      .i_b(prod_ir),
      .i_sub(1'b0),
      .o_valid(ab_valid[1]),
      .o_y(ab_im)
  );

  // c waits for the product
  logic [CPLX_FP_W-1:0] c_delay_r[C_DELAY];

  always_ff @(posedge i_clk) begin
    c_delay_r[0] <= i_c;
    for (int i = 1; i < C_DELAY; i++) begin
      c_delay_r[i] <= c_delay_r[i-1];
    end
  end

  // c minus product
  logic [1:0] y_valid;

  sq_fp_add u_sub_re (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ab_valid[0]),
      .i_a(c_delay_r[C_DELAY-1][FP_W-1:0]),
      .i_b(ab_re),
      .i_sub(1'b1),
      .o_valid(y_valid[0]),
      .o_y(o_y[FP_W-1:0])
  );

  sq_fp_add u_sub_im (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ab_valid[1]),
      .i_a(c_delay_r[C_DELAY-1][CPLX_FP_W-1:FP_W]),
      .i_b(ab_im),
      .i_sub(1'b1),
      .o_valid(y_valid[1]),
      .o_y(o_y[CPLX_FP_W-1:FP_W])
  );

  assign o_valid = y_valid[0];

`ifndef SYNTHESIS
  products_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prod_valid == '0 || prod_valid == '1)
  else $error("sq_fp_cmsub products out of step");
  sums_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ab_valid[0] == ab_valid[1])
  else $error("sq_fp_cmsub sums out of step");
  results_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) y_valid[0] == y_valid[1])
  else $error("sq_fp_cmsub results out of step");
  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##FP_CMSUB_LAT o_valid)
  else $error("sq_fp_cmsub result missing");
  no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(i_valid, FP_CMSUB_LAT))
  else $error("sq_fp_cmsub result without operands");
  result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_y))
  else $error("sq_fp_cmsub result unknown");
`endif

endmodule
