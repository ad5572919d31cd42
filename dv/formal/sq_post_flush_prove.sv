module sq_post_flush_prove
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
    input status_e i_term_status,
    input logic i_flush_done,
    input logic i_rd_valid,
    input gj_rd_t i_rd,
    input logic i_fac_ready,
    input logic i_fpu_req_ready,
    input fpu_rsp_t i_fpu_rsp,
    input logic i_det_valid,
    input det_drain_t i_det,
    input logic i_dmax_valid,
    input dl_dmax_t i_dmax,
    input logic i_shift_valid,
    input dl_shift_t i_shift,
    input logic i_norm_valid,
    input norm_beat_t i_norm,
    input logic i_pre_valid,
    input pre_drain_t i_pre,
    input logic i_wr_req_ready,
    input logic i_wr_beat_ready,
    input wr_ack_t i_wr_ack
);

  localparam int unsigned W = 16;

  logic rd_ready;
  logic fac_valid;
  factor_t fac;
  logic fpu_req_valid;
  fpu_req_t fpu_req;
  logic out_free;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic out_backpressure;
  logic job_end;
  logic [RF_W-1:0] job_end_flags;
  logic idle;

  sq_post u_post (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_cfg(i_cfg),
      .i_term(i_term),
      .i_term_status(i_term_status),
      .i_flush_done(i_flush_done),
      .i_rd_valid(i_rd_valid),
      .i_rd(i_rd),
      .i_fac_ready(i_fac_ready),
      .i_fpu_req_ready(i_fpu_req_ready),
      .i_fpu_rsp(i_fpu_rsp),
      .i_det_valid(i_det_valid),
      .i_det(i_det),
      .i_dmax_valid(i_dmax_valid),
      .i_dmax(i_dmax),
      .i_shift_valid(i_shift_valid),
      .i_shift(i_shift),
      .i_norm_valid(i_norm_valid),
      .i_norm(i_norm),
      .i_pre_valid(i_pre_valid),
      .i_pre(i_pre),
      .i_wr_req_ready(i_wr_req_ready),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_wr_ack(i_wr_ack),
      .o_rd_ready(rd_ready),
      .o_fac_valid(fac_valid),
      .o_fac(fac),
      .o_fpu_req_valid(fpu_req_valid),
      .o_fpu_req(fpu_req),
      .o_out_free(out_free),
      .o_wr_req_valid(wr_req_valid),
      .o_wr_req(wr_req),
      .o_wr_beat_valid(wr_beat_valid),
      .o_wr_beat(wr_beat),
      .o_out_backpressure(out_backpressure),
      .o_job_end(job_end),
      .o_job_end_flags(job_end_flags),
      .o_idle(idle)
  );

  // the termination holds during the flush
  logic started_r;
  logic term_r;
  logic [W-1:0] term_clock_r;

  sq_formal_term #(
      .W(W)
  ) u_term (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_end(1'b0),
      .o_started(started_r),
      .o_term(term_r),
      .o_clock(term_clock_r)
  );

  // The job register changes only at a job start, which comes only while the factor and scale
  // engines are idle (post_start_on_idle).
  job_t job_r;
  logic start_r;

  always_ff @(posedge i_clk) begin
    job_r <= i_job;
    start_r <= i_job_start;
  end

  job_held :
  assume property (@(posedge i_clk) !(i_rst_n && started_r) || start_r || i_job == job_r);

  start_on_idle :
  assume property (@(posedge i_clk) !(i_rst_n && i_job_start) ||
                   (u_post.factor_idle && u_post.scale_idle));

  // sq_fpu answers every request it takes within RSP_MAX cycles and sends no other response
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

  fpu_open_room :
  assume property (@(posedge i_clk) !i_rst_n || open_r < 5'd15);

  // everything of sq_post but the packer and the record writer, whose writes wait for sq_dma
  logic compute_idle;

  assign compute_idle = u_post.factor_idle && u_post.scale_idle && !u_post.det_valid_r &&
      !u_post.round_valid;

  // The termination stops both engines from issuing, so the open requests of the wrapper, which
  // belong to the engine of the job's direction, are empty RSP_MAX cycles after it.
  formal_post_state :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (8'(u_post.u_scale.outstanding_r) + 8'(u_post.u_factor.outstanding_r) ==
                    8'(open_r) &&
                    (i_job.dir == DIR_DL ? u_post.u_factor.outstanding_r == '0 :
                     u_post.u_scale.outstanding_r == '0) &&
                    (!term_r || (since_fire_r >= term_clock_r && !u_post.u_factor.req_valid_r &&
                                 !u_post.u_scale.req_valid_r))));

  // pipelines that a termination no longer feeds, each empty once its stages have passed
  function automatic logic drained(input logic [31:0] bits, input int unsigned stages,
                                   input int unsigned lag, input logic [W-1:0] clock);
    logic empty;
    empty = 1'b1;
    for (int stage = 0; stage < 32; stage++) begin
      if (stage < stages && bits[stage] && 32'(clock) + 1 > stage + lag) begin
        empty = 1'b0;
      end
    end
    return empty;
  endfunction

  formal_post_scale_convert :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || drained(
      32'(u_post.u_scale.u_energy_fix2f.valid_r), CVT_FIX2F_LAT, 0, term_clock_r
  ));

  formal_post_factor_regs :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   (u_post.u_factor.ctx_busy_r == '0 && !u_post.u_factor.out_valid_r &&
                    !u_post.u_factor.mul_valid_r && !u_post.u_factor.add_valid_r));

  formal_post_factor_mul :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || drained(
      32'(u_post.u_factor.mul_busy_r), FP_MUL_LAT, 1, term_clock_r
  ));

  formal_post_factor_add :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || drained(
      32'(u_post.u_factor.add_busy_r), FP_ADD_LAT, 1, term_clock_r
  ));

  formal_post_factor_pipe :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || drained(
      32'(u_post.u_factor.pipe_valid_r), FP_MUL_LAT + 2 * FP_ADD_LAT, 0, term_clock_r
  ));

  formal_post_scale_conv :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || drained(
      32'(u_post.u_scale.conv_busy_r), CVT_FIX2F_LAT, 0, term_clock_r
  ));

  formal_post_scale_regs :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   (u_post.u_scale.state_r == '0 && !u_post.u_scale.last_seen_r &&
                    u_post.u_scale.term_count == '0 && !u_post.u_scale.out_valid_r &&
                    !u_post.u_round.s1_valid_r && !u_post.u_round.s2_valid_r));

  formal_flush_post_compute :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   32'(term_clock_r) < RSP_MAX || compute_idle);

endmodule
