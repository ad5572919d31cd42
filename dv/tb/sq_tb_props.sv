module sq_tb_owner_props
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [4:0] i_picks,
    input logic i_cmd_valid,
    input phase_e i_cmd_phase,
    input logic i_dl,
    input logic [PLANE_W-1:0] i_win_plane,
    input phase_e i_win_phase
);

  function automatic logic in_direction(input phase_e phase, input logic dl);
    return dl ? phase == PH_DL_GRAM || phase == PH_DL_FILTER || phase == PH_PRECODE :
        phase == PH_GRAM || phase == PH_FILTER || phase == PH_DETECT;
  endfunction

  owner_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_picks))
  else $error("two phases loaded into the array command register in one cycle");

  owner_command_in_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> in_direction(
      i_cmd_phase, i_dl
  ))
  else $error("array command of the other direction held");

  owner_window_precode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_plane != '0 |-> i_dl && i_win_phase == PH_PRECODE)
  else $error("open window outside a downlink precoding command");

endmodule

module sq_tb_seq_props
  import sq_pkg::*;
  import sq_array_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_emit,
    input arr_op_t i_issue,
    input arr_op_t i_op,
    input phase_e i_owner
);

  logic open_r;
  arr_op_t open_op_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_emit) begin
      open_r <= !i_issue.cmd_last;
    end
    if (i_emit) begin
      open_op_r <= i_issue;
    end
  end

  owner_is_issuing_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op.valid |-> i_owner == i_op.cmd_phase)
  else $error("array owner is not the phase of the operation it issues");

  one_command_until_its_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_emit && open_r |-> i_issue.cmd_phase == open_op_r.cmd_phase &&
      i_issue.group == open_op_r.group && i_issue.epoch == open_op_r.epoch &&
      i_issue.retry == open_op_r.retry)
  else $error("array issued a command before the previous one ended");

endmodule

module sq_tb_admission_props #(
    parameter int unsigned SUM_W = 34
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_result_valid,
    input logic i_refuse,
    input logic [SUM_W-1:0] i_array_sum,
    input logic [SUM_W-1:0] i_inv_sum,
    input logic [SUM_W+3:0] i_limit,
    input logic [SUM_W-1:0] i_slot_array_sum,
    input logic [SUM_W-1:0] i_slot_inv_sum,
    input logic [SUM_W+3:0] i_slot_limit
);

  logic decision_fits;
  logic slot_fits;

  assign decision_fits = 64'(i_array_sum) * 10 <= 64'(i_limit) &&
      64'(i_inv_sum) * 10 <= 64'(i_limit);
  assign slot_fits = 64'(i_slot_array_sum) * 10 <= 64'(i_slot_limit) &&
      64'(i_slot_inv_sum) * 10 <= 64'(i_slot_limit);

  admission_decision_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && !i_refuse |-> decision_fits)
  else $error("admission accepts a job whose sums exceed nine tenths of the slot");

  admission_slot_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_fits)
  else $error("admitted slot sums exceed nine tenths of the slot");

endmodule

module sq_tb_gj_props
  import sq_pkg::*;
  import sq_gj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_job_start,
    input logic [RETRY_MAX_W-1:0] i_retry_max,
    input logic i_mat_accept,
    input gj_mat_t i_mat,
    input logic i_engine_empty,
    input gj_slot_state_e [GJ_SLOTS-1:0] i_slot_state,
    input gj_mat_t [GJ_SLOTS-1:0] i_slot_hdr,
    input logic i_first_take,
    input logic [MAT_SLOT_W-1:0] i_first_pick,
    input logic i_retire_start,
    input logic [MAT_SLOT_W-1:0] i_retire_pick,
    input logic i_retry_take,
    input logic i_tag_sync,
    input logic [GTAG_W-1:0] i_retire_pointer,
    input logic [GTAG_W-1:0] i_outcome_pointer
);

  logic retired_r;
  logic [GTAG_W-1:0] retired_tag_r;
  logic decided_any_r;
  logic [GTAG_W-1:0] decided_tag_r;
  logic [GJ_SLOTS-1:0] decided_r;
  logic [RETRY_MAX_W:0] retries_r;
  logic [GTAG_W-1:0] retire_tag;
  logic [GTAG_W-1:0] first_tag;
  logic retire_passed;
  logic decide_passed;

  assign retire_tag = i_slot_hdr[i_retire_pick].tag;
  assign first_tag  = i_slot_hdr[i_first_pick].tag;

  // last retired and last decided tag, and the slots whose first outcome was taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      retired_r <= 1'b0;
      decided_any_r <= 1'b0;
      decided_r <= '0;
    end else begin
      if (i_mat_accept && i_engine_empty) begin
        retired_r <= 1'b0;
        decided_any_r <= 1'b0;
      end else begin
        if (i_retire_start) begin
          retired_r <= 1'b1;
          retired_tag_r <= retire_tag;
        end
        if (i_first_take) begin
          decided_any_r <= 1'b1;
          decided_tag_r <= first_tag;
        end
      end
      for (int slot = 0; slot < GJ_SLOTS; slot++) begin
        if (i_mat_accept && !i_mat.retry && i_mat.mat_slot == MAT_SLOT_W'(slot)) begin
          decided_r[slot] <= 1'b0;
        end else if (i_first_take && i_first_pick == MAT_SLOT_W'(slot)) begin
          decided_r[slot] <= 1'b1;
        end
      end
    end
  end

  // retries requested in this job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term || i_job_start) begin
      retries_r <= '0;
    end else if (i_retry_take) begin
      retries_r <= retries_r + 1'b1;
    end
  end

  // a slot that waits for retirement or for its first outcome is at its pointer or after it
  always_comb begin
    retire_passed = 1'b0;
    decide_passed = 1'b0;
    for (int slot = 0; slot < GJ_SLOTS; slot++) begin
      if (i_slot_state[slot] != SLOT_FREE && i_tag_sync &&
          GTAG_W'(i_slot_hdr[slot].tag - i_retire_pointer) >= GTAG_W'(GJ_SLOTS)) begin
        retire_passed = 1'b1;
      end
      if (i_slot_state[slot] != SLOT_FREE && !i_slot_hdr[slot].retry && !decided_r[slot] &&
          i_tag_sync && GTAG_W'(i_slot_hdr[slot].tag - i_outcome_pointer) >= GTAG_W'(GJ_SLOTS))
      begin
        decide_passed = 1'b1;
      end
    end
  end

  gj_retire_in_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_retire_start && retired_r |-> retire_tag == retired_tag_r + 1'b1)
  else $error("sq_gj retired a tag out of order");

  gj_retire_none_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term) !retire_passed)
  else $error("sq_gj retirement pointer passed a tag that had not retired");

  gj_outcome_in_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_first_take && decided_any_r |-> first_tag == decided_tag_r + 1'b1)
  else $error("sq_gj took a first outcome out of tag order");

  gj_outcome_none_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term) !decide_passed)
  else $error("sq_gj first-outcome pointer passed an undecided tag");

  gj_retire_after_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_retire_start |-> decided_r[i_retire_pick])
  else $error("sq_gj retired a tag before its first outcome was taken");

  gj_retries_within_allowance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      !i_engine_empty |-> 32'(retries_r) <= 32'(i_retry_max))
  else $error("sq_gj requested more retries than the job allows");

endmodule

module sq_tb_record_props
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_start,
    input logic [GROUP_W-1:0] i_groups,
    input logic i_record_fire,
    input logic [GROUP_W-1:0] i_record_group,
    input logic i_job_end
);

  logic [  GROUP_W:0] records_r;
  logic [GROUP_W-1:0] groups_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      records_r <= '0;
    end else if (i_record_fire) begin
      records_r <= records_r + 1'b1;
    end
    if (i_job_start) begin
      groups_r <= i_groups;
    end
  end

  record_for_next_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_fire |-> 32'(i_record_group) == 32'(records_r) && 32'(records_r) < 32'(groups_r))
  else $error("group record out of order, repeated or beyond the job");

  record_every_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_end |-> 32'(records_r) == 32'(groups_r))
  else $error("job ended without one record for every group");

endmodule

bind sq_sched sq_tb_owner_props u_owner_props (
    .i_clk,
    .i_rst_n,
    .i_picks({pick_retry, pick_gram, pick_norm, pick_flt, pick_det}),
    .i_cmd_valid(cmd_v_r),
    .i_cmd_phase(cmd_r.phase),
    .i_dl(dl_r),
    .i_win_plane(win_plane_r),
    .i_win_phase(win_cmd_r.phase)
);

bind sq_array_seq sq_tb_seq_props u_seq_props (
    .i_clk,
    .i_rst_n,
    .i_emit(emit),
    .i_issue(op),
    .i_op(o_op),
    .i_owner(o_owner)
);

bind sq_jobq_cost sq_tb_admission_props #(
    .SUM_W(SUM_W)
) u_admission_props (
    .i_clk,
    .i_rst_n,
    .i_result_valid(result_valid_r),
    .i_refuse(refuse_r),
    .i_array_sum(array_sum_r),
    .i_inv_sum(inv_sum_r),
    .i_limit(limit_r),
    .i_slot_array_sum(acc_array_r),
    .i_slot_inv_sum(acc_inv_r),
    .i_slot_limit(acc_limit_r)
);

bind sq_gj sq_tb_gj_props u_gj_props (
    .i_clk,
    .i_rst_n,
    .i_term,
    .i_job_start,
    .i_retry_max(i_job.retry_max),
    .i_mat_accept(mat_accept),
    .i_mat,
    .i_engine_empty(engine_empty),
    .i_slot_state(slot_state),
    .i_slot_hdr(slot_hdr),
    .i_first_take(first_take),
    .i_first_pick(first_pick),
    .i_retire_start(retire_start),
    .i_retire_pick(retire_pick),
    .i_retry_take(retry_take),
    .i_tag_sync(tag_sync_r),
    .i_retire_pointer(next_tag_r),
    .i_outcome_pointer(first_tag_r)
);

bind sq_post_record sq_tb_record_props u_record_props (
    .i_clk,
    .i_rst_n,
    .i_job_start,
    .i_groups(i_job.groups),
    .i_record_fire(req_fire && req_is_record_r),
    .i_record_group(req_r.group),
    .i_job_end(o_job_end)
);
