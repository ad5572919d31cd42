module sq_cvt_flush_prove
  import sq_pkg::*;
#(
    // cycles from an operator request to its response, the longest latency of sq_fpu
    parameter int unsigned RSP_MAX = FPU_MAX_LAT
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input cfg_t i_cfg,
    input logic i_term,
    input logic i_gram_valid,
    input gram_row_t i_gram,
    input logic i_mat_ready,
    input logic i_elem_ready,
    input logic i_rd_valid,
    input gj_rd_t i_rd,
    input logic i_fac_valid,
    input factor_t i_fac,
    input logic i_coef_ready,
    input logic i_fpu_req_ready,
    input fpu_rsp_t i_fpu_rsp
);

  localparam int unsigned W = 16;

  logic mat_valid;
  gj_mat_t mat;
  logic elem_valid;
  gj_elem_t elem;
  logic rd_ready;
  logic fac_ready;
  logic coef_valid;
  coef_t coef;
  logic coef_done_valid;
  logic [GROUP_W-1:0] coef_done_group;
  logic fpu_req_valid;
  fpu_req_t fpu_req;
  logic dmax_valid;
  dl_dmax_t dmax;
  logic shift_valid;
  dl_shift_t shift;
  logic idle;

  sq_cvt u_cvt (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_cfg(i_cfg),
      .i_term(i_term),
      .i_gram_valid(i_gram_valid),
      .i_gram(i_gram),
      .o_mat_valid(mat_valid),
      .o_mat(mat),
      .i_mat_ready(i_mat_ready),
      .o_elem_valid(elem_valid),
      .o_elem(elem),
      .i_elem_ready(i_elem_ready),
      .i_rd_valid(i_rd_valid),
      .i_rd(i_rd),
      .o_rd_ready(rd_ready),
      .i_fac_valid(i_fac_valid),
      .i_fac(i_fac),
      .o_fac_ready(fac_ready),
      .o_coef_valid(coef_valid),
      .o_coef(coef),
      .i_coef_ready(i_coef_ready),
      .o_coef_done_valid(coef_done_valid),
      .o_coef_done_group(coef_done_group),
      .o_fpu_req_valid(fpu_req_valid),
      .o_fpu_req(fpu_req),
      .i_fpu_req_ready(i_fpu_req_ready),
      .i_fpu_rsp(i_fpu_rsp),
      .o_dmax_valid(dmax_valid),
      .o_dmax(dmax),
      .o_shift_valid(shift_valid),
      .o_shift(shift),
      .o_idle(idle)
  );

  logic term_r;
  logic [W-1:0] term_clock_r;

  sq_formal_term #(
      .W(W)
  ) u_term (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_end(1'b0),
      .o_started(),
      .o_term(term_r),
      .o_clock(term_clock_r)
  );

  // sq_fpu answers every request it takes within RSP_MAX cycles and sends no other response, so
  // none is open RSP_MAX cycles after the last request
  logic fpu_fire;
  logic [4:0] open_r;
  logic [W-1:0] since_fire_r;

  assign fpu_fire = fpu_req_valid && i_fpu_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      since_fire_r <= '1;
    end else begin
      open_r <= open_r + 5'(fpu_fire) - 5'(i_fpu_rsp.valid);
      if (fpu_fire) begin
        since_fire_r <= '0;
      end else if (since_fire_r != '1) begin
        since_fire_r <= since_fire_r + 1'b1;
      end
    end
  end

  fpu_answers_taken :
  assume property (@(posedge i_clk) !(i_rst_n && i_fpu_rsp.valid) || open_r != '0);

  fpu_answers_in_bound :
  assume property (@(posedge i_clk) !i_rst_n || 32'(since_fire_r) < RSP_MAX || open_r == '0);

  // no more requests open than rows of one matrix (outstanding_bounded in sq_cvt_load)
  fpu_open_room :
  assume property (@(posedge i_clk) !i_rst_n || 32'(open_r) <= MAX_LAYERS);

  // The termination resets the header engine, so the last request is taken in its first cycle at
  // the latest. After it the diagonal converter, the scale multipliers and the f2fix converters
  // drain from inputs taken before the termination, and the element converters from one more
  // element read in its first cycle.
  // the three register stages of sq_cvt_f2fix, as in its stub
  localparam int unsigned F2FIX_LAT = 3;

  logic [CVT_FIX2F_LAT-1:0] diag_left;
  logic [CVT_FIX2F_LAT-1:0] elem_left;
  logic [FP_MUL_LAT-1:0] scale_left;
  logic [F2FIX_LAT-1:0] fix_left;
  logic [7:0] elem_stages;
  logic [7:0] scale_stages;
  logic [7:0] fix_stages;

  always_comb begin
    diag_left   = '0;
    elem_left   = '0;
    elem_stages = 8'(u_cvt.u_load.read_valid_r);
    for (int stage = 0; stage < CVT_FIX2F_LAT; stage++) begin
      diag_left[stage] = 32'(term_clock_r) < stage;
      elem_left[stage] = 32'(term_clock_r) <= stage;
      elem_stages = elem_stages + 8'(u_cvt.u_load.u_real_fix2f.valid_r[stage]);
    end
    scale_left   = '0;
    scale_stages = '0;
    for (int stage = 0; stage < FP_MUL_LAT; stage++) begin
      scale_left[stage] = 32'(term_clock_r) < stage;
      scale_stages = scale_stages + 8'(u_cvt.u_coef.u_scale_re.valid_r[stage]);
    end
    fix_left   = '0;
    fix_stages = '0;
    for (int stage = 0; stage < F2FIX_LAT; stage++) begin
      fix_left[stage] = 32'(term_clock_r) < stage;
      fix_stages = fix_stages + 8'(u_cvt.u_coef.u_fix_re.valid_r[stage]);
    end
  end

  // the in-flight counts match the valid pipelines they count, termination or not
  formal_cvt_state :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (5'(u_cvt.u_load.outstanding_r) == open_r &&
                    8'(u_cvt.u_load.inflight_r) == elem_stages &&
                    8'(u_cvt.u_coef.scale_inflight_r) == scale_stages &&
                    8'(u_cvt.u_coef.fix_inflight_r) == fix_stages &&
                    (!term_r || (u_cvt.u_load.hdr_state_r == '0 &&
                                 since_fire_r >= term_clock_r && !u_cvt.u_load.read_valid_r &&
                                 (u_cvt.u_load.u_diag_fix2f.valid_r & ~diag_left) == '0 &&
                                 (u_cvt.u_load.u_real_fix2f.valid_r & ~elem_left) == '0 &&
                                 (u_cvt.u_coef.u_scale_re.valid_r & ~scale_left) == '0 &&
                                 (u_cvt.u_coef.u_fix_re.valid_r & ~fix_left) == '0 &&
                                 !u_cvt.u_load.diag_busy_r[0] &&
                                 (term_clock_r == '0 || u_cvt.u_load.diag_busy_r == '0)))));

  // the longest of the operator responses and the four pipelines
  localparam int unsigned PIPE_MAX = (CVT_FIX2F_LAT > FP_MUL_LAT) ?
      ((CVT_FIX2F_LAT > F2FIX_LAT) ? CVT_FIX2F_LAT : F2FIX_LAT) :
      ((FP_MUL_LAT > F2FIX_LAT) ? FP_MUL_LAT : F2FIX_LAT);
  localparam int unsigned FLUSH_CVT_MAX = (RSP_MAX > PIPE_MAX) ? RSP_MAX : PIPE_MAX;

  formal_flush_cvt_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   32'(term_clock_r) < FLUSH_CVT_MAX || idle);

endmodule
