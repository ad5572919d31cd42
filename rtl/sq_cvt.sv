module sq_cvt
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input cfg_t i_cfg,
    input logic i_term,

    // gram drain
    input logic i_gram_valid,
    input gram_row_t i_gram,

    // matrix to the inversion engine
    output logic o_mat_valid,
    output gj_mat_t o_mat,
    input logic i_mat_ready,
    output logic o_elem_valid,
    output gj_elem_t o_elem,
    input logic i_elem_ready,

    // second read-out of the inverse
    input  logic   i_rd_valid,
    input  gj_rd_t i_rd,
    output logic   o_rd_ready,

    // factors
    input logic i_fac_valid,
    input factor_t i_fac,
    output logic o_fac_ready,

    // coefficients to the array
    output logic o_coef_valid,
    output coef_t o_coef,
    input logic i_coef_ready,
    output logic o_coef_done_valid,
    output logic [GROUP_W-1:0] o_coef_done_group,

    // binary32 operators
    output logic o_fpu_req_valid,
    output fpu_req_t o_fpu_req,
    input logic i_fpu_req_ready,
    input fpu_rsp_t i_fpu_rsp,

    // downlink column-scale floor and record shifts to the factor unit
    output logic o_dmax_valid,
    output dl_dmax_t o_dmax,
    output logic o_shift_valid,
    output dl_shift_t o_shift,

    output logic o_idle
);

  logic load_idle;
  logic coef_idle;

  sq_cvt_load u_load (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_cfg(i_cfg),
      .i_term(i_term),
      .i_gram_valid(i_gram_valid),
      .i_gram(i_gram),
      .o_mat_valid(o_mat_valid),
      .o_mat(o_mat),
      .i_mat_ready(i_mat_ready),
      .o_elem_valid(o_elem_valid),
      .o_elem(o_elem),
      .i_elem_ready(i_elem_ready),
      .o_fpu_req_valid(o_fpu_req_valid),
      .o_fpu_req(o_fpu_req),
      .i_fpu_req_ready(i_fpu_req_ready),
      .i_fpu_rsp(i_fpu_rsp),
      .o_dmax_valid(o_dmax_valid),
      .o_dmax(o_dmax),
      .o_idle(load_idle)
  );

  sq_cvt_coef u_coef (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_term(i_term),
      .i_rd_valid(i_rd_valid),
      .i_rd(i_rd),
      .o_rd_ready(o_rd_ready),
      .i_fac_valid(i_fac_valid),
      .i_fac(i_fac),
      .o_fac_ready(o_fac_ready),
      .o_coef_valid(o_coef_valid),
      .o_coef(o_coef),
      .i_coef_ready(i_coef_ready),
      .o_coef_done_valid(o_coef_done_valid),
      .o_coef_done_group(o_coef_done_group),
      .o_shift_valid(o_shift_valid),
      .o_shift(o_shift),
      .o_idle(coef_idle)
  );

  assign o_idle = load_idle && coef_idle;

`ifndef SYNTHESIS
  mat_handshake_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_mat_valid && !i_mat_ready |=> o_mat_valid)
  else $error("sq_cvt: header withdrawn");
  coef_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term) o_coef_done_valid |-> $past(
      o_coef_valid && i_coef_ready && o_coef.last
  ))
  else $error("sq_cvt: group done without its last coefficient");
`endif

endmodule
