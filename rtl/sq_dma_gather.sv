module sq_dma_gather
  import sq_pkg::*;
#(
    parameter int unsigned REF_W = FETCH_REF_W
) (
    input logic i_clk,
    input logic i_rst_n,
    // the job carries fields of every unit, only addresses, strides and extents are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_stop,

    // fetch requests
    input logic i_fetch_valid,
    input fetch_req_t i_fetch,
    output logic o_fetch_ready,
    input logic i_chan_space,
    input logic i_smp_space,
    input logic [REF_W-1:0] i_chan_ref,
    input logic [REF_W-1:0] i_smp_ref,
    output logic o_alloc_valid,
    output fetch_kind_e o_alloc_kind,

    // bursts
    output logic o_burst_valid,
    output logic [ADDR_W-1:0] o_burst_addr,
    output logic [AXI_LEN_W-1:0] o_burst_len,
    output hbuf_sel_e o_burst_sel,
    output logic [SMP_ADDR_W-1:0] o_burst_dest,
    output logic [1:0] o_burst_stride,
    output logic [REF_W-1:0] o_burst_ref,
    input logic i_burst_ready,

    // fetch table events
    output logic o_ev_valid,
    output logic [REF_W-1:0] o_ev_ref,
    output logic o_ev_issue,
    output logic o_ev_close,
    output logic o_idle
);

  localparam int unsigned BEAT_WORDS = SMP_DATA_W / CPLX16_W;
  localparam int unsigned BEAT_WORD_SHIFT = $clog2(BEAT_WORDS);
  // a run is at most one page, as is the largest channel matrix
  localparam int unsigned RUN_W = $clog2(PAGE_BEATS + 1);
  localparam int unsigned PROD_W = 16;
  localparam int unsigned SYM_OFF_W = SYM_W + 32;
  localparam int unsigned RB_OFF_W = PRB_W + 2;
  localparam logic [SMP_ADDR_W:0] SMP_SIZE = (SMP_ADDR_W + 1)'(SMP_WORDS);
  localparam logic [RUN_W-1:0] BURST_MAX = RUN_W'(MAX_BURST_BEATS);

  // job constants
  logic [RUN_W-1:0] chan_beats_r;
  logic [1:0] run_shift_r;
  logic [1:0] plane_log2_r;
  logic [31:0] sym_stride_r;
  logic [ANT_W+LAYER_W-1:0] chan_words;
  logic downlink;
  logic [1:0] slot_shift;

  assign chan_words = (ANT_W + LAYER_W)'(i_job.antennas) * (ANT_W + LAYER_W)'(i_job.layers);
  assign downlink = i_job.dir == DIR_DL;
  assign slot_shift = (i_job.layers > LAYER_W'(8)) ? 2'd2 :
      ((i_job.layers > LAYER_W'(4)) ? 2'd1 : 2'd0);

  // a sample run is 3 * 2^run_shift beats per resource block in both directions, 12 or 6 for
  // 16 or 8 antennas, and 3 * Ls / 4 for the layer symbols
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_beats_r <= '0;
      run_shift_r  <= '0;
      plane_log2_r <= '0;
    end else begin
      chan_beats_r <= RUN_W'((chan_words + (ANT_W + LAYER_W)'(BEAT_WORDS - 1)) >> BEAT_WORD_SHIFT);
      if (downlink) begin
        run_shift_r  <= slot_shift;
        plane_log2_r <= 2'd0;
      end else begin
        run_shift_r  <= (i_job.antennas >= ANT_W'(PLANE_ANT)) ? 2'd2 : 2'd1;
        plane_log2_r <= i_job.antennas[6] ? 2'd2 : (i_job.antennas[5] ? 2'd1 : 2'd0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sym_stride_r <= downlink ? i_job.lay_sym_stride : i_job.ant_sym_stride;
  end

  // stage 1: products
  logic s1_valid_r;
  logic s1_take;
  logic s2_take;
  logic s3_take;
  fetch_kind_e s1_kind_r;
  logic [CH_SLOT_W-1:0] s1_ch_slot_r;
  logic [SMP_ADDR_W-1:0] s1_smp_base_r;
  logic [REF_W-1:0] s1_ref_r;
  logic [PRB_W-1:0] s1_rb_first_r;
  logic [ADDR_W-1:0] s1_sym_off_r;
  logic [PROD_W-1:0] s1_chan_off_r;
  logic kind_space;

  assign kind_space = (i_fetch.kind == FETCH_CHAN) ? i_chan_space : i_smp_space;
  assign o_fetch_ready = (!s1_valid_r || s2_take) && kind_space;
  assign s1_take = i_fetch_valid && o_fetch_ready;
  assign o_alloc_valid = s1_take;
  assign o_alloc_kind = i_fetch.kind;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (s1_take) begin
      s1_valid_r <= 1'b1;
    end else if (s2_take) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_take) begin
      s1_kind_r <= i_fetch.kind;
      s1_ch_slot_r <= i_fetch.ch_slot;
      s1_smp_base_r <= i_fetch.smp_base;
      s1_ref_r <= (i_fetch.kind == FETCH_CHAN) ? i_chan_ref : i_smp_ref;
      s1_rb_first_r <= i_job.prb_first + PRB_W'(i_fetch.group * i_job.group_prb);
      s1_sym_off_r <= ADDR_W'(SYM_OFF_W'(i_fetch.symbol) * SYM_OFF_W'(sym_stride_r));
      s1_chan_off_r <= PROD_W'(i_fetch.group) * PROD_W'(chan_beats_r);
    end
  end

  // stage 2: group extent and partial sums
  logic s2_valid_r;
  fetch_kind_e s2_kind_r;
  logic [CH_SLOT_W-1:0] s2_ch_slot_r;
  logic [SMP_ADDR_W-1:0] s2_smp_base_r;
  logic [REF_W-1:0] s2_ref_r;
  logic [ADDR_W-1:0] s2_base_r;
  logic [ADDR_W-1:0] s2_rb_off_r;
  logic [GSIZE_W-1:0] s2_rb_count_r;
  logic [PRB_W:0] rb_end;
  logic [PRB_W:0] rb_last;

  assign rb_end  = {1'b0, s1_rb_first_r} + (PRB_W + 1)'(i_job.group_prb) - 1'b1;
  assign rb_last = (rb_end > {1'b0, i_job.prb_last}) ? {1'b0, i_job.prb_last} : rb_end;
  assign s2_take = s1_valid_r && (!s2_valid_r || s3_take);

  // a resource block is 192 bytes times 2^run_shift
  logic [RB_OFF_W-1:0] rb_times3;

  assign rb_times3 = {s1_rb_first_r, 1'b0} + RB_OFF_W'(s1_rb_first_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (s2_take) begin
      s2_valid_r <= 1'b1;
    end else if (s3_take) begin
      s2_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_take) begin
      s2_kind_r <= s1_kind_r;
      s2_ch_slot_r <= s1_ch_slot_r;
      s2_smp_base_r <= s1_smp_base_r;
      s2_ref_r <= s1_ref_r;
      s2_rb_count_r <= GSIZE_W'(rb_last - {1'b0, s1_rb_first_r} + 1'b1);
      if (s1_kind_r == FETCH_CHAN) begin
        s2_base_r   <= i_job.h_addr;
        s2_rb_off_r <= ADDR_W'(s1_chan_off_r) << BEAT_SHIFT;
      end else begin
        s2_base_r   <= i_job.in_addr + s1_sym_off_r;
        s2_rb_off_r <= (ADDR_W'(rb_times3) << BEAT_SHIFT) << run_shift_r;
      end
    end
  end

  // stage 3: run start
  logic s3_valid_r;
  logic [REF_W-1:0] s3_ref_r;
  hbuf_sel_e s3_sel_r;
  logic [ADDR_W-1:0] s3_addr_r;
  logic [RUN_W-1:0] s3_beats_r;
  logic [SMP_ADDR_W-1:0] s3_dest_r;
  logic [1:0] s3_stride_r;
  logic [2:0] s3_planes_r;
  logic sp_load;

  assign s3_take = s2_valid_r && (!s3_valid_r || sp_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (s3_take) begin
      s3_valid_r <= 1'b1;
    end else if (sp_load) begin
      s3_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_take) begin
      s3_ref_r  <= s2_ref_r;
      s3_addr_r <= s2_base_r + s2_rb_off_r;
      if (s2_kind_r == FETCH_CHAN) begin
        s3_sel_r <= HBUF_CHAN;
        s3_beats_r <= chan_beats_r;
        s3_dest_r <= {s2_ch_slot_r, CH_WORD_W'(0)};
        s3_stride_r <= 2'd0;
        s3_planes_r <= 3'd1;
      end else begin
        s3_sel_r <= HBUF_SMP;
        s3_beats_r <= RUN_W'(3 * s2_rb_count_r) << run_shift_r;
        s3_dest_r <= s2_smp_base_r;
        s3_stride_r <= plane_log2_r;
        s3_planes_r <= 3'(1 << plane_log2_r);
      end
    end
  end

  // burst splitter
  logic sp_valid_r;
  logic [REF_W-1:0] sp_ref_r;
  hbuf_sel_e sp_sel_r;
  logic [ADDR_W-1:0] sp_addr_r;
  logic [ADDR_W-1:0] sp_plane_addr_r;
  logic [RUN_W-1:0] sp_left_r;
  logic [RUN_W-1:0] sp_run_beats_r;
  logic [SMP_ADDR_W-1:0] sp_dest_r;
  logic [SMP_ADDR_W-1:0] sp_plane_dest_r;
  logic [1:0] sp_stride_r;
  logic [2:0] sp_planes_r;
  logic [RUN_W-1:0] to_page;
  logic [RUN_W-1:0] burst_beats;
  logic run_end;
  logic fetch_end;
  logic burst_take;
  logic flush;
  logic [SMP_ADDR_W:0] dest_sum;
  logic [SMP_ADDR_W-1:0] dest_next;
  logic [SMP_ADDR_W:0] plane_sum;
  logic [SMP_ADDR_W-1:0] plane_dest_next;
  logic [ADDR_W-1:0] plane_addr_next;
  logic [ADDR_W-BEAT_SHIFT-1:0] beat_addr_next;

  assign to_page = RUN_W'(PAGE_BEATS) - RUN_W'(sp_addr_r[PAGE_SHIFT-1:BEAT_SHIFT]);

  always_comb begin
    burst_beats = BURST_MAX;
    if (sp_left_r < burst_beats) begin
      burst_beats = sp_left_r;
    end
    if (to_page < burst_beats) begin
      burst_beats = to_page;
    end
  end

  assign run_end = burst_beats == sp_left_r;
  assign fetch_end = run_end && sp_planes_r == 3'd1;
  assign flush = sp_valid_r && i_stop;
  assign o_burst_valid = sp_valid_r && !i_stop;
  assign burst_take = o_burst_valid && i_burst_ready;
  assign sp_load = s3_valid_r && !sp_valid_r;

  assign dest_sum = {1'b0, sp_dest_r} + ((SMP_ADDR_W + 1)'(burst_beats) << sp_stride_r);
  assign dest_next = (sp_sel_r == HBUF_SMP && dest_sum >= SMP_SIZE) ?
      SMP_ADDR_W'(dest_sum - SMP_SIZE) : dest_sum[SMP_ADDR_W-1:0];
  assign plane_sum = {1'b0, sp_plane_dest_r} + 1'b1;
  assign plane_dest_next = (plane_sum >= SMP_SIZE) ?
      SMP_ADDR_W'(plane_sum - SMP_SIZE) : plane_sum[SMP_ADDR_W-1:0];
  assign plane_addr_next = sp_plane_addr_r + ADDR_W'(i_job.ant_plane_stride);
  assign beat_addr_next = sp_addr_r[ADDR_W-1:BEAT_SHIFT] + (ADDR_W - BEAT_SHIFT)'(burst_beats);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sp_valid_r <= 1'b0;
    end else if (sp_load) begin
      sp_valid_r <= 1'b1;
    end else if (flush || (burst_take && fetch_end)) begin
      sp_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sp_load) begin
      sp_ref_r <= s3_ref_r;
      sp_sel_r <= s3_sel_r;
      sp_addr_r <= s3_addr_r;
      sp_plane_addr_r <= s3_addr_r;
      sp_left_r <= s3_beats_r;
      sp_run_beats_r <= s3_beats_r;
      sp_dest_r <= s3_dest_r;
      sp_plane_dest_r <= s3_dest_r;
      sp_stride_r <= s3_stride_r;
      sp_planes_r <= s3_planes_r;
    end else if (burst_take) begin
      if (run_end) begin
        sp_planes_r <= sp_planes_r - 1'b1;
        sp_addr_r <= plane_addr_next;
        sp_plane_addr_r <= plane_addr_next;
        sp_left_r <= sp_run_beats_r;
        sp_dest_r <= plane_dest_next;
        sp_plane_dest_r <= plane_dest_next;
      end else begin
        sp_addr_r <= {beat_addr_next, BEAT_SHIFT'(0)};
        sp_left_r <= sp_left_r - burst_beats;
        sp_dest_r <= dest_next;
      end
    end
  end

  assign o_burst_addr = sp_addr_r;
  assign o_burst_len = AXI_LEN_W'(burst_beats - 1'b1);
  assign o_burst_sel = sp_sel_r;
  assign o_burst_dest = sp_dest_r;
  assign o_burst_stride = sp_stride_r;
  assign o_burst_ref = sp_ref_r;

  assign o_ev_valid = burst_take || flush;
  assign o_ev_ref = sp_ref_r;
  assign o_ev_issue = burst_take;
  assign o_ev_close = flush || fetch_end;
  assign o_idle = !s1_valid_r && !s2_valid_r && !s3_valid_r && !sp_valid_r;

  // assertions
`ifndef SYNTHESIS
  burst_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid && !i_burst_ready |=> i_stop || (o_burst_valid && $stable(
      o_burst_addr
  ) && $stable(
      o_burst_len
  ) && $stable(
      o_burst_dest
  )))
  else $error("burst changed while stalled");

  burst_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sp_valid_r |-> burst_beats != '0 && sp_planes_r != '0)
  else $error("empty burst offered");

  smp_base_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_valid && i_fetch.kind == FETCH_SMP |-> 32'(i_fetch.smp_base) < SMP_WORDS)
  else $error("sample base out of range");

  // the scheduler may withdraw a request once termination starts
  fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fetch_valid && !o_fetch_ready && !i_stop |=> i_stop || (i_fetch_valid && $stable(
      i_fetch
  )))
  else $error("fetch request changed while stalled");
`endif

endmodule
