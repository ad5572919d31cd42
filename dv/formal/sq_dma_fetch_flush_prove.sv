module sq_dma_fetch_flush_prove
  import sq_pkg::*;
#(
    parameter int unsigned CHAN_N = FETCH_CHAN_ENTRIES,
    parameter int unsigned SMP_N  = FETCH_SMP_ENTRIES,
    // read tags of a manager
    parameter int unsigned TAGS   = SMP_RD_TAGS
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input logic i_term,
    input logic i_fetch_valid,
    input fetch_req_t i_fetch,
    input logic i_wr_req_valid,
    input wr_req_t i_wr_req,
    input logic i_wr_beat_valid,
    input wr_beat_t i_wr_beat
);

  localparam int unsigned REF_W = FETCH_REF_W;
  localparam int unsigned KIND_BIT = REF_W - 1;
  localparam int unsigned CHAN_W = $clog2(CHAN_N);
  localparam int unsigned SMP_W = $clog2(SMP_N);
  localparam int unsigned OUT_W = $clog2(TAGS + 2);
  localparam int unsigned W = 8;
  localparam int unsigned CLOCK_W = 8;

  // sq_dma with its read managers and write path as stubs, whose outputs are free
  logic fetch_ready;
  logic fetch_done_valid;
  fetch_kind_e fetch_done_kind;
  logic [1:0] hbuf_wr_valid;
  hbuf_wr_t [1:0] hbuf_wr;
  logic wr_req_ready;
  logic wr_beat_ready;
  wr_ack_t wr_ack;
  dma_err_t err;
  logic read_starved;
  logic dma_idle;

  sq_dma u_dma (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_m0_awid(),
      .o_m0_awaddr(),
      .o_m0_awlen(),
      .o_m0_awsize(),
      .o_m0_awburst(),
      .o_m0_awcache(),
      .o_m0_awprot(),
      .o_m0_awvalid(),
      .i_m0_awready(1'b0),
      .o_m0_wdata(),
      .o_m0_wstrb(),
      .o_m0_wlast(),
      .o_m0_wvalid(),
      .i_m0_wready(1'b0),
      .i_m0_bid('0),
      .i_m0_bresp('0),
      .i_m0_bvalid(1'b0),
      .o_m0_bready(),
      .o_m0_arid(),
      .o_m0_araddr(),
      .o_m0_arlen(),
      .o_m0_arsize(),
      .o_m0_arburst(),
      .o_m0_arcache(),
      .o_m0_arprot(),
      .o_m0_arvalid(),
      .i_m0_arready(1'b0),
      .i_m0_rid('0),
      .i_m0_rdata('0),
      .i_m0_rresp('0),
      .i_m0_rlast(1'b0),
      .i_m0_rvalid(1'b0),
      .o_m0_rready(),
      .o_m1_awid(),
      .o_m1_awaddr(),
      .o_m1_awlen(),
      .o_m1_awsize(),
      .o_m1_awburst(),
      .o_m1_awcache(),
      .o_m1_awprot(),
      .o_m1_awvalid(),
      .i_m1_awready(1'b0),
      .o_m1_wdata(),
      .o_m1_wstrb(),
      .o_m1_wlast(),
      .o_m1_wvalid(),
      .i_m1_wready(1'b0),
      .i_m1_bid('0),
      .i_m1_bresp('0),
      .i_m1_bvalid(1'b0),
      .o_m1_bready(),
      .o_m1_arid(),
      .o_m1_araddr(),
      .o_m1_arlen(),
      .o_m1_arsize(),
      .o_m1_arburst(),
      .o_m1_arcache(),
      .o_m1_arprot(),
      .o_m1_arvalid(),
      .i_m1_arready(1'b0),
      .i_m1_rid('0),
      .i_m1_rdata('0),
      .i_m1_rresp('0),
      .i_m1_rlast(1'b0),
      .i_m1_rvalid(1'b0),
      .o_m1_rready(),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_term(i_term),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch(i_fetch),
      .o_fetch_ready(fetch_ready),
      .o_fetch_done_valid(fetch_done_valid),
      .o_fetch_done_kind(fetch_done_kind),
      .o_hbuf_wr_valid(hbuf_wr_valid),
      .o_hbuf_wr(hbuf_wr),
      .i_hbuf_wr_ready(2'b00),
      .i_wr_req_valid(i_wr_req_valid),
      .i_wr_req(i_wr_req),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_beat_valid(i_wr_beat_valid),
      .i_wr_beat(i_wr_beat),
      .o_wr_beat_ready(wr_beat_ready),
      .o_wr_ack(wr_ack),
      .o_err(err),
      .o_read_starved(read_starved),
      .o_idle(dma_idle)
  );

  // the ring sizes of the proof
  defparam u_dma.u_fetch_tab.CHAN_ENTRIES = CHAN_N, u_dma.u_fetch_tab.SMP_ENTRIES = SMP_N;

  logic term_r;
  logic [CLOCK_W-1:0] clock_r;

  sq_formal_term #(
      .W(CLOCK_W)
  ) u_term (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_end(1'b0),
      .o_started(),
      .o_term(term_r),
      .o_clock(clock_r)
  );

  // the termination holds to the end of the job, and no job starts during it
  no_start_in_term :
  assume property (@(posedge i_clk) !(i_rst_n && term_r) || !i_job_start);

  // From the cycle after the termination, sq_sched loads no fetch, so a fetch it presents is the
  // one held since then (flush_fetch_steps).
  logic fetch_held_r;
  fetch_req_t fetch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_held_r <= 1'b0;
    end else begin
      fetch_held_r <= i_fetch_valid && !fetch_ready;
    end
    fetch_r <= i_fetch;
  end

  fetch_held :
  assume property (@(posedge i_clk) !(i_rst_n && term_r && i_fetch_valid) || clock_r == '0 ||
                   (fetch_held_r && i_fetch == fetch_r));

  // Read managers: a burst is taken only with a free tag, so at most TAGS + 1 are outstanding with
  // the last beat of one in the landing register. A burst lands only while the manager has one
  // outstanding and its fetch counts one, and an idle manager has none. Errors are reported only
  // by a busy manager or by a write port with a response.
  logic [1:0] take;
  logic [1:0] done;
  logic [1:0][REF_W-1:0] done_ref;
  logic [1:0][OUT_W-1:0] out_r;
  logic [1:0] rd_idle;
  logic [1:0] port_idle;

  assign take = u_dma.rd_burst_valid & u_dma.rd_burst_ready;
  assign done = u_dma.done_valid;
  assign done_ref = u_dma.done_ref;
  assign rd_idle = u_dma.rd_idle;
  assign port_idle = u_dma.port_idle;

  function automatic logic [6:0] count_of(input logic [REF_W-1:0] fetch_ref);
    if (fetch_ref[KIND_BIT]) begin
      return u_dma.u_fetch_tab.g_ring[FETCH_SMP].cnt_r[fetch_ref[SMP_W-1:0]];
    end
    return u_dma.u_fetch_tab.g_ring[FETCH_CHAN].cnt_r[fetch_ref[CHAN_W-1:0]];
  endfunction

  function automatic logic same_entry(input logic [REF_W-1:0] a, input logic [REF_W-1:0] b);
    return a[KIND_BIT] == b[KIND_BIT] &&
        (a[KIND_BIT] ? a[SMP_W-1:0] == b[SMP_W-1:0] : a[CHAN_W-1:0] == b[CHAN_W-1:0]);
  endfunction

  // a fetch landing two bursts in one cycle counts both
  logic same_done;
  logic [1:0] done_counted;

  assign same_done = done[0] && same_entry(done_ref[0], done_ref[1]);
  assign done_counted[0] = count_of(done_ref[0]) != '0;
  assign done_counted[1] = count_of(done_ref[1]) > (same_done ? 7'd1 : 7'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        out_r[m] <= out_r[m] + OUT_W'(take[m]) - OUT_W'(done[m]);
      end
    end
  end

  for (genvar m = 0; m < 2; m++) begin : g_manager
    take_with_tag :
    assume property (@(posedge i_clk) !(i_rst_n && u_dma.rd_burst_ready[m]) ||
                     32'(out_r[m]) <= TAGS);

    done_outstanding :
    assume property (@(posedge i_clk) !(i_rst_n && done[m]) || (out_r[m] != '0 && done_counted[m]));

    idle_empty :
    assume property (@(posedge i_clk) !(i_rst_n && rd_idle[m]) || out_r[m] == '0);

    read_error_busy :
    assume property (@(posedge i_clk) !(i_rst_n && (u_dma.rd_err_valid[m] || u_dma.rd_err_now[m])) ||
                     !rd_idle[m]);
  end

  write_error_busy :
  assume property (@(posedge i_clk) !i_rst_n ||
                   (!u_dma.rec_err_valid || !port_idle[1]) &&
                   (!u_dma.smp_err_valid || !(port_idle[0] && port_idle[1])));

  // fetch table rings and the gather stages
  logic [CHAN_W-1:0] chan_head;
  logic [CHAN_W:0] chan_count;
  logic [SMP_W-1:0] smp_head;
  logic [SMP_W:0] smp_count;
  logic [3:0] stage_valid;
  logic [3:0][REF_W-1:0] stage_ref;
  logic [3:0][W-1:0] stage_rank;
  logic [W-1:0] chan_stages;
  logic [W-1:0] smp_stages;

  assign chan_head = u_dma.u_fetch_tab.chan_head_r;
  assign chan_count = u_dma.u_fetch_tab.chan_count_r;
  assign smp_head = u_dma.u_fetch_tab.smp_head_r;
  assign smp_count = u_dma.u_fetch_tab.smp_count_r;

  // oldest first: splitter, stage 3, stage 2, stage 1
  assign stage_valid = {
    u_dma.u_gather.s1_valid_r,
    u_dma.u_gather.s2_valid_r,
    u_dma.u_gather.s3_valid_r,
    u_dma.u_gather.sp_valid_r
  };
  assign stage_ref = {
    u_dma.u_gather.s1_ref_r,
    u_dma.u_gather.s2_ref_r,
    u_dma.u_gather.s3_ref_r,
    u_dma.u_gather.sp_ref_r
  };

  always_comb begin
    chan_stages = '0;
    smp_stages  = '0;
    for (int s = 0; s < 4; s++) begin
      stage_rank[s] = stage_ref[s][KIND_BIT] ? smp_stages : chan_stages;
      if (stage_valid[s] && stage_ref[s][KIND_BIT]) begin
        smp_stages = smp_stages + 1'b1;
      end else if (stage_valid[s]) begin
        chan_stages = chan_stages + 1'b1;
      end
    end
  end

  // Each valid stage holds the entry of its kind at the position its order gives, the entries
  // that no stage holds are closed, an entry out of its ring has no burst outstanding, and the
  // bursts outstanding are those the managers have taken and not landed.
  logic table_ok;
  logic [12:0] cnt_sum;

  always_comb begin
    table_ok = 32'(chan_count) <= CHAN_N && 32'(smp_count) <= SMP_N &&
        u_dma.u_fetch_tab.chan_tail_r == chan_head + CHAN_W'(chan_count) &&
        u_dma.u_fetch_tab.smp_tail_r == smp_head + SMP_W'(smp_count) &&
        32'(chan_stages) <= 32'(chan_count) && 32'(smp_stages) <= 32'(smp_count) &&
        32'(out_r[0]) <= TAGS + 1 && 32'(out_r[1]) <= TAGS + 1;
    cnt_sum = '0;
    for (int s = 0; s < 4; s++) begin
      if (stage_valid[s] && !stage_ref[s][KIND_BIT] &&
          stage_ref[s][CHAN_W-1:0] != CHAN_W'(chan_head + CHAN_W'(chan_count) -
                                              CHAN_W'(chan_stages) + CHAN_W'(stage_rank[s]))) begin
        table_ok = 1'b0;
      end
      if (stage_valid[s] && stage_ref[s][KIND_BIT] &&
          stage_ref[s][SMP_W-1:0] != SMP_W'(smp_head + SMP_W'(smp_count) -
                                            SMP_W'(smp_stages) + SMP_W'(stage_rank[s]))) begin
        table_ok = 1'b0;
      end
    end
    for (int e = 0; e < CHAN_N; e++) begin
      logic [CHAN_W-1:0] position;
      position = CHAN_W'(e) - chan_head;
      if (32'(position) < 32'(chan_count)) begin
        if (u_dma.u_fetch_tab.g_ring[FETCH_CHAN].closed_r[e] !=
            (32'(position) < 32'(chan_count) - 32'(chan_stages))) begin
          table_ok = 1'b0;
        end
      end else if (u_dma.u_fetch_tab.g_ring[FETCH_CHAN].cnt_r[e] != '0) begin
        table_ok = 1'b0;
      end
      cnt_sum = cnt_sum + 13'(u_dma.u_fetch_tab.g_ring[FETCH_CHAN].cnt_r[e]);
    end
    for (int e = 0; e < SMP_N; e++) begin
      logic [SMP_W-1:0] position;
      position = SMP_W'(e) - smp_head;
      if (32'(position) < 32'(smp_count)) begin
        if (u_dma.u_fetch_tab.g_ring[FETCH_SMP].closed_r[e] !=
            (32'(position) < 32'(smp_count) - 32'(smp_stages))) begin
          table_ok = 1'b0;
        end
      end else if (u_dma.u_fetch_tab.g_ring[FETCH_SMP].cnt_r[e] != '0) begin
        table_ok = 1'b0;
      end
      cnt_sum = cnt_sum + 13'(u_dma.u_fetch_tab.g_ring[FETCH_SMP].cnt_r[e]);
    end
    if (32'(cnt_sum) != 32'(out_r[0]) + 32'(out_r[1])) begin
      table_ok = 1'b0;
    end
  end

  formal_dma_table :
  assert property (@(posedge i_clk) !i_rst_n || table_ok);

  // cycles of the termination in which both read managers are idle, and in which the write path
  // is idle with no request
  logic [CLOCK_W-1:0] quiet_r;
  logic [CLOCK_W-1:0] wr_quiet_r;

  always_ff @(posedge i_clk) begin
    if (!(i_term && term_r) || !(&rd_idle)) begin
      quiet_r <= '0;
    end else if (quiet_r != '1) begin
      quiet_r <= quiet_r + 1'b1;
    end
    if (!(i_term && term_r) || !(u_dma.wr_idle && &port_idle && !i_wr_req_valid)) begin
      wr_quiet_r <= '0;
    end else if (wr_quiet_r != '1) begin
      wr_quiet_r <= wr_quiet_r + 1'b1;
    end
  end

  // Rank of the fetch path during the termination: an entry in a ring costs a cycle to retire,
  // a gather stage the cycles to leave the splitter, and the held fetch those of stage 1 and its
  // entry. With both managers idle no burst is outstanding, and it falls every cycle.
  localparam int unsigned FETCH_COST = 6;
  localparam int unsigned STAGE_MAX = 4 + 3 + 2 + 1;
  localparam int unsigned RANK_MAX = CHAN_N + SMP_N + STAGE_MAX + FETCH_COST;

  logic [W-1:0] rank;
  logic [W-1:0] stage_cost;
  logic drained;

  always_comb begin
    stage_cost = '0;
    for (int s = 0; s < 4; s++) begin
      if (stage_valid[s]) begin
        stage_cost = stage_cost + W'(s) + 1'b1;
      end
    end
    rank = W'(chan_count) + W'(smp_count) + stage_cost + (i_fetch_valid ? W'(FETCH_COST) : '0);
  end

  // the stages drain while the held fetch waits, one step every cycle

  formal_dma_stages :
  assert property (@(posedge i_clk) !(i_rst_n && term_r && i_fetch_valid) || stage_cost == '0 ||
                   32'(clock_r) + 32'(stage_cost) <= STAGE_MAX);

  assign drained = u_dma.gather_idle && u_dma.tab_empty && !i_fetch_valid;

  formal_dma_rank :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   rank == '0 || 32'(quiet_r) + 32'(rank) <= RANK_MAX);

  formal_dma_drained :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || rank != '0 ||
                   (u_dma.gather_idle && !i_fetch_valid && chan_count == '0 && smp_count == '0));

  // The rings retire in turn, so with both managers idle the ring of the held fetch has a free
  // entry within two cycles, or after one cycle it is the ring to retire next.
  logic fetch_space;
  logic fetch_next;

  assign fetch_space = i_fetch.kind == FETCH_CHAN ? u_dma.chan_space : u_dma.smp_space;
  assign fetch_next  = u_dma.u_fetch_tab.prefer_smp_r == (i_fetch.kind == FETCH_SMP);

  formal_dma_fetch_space :
  assert property (@(posedge i_clk) !(i_rst_n && term_r && i_fetch_valid) || quiet_r == '0 ||
                   fetch_space || (quiet_r == 8'd1 && fetch_next));

  formal_dma_fetch_taken :
  assert property (@(posedge i_clk) !(i_rst_n && term_r && i_fetch_valid) || clock_r < 8'd8 ||
                   quiet_r < 8'd3);

  formal_dma_fetch_drained :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || drained || 32'(quiet_r) <= RANK_MAX);

  // a record error report waits for no other report once both paths are idle
  formal_dma_report :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   (quiet_r <= clock_r && wr_quiet_r <= clock_r &&
                    (quiet_r == '0 || wr_quiet_r == '0 || !u_dma.rec_pend_r)));

  formal_dma_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || dma_idle ||
                   32'(quiet_r) <= RANK_MAX + 1 || wr_quiet_r < 8'd2);

endmodule
