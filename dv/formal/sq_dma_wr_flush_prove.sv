module sq_dma_wr_flush_prove
  import sq_pkg::*;
#(
    parameter int unsigned TAGS = SMP_WR_TAGS,
    parameter int unsigned GROUP_ENTRIES = 16,
    parameter int unsigned ROUTE_DEPTH = 4,
    parameter int unsigned W_DEPTH = SMP_W_DEPTH,
    // cycles a valid write address or beat may wait for its ready
    parameter int unsigned READY_MAX = 2,
    // cycles without BVALID while a write has sent its last beat and has no response
    parameter int unsigned GAP_MAX = 4,
    // cycles sq_post may leave a routed write piece without a beat during a flush
    parameter int unsigned BEAT_GAP_MAX = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_wr_req_valid,
    input wr_req_t i_wr_req,
    input logic i_wr_beat_valid,
    input wr_beat_t i_wr_beat,
    input logic [1:0] i_awready,
    input logic [1:0] i_wready,
    input logic [1:0][SMP_ID_W-1:0] i_bid,
    input logic [1:0][1:0] i_bresp,
    input logic [1:0] i_bvalid
);

  localparam int unsigned INFO_W = $bits(wr_info_t);
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned ENTRY_W = $clog2(GROUP_ENTRIES);
  localparam int unsigned BUSY_W = $clog2(TAGS + 1);
  localparam int unsigned OWED_W = $clog2(TAGS * MAX_BURST_BEATS + 1);
  localparam int unsigned WR_OWED_W = $clog2(SMP_WR_TAGS * MAX_BURST_BEATS + 1);
  localparam int unsigned W = 8;
  localparam int unsigned CLOCK_W = 12;

  // sq_dma runs the ports from the cycle after reset
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  logic wr_req_ready;
  logic wr_beat_ready;
  wr_ack_t wr_ack;
  logic [1:0] piece_valid;
  logic [ADDR_W-1:0] piece_addr;
  logic [AXI_LEN_W-1:0] piece_len;
  logic [INFO_W-1:0] piece_info;
  logic [1:0] piece_ready;
  logic [1:0] tag_free;
  logic [1:0][OWED_W-1:0] port_owed;
  logic [1:0][WR_OWED_W-1:0] owed_beats;
  logic [1:0] beat_valid;
  logic beat_last;
  logic [1:0] beat_ready;
  logic [1:0] resp_valid;
  logic [1:0][INFO_W-1:0] resp_info;
  logic [1:0][1:0] resp_code;
  logic [1:0][ADDR_W-1:0] resp_addr;
  logic smp_err_valid;
  logic [1:0] smp_err_resp;
  logic [ADDR_W-1:0] smp_err_addr;
  logic rec_err_valid;
  logic [1:0] rec_err_resp;
  logic [ADDR_W-1:0] rec_err_addr;
  logic wr_idle;
  logic [1:0] port_idle;

  sq_dma_wr #(
      .GROUP_ENTRIES(GROUP_ENTRIES),
      .TABLE_ENTRIES(GROUP_ENTRIES),
      .ROUTE_DEPTH  (ROUTE_DEPTH)
  ) u_wr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_wr_req_valid(i_wr_req_valid),
      .i_wr_req(i_wr_req),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_beat_valid(i_wr_beat_valid),
      .i_wr_beat(i_wr_beat),
      .o_wr_beat_ready(wr_beat_ready),
      .o_wr_ack(wr_ack),
      .o_piece_valid(piece_valid),
      .o_piece_addr(piece_addr),
      .o_piece_len(piece_len),
      .o_piece_info(piece_info),
      .i_piece_ready(piece_ready),
      .i_tag_free(tag_free),
      .i_owed_beats(owed_beats),
      .o_beat_valid(beat_valid),
      .o_beat_last(beat_last),
      .i_beat_ready(beat_ready),
      .i_resp_valid(resp_valid),
      .i_resp_info(resp_info),
      .i_resp_code(resp_code),
      .i_resp_addr(resp_addr),
      .o_smp_err_valid(smp_err_valid),
      .o_smp_err_resp(smp_err_resp),
      .o_smp_err_addr(smp_err_addr),
      .o_rec_err_valid(rec_err_valid),
      .o_rec_err_resp(rec_err_resp),
      .o_rec_err_addr(rec_err_addr),
      .o_idle(wr_idle)
  );

  logic [1:0][SMP_ID_W-1:0] awid;
  logic [1:0][ADDR_W-1:0] awaddr;
  logic [1:0][7:0] awlen;
  logic [1:0][2:0] awsize;
  logic [1:0][1:0] awburst;
  logic [1:0][3:0] awcache;
  logic [1:0][2:0] awprot;
  logic [1:0] awvalid;
  logic [1:0][SMP_DATA_W-1:0] wdata;
  logic [1:0][SMP_STRB_W-1:0] wstrb;
  logic [1:0] wlast;
  logic [1:0] wvalid;
  logic [1:0] bready;

  for (genvar m = 0; m < 2; m++) begin : g_port
    sq_dma_wr_port #(
        .TAGS   (TAGS),
        .INFO_W (INFO_W),
        .W_DEPTH(W_DEPTH)
    ) u_port (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_run(run_r),
        .i_piece_valid(piece_valid[m]),
        .i_piece_addr(piece_addr),
        .i_piece_len(piece_len),
        .i_piece_info(piece_info),
        .o_piece_ready(piece_ready[m]),
        .o_tag_free(tag_free[m]),
        .o_owed_beats(port_owed[m]),
        .i_beat_valid(beat_valid[m]),
        .i_beat_data(i_wr_beat.data),
        .i_beat_strb(i_wr_beat.strb),
        .i_beat_last(beat_last),
        .o_beat_ready(beat_ready[m]),
        .o_awid(awid[m]),
        .o_awaddr(awaddr[m]),
        .o_awlen(awlen[m]),
        .o_awsize(awsize[m]),
        .o_awburst(awburst[m]),
        .o_awcache(awcache[m]),
        .o_awprot(awprot[m]),
        .o_awvalid(awvalid[m]),
        .i_awready(i_awready[m]),
        .o_wdata(wdata[m]),
        .o_wstrb(wstrb[m]),
        .o_wlast(wlast[m]),
        .o_wvalid(wvalid[m]),
        .i_wready(i_wready[m]),
        .i_bid(i_bid[m]),
        .i_bresp(i_bresp[m]),
        .i_bvalid(i_bvalid[m]),
        .o_bready(bready[m]),
        .o_resp_valid(resp_valid[m]),
        .o_resp_info(resp_info[m]),
        .o_resp_code(resp_code[m]),
        .o_resp_addr(resp_addr[m]),
        .o_idle(port_idle[m])
    );

    assign owed_beats[m] = WR_OWED_W'(port_owed[m]);
  end

  logic term_r;
  logic [CLOCK_W-1:0] term_clock_r;

  sq_formal_term #(
      .W(CLOCK_W)
  ) u_term (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_end(1'b0),
      .o_started(),
      .o_term(term_r),
      .o_clock(term_clock_r)
  );

  // second cycle of the termination
  logic term_2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_2_r <= 1'b0;
    end else begin
      term_2_r <= i_term && term_r;
    end
  end

  // sq_post holds a write request until it is taken and sends bursts of at most 16 beats. During a
  // termination it raises a request only in the second cycle and only if none was valid in the
  // first, because its record latch needs an empty request register.
  logic req_held_r;
  logic req_valid_r;
  wr_req_t req_r;
  logic beat_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_held_r  <= 1'b0;
      req_valid_r <= 1'b0;
      beat_held_r <= 1'b0;
    end else begin
      req_valid_r <= i_wr_req_valid;
      req_held_r  <= i_wr_req_valid && !wr_req_ready;
      beat_held_r <= i_wr_beat_valid && !wr_beat_ready;
    end
    req_r <= i_wr_req;
  end

  req_held :
  assume property (@(posedge i_clk) !(i_rst_n && req_held_r) ||
                   (i_wr_req_valid && i_wr_req == req_r));

  req_short :
  assume property (@(posedge i_clk) !(i_rst_n && i_wr_req_valid) ||
                   32'(i_wr_req.len) < MAX_BURST_BEATS);

  req_quiet :
  assume property (@(posedge i_clk) !(i_rst_n && term_r && i_wr_req_valid) || req_held_r ||
                   (!term_2_r && !req_valid_r));

  beat_held :
  assume property (@(posedge i_clk) !(i_rst_n && beat_held_r) || i_wr_beat_valid);

  // During a flush every routed piece belongs to a request that sq_post has sent, whose beats
  // wait in its queue behind at most BEAT_GAP_MAX pass-end markers.
  logic route_any;
  logic beat_take;
  logic [W-1:0] beat_gap_r;

  assign route_any = u_wr.route_any;
  assign beat_take = u_wr.beat_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !term_r || beat_take || !route_any) begin
      beat_gap_r <= '0;
    end else if (!i_wr_beat_valid && beat_gap_r != '1) begin
      beat_gap_r <= beat_gap_r + 1'b1;
    end
  end

  beat_gap_bound :
  assume property (@(posedge i_clk) !(i_rst_n && term_r) || 32'(beat_gap_r) <= BEAT_GAP_MAX);

  // write slave: address and beat waits, answers only to writes whose address and last beat were
  // sent, and at most GAP_MAX cycles without BVALID while such a write is unanswered
  logic [1:0][TAGS-1:0] busy;
  logic [1:0][BUSY_W-1:0] busy_count;
  logic [1:0] aw_valid;
  logic [1:0][TAG_W-1:0] aw_id;
  logic [1:0] b_take;
  logic [1:0] wlast_take;
  logic [1:0][W-1:0] aw_wait_r;
  logic [1:0][W-1:0] w_wait_r;
  logic [1:0][W-1:0] b_gap_r;
  logic [1:0][W-1:0] sent_r;
  logic [1:0] b_held_r;
  logic [1:0][SMP_ID_W-1:0] bid_r;

  assign busy[0] = g_port[0].u_port.busy_r;
  assign busy[1] = g_port[1].u_port.busy_r;
  assign busy_count[0] = g_port[0].u_port.busy_count_r;
  assign busy_count[1] = g_port[1].u_port.busy_count_r;
  assign aw_valid[0] = g_port[0].u_port.aw_valid_r;
  assign aw_valid[1] = g_port[1].u_port.aw_valid_r;
  assign aw_id[0] = g_port[0].u_port.aw_id_r;
  assign aw_id[1] = g_port[1].u_port.aw_id_r;

  for (genvar m = 0; m < 2; m++) begin : g_slave
    assign b_take[m] = i_bvalid[m] && bready[m];
    assign wlast_take[m] = wvalid[m] && i_wready[m] && wlast[m];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !awvalid[m] || i_awready[m]) begin
        aw_wait_r[m] <= '0;
      end else if (aw_wait_r[m] != '1) begin
        aw_wait_r[m] <= aw_wait_r[m] + 1'b1;
      end
      if (!i_rst_n || !wvalid[m] || i_wready[m]) begin
        w_wait_r[m] <= '0;
      end else if (w_wait_r[m] != '1) begin
        w_wait_r[m] <= w_wait_r[m] + 1'b1;
      end
      if (!i_rst_n) begin
        sent_r[m] <= '0;
      end else begin
        sent_r[m] <= sent_r[m] + W'(wlast_take[m]) - W'(b_take[m]);
      end
      if (!i_rst_n || b_take[m] || sent_r[m] == '0) begin
        b_gap_r[m] <= '0;
      end else if (!i_bvalid[m] && b_gap_r[m] != '1) begin
        b_gap_r[m] <= b_gap_r[m] + 1'b1;
      end
      if (!i_rst_n) begin
        b_held_r[m] <= 1'b0;
      end else begin
        b_held_r[m] <= i_bvalid[m] && !bready[m];
      end
      bid_r[m] <= i_bid[m];
    end

    aw_ready_bound :
    assume property (@(posedge i_clk) !i_rst_n || 32'(aw_wait_r[m]) <= READY_MAX);

    w_ready_bound :
    assume property (@(posedge i_clk) !i_rst_n || 32'(w_wait_r[m]) <= READY_MAX);

    b_answers_sent :
    assume property (@(posedge i_clk) !(i_rst_n && i_bvalid[m]) ||
                     (32'(i_bid[m]) < TAGS && busy[m][TAG_W'(i_bid[m])] &&
                      !(aw_valid[m] && aw_id[m] == TAG_W'(i_bid[m])) && sent_r[m] != '0));

    b_held :
    assume property (@(posedge i_clk) !(i_rst_n && b_held_r[m]) ||
                     (i_bvalid[m] && i_bid[m] == bid_r[m]));

    b_gap_bound :
    assume property (@(posedge i_clk) !i_rst_n || 32'(b_gap_r[m]) <= GAP_MAX);
  end

  // W queues: the RAM words from the read pointer on and the head register, whose last flags
  // mark the bursts that have all their beats queued
  localparam int unsigned PTR_W = $clog2(W_DEPTH);
  localparam int unsigned COUNT_W = $clog2(W_DEPTH + 2);
  localparam int unsigned LAST_BIT = SMP_DATA_W + SMP_STRB_W;

  logic [1:0][PTR_W-1:0] q_wr_ptr;
  logic [1:0][PTR_W-1:0] q_rd_ptr;
  logic [1:0][COUNT_W-1:0] q_ram_count;
  logic [1:0] q_head_valid;
  logic [1:0][W_DEPTH-1:0] q_word_last;
  logic [1:0][W-1:0] q_lasts;

  for (genvar m = 0; m < 2; m++) begin : g_queue
    assign q_wr_ptr[m] = g_port[m].u_port.u_w_queue.wr_ptr_r;
    assign q_rd_ptr[m] = g_port[m].u_port.u_w_queue.rd_ptr_r;
    assign q_ram_count[m] = g_port[m].u_port.u_w_queue.ram_count_r;
    assign q_head_valid[m] = g_port[m].u_port.u_w_queue.head_valid_r;

    for (genvar i = 0; i < W_DEPTH; i++) begin : g_word
      assign q_word_last[m][i] = g_port[m].u_port.u_w_queue.u_ram.g_flops.mem[i][LAST_BIT];
    end

    always_comb begin
      q_lasts[m] = W'(q_head_valid[m] && wlast[m]);
      for (int i = 0; i < W_DEPTH; i++) begin
        if (32'(PTR_W'(PTR_W'(i) - q_rd_ptr[m])) < 32'(q_ram_count[m]) && q_word_last[m][i]) begin
          q_lasts[m] = q_lasts[m] + 1'b1;
        end
      end
    end
  end

  // helpers: busy tags are the sent writes, the routed pieces and the queued last beats of each
  // port, a group entry counts the unanswered pieces of its group, and an open entry is the open
  // group or the request being split
  localparam int unsigned ROUTE_W = $clog2(ROUTE_DEPTH);

  logic [ROUTE_DEPTH-1:0] route_live;
  logic [1:0][2:0] route_of;
  logic [W-1:0] route_beats;
  logic [1:0][W-1:0] route_beats_of;
  logic [GROUP_ENTRIES-1:0] grp_live;
  logic [GROUP_ENTRIES-1:0][6:0] grp_refs;
  logic [1:0][TAGS-1:0][INFO_W-1:0] tag_info;
  logic [1:0] pieces_left;

  for (genvar t = 0; t < TAGS; t++) begin : g_info
    assign tag_info[0][t] = g_port[0].u_port.info_r[t];
    assign tag_info[1][t] = g_port[1].u_port.info_r[t];
  end

  always_comb begin
    route_of = '0;
    route_beats_of = '0;
    for (int e = 0; e < ROUTE_DEPTH; e++) begin
      route_live[e] = 32'(ROUTE_W'(ROUTE_W'(e) - u_wr.route_head_r)) < 32'(u_wr.route_count_r);
      if (route_live[e]) begin
        route_of[u_wr.route_r[e].manager] = route_of[u_wr.route_r[e].manager] + 1'b1;
        route_beats_of[u_wr.route_r[e].manager] = route_beats_of[u_wr.route_r[e].manager] +
            W'(u_wr.route_r[e].last_beat) + 1'b1;
      end
    end
    route_beats_of[u_wr.route_head.manager] = route_beats_of[u_wr.route_head.manager] -
        W'(u_wr.beat_idx_r);
    route_beats = route_beats_of[0] + route_beats_of[1];
    for (int e = 0; e < GROUP_ENTRIES; e++) begin
      grp_live[e] = 32'(ENTRY_W'(ENTRY_W'(e) - u_wr.grp_head_r)) < 32'(u_wr.grp_count_r);
      grp_refs[e] = '0;
      for (int m = 0; m < 2; m++) begin
        for (int t = 0; t < TAGS; t++) begin
          if (busy[m][t] && tag_info[m][t][GROUP_W-1:0] == GROUP_W'(e)) begin
            grp_refs[e] = grp_refs[e] + 1'b1;
          end
        end
        if (resp_valid[m] && resp_info[m][GROUP_W-1:0] == GROUP_W'(e)) begin
          grp_refs[e] = grp_refs[e] + 1'b1;
        end
      end
    end
  end

  // beats owed by the routed pieces, counted as they are routed and sent
  logic [W-1:0] route_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_beats_r <= '0;
    end else begin
      route_beats_r <= route_beats_r + (u_wr.piece_take ? W'(u_wr.piece_beats) : '0) -
          W'(u_wr.beat_take);
    end
  end

  // A termination closes the open group in the cycle in which a request of it is taken, so that
  // request is split into a closed entry. No request follows it during the flush.
  logic early_close;
  logic route_ok;
  logic cur_ok;

  assign early_close = term_r && !i_wr_req_valid;

  logic [1:0] port_ok;
  logic [1:0] queue_ok;
  logic [GROUP_ENTRIES-1:0] grp_ok;

  assign route_ok = 32'(u_wr.route_count_r) <= ROUTE_DEPTH && route_beats_r == route_beats &&
      (beat_gap_r == '0 || (route_any && term_r)) &&
      u_wr.route_tail_r == u_wr.route_head_r + ROUTE_W'(u_wr.route_count_r) &&
      (u_wr.route_count_r != '0 ? u_wr.beat_idx_r <= u_wr.route_head.last_beat :
       u_wr.beat_idx_r == '0);
  assign cur_ok = 32'(u_wr.grp_count_r) <= GROUP_ENTRIES &&
      u_wr.grp_tail_r == u_wr.grp_head_r + ENTRY_W'(u_wr.grp_count_r) &&
      (!u_wr.cur_valid_r || (u_wr.cur_left_r != '0 && 32'(u_wr.cur_left_r) <= MAX_BURST_BEATS &&
                             (early_close || (grp_live[u_wr.cur_entry_r] &&
                                              !u_wr.grp_closed_r[u_wr.cur_entry_r])))) &&
      (!(u_wr.cur_valid_r && u_wr.cur_kind_r == WR_SAMPLES && !u_wr.cur_group_last_r) ||
       (u_wr.grp_open_r && u_wr.grp_open_idx_r == u_wr.cur_entry_r) || term_r) &&
      (!(u_wr.cur_valid_r && u_wr.cur_kind_r == WR_SAMPLES && u_wr.cur_group_last_r) ||
       !u_wr.grp_open_r) &&
      (!(u_wr.cur_valid_r && u_wr.cur_kind_r == WR_RECORD && u_wr.grp_open_r) ||
       u_wr.grp_open_idx_r != u_wr.cur_entry_r) &&
      (!u_wr.grp_open_r || (grp_live[u_wr.grp_open_idx_r] &&
                            (!u_wr.grp_closed_r[u_wr.grp_open_idx_r] ||
                             (term_r && !(u_wr.cur_valid_r &&
                                          u_wr.cur_entry_r == u_wr.grp_open_idx_r)))));

  // A port owes the beats in its W queue and those of its routed pieces still to come, and the
  // queue never holds more than its depth.
  for (genvar m = 0; m < 2; m++) begin : g_port_ok
    assign port_ok[m] = 32'(busy_count[m]) == 32'($countones(
        busy[m]
    )) && 32'(busy_count[m]) == 32'(sent_r[m]) + 32'(route_of[m]) + 32'(q_lasts[m]) &&
        (!aw_valid[m] || busy[m][aw_id[m]]) && (sent_r[m] != '0 || b_gap_r[m] == '0);
    assign queue_ok[m] = 32'(q_ram_count[m]) + 32'(q_head_valid[m]) <= W_DEPTH &&
        q_wr_ptr[m] == q_rd_ptr[m] + PTR_W'(q_ram_count[m]) &&
        32'(port_owed[m]) == 32'(q_ram_count[m]) + 32'(q_head_valid[m]) + 32'(route_beats_of[m]);
  end

  for (genvar e = 0; e < GROUP_ENTRIES; e++) begin : g_grp_ok
    assign grp_ok[e] = (grp_live[e] ? 7'(u_wr.grp_cnt_r[e]) == grp_refs[e] :
                        grp_refs[e] == '0 || early_close) &&
        (!grp_live[e] || u_wr.grp_closed_r[e] ||
         (u_wr.grp_open_r && u_wr.grp_open_idx_r == ENTRY_W'(e)) ||
         (u_wr.cur_valid_r && u_wr.cur_entry_r == ENTRY_W'(e)));
  end

  formal_wr_route :
  assert property (@(posedge i_clk) !i_rst_n || (route_ok && (!term_r || run_r)));

  formal_wr_current :
  assert property (@(posedge i_clk) !i_rst_n || cur_ok);

  formal_wr_ports :
  assert property (@(posedge i_clk) !i_rst_n || &port_ok);

  formal_wr_queues :
  assert property (@(posedge i_clk) !i_rst_n || &queue_ok);

  formal_wr_groups :
  assert property (@(posedge i_clk) !i_rst_n || &grp_ok);

  // Ranks of the splitter and of each port during a termination. Each cost covers the waits of a
  // token and the tokens that it leaves behind. A beat costs one cycle more in the queue RAM than
  // in the head register, which the RAM read loads in one cycle.
  localparam int unsigned ADDR_COST = READY_MAX + 1;
  localparam int unsigned W_COST = READY_MAX + 1;
  localparam int unsigned QUEUE_COST = W_COST + 1;
  localparam int unsigned B_COST = GAP_MAX + 2;
  localparam int unsigned BEAT_COST = QUEUE_COST + BEAT_GAP_MAX + 1;
  localparam int unsigned PIECE_COST = B_COST + ADDR_COST + 1;
  localparam int unsigned GROUP_COST = 2;
  localparam int unsigned REQ_COST = MAX_BURST_BEATS * BEAT_COST + 2 * PIECE_COST + GROUP_COST + 1;
  localparam int unsigned SPLIT_MAX = 2 * REQ_COST + ROUTE_DEPTH * MAX_BURST_BEATS * BEAT_COST +
      GROUP_ENTRIES * GROUP_COST + 2;
  localparam int unsigned PORT_MAX = ADDR_COST + W_DEPTH * QUEUE_COST + TAGS * B_COST + 1;
  localparam int unsigned WR_MAX = SPLIT_MAX + 2 * PORT_MAX;

  // ranks, budgets and handed costs stay below 2,048 at the product's sizes
  localparam int unsigned R = 12;

  logic [R-1:0] split_rank;
  logic [1:0][R-1:0] port_rank;
  logic idle;

  assign pieces_left[0] = u_wr.cur_valid_r && u_wr.piece_end;
  assign pieces_left[1] = u_wr.cur_valid_r && !u_wr.piece_end;
  assign idle = wr_idle && &port_idle && !i_wr_req_valid;

  // tokens of the splitter: beats not yet in a W queue, pieces not yet taken by a port, group
  // entries, and single cycles
  logic [W-1:0] split_beats;
  logic [2:0] split_pieces;
  logic [ENTRY_W+1:0] split_groups;
  logic [1:0] split_ones;

  assign split_beats = route_beats_r + (u_wr.cur_valid_r ? W'(u_wr.cur_left_r) : '0) +
      (i_wr_req_valid ? W'(i_wr_req.len) + 1'b1 : '0);
  assign split_pieces = (pieces_left[0] ? 3'd1 : 3'd0) + (pieces_left[1] ? 3'd2 : 3'd0) +
      (i_wr_req_valid ? 3'd2 : 3'd0);
  assign split_groups = (ENTRY_W + 2)'(u_wr.grp_count_r) + (ENTRY_W + 2)'(i_wr_req_valid);
  assign split_ones = 2'(u_wr.grp_open_r) + 2'(u_wr.ack_valid_r) + 2'(i_wr_req_valid);

  always_comb begin
    split_rank = R'(split_beats) * R'(BEAT_COST) - R'(beat_gap_r) +
        R'(split_pieces) * R'(PIECE_COST) + R'(split_groups) * R'(GROUP_COST) + R'(split_ones);
    for (int m = 0; m < 2; m++) begin
      port_rank[m] = R'(busy_count[m]) * R'(B_COST) - R'(b_gap_r[m]) + R'(resp_valid[m]) +
          R'(q_ram_count[m]) * R'(QUEUE_COST);
      if (aw_valid[m]) begin
        port_rank[m] = port_rank[m] + R'(ADDR_COST) - R'(aw_wait_r[m]);
      end
      if (q_head_valid[m]) begin
        port_rank[m] = port_rank[m] + R'(W_COST) - R'(w_wait_r[m]);
      end
    end
  end

  // A cycle is charged to the splitter when one of its tokens moves or waits for sq_post, and
  // otherwise to port 0 if one of its tokens moves or waits for the slave, and otherwise to port 1.
  // A piece or beat that the splitter hands to a port carries the port's cost for it.
  logic split_moves;
  logic [1:0] port_moves;
  logic [CLOCK_W-1:0] split_charge_r;
  logic [1:0][CLOCK_W-1:0] port_charge_r;
  logic [1:0][R-1:0] handed_r;
  logic [R-1:0] split_budget;
  logic [R-1:0] split_budget_r;
  logic [1:0][R-1:0] port_budget;
  logic [1:0][R-1:0] port_budget_r;

  assign split_moves = u_wr.beat_take || (route_any && !i_wr_beat_valid) || u_wr.piece_take ||
      u_wr.req_take || u_wr.grp_retire || u_wr.term_close || u_wr.ack_valid_r;

  for (genvar m = 0; m < 2; m++) begin : g_moves
    assign port_moves[m] = aw_valid[m] || q_head_valid[m] || q_ram_count[m] != '0 ||
        sent_r[m] != '0 || resp_valid[m];
  end

  // budgets are the ranks in the first cycle of the termination
  assign split_budget   = term_clock_r == '0 ? split_rank : split_budget_r;
  assign port_budget[0] = term_clock_r == '0 ? port_rank[0] : port_budget_r[0];
  assign port_budget[1] = term_clock_r == '0 ? port_rank[1] : port_budget_r[1];

  always_ff @(posedge i_clk) begin
    split_budget_r <= split_budget;
    port_budget_r  <= port_budget;
    if (!(i_term && term_r)) begin
      split_charge_r <= '0;
      port_charge_r  <= '0;
      handed_r       <= '0;
    end else if (term_clock_r != '1) begin
      if (split_moves) begin
        split_charge_r <= split_charge_r + 1'b1;
      end else if (port_moves[0]) begin
        port_charge_r[0] <= port_charge_r[0] + 1'b1;
      end else begin
        port_charge_r[1] <= port_charge_r[1] + 1'b1;
      end
      for (int m = 0; m < 2; m++) begin
        handed_r[m] <= handed_r[m] +
            (piece_valid[m] && piece_ready[m] ? R'(B_COST + ADDR_COST) : '0) +
            (beat_valid[m] && beat_ready[m] ? R'(QUEUE_COST) : '0);
      end
    end
  end

  formal_wr_charges :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   32'(term_clock_r) == 32'(split_charge_r) + 32'(port_charge_r[0]) +
                   32'(port_charge_r[1]));

  formal_wr_budgets :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   (32'(split_budget) <= SPLIT_MAX && 32'(port_budget[0]) <= PORT_MAX &&
                    32'(port_budget[1]) <= PORT_MAX));

  formal_wr_moves :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || idle || split_moves || |port_moves);

  formal_wr_split_rank :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   32'(split_charge_r) + 32'(split_rank) + 32'(handed_r[0]) + 32'(handed_r[1]) <=
                   32'(split_budget));

  formal_wr_port_rank :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || idle ||
                   (32'(port_charge_r[0]) + 32'(port_rank[0]) <=
                    32'(port_budget[0]) + 32'(handed_r[0]) &&
                    32'(port_charge_r[1]) + 32'(port_rank[1]) <=
                    32'(port_budget[1]) + 32'(handed_r[1])));

  formal_wr_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || idle ||
                   split_rank != '0 || port_rank != '0);

  // the three rank inequalities added, with the budgets within WR_MAX
  formal_wr_bound :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || idle || 32'(term_clock_r) < WR_MAX);

endmodule
