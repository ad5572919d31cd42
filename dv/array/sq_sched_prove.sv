module sq_sched_prove
  import sq_pkg::*;
  import sq_array_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input logic i_job_active,
    input logic i_term,
    input logic i_fetch_ready,
    input logic i_fetch_done_valid,
    input fetch_kind_e i_fetch_done_kind,
    input logic i_retry_valid,
    input gj_retry_t i_retry,
    input logic i_mat_free_valid,
    input logic [MAT_SLOT_W-1:0] i_mat_free_slot,
    input logic i_coef_done_valid,
    input logic [GROUP_W-1:0] i_coef_done_group,
    input logic i_out_free,
    input logic i_dma_idle,
    input logic i_drain_idle,
    input logic i_cvt_idle,
    input logic i_gj_idle,
    input logic i_post_idle
);

  logic flush_done;
  logic fetch_valid;
  fetch_req_t fetch;
  logic cmd_valid;
  array_cmd_t cmd;
  array_dl_cmd_t cmd_dl;
  logic retry_ready;
  phase_e array_phase;
  logic idle;
  logic cmd_ready;
  pass_done_t pass_done;
  arr_det_rd_t det_rd;
  arr_ch_rd_t ch_rd;
  arr_op_t op;
  phase_e owner;
  logic array_busy;
  job_t job_r;
  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  logic [OP_TAP-1:0][$bits(arr_op_t)-1:0] op_taps;
  arr_op_t [OP_TAP-1:0] op_line;
  arr_op_t op_cell;
  logic op_line_busy;
  logic array_idle;

  // completions at the operand tap, as in sq_array
  always_comb begin
    pass_done = '0;
    pass_done.valid = op_cell.valid && op_cell.cmd_last;
    pass_done.phase = op_cell.cmd_phase;
    pass_done.group = op_cell.group;
    pass_done.elem_count = op_cell.elem_count;
    pass_done.owner = owner;
  end

  sq_sched #(
      .D(4)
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
      .i_cmd_ready(cmd_ready),
      .i_pass_done(pass_done),
      .i_retry_valid(i_retry_valid),
      .i_retry(i_retry),
      .o_retry_ready(retry_ready),
      .i_mat_free_valid(i_mat_free_valid),
      .i_mat_free_slot(i_mat_free_slot),
      .i_coef_done_valid(i_coef_done_valid),
      .i_coef_done_group(i_coef_done_group),
      .i_out_free(i_out_free),
      .i_dma_idle(i_dma_idle),
      .i_array_idle(array_idle),
      .i_cvt_idle(i_cvt_idle),
      .i_gj_idle(i_gj_idle),
      .i_post_idle(i_post_idle),
      .o_array_phase(array_phase),
      .o_idle(idle)
  );

  sq_array_seq #(
      .D(4)
  ) u_seq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_cmd_valid(cmd_valid),
      .i_cmd(cmd),
      .i_dl_cmd(cmd_dl),
      .o_cmd_ready(cmd_ready),
      .o_det_rd(det_rd),
      .o_ch_rd(ch_rd),
      .o_op(op),
      .o_owner(owner),
      .o_busy(array_busy)
  );

  sq_array_delay #(
      .WIDTH($bits(arr_op_t)),
      .DEPTH(OP_TAP)
  ) u_op_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (op),
      .o_taps (op_taps)
  );

  assign op_line = op_taps;
  assign op_cell = op_line[OP_TAP-1];

  // the drain is left free, it can only make the array idle later
  always_comb begin
    op_line_busy = op.valid;
    for (int tap = 0; tap < OP_TAP; tap++) begin
      op_line_busy = op_line_busy || op_line[tap].valid;
    end
  end

  assign array_idle = !array_busy && !op_line_busy && i_drain_idle;

  // The proof starts in reset. The job queue starts a job only on an idle scheduler and loads
  // the job register only then.
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    job_r <= i_job;
  end

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  job_start_when_idle :
  assume property (@(posedge i_clk) !i_job_start || idle);

  job_held :
  assume property (@(posedge i_clk) !started_r || idle || i_job == job_r);

  // the command whose operations issue, and whether it has issued its last one
  logic open_r;
  arr_op_t open_op_r;
  logic emit;
  arr_op_t issue;
  logic owner_issues;
  logic same_command;

  assign emit  = u_seq.emit;
  assign issue = u_seq.op;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (emit) begin
      open_r <= !issue.cmd_last;
    end
    if (emit) begin
      open_op_r <= issue;
    end
  end

  assign owner_issues = !op.valid || owner == op.cmd_phase;
  assign same_command = !(emit && open_r) || (issue.cmd_phase == open_op_r.cmd_phase &&
      issue.group == open_op_r.group && issue.epoch == open_op_r.epoch &&
      issue.retry == open_op_r.retry);

  owner_is_issuing_phase :
  assert property (@(posedge i_clk) !i_rst_n || owner_issues);

  // the open command is the sequencer's active one
  open_is_active :
  assert property (@(posedge i_clk) !i_rst_n || (open_r == u_seq.active_v_r && (!open_r ||
                   (u_seq.active_r.phase == open_op_r.cmd_phase &&
                    u_seq.active_r.group == open_op_r.group &&
                    u_seq.active_r.epoch == open_op_r.epoch &&
                    u_seq.active_r.retry == open_op_r.retry))));

  one_command_until_its_end :
  assert property (@(posedge i_clk) !i_rst_n || same_command);

  // The shape stages hold a zero count only for an empty rest, so every detection issue moves
  // the detection position that formal_one_owner compares with the command loaded.
  shape_counts_consistent :
  assert property (@(posedge i_clk) !i_rst_n || (
                   (u_sched.s1_count_r == '0) == (u_sched.s1_rest_r == '0) &&
                   (u_sched.s2_count_r == '0) == (u_sched.s2_rest_r == '0) &&
                   (u_sched.det_count_r == '0) == (u_sched.det_rest_r == '0)));

  // the commands in the sequencer belong to the running job's direction
  logic dl;
  logic queued_in_dir;
  logic active_in_dir;

  assign dl = u_sched.dl_r;
  assign queued_in_dir = !u_seq.queued_v_r || (dl ? (u_seq.queued_r.phase == PH_DL_GRAM ||
      u_seq.queued_r.phase == PH_DL_FILTER || u_seq.queued_r.phase == PH_PRECODE) :
      (u_seq.queued_r.phase == PH_GRAM || u_seq.queued_r.phase == PH_FILTER ||
      u_seq.queued_r.phase == PH_DETECT));
  assign active_in_dir = !u_seq.active_v_r || (dl ? (u_seq.active_r.phase == PH_DL_GRAM ||
      u_seq.active_r.phase == PH_DL_FILTER || u_seq.active_r.phase == PH_PRECODE) :
      (u_seq.active_r.phase == PH_GRAM || u_seq.active_r.phase == PH_FILTER ||
      u_seq.active_r.phase == PH_DETECT));

  sequencer_in_direction :
  assert property (@(posedge i_clk) !i_rst_n || (queued_in_dir && active_in_dir));

endmodule
