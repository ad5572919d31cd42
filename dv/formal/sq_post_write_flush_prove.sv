module sq_post_write_flush_prove
  import sq_pkg::*;
#(
    parameter int unsigned BEAT_DEPTH = 8,
    // consecutive cycles a write request or beat may wait for ready
    parameter int unsigned STALL_MAX  = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input logic i_term,
    input status_e i_term_status,
    input logic i_flush_done,
    input logic i_valid,
    input logic [GROUP_W-1:0] i_group,
    input logic [PLANE_W-1:0] i_plane,
    input logic [ELEM_W-1:0] i_elem,
    input logic [1:0] i_elem_valid,
    input logic i_pass_last,
    input logic [REC_TABLE_ENTRIES-1:0] i_entry_ready,
    input logic [FP_W-1:0] i_entry_lambda,
    input logic [RF_W-1:0] i_entry_flags,
    input logic [MAX_LAYERS-1:0] i_entry_floor_mask,
    input logic [MAX_DL_LAYERS-1:0][SHIFT_W-1:0] i_entry_shift,
    input logic [FP_W-1:0] i_sinr_rdata,
    input logic i_wr_req_ready,
    input logic i_wr_beat_ready,
    input logic i_record_ack
);

  localparam int unsigned REQ_DEPTH = 64;
  localparam int unsigned W = 8;
  localparam int unsigned CLOCK_W = 10;

  // packer and record writer wired as in sq_post
  logic beat_flush;
  logic req_valid;
  wr_req_t req;
  logic req_pop;
  logic beat_valid;
  logic [SMP_DATA_W-1:0] beat_data;
  logic [SMP_STRB_W-1:0] beat_strb;
  logic beat_pass_end;
  logic beat_phantom;
  logic beat_pop;
  logic pack_idle;

  sq_post_pack #(
      .ELEMS(2),
      .LAYERS(MAX_UL_LAYERS),
      .BEAT_DEPTH(BEAT_DEPTH),
      .REQ_DEPTH(REQ_DEPTH)
  ) u_pack (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_term(i_term),
      .i_beat_flush(beat_flush),
      .i_valid(i_valid),
      .i_group(i_group),
      .i_plane(i_plane),
      .i_elem(i_elem),
      .i_elem_valid(i_elem_valid),
      .i_pass_last(i_pass_last),
      .i_words('0),
      .o_req_valid(req_valid),
      .o_req(req),
      .i_req_pop(req_pop),
      .o_beat_valid(beat_valid),
      .o_beat_data(beat_data),
      .o_beat_strb(beat_strb),
      .o_beat_pass_end(beat_pass_end),
      .o_beat_phantom(beat_phantom),
      .i_beat_pop(beat_pop),
      .o_idle(pack_idle)
  );

  logic [$clog2(REC_TABLE_ENTRIES)-1:0] entry_index;
  logic sinr_re;
  logic [$clog2(MAX_DL_LAYERS)-1:0] sinr_layer;
  logic record_issued;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic out_free;
  logic out_backpressure;
  logic job_end;
  logic [RF_W-1:0] job_end_flags;
  logic record_idle;

  sq_post_record #(
      .TABLE_ENTRIES(REC_TABLE_ENTRIES),
      .LAYERS(MAX_DL_LAYERS)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_term(i_term),
      .i_term_status(i_term_status),
      .i_flush_done(i_flush_done),
      .i_req_valid(req_valid),
      .i_req(req),
      .o_req_pop(req_pop),
      .i_beat_valid(beat_valid),
      .i_beat_data(beat_data),
      .i_beat_strb(beat_strb),
      .i_beat_pass_end(beat_pass_end),
      .i_beat_phantom(beat_phantom),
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
      .o_idle(record_idle)
  );

  // the flush, from the cycle after the termination to its end, and the termination input of the
  // cycle before
  logic done_r;
  logic term_prev_r;
  logic term_r;
  logic [CLOCK_W-1:0] clock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_term) begin
      done_r <= 1'b0;
    end else if (i_flush_done) begin
      done_r <= 1'b1;
    end
    if (!i_rst_n) begin
      term_prev_r <= 1'b0;
    end else begin
      term_prev_r <= i_term;
    end
  end

  sq_formal_term #(
      .W(CLOCK_W)
  ) u_term (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_end(done_r || i_flush_done),
      .o_started(),
      .o_term(term_r),
      .o_clock(clock_r)
  );

  // The scheduler ends the flush only with sq_post idle, a termination holds until its job ends,
  // and no job starts during a flush. A job can end during its flush, so the flush may end after
  // the termination has fallen.
  flush_when_idle :
  assume property (@(posedge i_clk) !(i_rst_n && i_flush_done) || (pack_idle && record_idle));

  term_held_to_end :
  assume property (@(posedge i_clk) !(i_rst_n && u_record.term_seen_r && u_record.job_active_r) ||
                   i_term || i_job_start);

  no_start_in_flush :
  assume property (@(posedge i_clk) !(i_rst_n && term_r) || !i_job_start);

  // The flush empties the rounding, and no element follows until the next job starts. The output
  // credits keep the beat queue from overflowing (beat_queue_space in sq_post_pack).
  no_elements_after_term :
  assume property (@(posedge i_clk) !(i_rst_n && i_valid && !i_term) || !u_record.term_seen_r);

  beat_queue_room :
  assume property (@(posedge i_clk) !(i_rst_n && (u_pack.beat_push || u_pack.phantom_push)) ||
                   32'(u_pack.u_beat_queue.ram_count_r) < BEAT_DEPTH);

  // sq_dma takes a request or beat within STALL_MAX cycles
  logic [W-1:0] req_stall_r;
  logic [W-1:0] beat_stall_r;
  logic req_wait;
  logic beat_wait;

  assign req_wait  = wr_req_valid && !i_wr_req_ready;
  assign beat_wait = wr_beat_valid && !i_wr_beat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_stall_r  <= '0;
      beat_stall_r <= '0;
    end else begin
      req_stall_r  <= req_wait ? req_stall_r + 1'b1 : '0;
      beat_stall_r <= beat_wait ? beat_stall_r + 1'b1 : '0;
    end
  end

  request_stall_bounded :
  assume property (@(posedge i_clk) !(i_rst_n && req_wait) || 32'(req_stall_r) < STALL_MAX);

  beat_stall_bounded :
  assume property (@(posedge i_clk) !(i_rst_n && beat_wait) || 32'(beat_stall_r) < STALL_MAX);

  // beat queue: entries and the sample beats among them, which are not pass-end markers
  localparam int unsigned BEAT_PTR_W = $clog2(BEAT_DEPTH);
  localparam int unsigned REQ_PTR_W = $clog2(REQ_DEPTH);

  logic [BEAT_PTR_W-1:0] beat_rd_ptr;
  logic [BEAT_PTR_W-1:0] beat_wr_ptr;
  logic [BEAT_PTR_W:0] beat_ram_count;
  logic beat_head_valid;
  logic [BEAT_DEPTH-1:0] beat_word_phantom;
  logic [W-1:0] beat_entries;
  logic [W-1:0] beat_samples;

  assign beat_rd_ptr = u_pack.u_beat_queue.rd_ptr_r;
  assign beat_wr_ptr = u_pack.u_beat_queue.wr_ptr_r;
  assign beat_ram_count = u_pack.u_beat_queue.ram_count_r;
  assign beat_head_valid = u_pack.u_beat_queue.head_valid_r;

  for (genvar i = 0; i < BEAT_DEPTH; i++) begin : g_beat_word
    assign beat_word_phantom[i] = u_pack.u_beat_queue.u_ram.g_flops.mem[i][0];
  end

  always_comb begin
    beat_entries = W'(beat_ram_count) + W'(beat_head_valid);
    beat_samples = W'(beat_head_valid && !u_pack.u_beat_queue.u_ram.g_flops.rdata_r[0]);
    for (int i = 0; i < BEAT_DEPTH; i++) begin
      if (32'(BEAT_PTR_W'(BEAT_PTR_W'(i) - beat_rd_ptr)) < 32'(beat_ram_count) &&
          !beat_word_phantom[i]) begin
        beat_samples = beat_samples + 1'b1;
      end
    end
  end

  // request queue: beats of the closed bursts not yet taken
  logic [REQ_PTR_W-1:0] req_rd_ptr;
  logic [REQ_PTR_W-1:0] req_wr_ptr;
  logic [REQ_PTR_W:0] req_ram_count;
  logic req_head_valid;
  logic [REQ_DEPTH-1:0][3:0] req_word_len;
  logic [W-1:0] req_beats;

  assign req_rd_ptr = u_pack.u_req_queue.rd_ptr_r;
  assign req_wr_ptr = u_pack.u_req_queue.wr_ptr_r;
  assign req_ram_count = u_pack.u_req_queue.ram_count_r;
  assign req_head_valid = u_pack.u_req_queue.head_valid_r;

  for (genvar i = 0; i < REQ_DEPTH; i++) begin : g_req_word
    assign req_word_len[i] = u_pack.u_req_queue.u_ram.g_flops.mem[i][4:1];
  end

  always_comb begin
    req_beats = req_head_valid ? W'(u_pack.u_req_queue.u_ram.g_flops.rdata_r[4:1]) + 1'b1 : '0;
    for (int i = 0; i < REQ_DEPTH; i++) begin
      if (32'(REQ_PTR_W'(REQ_PTR_W'(i) - req_rd_ptr)) < 32'(req_ram_count)) begin
        req_beats = req_beats + W'(req_word_len[i]) + 1'b1;
      end
    end
  end

  // beats still to be sent for the write request register and the accepted writes
  logic [3:0] acc_live;
  logic [W-1:0] owed_samples;
  logic [W-1:0] owed_records;
  logic [2:0] records;
  logic head_record;

  assign head_record = u_record.acc_count_r != '0 && u_record.acc_head.is_record;

  always_comb begin
    owed_samples = '0;
    owed_records = '0;
    records = '0;
    for (int e = 0; e < 4; e++) begin
      acc_live[e] = 32'(2'(2'(e) - u_record.acc_head_r)) < 32'(u_record.acc_count_r);
      if (acc_live[e] && u_record.acc_r[e].is_record) begin
        owed_records = owed_records + W'(u_record.acc_r[e].len) + 1'b1;
        records = records + 1'b1;
      end else if (acc_live[e]) begin
        owed_samples = owed_samples + W'(u_record.acc_r[e].len) + 1'b1;
      end
    end
    if (head_record) begin
      owed_records = owed_records - W'(u_record.beat_index_r);
    end else begin
      owed_samples = owed_samples - W'(u_record.beat_index_r);
    end
    if (u_record.req_valid_r && u_record.req_is_record_r) begin
      owed_records = owed_records + W'(u_record.req_r.len) + 1'b1;
      records = records + 1'b1;
    end else if (u_record.req_valid_r) begin
      owed_samples = owed_samples + W'(u_record.req_r.len) + 1'b1;
    end
  end

  // record builder states of sq_post_record
  localparam logic [2:0] REC_IDLE = 3'd0;
  localparam logic [2:0] REC_READY = 3'd4;
  localparam logic [2:0] REC_SEND = 3'd5;

  // Helpers: both queues are rings, and the packer is empty but for its beat queue from a
  // termination to the next job. One record at most is in flight, in the request register or the
  // accepted writes, exactly while the builder sends it. The sample beats in the beat queue cover
  // those owed by the accepted writes, the request queue and the open burst.
  logic queues_ok;
  logic record_ok;
  logic beats_ok;

  assign queues_ok = 32'(beat_ram_count) <= BEAT_DEPTH &&
      beat_wr_ptr == beat_rd_ptr + BEAT_PTR_W'(beat_ram_count) &&
      32'(req_ram_count) + 32'(req_head_valid) <= BEAT_DEPTH + 1 &&
      req_wr_ptr == req_rd_ptr + REQ_PTR_W'(req_ram_count) &&
      (!u_pack.burst_open_r || (u_pack.burst_beats_r != '0 &&
                                32'(u_pack.burst_beats_r) < MAX_BURST_BEATS)) &&
      (!(term_r || u_record.term_seen_r) ||
       ((beat_head_valid || beat_ram_count == '0) && req_ram_count == '0 && !req_head_valid &&
        !u_pack.a_valid_r && !u_pack.b_valid_r && !u_pack.open_valid_r && !u_pack.burst_open_r));

  always_comb begin
    record_ok = u_record.acc_count_r <= 3'd4 &&
        2'(u_record.acc_tail_r - u_record.acc_head_r) == u_record.acc_count_r[1:0] &&
        (u_record.acc_count_r != '0 || u_record.beat_index_r == '0) &&
        (u_record.acc_count_r == '0 || u_record.beat_index_r <= u_record.acc_head.len) &&
        (!u_record.req_valid_r || u_record.acc_count_r <= 3'd3) &&
        u_record.rec_state_r <= 3'd5 && records <= 3'd1 &&
        ((u_record.rec_state_r == REC_SEND) == (records == 3'd1)) &&
        (!u_record.req_valid_r || (u_record.req_is_record_r ? u_record.req_r.len == 8'd1 :
                                   u_record.req_r.len < 8'd16)) &&
        (!term_r || u_record.rec_state_r == REC_IDLE || u_record.rec_state_r == REC_SEND) &&
        (u_record.rec_state_r != REC_READY ||
         (u_record.job_active_r && u_record.rec_term_r == u_record.term_mode_r)) &&
        (!term_r || !done_r) && (!term_prev_r || term_r || done_r) &&
        (!(u_record.term_seen_r && u_record.job_active_r) || term_prev_r) &&
        (!(u_record.term_seen_r && u_record.job_active_r && !u_record.term_mode_r) ||
         u_record.rec_state_r == REC_IDLE || u_record.rec_state_r == REC_SEND) &&
        (!(u_record.term_mode_r && u_record.job_active_r) || (u_record.term_seen_r && done_r));
    for (int e = 0; e < 4; e++) begin
      if (acc_live[e] && (u_record.acc_r[e].is_record ? u_record.acc_r[e].len != 8'd1 :
                          u_record.acc_r[e].len >= 8'd16)) begin
        record_ok = 1'b0;
      end
    end
  end

  assign beats_ok = 32'(beat_samples) >= 32'(owed_samples) + 32'(req_beats) +
      (u_pack.burst_open_r ? 32'(u_pack.burst_beats_r) : 0) &&
      (req_stall_r == '0 || wr_req_valid) && (beat_stall_r == '0 || wr_beat_valid) &&
      32'(req_stall_r) <= STALL_MAX && 32'(beat_stall_r) <= STALL_MAX;

  formal_write_queues :
  assert property (@(posedge i_clk) !i_rst_n || queues_ok);

  formal_write_record :
  assert property (@(posedge i_clk) !i_rst_n || record_ok);

  formal_write_beats :
  assert property (@(posedge i_clk) !i_rst_n || beats_ok);

  // Rank during the flush: a beat owed costs its wait for ready and its handshake, the request
  // register the same, and every entry of the beat queue one cycle to leave or to be cleared.
  localparam int unsigned COST = STALL_MAX + 1;
  localparam int unsigned SAMPLES_MAX = BEAT_DEPTH + 1 < 5 * MAX_BURST_BEATS ?
      BEAT_DEPTH + 1 : 5 * MAX_BURST_BEATS;
  localparam int unsigned MIXED_MAX = BEAT_DEPTH + 1 < 4 * MAX_BURST_BEATS ?
      BEAT_DEPTH + 1 + REC_BEATS : 4 * MAX_BURST_BEATS + REC_BEATS;
  localparam int unsigned OWED_MAX = SAMPLES_MAX > MIXED_MAX ? SAMPLES_MAX : MIXED_MAX;
  localparam int unsigned WRITE_MAX = COST * OWED_MAX + COST + BEAT_DEPTH + 1;

  logic [W+3:0] rank;
  logic idle;

  assign rank = (W + 4)'(COST) * (W + 4)'(owed_samples + owed_records) - (W + 4)'(beat_stall_r) +
      (wr_req_valid ? (W + 4)'(COST) - (W + 4)'(req_stall_r) : '0) + (W + 4)'(beat_entries);
  assign idle = pack_idle && record_idle;

  formal_write_rank :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   rank == '0 || 32'(clock_r) + 32'(rank) <= WRITE_MAX);

  formal_write_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || rank != '0 || idle);

  formal_flush_post_write :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || idle || 32'(clock_r) < WRITE_MAX);

  // Counting the cycles that wait for ready, whatever their number: every other cycle sends a
  // beat or the request, or takes an entry out of the beat queue.
  localparam int unsigned WRITE_STEPS = OWED_MAX + 1 + BEAT_DEPTH + 1;

  logic [W-1:0] steps;
  logic [CLOCK_W-1:0] waited_r;

  assign steps = owed_samples + owed_records + W'(wr_req_valid) + beat_entries;

  always_ff @(posedge i_clk) begin
    if (!(i_term && term_r)) begin
      waited_r <= '0;
    end else if ((req_wait || beat_wait) && waited_r != '1) begin
      waited_r <= waited_r + 1'b1;
    end
  end

  formal_write_steps_or_waits :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   steps == '0 || 32'(clock_r) + 32'(steps) <= WRITE_STEPS + 32'(waited_r));

  formal_write_steps_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || steps != '0 || idle);

  // a request raised during the flush is the record latched in the cycle of the termination,
  // with the request register empty in that cycle
  logic req_valid_r;
  logic req_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_held_r  <= 1'b0;
    end else begin
      req_valid_r <= wr_req_valid;
      req_held_r  <= req_wait;
    end
  end

  formal_write_req_quiet :
  assert property (@(posedge i_clk) !(i_rst_n && term_r && wr_req_valid) || req_held_r ||
                   (clock_r == '0 && !req_valid_r));

endmodule
