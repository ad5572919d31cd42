module sq_gj_flush_prove
  import sq_pkg::*;
  import sq_gj_pkg::*;
#(
    parameter int unsigned LANES = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input job_t i_job,
    input logic i_job_start,
    input logic i_mat_valid,
    input gj_mat_t i_mat,
    input logic i_elem_valid,
    input gj_elem_t i_elem,
    input logic i_rd_post_ready,
    input logic i_rd_cvt_ready,
    input logic i_retry_ready
);

  logic mat_ready;
  logic elem_ready;
  logic rd_post_valid;
  logic rd_cvt_valid;
  gj_rd_t rd;
  logic retry_valid;
  gj_retry_t retry;
  logic mat_free_valid;
  logic [MAT_SLOT_W-1:0] mat_free_slot;
  logic [2:0] lanes_busy;
  logic retry_event;
  logic idle;

  sq_gj #(
      .LANES(LANES)
  ) u_gj (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_mat_valid(i_mat_valid),
      .i_mat(i_mat),
      .o_mat_ready(mat_ready),
      .i_elem_valid(i_elem_valid),
      .i_elem(i_elem),
      .o_elem_ready(elem_ready),
      .o_rd_post_valid(rd_post_valid),
      .o_rd_cvt_valid(rd_cvt_valid),
      .o_rd(rd),
      .i_rd_post_ready(i_rd_post_ready),
      .i_rd_cvt_ready(i_rd_cvt_ready),
      .o_retry_valid(retry_valid),
      .o_retry(retry),
      .i_retry_ready(i_retry_ready),
      .o_mat_free_valid(mat_free_valid),
      .o_mat_free_slot(mat_free_slot),
      .o_lanes_busy(lanes_busy),
      .o_retry_event(retry_event),
      .o_idle(idle)
  );

  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // The termination clears every slot and the engine takes no header while it holds, so sq_gj
  // is idle from the cycle after the termination on. Every input is free.
  logic term_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_r <= 1'b0;
    end else begin
      term_r <= i_term;
    end
  end

  formal_flush_gj_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r && i_term) || idle);

endmodule
