module sq_dma_wr_flush_prove
  import sq_pkg::*;
#(
    parameter int unsigned TAGS = 2,
    parameter int unsigned GROUP_ENTRIES = 2,
    parameter int unsigned ROUTE_DEPTH = 2,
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

  localparam int unsigned INFO_W = GROUP_W + 2;
  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned ENTRY_W = $clog2(GROUP_ENTRIES);
  localparam int unsigned BUSY_W = $clog2(SMP_WR_TAGS + 1);
  localparam int unsigned W = 16;

  // the write path of sq_dma at a reduced tag, group and route count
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
  logic [1:0][$clog2(TAGS+1)-1:0] port_busy;
  logic [1:0][BUSY_W-1:0] busy_count;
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
      .i_busy_count(busy_count),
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
        .TAGS  (TAGS),
        .INFO_W(INFO_W)
    ) u_port (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_run(run_r),
        .i_piece_valid(piece_valid[m]),
        .i_piece_addr(piece_addr),
        .i_piece_len(piece_len),
        .i_piece_info(piece_info),
        .o_piece_ready(piece_ready[m]),
        .o_busy_count(port_busy[m]),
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

    assign busy_count[m] = BUSY_W'(port_busy[m]);
  end

  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // termination clock, from the cycle after the termination is raised
  logic term_r;
  logic term_2_r;
  logic [W-1:0] term_clock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_r   <= 1'b0;
      term_2_r <= 1'b0;
    end else begin
      term_r   <= i_term;
      term_2_r <= i_term && term_r;
    end
    if (!(i_term && term_r)) begin
      term_clock_r <= '0;
    end else if (term_clock_r != '1) begin
      term_clock_r <= term_clock_r + 1'b1;
    end
  end

  // The termination holds until the flush has ended, and the proof ends with the flush.
  term_held :
  assume property (@(posedge i_clk) !(i_rst_n && term_r) || i_term);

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
  logic [1:0] aw_valid;
  logic [1:0][TAG_W-1:0] aw_id;
  logic [1:0] w_valid;
  logic [1:0] w_last;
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
  assign aw_valid[0] = g_port[0].u_port.aw_valid_r;
  assign aw_valid[1] = g_port[1].u_port.aw_valid_r;
  assign aw_id[0] = g_port[0].u_port.aw_id_r;
  assign aw_id[1] = g_port[1].u_port.aw_id_r;
  assign w_valid[0] = g_port[0].u_port.w_valid_r;
  assign w_valid[1] = g_port[1].u_port.w_valid_r;
  assign w_last[0] = g_port[0].u_port.w_last_r;
  assign w_last[1] = g_port[1].u_port.w_last_r;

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

  // helpers: busy tags are the sent writes, the routed pieces and a held last beat of each port,
  // a group entry counts the unanswered pieces of its group, and an open entry is the open group
  // or the request being split
  localparam int unsigned ROUTE_W = $clog2(ROUTE_DEPTH);

  logic [ROUTE_DEPTH-1:0] route_live;
  logic [1:0][2:0] route_of;
  logic [W-1:0] route_beats;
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
    route_beats = '0;
    for (int e = 0; e < ROUTE_DEPTH; e++) begin
      route_live[e] = 32'(ROUTE_W'(ROUTE_W'(e) - u_wr.route_head_r)) < 32'(u_wr.route_count_r);
      if (route_live[e]) begin
        route_of[u_wr.route_r[e].manager] = route_of[u_wr.route_r[e].manager] + 1'b1;
        route_beats = route_beats + W'(u_wr.route_r[e].last_beat) + 1'b1;
      end
    end
    route_beats = route_beats - W'(u_wr.beat_idx_r);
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

  for (genvar m = 0; m < 2; m++) begin : g_port_ok
    assign port_ok[m] = 32'(port_busy[m]) == 32'($countones(
        busy[m]
    )) && 32'(port_busy[m]) == 32'(sent_r[m]) + 32'(route_of[m]) + 32'(w_valid[m] && w_last[m]) &&
        (!aw_valid[m] || busy[m][aw_id[m]]) && (sent_r[m] != '0 || b_gap_r[m] == '0);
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

  formal_wr_groups :
  assert property (@(posedge i_clk) !i_rst_n || &grp_ok);

  // Rank of the write path during a termination, down by at least one every cycle. Each cost
  // covers the waits of a token and the tokens that it leaves behind.
  localparam int unsigned ADDR_COST = READY_MAX + 1;
  localparam int unsigned W_COST = READY_MAX + 1;
  localparam int unsigned B_COST = GAP_MAX + 2;
  localparam int unsigned BEAT_COST = W_COST + BEAT_GAP_MAX + 1;
  localparam int unsigned PIECE_COST = B_COST + ADDR_COST + 1;
  localparam int unsigned GROUP_COST = 2;
  localparam int unsigned REQ_COST = MAX_BURST_BEATS * BEAT_COST + 2 * PIECE_COST + GROUP_COST + 1;
  localparam int unsigned WR_MAX = 2 * ADDR_COST + 2 * W_COST + 2 * TAGS * B_COST + 2 +
      ROUTE_DEPTH * MAX_BURST_BEATS * BEAT_COST + 2 * REQ_COST + GROUP_ENTRIES * GROUP_COST + 2;

  // the rank stays below 2,048 in every state that the helpers allow, so 12 bits are kept
  localparam int unsigned R = 12;

  logic [R-1:0] rank;

  assign pieces_left[0] = u_wr.cur_valid_r && u_wr.piece_end;
  assign pieces_left[1] = u_wr.cur_valid_r && !u_wr.piece_end;

  always_comb begin
    rank = R'(route_beats_r) * R'(BEAT_COST) - R'(beat_gap_r) +
        R'(u_wr.route_count_r) * R'(B_COST) +
        R'(u_wr.grp_count_r) * R'(GROUP_COST) + R'(u_wr.grp_open_r) + R'(u_wr.ack_valid_r);
    if (u_wr.cur_valid_r) begin
      rank = rank + R'(u_wr.cur_left_r) * R'(BEAT_COST) +
          R'(pieces_left[1] ? 2 : 1) * R'(PIECE_COST);
    end
    if (i_wr_req_valid) begin
      rank = rank + (R'(i_wr_req.len) + 1'b1) * R'(BEAT_COST) + R'(2 * PIECE_COST + GROUP_COST + 1);
    end
    for (int m = 0; m < 2; m++) begin
      rank = rank + R'(sent_r[m]) * R'(B_COST) - R'(b_gap_r[m]) + R'(resp_valid[m]);
      if (aw_valid[m]) begin
        rank = rank + R'(ADDR_COST) - R'(aw_wait_r[m]);
      end
      if (w_valid[m]) begin
        rank = rank + R'(W_COST) - R'(w_wait_r[m]) + (w_last[m] ? R'(B_COST) : '0);
      end
    end
  end

  formal_wr_rank :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || rank == '0 ||
                   (32'(term_clock_r) <= WR_MAX && 32'(term_clock_r) + 32'(rank) <= WR_MAX));

  formal_wr_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   rank != '0 || (wr_idle && &port_idle && !i_wr_req_valid));

endmodule
