module sq_dma
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // sample manager 0
    output logic [sq_pkg::SMP_ID_W-1:0] o_m0_awid,
    output logic [sq_pkg::ADDR_W-1:0] o_m0_awaddr,
    output logic [7:0] o_m0_awlen,
    output logic [2:0] o_m0_awsize,
    output logic [1:0] o_m0_awburst,
    output logic [3:0] o_m0_awcache,
    output logic [2:0] o_m0_awprot,
    output logic o_m0_awvalid,
    input logic i_m0_awready,
    output logic [sq_pkg::SMP_DATA_W-1:0] o_m0_wdata,
    output logic [sq_pkg::SMP_DATA_W/8-1:0] o_m0_wstrb,
    output logic o_m0_wlast,
    output logic o_m0_wvalid,
    input logic i_m0_wready,
    input logic [sq_pkg::SMP_ID_W-1:0] i_m0_bid,
    input logic [1:0] i_m0_bresp,
    input logic i_m0_bvalid,
    output logic o_m0_bready,
    output logic [sq_pkg::SMP_ID_W-1:0] o_m0_arid,
    output logic [sq_pkg::ADDR_W-1:0] o_m0_araddr,
    output logic [7:0] o_m0_arlen,
    output logic [2:0] o_m0_arsize,
    output logic [1:0] o_m0_arburst,
    output logic [3:0] o_m0_arcache,
    output logic [2:0] o_m0_arprot,
    output logic o_m0_arvalid,
    input logic i_m0_arready,
    input logic [sq_pkg::SMP_ID_W-1:0] i_m0_rid,
    input logic [sq_pkg::SMP_DATA_W-1:0] i_m0_rdata,
    input logic [1:0] i_m0_rresp,
    input logic i_m0_rlast,
    input logic i_m0_rvalid,
    output logic o_m0_rready,

    // sample manager 1
    output logic [sq_pkg::SMP_ID_W-1:0] o_m1_awid,
    output logic [sq_pkg::ADDR_W-1:0] o_m1_awaddr,
    output logic [7:0] o_m1_awlen,
    output logic [2:0] o_m1_awsize,
    output logic [1:0] o_m1_awburst,
    output logic [3:0] o_m1_awcache,
    output logic [2:0] o_m1_awprot,
    output logic o_m1_awvalid,
    input logic i_m1_awready,
    output logic [sq_pkg::SMP_DATA_W-1:0] o_m1_wdata,
    output logic [sq_pkg::SMP_DATA_W/8-1:0] o_m1_wstrb,
    output logic o_m1_wlast,
    output logic o_m1_wvalid,
    input logic i_m1_wready,
    input logic [sq_pkg::SMP_ID_W-1:0] i_m1_bid,
    input logic [1:0] i_m1_bresp,
    input logic i_m1_bvalid,
    output logic o_m1_bready,
    output logic [sq_pkg::SMP_ID_W-1:0] o_m1_arid,
    output logic [sq_pkg::ADDR_W-1:0] o_m1_araddr,
    output logic [7:0] o_m1_arlen,
    output logic [2:0] o_m1_arsize,
    output logic [1:0] o_m1_arburst,
    output logic [3:0] o_m1_arcache,
    output logic [2:0] o_m1_arprot,
    output logic o_m1_arvalid,
    input logic i_m1_arready,
    input logic [sq_pkg::SMP_ID_W-1:0] i_m1_rid,
    input logic [sq_pkg::SMP_DATA_W-1:0] i_m1_rdata,
    input logic [1:0] i_m1_rresp,
    input logic i_m1_rlast,
    input logic i_m1_rvalid,
    output logic o_m1_rready,

    // job
    input job_t i_job,
    input logic i_job_start,
    input logic i_term,

    // fetch
    input logic i_fetch_valid,
    input fetch_req_t i_fetch,
    output logic o_fetch_ready,
    output logic o_fetch_done_valid,
    output fetch_kind_e o_fetch_done_kind,

    // landing into the buffers
    output logic [1:0] o_hbuf_wr_valid,
    output hbuf_wr_t [1:0] o_hbuf_wr,
    input logic [1:0] i_hbuf_wr_ready,

    // output writes
    input logic i_wr_req_valid,
    input wr_req_t i_wr_req,
    output logic o_wr_req_ready,
    input logic i_wr_beat_valid,
    input wr_beat_t i_wr_beat,
    output logic o_wr_beat_ready,
    output wr_ack_t o_wr_ack,

    output dma_err_t o_err,
    output logic o_read_starved,
    output logic o_idle
);

  localparam int unsigned REF_W = FETCH_REF_W;
  localparam int unsigned OUT_W = $clog2(SMP_RD_TAGS * MAX_BURST_BEATS + 1);

  // running flag, low in reset so that no ready is driven
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // fetch table
  logic chan_space;
  logic smp_space;
  logic [REF_W-1:0] chan_ref;
  logic [REF_W-1:0] smp_ref;
  logic alloc_valid;
  fetch_kind_e alloc_kind;
  logic ev_valid;
  logic [REF_W-1:0] ev_ref;
  logic ev_issue;
  logic ev_close;
  logic [1:0] done_valid;
  logic [1:0][REF_W-1:0] done_ref;
  logic tab_empty;

  sq_dma_fetch_tab #(
      .REF_W(REF_W)
  ) u_fetch_tab (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_valid(alloc_valid),
      .i_alloc_kind(alloc_kind),
      .o_chan_space(chan_space),
      .o_smp_space(smp_space),
      .o_chan_ref(chan_ref),
      .o_smp_ref(smp_ref),
      .i_ev_valid(ev_valid),
      .i_ev_ref(ev_ref),
      .i_ev_issue(ev_issue),
      .i_ev_close(ev_close),
      .i_done_valid(done_valid),
      .i_done_ref(done_ref),
      .o_fetch_done_valid(o_fetch_done_valid),
      .o_fetch_done_kind(o_fetch_done_kind),
      .o_empty(tab_empty)
  );

  // gather and burst split
  logic stop;
  logic burst_valid;
  logic [ADDR_W-1:0] burst_addr;
  logic [AXI_LEN_W-1:0] burst_len;
  hbuf_sel_e burst_sel;
  logic [SMP_ADDR_W-1:0] burst_dest;
  logic [1:0] burst_stride;
  logic [REF_W-1:0] burst_ref;
  logic burst_ready;
  logic gather_idle;

  sq_dma_gather #(
      .REF_W(REF_W)
  ) u_gather (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_stop(stop),
      .i_fetch_valid(i_fetch_valid),
      .i_fetch(i_fetch),
      .o_fetch_ready(o_fetch_ready),
      .i_chan_space(chan_space),
      .i_smp_space(smp_space),
      .i_chan_ref(chan_ref),
      .i_smp_ref(smp_ref),
      .o_alloc_valid(alloc_valid),
      .o_alloc_kind(alloc_kind),
      .o_burst_valid(burst_valid),
      .o_burst_addr(burst_addr),
      .o_burst_len(burst_len),
      .o_burst_sel(burst_sel),
      .o_burst_dest(burst_dest),
      .o_burst_stride(burst_stride),
      .o_burst_ref(burst_ref),
      .i_burst_ready(burst_ready),
      .o_ev_valid(ev_valid),
      .o_ev_ref(ev_ref),
      .o_ev_issue(ev_issue),
      .o_ev_close(ev_close),
      .o_idle(gather_idle)
  );

  // read managers, the burst goes to the one with fewer beats outstanding
  logic [1:0] rd_burst_valid;
  logic [1:0] rd_burst_ready;
  logic [1:0] rd_tag_free;
  logic [1:0][OUT_W-1:0] rd_beats_out;
  logic pick_m1;
  logic discard;
  logic [1:0] rd_err_now;
  logic [1:0] rd_err_valid;
  logic [1:0][1:0] rd_err_resp;
  hbuf_sel_e [1:0] rd_err_sel;
  err_chan_e [1:0] rd_err_chan;
  logic [1:0][ADDR_W-1:0] rd_err_addr;
  logic [1:0] rd_idle;

  always_comb begin
    pick_m1 = rd_beats_out[1] < rd_beats_out[0];
    if (!rd_burst_ready[0]) begin
      pick_m1 = 1'b1;
    end else if (!rd_burst_ready[1]) begin
      pick_m1 = 1'b0;
    end
  end

  assign rd_burst_valid[0] = burst_valid && !pick_m1;
  assign rd_burst_valid[1] = burst_valid && pick_m1;
  assign burst_ready = |rd_burst_ready;
  assign discard = stop;

  sq_dma_rd #(
      .REF_W(REF_W)
  ) u_rd_m0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run_r),
      .i_burst_valid(rd_burst_valid[0]),
      .i_burst_addr(burst_addr),
      .i_burst_len(burst_len),
      .i_burst_sel(burst_sel),
      .i_burst_dest(burst_dest),
      .i_burst_stride(burst_stride),
      .i_burst_ref(burst_ref),
      .o_burst_ready(rd_burst_ready[0]),
      .o_tag_free(rd_tag_free[0]),
      .o_beats_out(rd_beats_out[0]),
      .o_arid(o_m0_arid),
      .o_araddr(o_m0_araddr),
      .o_arlen(o_m0_arlen),
      .o_arsize(o_m0_arsize),
      .o_arburst(o_m0_arburst),
      .o_arcache(o_m0_arcache),
      .o_arprot(o_m0_arprot),
      .o_arvalid(o_m0_arvalid),
      .i_arready(i_m0_arready),
      .i_rid(i_m0_rid),
      .i_rdata(i_m0_rdata),
      .i_rresp(i_m0_rresp),
      .i_rlast(i_m0_rlast),
      .i_rvalid(i_m0_rvalid),
      .o_rready(o_m0_rready),
      .i_discard(discard),
      .o_land_valid(o_hbuf_wr_valid[0]),
      .o_land(o_hbuf_wr[0]),
      .i_land_ready(i_hbuf_wr_ready[0]),
      .o_done_valid(done_valid[0]),
      .o_done_ref(done_ref[0]),
      .o_err_now(rd_err_now[0]),
      .o_err_valid(rd_err_valid[0]),
      .o_err_resp(rd_err_resp[0]),
      .o_err_sel(rd_err_sel[0]),
      .o_err_addr(rd_err_addr[0]),
      .o_idle(rd_idle[0])
  );

  sq_dma_rd #(
      .REF_W(REF_W)
  ) u_rd_m1 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run_r),
      .i_burst_valid(rd_burst_valid[1]),
      .i_burst_addr(burst_addr),
      .i_burst_len(burst_len),
      .i_burst_sel(burst_sel),
      .i_burst_dest(burst_dest),
      .i_burst_stride(burst_stride),
      .i_burst_ref(burst_ref),
      .o_burst_ready(rd_burst_ready[1]),
      .o_tag_free(rd_tag_free[1]),
      .o_beats_out(rd_beats_out[1]),
      .o_arid(o_m1_arid),
      .o_araddr(o_m1_araddr),
      .o_arlen(o_m1_arlen),
      .o_arsize(o_m1_arsize),
      .o_arburst(o_m1_arburst),
      .o_arcache(o_m1_arcache),
      .o_arprot(o_m1_arprot),
      .o_arvalid(o_m1_arvalid),
      .i_arready(i_m1_arready),
      .i_rid(i_m1_rid),
      .i_rdata(i_m1_rdata),
      .i_rresp(i_m1_rresp),
      .i_rlast(i_m1_rlast),
      .i_rvalid(i_m1_rvalid),
      .o_rready(o_m1_rready),
      .i_discard(discard),
      .o_land_valid(o_hbuf_wr_valid[1]),
      .o_land(o_hbuf_wr[1]),
      .i_land_ready(i_hbuf_wr_ready[1]),
      .o_done_valid(done_valid[1]),
      .o_done_ref(done_ref[1]),
      .o_err_now(rd_err_now[1]),
      .o_err_valid(rd_err_valid[1]),
      .o_err_resp(rd_err_resp[1]),
      .o_err_sel(rd_err_sel[1]),
      .o_err_addr(rd_err_addr[1]),
      .o_idle(rd_idle[1])
  );

  // write path
  logic [1:0] piece_valid;
  logic [ADDR_W-1:0] piece_addr;
  logic [AXI_LEN_W-1:0] piece_len;
  wr_info_t piece_info;
  logic [1:0] piece_ready;
  logic [1:0] wr_tag_free;
  logic [1:0][$clog2(SMP_WR_TAGS*MAX_BURST_BEATS+1)-1:0] wr_owed_beats;
  logic [1:0] beat_valid;
  logic beat_last;
  logic [1:0] beat_ready;
  logic [1:0] resp_valid;
  wr_info_t [1:0] resp_info;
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

  sq_dma_wr u_wr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_wr_req_valid(i_wr_req_valid),
      .i_wr_req(i_wr_req),
      .o_wr_req_ready(o_wr_req_ready),
      .i_wr_beat_valid(i_wr_beat_valid),
      .i_wr_beat(i_wr_beat),
      .o_wr_beat_ready(o_wr_beat_ready),
      .o_wr_ack(o_wr_ack),
      .o_piece_valid(piece_valid),
      .o_piece_addr(piece_addr),
      .o_piece_len(piece_len),
      .o_piece_info(piece_info),
      .i_piece_ready(piece_ready),
      .i_tag_free(wr_tag_free),
      .i_owed_beats(wr_owed_beats),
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

  sq_dma_wr_port u_wr_m0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run_r),
      .i_piece_valid(piece_valid[0]),
      .i_piece_addr(piece_addr),
      .i_piece_len(piece_len),
      .i_piece_info(piece_info),
      .o_piece_ready(piece_ready[0]),
      .o_tag_free(wr_tag_free[0]),
      .o_owed_beats(wr_owed_beats[0]),
      .i_beat_valid(beat_valid[0]),
      .i_beat_data(i_wr_beat.data),
      .i_beat_strb(i_wr_beat.strb),
      .i_beat_last(beat_last),
      .o_beat_ready(beat_ready[0]),
      .o_awid(o_m0_awid),
      .o_awaddr(o_m0_awaddr),
      .o_awlen(o_m0_awlen),
      .o_awsize(o_m0_awsize),
      .o_awburst(o_m0_awburst),
      .o_awcache(o_m0_awcache),
      .o_awprot(o_m0_awprot),
      .o_awvalid(o_m0_awvalid),
      .i_awready(i_m0_awready),
      .o_wdata(o_m0_wdata),
      .o_wstrb(o_m0_wstrb),
      .o_wlast(o_m0_wlast),
      .o_wvalid(o_m0_wvalid),
      .i_wready(i_m0_wready),
      .i_bid(i_m0_bid),
      .i_bresp(i_m0_bresp),
      .i_bvalid(i_m0_bvalid),
      .o_bready(o_m0_bready),
      .o_resp_valid(resp_valid[0]),
      .o_resp_info(resp_info[0]),
      .o_resp_code(resp_code[0]),
      .o_resp_addr(resp_addr[0]),
      .o_idle(port_idle[0])
  );

  sq_dma_wr_port u_wr_m1 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run_r),
      .i_piece_valid(piece_valid[1]),
      .i_piece_addr(piece_addr),
      .i_piece_len(piece_len),
      .i_piece_info(piece_info),
      .o_piece_ready(piece_ready[1]),
      .o_tag_free(wr_tag_free[1]),
      .o_owed_beats(wr_owed_beats[1]),
      .i_beat_valid(beat_valid[1]),
      .i_beat_data(i_wr_beat.data),
      .i_beat_strb(i_wr_beat.strb),
      .i_beat_last(beat_last),
      .o_beat_ready(beat_ready[1]),
      .o_awid(o_m1_awid),
      .o_awaddr(o_m1_awaddr),
      .o_awlen(o_m1_awlen),
      .o_awsize(o_m1_awsize),
      .o_awburst(o_m1_awburst),
      .o_awcache(o_m1_awcache),
      .o_awprot(o_m1_awprot),
      .o_awvalid(o_m1_awvalid),
      .i_awready(i_m1_awready),
      .o_wdata(o_m1_wdata),
      .o_wstrb(o_m1_wstrb),
      .o_wlast(o_m1_wlast),
      .o_wvalid(o_m1_wvalid),
      .i_wready(i_m1_wready),
      .i_bid(i_m1_bid),
      .i_bresp(i_m1_bresp),
      .i_bvalid(i_m1_bvalid),
      .o_bready(o_m1_bready),
      .o_resp_valid(resp_valid[1]),
      .o_resp_info(resp_info[1]),
      .o_resp_code(resp_code[1]),
      .o_resp_addr(resp_addr[1]),
      .o_idle(port_idle[1])
  );

  // first terminating error and first record error of a job
  logic err_seen_r;
  logic rec_seen_r;
  logic rec_pend_r;
  logic [1:0] rec_resp_r;
  logic [ADDR_W-1:0] rec_addr_r;
  logic term_err;
  dma_err_t err_nxt;
  dma_err_t err_r;

  assign rd_err_chan[0] = (rd_err_sel[0] == HBUF_CHAN) ? CH_CHAN_READ : CH_SMP_READ;
  assign rd_err_chan[1] = (rd_err_sel[1] == HBUF_CHAN) ? CH_CHAN_READ : CH_SMP_READ;
  assign term_err = |rd_err_valid || smp_err_valid;
  assign stop = err_seen_r || i_term || |rd_err_now || term_err;

  always_comb begin
    err_nxt = '0;
    if (!err_seen_r && rd_err_valid[0]) begin
      err_nxt = '{
          valid: 1'b1,
          chan: rd_err_chan[0],
          resp: rd_err_resp[0],
          addr: rd_err_addr[0]
      };
    end else if (!err_seen_r && rd_err_valid[1]) begin
      err_nxt = '{
          valid: 1'b1,
          chan: rd_err_chan[1],
          resp: rd_err_resp[1],
          addr: rd_err_addr[1]
      };
    end else if (!err_seen_r && smp_err_valid) begin
      err_nxt = '{valid: 1'b1, chan: CH_SMP_WRITE, resp: smp_err_resp, addr: smp_err_addr};
    end else if (rec_pend_r) begin
      err_nxt = '{valid: 1'b1, chan: CH_REC_WRITE, resp: rec_resp_r, addr: rec_addr_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_seen_r  <= 1'b0;
      rec_seen_r  <= 1'b0;
      rec_pend_r  <= 1'b0;
      err_r.valid <= 1'b0;
    end else begin
      if (i_job_start) begin
        err_seen_r <= 1'b0;
        rec_seen_r <= 1'b0;
      end else begin
        if (term_err) begin
          err_seen_r <= 1'b1;
        end
        if (rec_err_valid) begin
          rec_seen_r <= 1'b1;
        end
      end
      if (rec_err_valid && !rec_seen_r && !i_job_start) begin
        rec_pend_r <= 1'b1;
      end else if (err_nxt.valid && err_nxt.chan == CH_REC_WRITE) begin
        rec_pend_r <= 1'b0;
      end
      err_r.valid <= err_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_err_valid && !rec_seen_r) begin
      rec_resp_r <= rec_err_resp;
      rec_addr_r <= rec_err_addr;
    end
    err_r.chan <= err_nxt.chan;
    err_r.resp <= err_nxt.resp;
    err_r.addr <= err_nxt.addr;
  end

  assign o_err = err_r;

  // counters and idle
  logic starved_r;
  logic idle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starved_r <= 1'b0;
      // nothing is outstanding after a reset, and STATUS can be read in the first cycle after it
      idle_r <= 1'b1;
    end else begin
      starved_r <= burst_valid && !(|rd_tag_free);
      idle_r <= gather_idle && tab_empty && &rd_idle && wr_idle && &port_idle
          && !i_fetch_valid && !i_wr_req_valid && !rec_pend_r;
    end
  end

  assign o_read_starved = starved_r;
  assign o_idle = idle_r;

  // assertions
`ifndef SYNTHESIS
  err_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_err.valid && o_err.chan != CH_REC_WRITE |=> !o_err.valid || o_err.chan == CH_REC_WRITE)
  else $error("terminating error reported twice");

  no_issue_after_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_seen_r || i_term |-> !(|rd_burst_valid))
  else $error("read issued after an error or during termination");
`endif

endmodule
