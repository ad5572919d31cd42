module sq_dma_rd_flush_prove
  import sq_pkg::*;
#(
    parameter int unsigned TAGS = SMP_RD_TAGS,
    // cycles a valid read address may wait for ARREADY
    parameter int unsigned READY_MAX = 2,
    // cycles without RVALID between two beats while a read is outstanding
    parameter int unsigned GAP_MAX = 4,
    // cycles a landing write may wait for sq_hbuf during a flush
    parameter int unsigned LAND_MAX = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_burst_valid,
    input logic [ADDR_W-1:0] i_burst_addr,
    input logic [AXI_LEN_W-1:0] i_burst_len,
    input hbuf_sel_e i_burst_sel,
    input logic [SMP_ADDR_W-1:0] i_burst_dest,
    input logic [1:0] i_burst_stride,
    input logic [5:0] i_burst_ref,
    input logic i_arready,
    input logic [SMP_ID_W-1:0] i_rid,
    input logic [SMP_DATA_W-1:0] i_rdata,
    input logic [1:0] i_rresp,
    input logic i_rlast,
    input logic i_rvalid,
    input logic i_term,
    input logic i_land_ready
);

  localparam int unsigned TAG_W = $clog2(TAGS);
  localparam int unsigned OUT_W = $clog2(TAGS * MAX_BURST_BEATS + 1);
  localparam int unsigned W = 16;

  // sq_dma runs the manager from the cycle after reset
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  logic burst_ready;
  logic tag_free;
  logic [OUT_W-1:0] beats_out;
  logic [SMP_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic rready;
  logic land_valid;
  hbuf_wr_t land;
  logic done_valid;
  logic [5:0] done_ref;
  logic err_now;
  logic err_valid;
  logic [1:0] err_resp;
  hbuf_sel_e err_sel;
  logic [ADDR_W-1:0] err_addr;
  logic idle;

  sq_dma_rd #(
      .TAGS (TAGS),
      .REF_W(6)
  ) u_rd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run_r),
      .i_burst_valid(i_burst_valid),
      .i_burst_addr(i_burst_addr),
      .i_burst_len(i_burst_len),
      .i_burst_sel(i_burst_sel),
      .i_burst_dest(i_burst_dest),
      .i_burst_stride(i_burst_stride),
      .i_burst_ref(i_burst_ref),
      .o_burst_ready(burst_ready),
      .o_tag_free(tag_free),
      .o_beats_out(beats_out),
      .o_arid(arid),
      .o_araddr(araddr),
      .o_arlen(arlen),
      .o_arsize(arsize),
      .o_arburst(arburst),
      .o_arcache(arcache),
      .o_arprot(arprot),
      .o_arvalid(arvalid),
      .i_arready(i_arready),
      .i_rid(i_rid),
      .i_rdata(i_rdata),
      .i_rresp(i_rresp),
      .i_rlast(i_rlast),
      .i_rvalid(i_rvalid),
      .o_rready(rready),
      .i_discard(i_term),
      .o_land_valid(land_valid),
      .o_land(land),
      .i_land_ready(i_land_ready),
      .o_done_valid(done_valid),
      .o_done_ref(done_ref),
      .o_err_now(err_now),
      .o_err_valid(err_valid),
      .o_err_resp(err_resp),
      .o_err_sel(err_sel),
      .o_err_addr(err_addr),
      .o_idle(idle)
  );

  logic term_r;
  logic [W-1:0] term_clock_r;

  sq_formal_term #(
      .W(W)
  ) u_term (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_end(1'b0),
      .o_started(),
      .o_term(term_r),
      .o_clock(term_clock_r)
  );

  // the splitter offers no burst while sq_dma stops, and its bursts have 1 to 16 beats
  // (no_issue_after_error in sq_dma, burst_nonempty in sq_dma_gather)
  no_burst_in_term :
  assume property (@(posedge i_clk) !(i_rst_n && i_term) || !i_burst_valid);

  burst_short :
  assume property (@(posedge i_clk) !(i_rst_n && i_burst_valid) ||
                   32'(i_burst_len) < MAX_BURST_BEATS);

  // read slave: address waits, answers to issued reads only with the right RLAST, held while
  // stalled, and at most GAP_MAX cycles without RVALID between beats
  logic [TAGS-1:0] busy;
  logic [TAGS-1:0][AXI_LEN_W-1:0] left;
  logic ar_valid;
  logic [TAG_W-1:0] ar_id;
  logic [AXI_LEN_W-1:0] ar_len;
  logic [OUT_W-1:0] bus_beats;
  logic r_take;

  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    assign left[t] = u_rd.entry_r[t].beats_left;
  end

  assign busy = u_rd.busy_r;
  assign ar_valid = u_rd.ar_valid_r;
  assign ar_id = u_rd.ar_id_r;
  assign ar_len = u_rd.ar_len_r;
  assign bus_beats = beats_out - (ar_valid ? OUT_W'(ar_len) + 1'b1 : '0);
  assign r_take = i_rvalid && rready;

  logic [W-1:0] ar_wait_r;
  logic [W-1:0] land_wait_r;
  logic [W-1:0] r_gap_r;
  logic r_held_r;
  logic [SMP_ID_W-1:0] rid_r;
  logic rlast_r;
  logic [1:0] rresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !arvalid || i_arready) begin
      ar_wait_r <= '0;
    end else if (ar_wait_r != '1) begin
      ar_wait_r <= ar_wait_r + 1'b1;
    end
    if (!i_rst_n || !land_valid || i_land_ready) begin
      land_wait_r <= '0;
    end else if (land_wait_r != '1) begin
      land_wait_r <= land_wait_r + 1'b1;
    end
    if (!i_rst_n || r_take || bus_beats == '0) begin
      r_gap_r <= '0;
    end else if (!i_rvalid && r_gap_r != '1) begin
      r_gap_r <= r_gap_r + 1'b1;
    end
    if (!i_rst_n) begin
      r_held_r <= 1'b0;
    end else begin
      r_held_r <= i_rvalid && !rready;
    end
    rid_r   <= i_rid;
    rlast_r <= i_rlast;
    rresp_r <= i_rresp;
  end

  ar_ready_bound :
  assume property (@(posedge i_clk) !i_rst_n || 32'(ar_wait_r) <= READY_MAX);

  land_ready_bound :
  assume property (@(posedge i_clk) !(i_rst_n && term_r) || 32'(land_wait_r) <= LAND_MAX);

  r_answers_issued :
  assume property (@(posedge i_clk) !(i_rst_n && i_rvalid) ||
                   (32'(i_rid) < TAGS && busy[TAG_W'(i_rid)] &&
                    !(ar_valid && ar_id == TAG_W'(i_rid)) &&
                    i_rlast == (left[TAG_W'(i_rid)] == '0)));

  r_held :
  assume property (@(posedge i_clk) !(i_rst_n && r_held_r) ||
                   (i_rvalid && i_rid == rid_r && i_rlast == rlast_r && i_rresp == rresp_r));

  r_gap_bound :
  assume property (@(posedge i_clk) !i_rst_n || 32'(r_gap_r) <= GAP_MAX);

  // the outstanding beats are those of the busy tags, the address register holds a busy tag
  function automatic logic [OUT_W:0] tag_beats(input logic [TAGS-1:0] tag_busy,
                                               input logic [TAGS-1:0][AXI_LEN_W-1:0] tag_left);
    logic [OUT_W:0] sum;
    sum = '0;
    for (int t = 0; t < TAGS; t++) begin
      if (tag_busy[t]) begin
        sum = sum + (OUT_W + 1)'(tag_left[t]) + 1'b1;
      end
    end
    return sum;
  endfunction

  logic tags_ok;

  always_comb begin
    tags_ok = (OUT_W + 1)'(beats_out) == tag_beats(busy, left) &&
        (!ar_valid || (busy[ar_id] && left[ar_id] == ar_len)) && (r_gap_r == '0 || bus_beats != '0);
    for (int t = 0; t < TAGS; t++) begin
      if (busy[t] && 32'(left[t]) >= MAX_BURST_BEATS) begin
        tags_ok = 1'b0;
      end
    end
  end

  formal_rd_tags :
  assert property (@(posedge i_clk) !i_rst_n || (tags_ok && (!term_r || run_r)));

  // Rank of the manager during a termination, down by at least one every cycle: a beat costs
  // GAP_MAX + 1 cycles and one to leave the landing register, and the address and the landing
  // write of the cycle before the termination wait at most READY_MAX and LAND_MAX.
  localparam int unsigned BEAT_COST = GAP_MAX + 2;
  localparam int unsigned RD_MAX = BEAT_COST * TAGS * MAX_BURST_BEATS + READY_MAX + LAND_MAX + 3;

  logic [W-1:0] rank;

  assign rank = W'(BEAT_COST) * W'(beats_out) - r_gap_r + W'(u_rd.land_valid_r) +
      (ar_valid ? W'(READY_MAX + 1) - ar_wait_r : '0) +
      (land_valid ? W'(LAND_MAX + 1) - land_wait_r : '0);

  formal_rd_rank :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   rank == '0 || 32'(term_clock_r) + 32'(rank) <= RD_MAX);

  formal_rd_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || rank != '0 || idle);

  // Without the slave bounds: every cycle that waits for no ready or beat moves a beat or a
  // register, at most two per beat, so the manager is idle after 32 T + 3 such cycles (T tags).
  localparam int unsigned RD_STEPS = 2 * TAGS * MAX_BURST_BEATS + 3;

  logic waiting;
  logic [W-1:0] waited_r;
  logic [W-1:0] steps;

  assign waiting = (arvalid && !i_arready) || (bus_beats != '0 && !i_rvalid) ||
      (land_valid && !i_land_ready);
  assign steps = W'(2) * W'(beats_out) + W'(u_rd.land_valid_r) + W'(ar_valid) + W'(land_valid);

  always_ff @(posedge i_clk) begin
    if (!(i_term && term_r)) begin
      waited_r <= '0;
    end else if (waiting && waited_r != '1) begin
      waited_r <= waited_r + 1'b1;
    end
  end

  formal_rd_steps_or_waits :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) ||
                   steps == '0 || 32'(term_clock_r) + 32'(steps) <= RD_STEPS + 32'(waited_r));

  formal_rd_steps_idle :
  assert property (@(posedge i_clk) !(i_rst_n && term_r) || steps != '0 || idle);

endmodule
