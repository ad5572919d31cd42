module sq_sched_retry_prove
  import sq_pkg::*;
#(
    parameter int unsigned D = 4,
    // consecutive cycles the array may hold o_cmd_ready low, proved by the accept proof
    parameter int unsigned ACCEPT_MAX = 1050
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

  localparam int unsigned RETRY_BOUND = 256 * (16 / D) * (16 / D);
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

  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // The array holds o_cmd_ready low for at most ACCEPT_MAX cycles in a row, which the accept
  // proof shows for sq_array_seq. Every other input of the array is free.
  logic [W-1:0] not_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_cmd_ready) begin
      not_ready_r <= '0;
    end else if (not_ready_r != '1) begin
      not_ready_r <= not_ready_r + 1'b1;
    end
  end

  array_accepts :
  assume property (@(posedge i_clk) !i_rst_n || not_ready_r <= W'(ACCEPT_MAX));

  // job state of sq_sched
  localparam logic [1:0] RUN_JOB = 2'd1;

  // sq_gj asks for a retry only for a group of the running job, which cannot have ended its
  // detection before the retry is served, or it drops the request on termination
  // (retry_only_in_job in simulation).
  retry_in_job :
  assume property (@(posedge i_clk) !(i_rst_n && i_retry_valid) || i_term ||
                   (u_sched.run_r == RUN_JOB && i_job_active));

  // the bound of the simulation assertion retry_served_in_bound, and the proved one
  formal_retry_served_in_bound :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_sched.retry_wait_r) < RETRY_BOUND);

  formal_retry_within_accept :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_sched.retry_wait_r) <= ACCEPT_MAX);

  // a retry waits only behind a held command that the array has not taken
  formal_retry_waits_for_array :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_sched.retry_wait_r) <= 32'(not_ready_r));

endmodule
