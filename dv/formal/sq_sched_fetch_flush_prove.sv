module sq_sched_fetch_flush_prove
  import sq_pkg::*;
#(
    parameter int unsigned D = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input logic i_job_active,
    input logic i_term,
    input logic i_fetch_ready,
    input logic i_fetch_done_valid,
    input fetch_kind_e i_fetch_done_kind,
    input logic i_cmd_ready,
    input pass_done_t i_pass_done,
    input logic i_retry_valid,
    input gj_retry_t i_retry,
    input logic i_mat_free_valid,
    input logic [MAT_SLOT_W-1:0] i_mat_free_slot,
    input logic i_coef_done_valid,
    input logic [GROUP_W-1:0] i_coef_done_group,
    input logic i_out_free,
    input logic i_dma_idle,
    input logic i_array_idle,
    input logic i_cvt_idle,
    input logic i_gj_idle,
    input logic i_post_idle
);

  localparam int unsigned W = 16;

  logic flush_done;
  logic fetch_valid;
  fetch_req_t fetch;
  logic cmd_valid;
  array_cmd_t cmd;
  array_dl_cmd_t cmd_dl;
  logic retry_ready;
  phase_e array_phase;
  logic idle;

  sq_sched #(
      .D(D)
  ) u_sched (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_job_active(i_job_active),
      .i_term(i_term),
      .o_flush_done(flush_done),
      .o_fetch_valid(fetch_valid),
      .o_fetch(fetch),
      .i_fetch_ready(i_fetch_ready),
      .i_fetch_done_valid(i_fetch_done_valid),
      .i_fetch_done_kind(i_fetch_done_kind),
      .o_cmd_valid(cmd_valid),
      .o_cmd(cmd),
      .o_cmd_dl(cmd_dl),
      .i_cmd_ready(i_cmd_ready),
      .i_pass_done(i_pass_done),
      .i_retry_valid(i_retry_valid),
      .i_retry(i_retry),
      .o_retry_ready(retry_ready),
      .i_mat_free_valid(i_mat_free_valid),
      .i_mat_free_slot(i_mat_free_slot),
      .i_coef_done_valid(i_coef_done_valid),
      .i_coef_done_group(i_coef_done_group),
      .i_out_free(i_out_free),
      .i_dma_idle(i_dma_idle),
      .i_array_idle(i_array_idle),
      .i_cvt_idle(i_cvt_idle),
      .i_gj_idle(i_gj_idle),
      .i_post_idle(i_post_idle),
      .o_array_phase(array_phase),
      .o_idle(idle)
  );

  // The termination holds until the job ends, which is after the end of the flush
  // (term_held_until_end in sq_jobq).
  logic term_r;
  logic [W-1:0] term_clock_r;

  sq_formal_term #(
      .W(W)
  ) u_term (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_end(flush_done),
      .o_started(),
      .o_term(term_r),
      .o_clock(term_clock_r)
  );

  logic [W-1:0] fetch_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !fetch_valid || i_fetch_ready) begin
      fetch_wait_r <= '0;
    end else if (fetch_wait_r != '1) begin
      fetch_wait_r <= fetch_wait_r + 1'b1;
    end
  end

  // The fetch register share of the flush: no fetch is loaded during the termination, so a held
  // one waits only for sq_dma to take it.
  formal_flush_fetch_steps :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   !fetch_valid || term_clock_r <= fetch_wait_r);

endmodule
