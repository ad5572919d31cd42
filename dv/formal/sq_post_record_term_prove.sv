module sq_post_record_term_prove
  import sq_pkg::*;
#(
    parameter int unsigned TABLE_ENTRIES = 16,
    parameter int unsigned LAYERS = MAX_DL_LAYERS,
    // consecutive cycles a write request or beat may wait for ready
    parameter int unsigned STALL_MAX = 2,
    // consecutive cycles with a record unanswered and no response
    parameter int unsigned ACK_WAIT_MAX = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input logic i_term,
    input status_e i_term_status,
    input logic i_flush_done,
    input logic i_req_valid,
    input wr_req_t i_req,
    input logic i_beat_valid,
    input logic [SMP_DATA_W-1:0] i_beat_data,
    input logic [SMP_STRB_W-1:0] i_beat_strb,
    input logic i_beat_pass_end,
    input logic i_beat_phantom,
    input logic [TABLE_ENTRIES-1:0] i_entry_ready,
    input logic [FP_W-1:0] i_entry_lambda,
    input logic [RF_W-1:0] i_entry_flags,
    input logic [MAX_LAYERS-1:0] i_entry_floor_mask,
    input logic [LAYERS-1:0][SHIFT_W-1:0] i_entry_shift,
    input logic [FP_W-1:0] i_sinr_rdata,
    input logic i_wr_req_ready,
    input logic i_wr_beat_ready,
    input logic i_record_ack
);

  // a record takes at most this many cycles from one latch to the next
  localparam int unsigned RECORD_CYCLES = 3 * STALL_MAX + 5;
  localparam int unsigned CLOCK_W = 16;

  logic req_pop;
  logic beat_pop;
  logic beat_flush;
  logic [$clog2(TABLE_ENTRIES)-1:0] entry_index;
  logic sinr_re;
  logic [$clog2(LAYERS)-1:0] sinr_layer;
  logic record_issued;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic out_free;
  logic out_backpressure;
  logic job_end;
  logic [RF_W-1:0] job_end_flags;
  logic idle;

  sq_post_record #(
      .TABLE_ENTRIES(TABLE_ENTRIES),
      .LAYERS(LAYERS)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_term(i_term),
      .i_term_status(i_term_status),
      .i_flush_done(i_flush_done),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .o_req_pop(req_pop),
      .i_beat_valid(i_beat_valid),
      .i_beat_data(i_beat_data),
      .i_beat_strb(i_beat_strb),
      .i_beat_pass_end(i_beat_pass_end),
      .i_beat_phantom(i_beat_phantom),
      .o_beat_pop(beat_pop),
      .o_beat_flush(beat_flush),
      .i_entry_ready(i_entry_ready),
      .o_entry_index(entry_index),
      .i_entry_lambda(i_entry_lambda),
      .i_entry_flags(i_entry_flags),
      .i_entry_floor_mask(i_entry_floor_mask),
      .i_entry_shift(i_entry_shift),
      .o_sinr_re(sinr_re),
      .o_sinr_layer(sinr_layer),
      .i_sinr_rdata(i_sinr_rdata),
      .o_record_issued(record_issued),
      .o_wr_req_valid(wr_req_valid),
      .o_wr_req(wr_req),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_beat_valid(wr_beat_valid),
      .o_wr_beat(wr_beat),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_record_ack(i_record_ack),
      .o_out_free(out_free),
      .o_out_backpressure(out_backpressure),
      .o_job_end(job_end),
      .o_job_end_flags(job_end_flags),
      .o_idle(idle)
  );

  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // bounded write channel
  logic [1:0] req_stall_r;
  logic [1:0] beat_stall_r;
  logic [2:0] ack_wait_r;
  logic unanswered;

  assign unanswered = u_record.acks_r < u_record.records_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_stall_r  <= '0;
      beat_stall_r <= '0;
      ack_wait_r   <= '0;
    end else begin
      req_stall_r  <= (wr_req_valid && !i_wr_req_ready) ? req_stall_r + 1'b1 : '0;
      beat_stall_r <= (wr_beat_valid && !i_wr_beat_ready) ? beat_stall_r + 1'b1 : '0;
      ack_wait_r   <= (unanswered && !i_record_ack) ? ack_wait_r + 1'b1 : '0;
    end
  end

  request_stall_bounded :
  assume property (@(posedge i_clk) !(wr_req_valid && !i_wr_req_ready) ||
                   32'(req_stall_r) < STALL_MAX);
  beat_stall_bounded :
  assume property (@(posedge i_clk) !(wr_beat_valid && !i_wr_beat_ready) ||
                   32'(beat_stall_r) < STALL_MAX);
  response_bounded :
  assume property (@(posedge i_clk) !(unanswered && !i_record_ack) ||
                   32'(ack_wait_r) < ACK_WAIT_MAX);

  // A job has at least one group. Termination holds until the job ends, and its flush ends only
  // when the unit is idle and every record sent has been answered.
  job_has_groups :
  assume property (@(posedge i_clk) !(i_rst_n && i_job_start) || i_job.groups != '0);
  term_held :
  assume property (@(posedge i_clk) !(i_rst_n && u_record.term_seen_r && u_record.job_active_r) ||
                   i_term || i_job_start);
  flush_when_idle :
  assume property (@(posedge i_clk) !(i_rst_n && i_flush_done) || (idle && !unanswered));
  flush_after_term :
  assume property (@(posedge i_clk) !(i_rst_n && i_flush_done && u_record.job_active_r) ||
                   u_record.term_seen_r);

  // record builder states of sq_post_record
  localparam logic [2:0] REC_IDLE = 3'd0;
  localparam logic [2:0] REC_READY = 3'd4;
  localparam logic [2:0] REC_SEND = 3'd5;

  logic [2:0] state;
  logic sending;
  logic beats_open;

  assign state = u_record.rec_state_r;
  assign sending = u_record.req_valid_r;
  assign beats_open = u_record.acc_count_r != '0;

  // cycles from the end of the flush to the job end
  logic timing_r;
  logic timing_start;
  logic [GROUP_W-1:0] base_r;
  logic [CLOCK_W-1:0] clock_r;
  logic [CLOCK_W-1:0] records_done;
  logic [CLOCK_W-1:0] bound;

  assign timing_start = i_flush_done && (i_term || u_record.term_seen_r) && u_record.job_active_r &&
      !i_job_start && !timing_r;
  assign records_done = CLOCK_W'(u_record.next_group_r - base_r);
  assign bound = CLOCK_W'(u_record.job_groups_r - base_r) * CLOCK_W'(RECORD_CYCLES) +
      CLOCK_W'(STALL_MAX + ACK_WAIT_MAX + 4) - CLOCK_W'(RECORD_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start || job_end) begin
      timing_r <= 1'b0;
    end else if (timing_start) begin
      timing_r <= 1'b1;
    end
    if (timing_start) begin
      clock_r <= '0;
      base_r  <= u_record.next_group_r;
    end else if (timing_r) begin
      clock_r <= clock_r + 1'b1;
    end
  end

  // cycles that wait for the write channel, each counted once, and the other cycles
  logic waiting;
  logic [CLOCK_W-1:0] waited_r;
  logic [CLOCK_W-1:0] steps_r;

  assign waiting = (wr_req_valid && !i_wr_req_ready) || (wr_beat_valid && !i_wr_beat_ready) ||
      (u_record.all_issued && !sending && !beats_open && unanswered);

  always_ff @(posedge i_clk) begin
    if (timing_start) begin
      waited_r <= '0;
      steps_r  <= '0;
    end else if (timing_r && waiting) begin
      waited_r <= waited_r + 1'b1;
    end else if (timing_r) begin
      steps_r <= steps_r + 1'b1;
    end
  end

  formal_term_to_job_end :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) || clock_r <= bound);

  formal_term_steps_or_waits :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) ||
                   clock_r <= records_done * CLOCK_W'(5) + waited_r + CLOCK_W'(2));

  // strengthening, with the time and the work since the last latch and the last record request
  logic [CLOCK_W-1:0] since_latch_r;
  logic [CLOCK_W-1:0] since_fire_r;
  logic [2:0] steps_since_r;

  always_ff @(posedge i_clk) begin
    if (timing_start || u_record.rec_latch) begin
      since_latch_r <= '0;
      steps_since_r <= '0;
    end else if (timing_r) begin
      since_latch_r <= since_latch_r + 1'b1;
      if (!waiting && steps_since_r != '1) begin
        steps_since_r <= steps_since_r + 1'b1;
      end
    end
    if (u_record.req_fire && u_record.req_is_record_r) begin
      since_fire_r <= '0;
    end else if (since_fire_r != '1) begin
      since_fire_r <= since_fire_r + 1'b1;
    end
  end

  formal_record_unit_consistent :
  assert property (@(posedge i_clk) !i_rst_n || ((u_record.acc_count_r != '0 ||
                   u_record.beat_index_r == '0) && u_record.acc_count_r <= 3'd4 &&
                   (!sending || u_record.acc_count_r <= 3'd3) &&
                   2'(u_record.acc_tail_r - u_record.acc_head_r) == u_record.acc_count_r[1:0] &&
                   (!u_record.job_active_r || u_record.acks_r < {1'b0, u_record.job_groups_r}) &&
                   (!(u_record.term_mode_r && u_record.job_active_r) || timing_r) &&
                   (!(u_record.term_seen_r && u_record.job_active_r && !u_record.term_mode_r) ||
                    state == REC_IDLE || state == REC_SEND) &&
                   (state != REC_READY || (u_record.job_active_r &&
                                           u_record.rec_term_r == u_record.term_mode_r))));
  formal_term_clock :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) ||
                   ((records_done == '0 ? clock_r == since_latch_r && clock_r <= CLOCK_W'(1) :
                     clock_r + CLOCK_W'(RECORD_CYCLES - 2) <= records_done *
                     CLOCK_W'(RECORD_CYCLES) + since_latch_r) &&
                    base_r < u_record.job_groups_r &&
                    u_record.term_mode_r && u_record.term_seen_r &&
                    u_record.next_group_r <= u_record.job_groups_r &&
                    base_r <= u_record.next_group_r &&
                    (state == REC_IDLE || state == REC_READY || state == REC_SEND)));
  formal_term_work :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) ||
                   (clock_r == steps_r + waited_r &&
                    (records_done == '0 ? steps_r == CLOCK_W'(steps_since_r) :
                     steps_r + CLOCK_W'(3) == records_done * CLOCK_W'(5) +
                     CLOCK_W'(steps_since_r)) &&
                    (!(sending || beats_open || unanswered) || records_done != '0) &&
                    since_latch_r >= CLOCK_W'(steps_since_r) &&
                    (sending || records_done == '0 ||
                     (since_fire_r + CLOCK_W'(1) >= CLOCK_W'(steps_since_r) &&
                      since_fire_r < since_latch_r)) &&
                    (!sending || steps_since_r == 3'd0) &&
                    (!beats_open || u_record.beat_index_r != 0 || steps_since_r == 3'd1) &&
                    (!beats_open || u_record.beat_index_r != 1 || steps_since_r == 3'd2) &&
                    (state != REC_IDLE || steps_since_r <= (records_done == '0 ? 3'd0 : 3'd4)) &&
                    (state != REC_READY || steps_since_r == (records_done == '0 ? 3'd1 : 3'd4))));
  formal_term_request :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r && sending) ||
                   (state == REC_SEND && u_record.req_is_record_r && !beats_open && !unanswered &&
                    32'(u_record.req_r.len) == REC_BEATS - 1 &&
                    since_latch_r == CLOCK_W'(req_stall_r)));
  formal_term_beats :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r && beats_open) ||
                   (state == REC_SEND && !sending && u_record.acc_count_r == 1 &&
                    u_record.acc_head.is_record && u_record.beat_index_r <= 1 &&
                    32'(u_record.acc_head.len) == REC_BEATS - 1 &&
                    since_latch_r <= since_fire_r + CLOCK_W'(STALL_MAX + 1) &&
                    (u_record.beat_index_r != 0 || since_fire_r == CLOCK_W'(beat_stall_r)) &&
                    (u_record.beat_index_r != 1 ||
                     since_fire_r <= CLOCK_W'(beat_stall_r) + CLOCK_W'(STALL_MAX + 1))));
  formal_term_steps :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) ||
                   ((state != REC_SEND || sending || beats_open) &&
                    (state != REC_IDLE || since_latch_r <= CLOCK_W'(3 * STALL_MAX + 3)) &&
                    (state != REC_READY || since_latch_r <= CLOCK_W'(3 * STALL_MAX + 4))));
  formal_term_answers :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) ||
                   ((!unanswered || (u_record.records_r == u_record.acks_r + 1'b1 &&
                                     since_fire_r == CLOCK_W'(ack_wait_r) &&
                                     since_latch_r <= since_fire_r + CLOCK_W'(STALL_MAX + 1))) &&
                    (u_record.job_active_r || job_end) &&
                    (u_record.job_active_r ||
                     since_latch_r <= CLOCK_W'(STALL_MAX + ACK_WAIT_MAX + 2))));

endmodule
