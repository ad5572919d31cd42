module sq_dma_fetch_tab
  import sq_pkg::*;
#(
    parameter int unsigned CHAN_ENTRIES = FETCH_CHAN_ENTRIES,
    parameter int unsigned SMP_ENTRIES = FETCH_SMP_ENTRIES,
    parameter int unsigned REF_W = FETCH_REF_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // allocation in request order
    input logic i_alloc_valid,
    input fetch_kind_e i_alloc_kind,
    output logic o_chan_space,
    output logic o_smp_space,
    output logic [REF_W-1:0] o_chan_ref,
    output logic [REF_W-1:0] o_smp_ref,

    // bursts issued and closed
    input logic i_ev_valid,
    input logic [REF_W-1:0] i_ev_ref,
    input logic i_ev_issue,
    input logic i_ev_close,

    // bursts landed, one per manager
    input logic [1:0] i_done_valid,
    input logic [1:0][REF_W-1:0] i_done_ref,

    output logic o_fetch_done_valid,
    output fetch_kind_e o_fetch_done_kind,
    output logic o_empty
);

  localparam int unsigned CHAN_W = $clog2(CHAN_ENTRIES);
  localparam int unsigned SMP_W = $clog2(SMP_ENTRIES);
  // bursts of one fetch in flight, at most every read tag of both managers
  localparam int unsigned CNT_W = $clog2(2 * SMP_RD_TAGS + 1);
  localparam int unsigned KIND_BIT = REF_W - 1;

  logic [CHAN_W-1:0] chan_head_r;
  logic [CHAN_W-1:0] chan_tail_r;
  logic [CHAN_W:0] chan_count_r;
  logic [SMP_W-1:0] smp_head_r;
  logic [SMP_W-1:0] smp_tail_r;
  logic [SMP_W:0] smp_count_r;

  // per kind, the channel pointers widened to the sample pointers
  logic [1:0] alloc;
  logic [1:0][SMP_W-1:0] tail;
  logic [1:0][SMP_W-1:0] head;
  logic [1:0] head_done;

  assign o_chan_space = chan_count_r != (CHAN_W + 1)'(CHAN_ENTRIES);
  assign o_smp_space = smp_count_r != (SMP_W + 1)'(SMP_ENTRIES);
  assign o_chan_ref = {1'b0, (REF_W - 1)'(chan_tail_r)};
  assign o_smp_ref = {1'b1, (REF_W - 1)'(smp_tail_r)};

  // retirement, alternating when both heads are ready
  logic chan_ready;
  logic smp_ready;
  logic chan_retire;
  logic smp_retire;
  logic prefer_smp_r;
  logic fetch_done_valid_r;
  fetch_kind_e fetch_done_kind_r;
  logic chan_alloc;
  logic smp_alloc;

  assign chan_ready  = chan_count_r != '0 && head_done[FETCH_CHAN];
  assign smp_ready   = smp_count_r != '0 && head_done[FETCH_SMP];
  assign chan_retire = chan_ready && (!smp_ready || !prefer_smp_r);
  assign smp_retire  = smp_ready && (!chan_ready || prefer_smp_r);
  assign chan_alloc  = i_alloc_valid && i_alloc_kind == FETCH_CHAN;
  assign smp_alloc   = i_alloc_valid && i_alloc_kind == FETCH_SMP;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_head_r <= '0;
      chan_tail_r <= '0;
      chan_count_r <= '0;
      smp_head_r <= '0;
      smp_tail_r <= '0;
      smp_count_r <= '0;
      prefer_smp_r <= 1'b0;
      fetch_done_valid_r <= 1'b0;
      fetch_done_kind_r <= FETCH_CHAN;
    end else begin
      chan_head_r  <= chan_head_r + CHAN_W'(chan_retire);
      chan_tail_r  <= chan_tail_r + CHAN_W'(chan_alloc);
      chan_count_r <= chan_count_r + (CHAN_W + 1)'(chan_alloc) - (CHAN_W + 1)'(chan_retire);
      smp_head_r   <= smp_head_r + SMP_W'(smp_retire);
      smp_tail_r   <= smp_tail_r + SMP_W'(smp_alloc);
      smp_count_r  <= smp_count_r + (SMP_W + 1)'(smp_alloc) - (SMP_W + 1)'(smp_retire);
      if (chan_retire || smp_retire) begin
        prefer_smp_r <= chan_retire;
      end
      fetch_done_valid_r <= chan_retire || smp_retire;
      fetch_done_kind_r  <= smp_retire ? FETCH_SMP : FETCH_CHAN;
    end
  end

  // per-fetch burst counts, one ring of entries for each kind
  assign alloc = {smp_alloc, chan_alloc};
  assign tail  = {smp_tail_r, SMP_W'(chan_tail_r)};
  assign head  = {smp_head_r, SMP_W'(chan_head_r)};

  for (genvar kind = 0; kind < 2; kind++) begin : g_ring
    localparam int unsigned ENTRIES = (kind == FETCH_SMP) ? SMP_ENTRIES : CHAN_ENTRIES;
    localparam int unsigned INDEX_W = $clog2(ENTRIES);

    logic [ENTRIES-1:0][CNT_W-1:0] cnt_r;
    logic [ENTRIES-1:0] closed_r;
    logic ev_here;
    logic [1:0] done_here;

    assign ev_here = i_ev_valid && i_ev_ref[KIND_BIT] == 1'(kind);
    assign done_here[0] = i_done_valid[0] && i_done_ref[0][KIND_BIT] == 1'(kind);
    assign done_here[1] = i_done_valid[1] && i_done_ref[1][KIND_BIT] == 1'(kind);
    assign head_done[kind] = closed_r[head[kind][INDEX_W-1:0]]
        && cnt_r[head[kind][INDEX_W-1:0]] == '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        closed_r <= '0;
        cnt_r <= '0;
      end else begin
        for (int i = 0; i < ENTRIES; i++) begin
          if (alloc[kind] && tail[kind][INDEX_W-1:0] == INDEX_W'(i)) begin
            closed_r[i] <= 1'b0;
            cnt_r[i] <= '0;
          end else begin
            if (ev_here && i_ev_close && i_ev_ref[INDEX_W-1:0] == INDEX_W'(i)) begin
              closed_r[i] <= 1'b1;
            end
            cnt_r[i] <= cnt_r[i]
                + CNT_W'(ev_here && i_ev_issue && i_ev_ref[INDEX_W-1:0] == INDEX_W'(i))
                - CNT_W'(done_here[0] && i_done_ref[0][INDEX_W-1:0] == INDEX_W'(i))
                - CNT_W'(done_here[1] && i_done_ref[1][INDEX_W-1:0] == INDEX_W'(i));
          end
        end
      end
    end
  end

  assign o_fetch_done_valid = fetch_done_valid_r;
  assign o_fetch_done_kind = fetch_done_kind_r;
  assign o_empty = chan_count_r == '0 && smp_count_r == '0 && !fetch_done_valid_r;

  // assertions
`ifndef SYNTHESIS
  logic [CNT_W-1:0] ev_count;
  logic ev_closed;
  assign ev_count = i_ev_ref[KIND_BIT] ? g_ring[FETCH_SMP].cnt_r[i_ev_ref[SMP_W-1:0]]
      : g_ring[FETCH_CHAN].cnt_r[i_ev_ref[CHAN_W-1:0]];
  assign ev_closed = i_ev_ref[KIND_BIT] ? g_ring[FETCH_SMP].closed_r[i_ev_ref[SMP_W-1:0]]
      : g_ring[FETCH_CHAN].closed_r[i_ev_ref[CHAN_W-1:0]];

  alloc_has_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> (i_alloc_kind == FETCH_CHAN ? o_chan_space : o_smp_space))
  else $error("fetch allocated without space");

  event_on_open_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ev_valid |-> !ev_closed && ev_count != '1)
  else $error("burst event on a closed or saturated fetch");

  done_not_below_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid[0] && !i_done_ref[0][KIND_BIT]
      |-> g_ring[FETCH_CHAN].cnt_r[i_done_ref[0][CHAN_W-1:0]] != '0)
  else $error("burst landed for a fetch with none outstanding");
`endif

endmodule
