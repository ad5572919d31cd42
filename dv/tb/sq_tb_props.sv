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
    input phase_e i_win_phase,
    input phase_e i_owner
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

  owner_phase_in_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_owner != PH_IDLE |-> in_direction(
      i_owner, i_dl
  ))
  else $error("array owned by a phase of the other direction");

endmodule

module sq_tb_start_props
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_start,
    input job_t i_job,
    input logic i_sched_idle
);

  job_start_on_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> i_sched_idle)
  else $error("job started while the scheduler or the array was busy");

  job_held_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_sched_idle |-> $stable(i_job))
  else $error("job register changed while the scheduler or the array was busy");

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

module sq_tb_channel_bound (
    input logic i_clk,
    input logic i_start,
    input logic [1:0] i_stall,
    input logic i_wait,
    output logic o_in_bound
);

  // The write channel of the termination and status proofs holds each of its two handshakes for
  // at most 2 cycles and answers within 4. o_in_bound stays high from i_start while it does.
  localparam int unsigned STALL_MAX = 2;
  localparam int unsigned WAIT_MAX = 3;

  logic [1:0][31:0] stall_r;
  logic [31:0] wait_r;
  logic in_bounds_r;

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < 2; channel++) begin
      stall_r[channel] <= i_stall[channel] ? stall_r[channel] + 1 : 0;
    end
    wait_r <= i_wait ? wait_r + 1 : 0;
    if (i_start) begin
      in_bounds_r <= 1'b1;
    end else if (stall_r[0] > STALL_MAX || stall_r[1] > STALL_MAX || wait_r > WAIT_MAX) begin
      in_bounds_r <= 1'b0;
    end
  end

  assign o_in_bound = in_bounds_r && stall_r[0] <= STALL_MAX && stall_r[1] <= STALL_MAX
      && wait_r <= WAIT_MAX;

endmodule

module sq_tb_record_props
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_start,
    input logic [GROUP_W-1:0] i_groups,
    input logic i_term,
    input logic i_term_seen,
    input logic i_flush_done,
    input logic i_job_active,
    input logic i_job_end,
    input logic i_idle,
    input logic [GROUP_W-1:0] i_next_group,
    input logic i_all_issued,
    input logic i_record_fire,
    input logic [GROUP_W-1:0] i_record_group,
    input logic i_record_ack,
    input logic [GROUP_W:0] i_acks,
    input logic i_req_valid,
    input logic i_req_ready,
    input logic i_beat_valid,
    input logic i_beat_ready,
    input logic i_beats_open
);

  logic [GROUP_W:0] records_r;
  logic [GROUP_W-1:0] groups_r;
  logic unanswered;
  logic timing_start;
  logic timing_r;
  logic waiting;
  logic [GROUP_W-1:0] base_r;
  logic [31:0] clock_r;
  logic [31:0] waited_r;

  assign unanswered = i_acks < records_r;
  assign timing_start = i_flush_done && (i_term || i_term_seen) && i_job_active && !i_job_start &&
      !timing_r;
  assign waiting = (i_req_valid && !i_req_ready) || (i_beat_valid && !i_beat_ready) ||
      (i_all_issued && !i_req_valid && !i_beats_open && unanswered);

  // records sent, and the cycles from the end of a flush to the job end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      records_r <= '0;
    end else if (i_record_fire) begin
      records_r <= records_r + 1'b1;
    end
    if (i_job_start) begin
      groups_r <= i_groups;
    end
    if (!i_rst_n || i_job_start || i_job_end) begin
      timing_r <= 1'b0;
    end else if (timing_start) begin
      timing_r <= 1'b1;
    end
    if (timing_start) begin
      base_r   <= i_next_group;
      clock_r  <= '0;
      waited_r <= '0;
    end else if (timing_r) begin
      clock_r  <= clock_r + 1;
      waited_r <= waited_r + 32'(waiting);
    end
  end

  // one record for every group, in order
  record_for_next_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_fire |-> 32'(i_record_group) == 32'(records_r) && 32'(records_r) < 32'(groups_r))
  else $error("group record out of order, repeated or beyond the job");

  record_every_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_end |-> 32'(records_r) == 32'(groups_r))
  else $error("job ended without one record for every group");

  term_steps_or_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timing_r |-> clock_r <= 5 * 32'(GROUP_W'(i_next_group - base_r)) + waited_r + 2)
  else $error("termination records took more than five cycles each beyond their waits");

  // the bound of the proof, while the write channel stays within the proof's stalls and waits
  logic channel_in_bound;

  sq_tb_channel_bound u_channel_bound (
      .i_clk,
      .i_start(timing_start),
      .i_stall({i_beat_valid && !i_beat_ready, i_req_valid && !i_req_ready}),
      .i_wait(unanswered && !i_record_ack),
      .o_in_bound(channel_in_bound)
  );

  term_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timing_r && channel_in_bound |-> clock_r + 2 <= 11 * 32'(GROUP_W'(groups_r - base_r)))
  else $error("termination records exceeded the proved bound");

  // the assumptions of the termination proof
  term_job_has_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> i_groups != '0)
  else $error("job started without a group");

  term_held_to_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_term_seen && i_job_active && !i_job_start |-> i_term)
  else $error("termination dropped before the job ended");

  term_flush_end_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_done && i_job_active |-> i_term_seen && i_idle && !unanswered)
  else $error("flush ended with the record writer busy or a record unanswered");

endmodule

module sq_tb_status_props (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_job_end,
    input logic i_running,
    input logic i_report,
    input logic i_aw_wait,
    input logic i_w_wait,
    input logic i_b_wait
);

  logic timing_r;
  logic [31:0] clock_r;
  logic [31:0] waited_r;

  // cycles from the job end to the report, and those that wait for the descriptor write channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_report) begin
      timing_r <= 1'b0;
    end else if (i_job_end && i_running) begin
      timing_r <= 1'b1;
    end
    if (i_job_end && i_running) begin
      clock_r  <= '0;
      waited_r <= '0;
    end else if (timing_r) begin
      clock_r  <= clock_r + 1;
      waited_r <= waited_r + 32'(i_aw_wait || i_w_wait || i_b_wait);
    end
  end

  status_steps_or_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) timing_r |-> clock_r <= 4 + waited_r)
  else $error("job status took more than four cycles beyond its write channel waits");

  // the bound of the proof, while the write channel stays within the proof's stalls and waits
  logic channel_in_bound;

  sq_tb_channel_bound u_channel_bound (
      .i_clk,
      .i_start(i_job_end && i_running),
      .i_stall({i_w_wait, i_aw_wait}),
      .i_wait(i_b_wait),
      .o_in_bound(channel_in_bound)
  );

  status_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      timing_r && channel_in_bound |-> clock_r <= 9)
  else $error("job status exceeded the proved bound");

endmodule

module sq_tb_sched_bound_props
  import sq_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_retry_valid,
    input logic i_retry_ready,
    input logic i_term,
    input logic i_running,
    input logic i_cmd_ready,
    input logic i_cmd_valid,
    input logic i_array_idle,
    input logic i_gj_idle
);

  // the longest array command, and the wait of a command in the sequencer queue behind it
  localparam int unsigned CMD_MAX = (D < 16) ? 1024 : 64;
  localparam int unsigned ACCEPT_MAX = CMD_MAX + ARRAY_FLT_TAIL - 1;
  // the idle bound of the array proof, and the array share of a flush
  localparam int unsigned LINE_TAIL = sq_array_pkg::DRAIN_TAP + 1 + 16 + 7;
  localparam int unsigned IDLE_MAX = ACCEPT_MAX - 1 + CMD_MAX + LINE_TAIL;
  localparam int unsigned FLUSH_ARRAY_MAX = ACCEPT_MAX + IDLE_MAX + 1;

  logic [31:0] retry_wait_r;
  logic [31:0] not_ready_r;
  logic [31:0] term_clock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(i_retry_valid && !i_retry_ready)) begin
      retry_wait_r <= '0;
    end else begin
      retry_wait_r <= retry_wait_r + 1;
    end
    if (!i_rst_n || i_cmd_ready) begin
      not_ready_r <= '0;
    end else begin
      not_ready_r <= not_ready_r + 1;
    end
  end

  retry_within_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_wait_r <= ACCEPT_MAX)
  else $error("retry request waited longer than the array queue allows");

  accept_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) not_ready_r <= ACCEPT_MAX)
  else $error("array command queue held longer than its bound");

  // the assumption of the retry proof
  retry_only_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retry_valid |-> i_term || i_running)
  else $error("retry request outside a running job");

  // cycles of the termination
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_term) begin
      term_clock_r <= '0;
    end else begin
      term_clock_r <= term_clock_r + 1;
    end
  end

  flush_array_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_term && term_clock_r > FLUSH_ARRAY_MAX |-> !i_cmd_valid && i_array_idle)
  else $error("array not idle within its share of the flush bound");

  flush_gj_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_term && term_clock_r >= 1 |-> i_gj_idle)
  else $error("sq_gj busy after the first cycle of a termination");

endmodule

module sq_tb_flush_clock (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_flush_done,
    output logic o_flushing,
    output logic [31:0] o_clock
);

  // from the second cycle of a termination to the end of its flush, as the proofs count
  logic term_r;
  logic [31:0] term_clock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_r <= 1'b0;
    end else begin
      term_r <= i_term && !i_flush_done;
    end
    if (!(i_term && term_r)) begin
      term_clock_r <= '0;
    end else begin
      term_clock_r <= term_clock_r + 1;
    end
  end

  assign o_flushing = i_term && term_r;
  assign o_clock = term_clock_r;

endmodule

module sq_tb_fetch_flush_props (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_flush_done,
    input logic i_fetch_valid,
    input logic i_fetch_ready
);

  // the fetch register share of a flush, with the counters of its proof
  logic flushing;
  logic [31:0] flush_clock;
  logic [31:0] fetch_wait_r;

  sq_tb_flush_clock u_clock (
      .i_clk,
      .i_rst_n,
      .i_term,
      .i_flush_done,
      .o_flushing(flushing),
      .o_clock(flush_clock)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_fetch_valid || i_fetch_ready) begin
      fetch_wait_r <= '0;
    end else begin
      fetch_wait_r <= fetch_wait_r + 1;
    end
  end

  flush_fetch_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flushing && i_fetch_valid |-> flush_clock <= fetch_wait_r)
  else $error("fetch register loaded during a flush or held while sq_dma was ready");

endmodule

module sq_tb_dma_rd_flush_props
  import sq_pkg::*;
#(
    parameter int unsigned TAGS = SMP_RD_TAGS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_discard,
    input logic i_arvalid,
    input logic i_arready,
    input logic i_rvalid,
    input logic i_rready,
    input logic [31:0] i_beats_out,
    input logic [31:0] i_bus_beats,
    input logic i_ar_pending,
    input logic i_land_reg,
    input logic i_land_valid,
    input logic i_land_ready,
    input logic i_idle
);

  // the read manager share of a flush, counted from the second cycle of the discard, as in the
  // proof, which reads the termination as the discard input
  localparam int unsigned RD_STEPS = 2 * TAGS * MAX_BURST_BEATS + 3;
  localparam int unsigned RD_MAX = 6 * TAGS * MAX_BURST_BEATS + 2 + 8 + 3;

  logic discard_r;
  logic waiting;
  logic [31:0] steps;
  logic [31:0] clock_r;
  logic [31:0] waited_r;
  logic [31:0] ar_wait_r;
  logic [31:0] r_gap_r;
  logic [31:0] land_wait_r;
  logic in_bounds_r;

  assign waiting = (i_arvalid && !i_arready) || (i_bus_beats != 0 && !i_rvalid) ||
      (i_land_valid && !i_land_ready);
  assign steps = 2 * i_beats_out + 32'(i_land_reg) + 32'(i_ar_pending) + 32'(i_land_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_r <= 1'b0;
    end else begin
      discard_r <= i_discard;
    end
    if (!(i_discard && discard_r)) begin
      clock_r  <= '0;
      waited_r <= '0;
    end else begin
      clock_r  <= clock_r + 1;
      waited_r <= waited_r + 32'(waiting);
    end
    if (!i_rst_n) begin
      ar_wait_r   <= '0;
      land_wait_r <= '0;
      r_gap_r     <= '0;
    end else begin
      ar_wait_r   <= (i_arvalid && !i_arready) ? ar_wait_r + 1 : 0;
      land_wait_r <= (i_land_valid && !i_land_ready) ? land_wait_r + 1 : 0;
      r_gap_r     <= (i_rvalid && i_rready) || i_bus_beats == 0 ? 0 : r_gap_r + 32'(!i_rvalid);
    end
    if (!discard_r) begin
      in_bounds_r <= 1'b1;
    end else if (ar_wait_r > 2 || r_gap_r > 4 || land_wait_r > 8) begin
      in_bounds_r <= 1'b0;
    end
  end

  rd_flush_steps_or_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_r && i_discard && steps != 0 |-> clock_r + steps <= RD_STEPS + waited_r)
  else $error("read manager flush took more steps than its outstanding beats");

  rd_flush_steps_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_r && i_discard && steps == 0 |-> i_idle)
  else $error("read manager busy with nothing outstanding during a flush");

  // the bound of the proof, while the slave stays within the proof's waits and gaps
  rd_flush_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      discard_r && i_discard && in_bounds_r && ar_wait_r <= 2 && r_gap_r <= 4 &&
      land_wait_r <= 8 && clock_r >= RD_MAX |-> i_idle)
  else $error("read manager not idle within the proved flush bound");

endmodule

module sq_tb_dma_wr_flush_props
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_flush_done,
    input logic i_req_valid,
    input logic i_req_ready,
    input logic i_beat_valid,
    input logic i_beat_take,
    input logic i_route_any,
    input logic [1:0] i_aw_wait,
    input logic [1:0] i_w_wait,
    input logic [1:0] i_w_last,
    input logic [1:0] i_b_take,
    input logic i_idle
);

  // the write path share of a flush at the product's sizes, by the count of its proof
  localparam int unsigned BEAT_COST = 4 + 8 + 1;
  localparam int unsigned REQ_COST = MAX_BURST_BEATS * BEAT_COST + 2 * 10 + 2 + 1;
  localparam int unsigned WR_MAX = 2 * 3 + 2 * SMP_W_DEPTH * 4 + 2 * SMP_WR_TAGS * 6 + 2 +
      4 * MAX_BURST_BEATS * BEAT_COST + 2 * REQ_COST + 16 * 2 + 2;

  logic flush_r;
  logic flush_2_r;
  logic req_held_r;
  logic req_valid_r;
  logic [31:0] clock_r;
  logic [31:0] beat_gap_r;
  logic [1:0][31:0] aw_wait_r;
  logic [1:0][31:0] w_wait_r;
  logic [1:0][31:0] sent_r;
  logic [1:0][31:0] b_gap_r;
  logic in_bounds_r;

  // from the cycle after the termination to the end of the flush
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_term) begin
      done_r    <= 1'b0;
      flush_r   <= 1'b0;
      flush_2_r <= 1'b0;
    end else begin
      done_r    <= done_r || i_flush_done;
      flush_r   <= !done_r && !i_flush_done;
      flush_2_r <= flush_r && !i_flush_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_held_r  <= 1'b0;
      req_valid_r <= 1'b0;
      sent_r      <= '0;
    end else begin
      req_held_r  <= i_req_valid && !i_req_ready;
      req_valid_r <= i_req_valid;
      for (int m = 0; m < 2; m++) begin
        sent_r[m] <= sent_r[m] + 32'(i_w_last[m]) - 32'(i_b_take[m]);
      end
    end
    if (!flush_r) begin
      clock_r <= '0;
      beat_gap_r <= '0;
      in_bounds_r <= 1'b1;
    end else begin
      clock_r <= clock_r + 1;
      beat_gap_r <= (i_beat_take || !i_route_any) ? 0 : beat_gap_r + 32'(!i_beat_valid);
      if (aw_wait_r[0] > 2 || aw_wait_r[1] > 2 || w_wait_r[0] > 2 || w_wait_r[1] > 2 ||
          b_gap_r[0] > 4 || b_gap_r[1] > 4 || beat_gap_r > 8) begin
        in_bounds_r <= 1'b0;
      end
    end
    for (int m = 0; m < 2; m++) begin
      aw_wait_r[m] <= i_aw_wait[m] ? aw_wait_r[m] + 1 : 0;
      w_wait_r[m]  <= i_w_wait[m] ? w_wait_r[m] + 1 : 0;
      b_gap_r[m]   <= (i_b_take[m] || sent_r[m] == 0) ? 0 : b_gap_r[m] + 1;
    end
  end

  // the assumptions of the write path proof on sq_post
  wr_req_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r && i_req_valid && !req_held_r |-> !flush_2_r && !req_valid_r)
  else $error("write request raised during a flush");

  wr_beat_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush_r |-> beat_gap_r <= 8)
  else $error("routed write piece left without a beat for more than 8 cycles in a flush");

  // the bound of the proof, while the slave stays within the proof's waits and gaps
  wr_flush_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r && in_bounds_r && clock_r >= WR_MAX |-> i_idle)
  else $error("write path not idle within the flush bound");

endmodule

module sq_tb_fpu_flush_props
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic [FPU_CLIENTS-1:0] i_fpu_fire,
    input logic [FPU_CLIENTS-1:0] i_fpu_rsp,
    input logic [FPU_CLIENTS-1:0] i_idle,
    input logic i_job_start,
    input logic i_post_engines_idle
);

  // The flush shares of the two clients of sq_fpu, sq_cvt and sq_post but its writes, and the
  // response bound of sq_fpu that their proofs assume.
  localparam int unsigned CVT = 0;
  localparam int unsigned POST = 1;

  logic flushing;
  logic [31:0] flush_clock;
  logic [FPU_CLIENTS-1:0][31:0] since_fire_r;
  logic [FPU_CLIENTS-1:0][31:0] open_r;
  logic [FPU_CLIENTS-1:0] fpu_in_bound;

  sq_tb_flush_clock u_clock (
      .i_clk,
      .i_rst_n,
      .i_term,
      .i_flush_done(1'b0),
      .o_flushing(flushing),
      .o_clock(flush_clock)
  );

  always_ff @(posedge i_clk) begin
    for (int client = 0; client < FPU_CLIENTS; client++) begin
      if (!i_rst_n) begin
        since_fire_r[client] <= 32'(FPU_MAX_LAT);
        open_r[client] <= '0;
      end else begin
        since_fire_r[client] <= i_fpu_fire[client] ? 0 : since_fire_r[client] + 1;
        open_r[client] <= open_r[client] + 32'(i_fpu_fire[client]) - 32'(i_fpu_rsp[client]);
      end
    end
  end

  always_comb begin
    for (int client = 0; client < FPU_CLIENTS; client++) begin
      fpu_in_bound[client] = (since_fire_r[client] < FPU_MAX_LAT || open_r[client] == 0)
          && !(i_fpu_rsp[client] && open_r[client] == 0);
    end
  end

  flush_cvt_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flushing && flush_clock >= FPU_MAX_LAT |-> i_idle[CVT])
  else $error("sq_cvt busy past its share of the flush");

  cvt_fpu_answers_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fpu_in_bound[CVT])
  else $error("operator response late or without a request");

  flush_post_compute :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flushing && flush_clock >= FPU_MAX_LAT |-> i_idle[POST])
  else $error("sq_post busy past its share of the flush");

  post_fpu_answers_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fpu_in_bound[POST])
  else $error("operator response late or without a request");

  post_start_on_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> i_post_engines_idle)
  else $error("job started while the factor or scale engine of sq_post was busy");

endmodule

module sq_tb_hbuf_props
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flt_wr_en,
    input logic i_flt_wr_slot,
    input logic [FLT_WORD_W-1:0] i_flt_wr_word,
    input logic [1:0] i_flt_rd_en,
    input logic [1:0] i_flt_rd_slot,
    input logic [1:0][FLT_WORD_W-1:0] i_flt_rd_word
);

  // The filter store returns the old word to a read of the word being written, which its unit
  // bench uses. The array reads a slot during the write tail of its filter, but never the word
  // that the drain writes in the same cycle.
  for (genvar p = 0; p < 2; p++) begin : g_port
    flt_read_not_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_flt_wr_en && i_flt_rd_en[p] |-> i_flt_rd_slot[p] != i_flt_wr_slot
        || i_flt_rd_word[p] != i_flt_wr_word)
    else $error("filter store read of the word written in the same cycle");
  end

endmodule

bind sq_sched sq_tb_owner_props u_owner_props (
    .i_clk,
    .i_rst_n,
    .i_picks({pick_retry, pick_gram, pick_norm, pick_flt, pick_det}),
    .i_cmd_valid(cmd_v_r),
    .i_cmd_phase(cmd_r.phase),
    .i_dl(dl_r),
    .i_win_plane(win_plane_r),
    .i_win_phase(win_cmd_r.phase),
    .i_owner(i_pass_done.owner)
);

bind sq_top sq_tb_start_props u_start_props (
    .i_clk,
    .i_rst_n(rst_n[RST_JOBQ]),
    .i_job_start(job_start),
    .i_job(job),
    .i_sched_idle(sched_idle)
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
    .i_term,
    .i_term_seen(term_seen_r),
    .i_flush_done,
    .i_job_active(job_active_r),
    .i_job_end(o_job_end),
    .i_idle(o_idle),
    .i_next_group(next_group_r),
    .i_all_issued(all_issued),
    .i_record_fire(req_fire && req_is_record_r),
    .i_record_group(req_r.group),
    .i_record_ack,
    .i_acks(acks_r),
    .i_req_valid(o_wr_req_valid),
    .i_req_ready(i_wr_req_ready),
    .i_beat_valid(o_wr_beat_valid),
    .i_beat_ready(i_wr_beat_ready),
    .i_beats_open(acc_count_r != '0)
);

bind sq_jobq sq_tb_status_props u_status_props (
    .i_clk,
    .i_rst_n,
    .i_job_end,
    .i_running(run_state_r == R_RUN),
    .i_report (o_report.valid),
    .i_aw_wait(o_dm_awvalid && !i_dm_awready),
    .i_w_wait (o_dm_wvalid && !i_dm_wready),
    .i_b_wait (o_dm_bready && !i_dm_bvalid)
);

bind sq_sched sq_tb_sched_bound_props #(
    .D(D)
) u_sched_bound_props (
    .i_clk,
    .i_rst_n,
    .i_retry_valid,
    .i_retry_ready(o_retry_ready),
    .i_term,
    .i_running(run_r == RUN_JOB && i_job_active),
    .i_cmd_ready,
    .i_cmd_valid(cmd_v_r),
    .i_array_idle,
    .i_gj_idle
);

bind sq_sched sq_tb_fetch_flush_props u_fetch_flush_props (
    .i_clk,
    .i_rst_n,
    .i_term,
    .i_flush_done (flush_done_r),
    .i_fetch_valid(fetch_v_r),
    .i_fetch_ready
);

bind sq_dma_rd sq_tb_dma_rd_flush_props #(
    .TAGS(TAGS)
) u_rd_flush_props (
    .i_clk,
    .i_rst_n,
    .i_discard,
    .i_arvalid(o_arvalid),
    .i_arready,
    .i_rvalid,
    .i_rready(o_rready),
    .i_beats_out(32'(beats_out_r)),
    .i_bus_beats(32'(beats_out_r) - (ar_valid_r ? 32'(ar_len_r) + 1 : 0)),
    .i_ar_pending(ar_valid_r),
    .i_land_reg(land_valid_r),
    .i_land_valid(o_land_valid),
    .i_land_ready,
    .i_idle(o_idle)
);

bind sq_top sq_tb_fpu_flush_props u_fpu_flush_props (
    .i_clk,
    .i_rst_n(rst_n[RST_FPU]),
    .i_term(term),
    .i_fpu_fire(fpu_req_valid & fpu_req_ready),
    .i_fpu_rsp({fpu_rsp[1].valid, fpu_rsp[0].valid}),
    .i_idle({
      u_post.factor_idle && u_post.scale_idle && !u_post.det_valid_r && !u_post.round_valid,
      cvt_idle
    }),
    .i_job_start(job_start),
    .i_post_engines_idle(u_post.factor_idle && u_post.scale_idle)
);

bind sq_top sq_tb_dma_wr_flush_props u_wr_flush_props (
    .i_clk,
    .i_rst_n(rst_n[RST_DMA]),
    .i_term(term),
    .i_flush_done(flush_done),
    .i_req_valid(wr_req_valid),
    .i_req_ready(wr_req_ready),
    .i_beat_valid(wr_beat_valid),
    .i_beat_take(wr_beat_valid && wr_beat_ready),
    .i_route_any(u_dma.u_wr.route_any),
    .i_aw_wait({o_m1_awvalid && !i_m1_awready, o_m0_awvalid && !i_m0_awready}),
    .i_w_wait({o_m1_wvalid && !i_m1_wready, o_m0_wvalid && !i_m0_wready}),
    .i_w_last({o_m1_wvalid && i_m1_wready && o_m1_wlast, o_m0_wvalid && i_m0_wready && o_m0_wlast}),
    .i_b_take({i_m1_bvalid && o_m1_bready, i_m0_bvalid && o_m0_bready}),
    .i_idle(u_dma.wr_idle && &u_dma.port_idle && !wr_req_valid)
);

bind sq_hbuf sq_tb_hbuf_props u_hbuf_props (
    .i_clk,
    .i_rst_n,
    .i_flt_wr_en,
    .i_flt_wr_slot,
    .i_flt_wr_word,
    .i_flt_rd_en,
    .i_flt_rd_slot,
    .i_flt_rd_word
);

module sq_tb_post_write_props
  import sq_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 16 * DL_OUT_CREDITS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_flush_done,
    input logic i_job_start,
    input logic i_job_active,
    input logic i_term_seen,
    input logic i_round_valid,
    input logic i_beat_push,
    input logic [31:0] i_beat_ram_count,
    input logic [31:0] i_beat_entries,
    input logic i_take,
    input logic [31:0] i_take_len,
    input logic i_latch,
    input logic i_req_valid,
    input logic i_req_ready,
    input logic i_beat_valid,
    input logic i_beat_ready,
    input logic i_idle
);

  // the packer and record writer share of a flush, by the count of its proof at this queue size
  localparam int unsigned SAMPLES_MAX = BEAT_DEPTH + 1 < 5 * MAX_BURST_BEATS ?
      BEAT_DEPTH + 1 : 5 * MAX_BURST_BEATS;
  localparam int unsigned MIXED_MAX = BEAT_DEPTH + 1 < 4 * MAX_BURST_BEATS ?
      BEAT_DEPTH + 1 + REC_BEATS : 4 * MAX_BURST_BEATS + REC_BEATS;
  localparam int unsigned OWED_MAX = SAMPLES_MAX > MIXED_MAX ? SAMPLES_MAX : MIXED_MAX;
  localparam int unsigned WRITE_STEPS = OWED_MAX + 1 + BEAT_DEPTH + 1;
  localparam int unsigned WRITE_MAX = 3 * OWED_MAX + 3 + BEAT_DEPTH + 1;

  logic done_r;
  logic flush_r;
  logic [31:0] clock_r;
  logic [31:0] waited_r;
  logic [31:0] owed_r;
  logic [31:0] steps;
  logic [31:0] req_stall_r;
  logic [31:0] beat_stall_r;
  logic req_valid_r;
  logic req_held_r;
  logic in_bounds_r;

  assign steps = owed_r + 32'(i_req_valid) + i_beat_entries;

  // beats owed by the request register and the accepted writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
    end else begin
      owed_r <= owed_r + (i_latch ? REC_BEATS : 0) + (i_take ? i_take_len + 1 : 0) -
          32'(i_beat_valid && i_beat_ready);
    end
  end

  // from the cycle after the termination to the end of the flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_term) begin
      done_r <= 1'b0;
      flush_r <= 1'b0;
    end else begin
      done_r <= done_r || i_flush_done;
      flush_r <= !done_r && !i_flush_done;
    end
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_held_r <= 1'b0;
      req_stall_r <= '0;
      beat_stall_r <= '0;
    end else begin
      req_valid_r <= i_req_valid;
      req_held_r <= i_req_valid && !i_req_ready;
      req_stall_r <= (i_req_valid && !i_req_ready) ? req_stall_r + 1 : 0;
      beat_stall_r <= (i_beat_valid && !i_beat_ready) ? beat_stall_r + 1 : 0;
    end
    if (!flush_r) begin
      clock_r <= '0;
      waited_r <= '0;
      in_bounds_r <= 1'b1;
    end else begin
      clock_r <= clock_r + 1;
      waited_r <= waited_r + 32'((i_req_valid && !i_req_ready) || (i_beat_valid && !i_beat_ready));
      if (req_stall_r > 2 || beat_stall_r > 2) begin
        in_bounds_r <= 1'b0;
      end
    end
  end

  post_write_steps_or_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r && steps != 0 |-> clock_r + steps <= WRITE_STEPS + waited_r)
  else $error("packer and record writer took more steps than their writes in a flush");

  post_write_steps_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r && steps == 0 |-> i_idle)
  else $error("packer or record writer busy with nothing owed in a flush");

  // the bound of the proof, while sq_dma stays within the proof's stalls
  post_write_in_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r && in_bounds_r && req_stall_r <= 2 && beat_stall_r <= 2 &&
      clock_r >= WRITE_MAX |-> i_idle)
  else $error("packer and record writer not idle within the proved flush bound");

  post_write_req_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r && i_req_valid |-> req_held_r || clock_r == 0 && !req_valid_r)
  else $error("write request raised in a flush after its first cycle");

  // the assumptions of the proof; a job whose records were all issued before its termination can
  // end during the flush, so the termination may have fallen when the flush ends
  post_flush_end_write_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush_done |-> i_idle)
  else $error("flush ended with the packer or record writer busy");

  post_no_elements_after_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_round_valid && !i_term |-> !i_term_seen)
  else $error("element reached the packer after a termination");

  post_beat_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_push |-> i_beat_ram_count < BEAT_DEPTH)
  else $error("beat pushed into a full beat queue");

  post_start_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> !i_job_active)
  else $error("job started before the record writer ended the previous one");

endmodule

module sq_tb_dma_fetch_props
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_job_start,
    input logic i_fetch_valid,
    input fetch_req_t i_fetch,
    input logic i_fetch_ready,
    input logic [1:0] i_burst_ready,
    input logic [1:0] i_take,
    input logic [1:0] i_done,
    input logic [1:0] i_rd_idle,
    input logic [1:0] i_rd_err,
    input logic [1:0] i_port_idle,
    input logic i_wr_idle,
    input logic i_rec_err,
    input logic i_smp_err,
    input logic i_wr_req_valid,
    input logic i_drained,
    input logic i_idle
);

  // the fetch path share of a flush at the product's table sizes, by the count of its proof
  localparam int unsigned RANK_MAX = FETCH_CHAN_ENTRIES + FETCH_SMP_ENTRIES + 10 + 6;

  logic term_r;
  logic [31:0] clock_r;
  logic [31:0] quiet_r;
  logic [31:0] wr_quiet_r;
  logic [1:0][31:0] out_r;
  logic fetch_held_r;
  fetch_req_t fetch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_r <= 1'b0;
      out_r <= '0;
      fetch_held_r <= 1'b0;
    end else begin
      term_r <= i_term;
      for (int m = 0; m < 2; m++) begin
        out_r[m] <= out_r[m] + 32'(i_take[m]) - 32'(i_done[m]);
      end
      fetch_held_r <= i_fetch_valid && !i_fetch_ready;
    end
    fetch_r <= i_fetch;
    if (!(i_term && term_r)) begin
      clock_r <= '0;
    end else begin
      clock_r <= clock_r + 1;
    end
    if (!(i_term && term_r) || !(&i_rd_idle)) begin
      quiet_r <= '0;
    end else begin
      quiet_r <= quiet_r + 1;
    end
    if (!(i_term && term_r) || !(i_wr_idle && &i_port_idle && !i_wr_req_valid)) begin
      wr_quiet_r <= '0;
    end else begin
      wr_quiet_r <= wr_quiet_r + 1;
    end
  end

  dma_fetch_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      term_r && i_term && i_fetch_valid |-> clock_r < 8 || quiet_r < 3)
  else $error("held fetch not taken within three cycles of idle read managers in a flush");

  dma_fetch_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      term_r && i_term && quiet_r > RANK_MAX |-> i_drained && !i_fetch_valid)
  else $error("fetch path not empty within its share of the flush");

  dma_idle_after_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      term_r && i_term && quiet_r > RANK_MAX + 1 && wr_quiet_r >= 2 |-> i_idle)
  else $error("sq_dma not idle with its managers and write path idle in a flush");

  // the assumptions of the proof
  dma_fetch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      term_r && i_term && i_fetch_valid && clock_r != 0 |-> fetch_held_r && i_fetch == fetch_r)
  else $error("fetch presented during a flush that was not held from its first cycle");

  dma_no_start_in_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) term_r && i_term |-> !i_job_start)
  else $error("job started during a termination");

  for (genvar m = 0; m < 2; m++) begin : g_manager
    dma_rd_take_with_tag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_burst_ready[m] |-> out_r[m] <= SMP_RD_TAGS)
    else $error("read manager ready without a free tag");

    dma_rd_done_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done[m] |-> out_r[m] != 0)
    else $error("read burst landed without one outstanding");

    dma_rd_idle_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_idle[m] |-> out_r[m] == 0)
    else $error("read manager idle with a burst outstanding");

    dma_rd_error_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_err[m] |-> !i_rd_idle[m])
    else $error("read error reported by an idle manager");
  end

  dma_wr_error_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_rec_err || !i_port_idle[1]) && (!i_smp_err || !(&i_port_idle)))
  else $error("write error reported without a response");

endmodule

bind sq_post sq_tb_post_write_props u_post_write_props (
    .i_clk,
    .i_rst_n,
    .i_term,
    .i_flush_done,
    .i_job_start,
    .i_job_active(u_record.job_active_r),
    .i_term_seen(u_record.term_seen_r),
    .i_round_valid(round_valid),
    .i_beat_push(u_pack.beat_push || u_pack.phantom_push),
    .i_beat_ram_count(32'(u_pack.u_beat_queue.ram_count_r)),
    .i_beat_entries(32'(u_pack.beat_count)),
    .i_take(req_pop),
    .i_take_len(32'(req.len)),
    .i_latch(u_record.rec_latch),
    .i_req_valid(o_wr_req_valid),
    .i_req_ready(i_wr_req_ready),
    .i_beat_valid(o_wr_beat_valid),
    .i_beat_ready(i_wr_beat_ready),
    .i_idle(pack_idle && record_idle)
);

bind sq_dma sq_tb_dma_fetch_props u_fetch_props (
    .i_clk,
    .i_rst_n,
    .i_term,
    .i_job_start,
    .i_fetch_valid,
    .i_fetch,
    .i_fetch_ready(o_fetch_ready),
    .i_burst_ready(rd_burst_ready),
    .i_take(rd_burst_valid & rd_burst_ready),
    .i_done(done_valid),
    .i_rd_idle(rd_idle),
    .i_rd_err(rd_err_valid | rd_err_now),
    .i_port_idle(port_idle),
    .i_wr_idle(wr_idle),
    .i_rec_err(rec_err_valid),
    .i_smp_err(smp_err_valid),
    .i_wr_req_valid,
    .i_drained(gather_idle && tab_empty),
    .i_idle(o_idle)
);
