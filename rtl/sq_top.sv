module sq_top
  import sq_pkg::*;
#(
    parameter int unsigned D = 16,
    parameter int unsigned GJ_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb4 subordinate
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [APB_DATA_W/8-1:0] i_pstrb,
    input logic [2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,

    // descriptor manager
    output logic [sq_pkg::DESC_ID_W-1:0] o_dm_awid,
    output logic [sq_pkg::ADDR_W-1:0] o_dm_awaddr,
    output logic [7:0] o_dm_awlen,
    output logic [2:0] o_dm_awsize,
    output logic [1:0] o_dm_awburst,
    output logic [3:0] o_dm_awcache,
    output logic [2:0] o_dm_awprot,
    output logic o_dm_awvalid,
    input logic i_dm_awready,
    output logic [sq_pkg::DESC_DATA_W-1:0] o_dm_wdata,
    output logic [sq_pkg::DESC_DATA_W/8-1:0] o_dm_wstrb,
    output logic o_dm_wlast,
    output logic o_dm_wvalid,
    input logic i_dm_wready,
    input logic [sq_pkg::DESC_ID_W-1:0] i_dm_bid,
    input logic [1:0] i_dm_bresp,
    input logic i_dm_bvalid,
    output logic o_dm_bready,
    output logic [sq_pkg::DESC_ID_W-1:0] o_dm_arid,
    output logic [sq_pkg::ADDR_W-1:0] o_dm_araddr,
    output logic [7:0] o_dm_arlen,
    output logic [2:0] o_dm_arsize,
    output logic [1:0] o_dm_arburst,
    output logic [3:0] o_dm_arcache,
    output logic [2:0] o_dm_arprot,
    output logic o_dm_arvalid,
    input logic i_dm_arready,
    input logic [sq_pkg::DESC_ID_W-1:0] i_dm_rid,
    input logic [sq_pkg::DESC_DATA_W-1:0] i_dm_rdata,
    input logic [1:0] i_dm_rresp,
    input logic i_dm_rlast,
    input logic i_dm_rvalid,
    output logic o_dm_rready,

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

    output logic o_irq
);

  // reset copy of each unit
  localparam int unsigned RST_CSR = 0;
  localparam int unsigned RST_JOBQ = 1;
  localparam int unsigned RST_DMA = 2;
  localparam int unsigned RST_HBUF = 3;
  localparam int unsigned RST_SCHED = 4;
  localparam int unsigned RST_ARRAY = 5;
  localparam int unsigned RST_CVT = 6;
  localparam int unsigned RST_GJ = 7;
  localparam int unsigned RST_FPU = 8;
  localparam int unsigned RST_POST = 9;
  localparam int unsigned RST_COPIES = 10;

  logic [RST_COPIES-1:0] rst_n;
  logic port_rst_n;

  // handshake outputs of the units, closed at the top from the first edge of a reset
  logic pready_unit;
  logic pslverr_unit;
  logic irq_unit;
  logic dm_awvalid_unit;
  logic dm_wvalid_unit;
  logic dm_arvalid_unit;
  logic dm_bready_unit;
  logic dm_rready_unit;
  logic m0_awvalid_unit;
  logic m0_wvalid_unit;
  logic m0_arvalid_unit;
  logic m0_bready_unit;
  logic m0_rready_unit;
  logic m1_awvalid_unit;
  logic m1_wvalid_unit;
  logic m1_arvalid_unit;
  logic m1_bready_unit;
  logic m1_rready_unit;

  // configuration and job
  cfg_t cfg;
  logic abort;
  jobq_stat_t jobq_stat;
  job_report_t job_report;
  job_t job;
  logic job_start;
  logic job_active;
  logic term;
  status_e term_status;
  logic job_end;
  logic [RF_W-1:0] job_end_flags;
  logic flush_done;

  // idle and counters
  logic dma_idle;
  logic sched_idle;
  logic array_idle;
  logic cvt_idle;
  logic gj_idle;
  logic post_idle;
  phase_e array_phase;
  logic [2:0] gj_lanes_busy;
  logic gj_retry_event;
  logic read_starved;
  logic out_backpressure;
  dma_err_t dma_err;

  // fetch
  logic fetch_valid;
  fetch_req_t fetch;
  logic fetch_ready;
  logic fetch_done_valid;
  fetch_kind_e fetch_done_kind;

  // buffer ports
  logic [1:0] hbuf_wr_valid;
  hbuf_wr_t [1:0] hbuf_wr;
  logic [1:0] hbuf_wr_ready;
  logic ch_rd_en;
  logic [CH_SLOT_W-1:0] ch_rd_slot;
  logic [CH_WORD_W-1:0] ch_rd_word;
  logic [SMP_DATA_W-1:0] ch_rd_data;
  logic [1:0] smp_rd_en;
  logic [1:0][SMP_ADDR_W-1:0] smp_rd_addr;
  logic [1:0][SMP_DATA_W-1:0] smp_rd_data;
  logic flt_wr_en;
  logic flt_wr_slot;
  logic [FLT_WORD_W-1:0] flt_wr_word;
  logic [SMP_DATA_W-1:0] flt_wr_data;
  logic [1:0] flt_rd_en;
  logic [1:0] flt_rd_slot;
  logic [1:0][FLT_WORD_W-1:0] flt_rd_word;
  logic [1:0][SMP_DATA_W-1:0] flt_rd_data;

  // array
  logic cmd_valid;
  array_cmd_t cmd;
  array_dl_cmd_t cmd_dl;
  logic cmd_ready;
  pass_done_t pass_done;
  logic gram_valid;
  gram_row_t gram;
  logic norm_valid;
  norm_beat_t norm;
  logic pre_valid;
  pre_drain_t pre;
  logic det_valid;
  det_drain_t det;
  logic coef_valid;
  coef_t coef;
  logic coef_ready;
  logic coef_done_valid;
  logic [GROUP_W-1:0] coef_done_group;

  // inversion
  logic mat_valid;
  gj_mat_t mat;
  logic mat_ready;
  logic elem_valid;
  gj_elem_t elem;
  logic elem_ready;
  logic rd_post_valid;
  logic rd_cvt_valid;
  gj_rd_t rd;
  logic rd_post_ready;
  logic rd_cvt_ready;
  logic retry_valid;
  gj_retry_t retry;
  logic retry_ready;
  logic mat_free_valid;
  logic [MAT_SLOT_W-1:0] mat_free_slot;

  // factors and binary32 operators
  logic fac_valid;
  factor_t fac;
  logic fac_ready;
  logic [FPU_CLIENTS-1:0] fpu_req_valid;
  fpu_req_t [FPU_CLIENTS-1:0] fpu_req;
  logic [FPU_CLIENTS-1:0] fpu_req_ready;
  fpu_rsp_t [FPU_CLIENTS-1:0] fpu_rsp;

  // output writes
  logic out_free;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_req_ready;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic wr_beat_ready;
  wr_ack_t wr_ack;

  sq_reset #(
      .COPIES(RST_COPIES)
  ) u_reset (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_port_rst_n(port_rst_n),
      .o_rst_n(rst_n)
  );

  // The units close these outputs with their own copies, which come a cycle after the port stage,
  // so the port stage closes them for that cycle.
  assign o_pready = pready_unit && port_rst_n;
  assign o_pslverr = pslverr_unit && port_rst_n;
  assign o_irq = irq_unit && port_rst_n;
  assign o_dm_awvalid = dm_awvalid_unit && port_rst_n;
  assign o_dm_wvalid = dm_wvalid_unit && port_rst_n;
  assign o_dm_arvalid = dm_arvalid_unit && port_rst_n;
  assign o_dm_bready = dm_bready_unit && port_rst_n;
  assign o_dm_rready = dm_rready_unit && port_rst_n;
  assign o_m0_awvalid = m0_awvalid_unit && port_rst_n;
  assign o_m0_wvalid = m0_wvalid_unit && port_rst_n;
  assign o_m0_arvalid = m0_arvalid_unit && port_rst_n;
  assign o_m0_bready = m0_bready_unit && port_rst_n;
  assign o_m0_rready = m0_rready_unit && port_rst_n;
  assign o_m1_awvalid = m1_awvalid_unit && port_rst_n;
  assign o_m1_wvalid = m1_wvalid_unit && port_rst_n;
  assign o_m1_arvalid = m1_arvalid_unit && port_rst_n;
  assign o_m1_bready = m1_bready_unit && port_rst_n;
  assign o_m1_rready = m1_rready_unit && port_rst_n;


  sq_csr u_csr (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_CSR]),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_prdata(o_prdata),
      .o_pready(pready_unit),
      .o_pslverr(pslverr_unit),
      .o_cfg(cfg),
      .o_abort(abort),
      .i_jobq_stat(jobq_stat),
      .i_report(job_report),
      .i_dma_idle(dma_idle),
      .i_sched_idle(sched_idle),
      .i_array_phase(array_phase),
      .i_gj_lanes_busy(gj_lanes_busy),
      .i_retry_event(gj_retry_event),
      .i_read_starved(read_starved),
      .i_out_backpressure(out_backpressure),
      .o_irq(irq_unit)
  );

  sq_jobq #(
      .D(D),
      .GJ_LANES(GJ_LANES)
  ) u_jobq (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_JOBQ]),
      .o_dm_awid(o_dm_awid),
      .o_dm_awaddr(o_dm_awaddr),
      .o_dm_awlen(o_dm_awlen),
      .o_dm_awsize(o_dm_awsize),
      .o_dm_awburst(o_dm_awburst),
      .o_dm_awcache(o_dm_awcache),
      .o_dm_awprot(o_dm_awprot),
      .o_dm_awvalid(dm_awvalid_unit),
      .i_dm_awready(i_dm_awready),
      .o_dm_wdata(o_dm_wdata),
      .o_dm_wstrb(o_dm_wstrb),
      .o_dm_wlast(o_dm_wlast),
      .o_dm_wvalid(dm_wvalid_unit),
      .i_dm_wready(i_dm_wready),
      .i_dm_bid(i_dm_bid),
      .i_dm_bresp(i_dm_bresp),
      .i_dm_bvalid(i_dm_bvalid),
      .o_dm_bready(dm_bready_unit),
      .o_dm_arid(o_dm_arid),
      .o_dm_araddr(o_dm_araddr),
      .o_dm_arlen(o_dm_arlen),
      .o_dm_arsize(o_dm_arsize),
      .o_dm_arburst(o_dm_arburst),
      .o_dm_arcache(o_dm_arcache),
      .o_dm_arprot(o_dm_arprot),
      .o_dm_arvalid(dm_arvalid_unit),
      .i_dm_arready(i_dm_arready),
      .i_dm_rid(i_dm_rid),
      .i_dm_rdata(i_dm_rdata),
      .i_dm_rresp(i_dm_rresp),
      .i_dm_rlast(i_dm_rlast),
      .i_dm_rvalid(i_dm_rvalid),
      .o_dm_rready(dm_rready_unit),
      .i_cfg(cfg),
      .i_abort(abort),
      .o_stat(jobq_stat),
      .o_report(job_report),
      .o_job(job),
      .o_job_start(job_start),
      .o_job_active(job_active),
      .o_term(term),
      .o_term_status(term_status),
      .i_dma_err(dma_err),
      .i_job_end(job_end),
      .i_job_end_flags(job_end_flags),
      .i_sched_idle(sched_idle)
  );

  sq_dma u_dma (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_DMA]),
      .o_m0_awid(o_m0_awid),
      .o_m0_awaddr(o_m0_awaddr),
      .o_m0_awlen(o_m0_awlen),
      .o_m0_awsize(o_m0_awsize),
      .o_m0_awburst(o_m0_awburst),
      .o_m0_awcache(o_m0_awcache),
      .o_m0_awprot(o_m0_awprot),
      .o_m0_awvalid(m0_awvalid_unit),
      .i_m0_awready(i_m0_awready),
      .o_m0_wdata(o_m0_wdata),
      .o_m0_wstrb(o_m0_wstrb),
      .o_m0_wlast(o_m0_wlast),
      .o_m0_wvalid(m0_wvalid_unit),
      .i_m0_wready(i_m0_wready),
      .i_m0_bid(i_m0_bid),
      .i_m0_bresp(i_m0_bresp),
      .i_m0_bvalid(i_m0_bvalid),
      .o_m0_bready(m0_bready_unit),
      .o_m0_arid(o_m0_arid),
      .o_m0_araddr(o_m0_araddr),
      .o_m0_arlen(o_m0_arlen),
      .o_m0_arsize(o_m0_arsize),
      .o_m0_arburst(o_m0_arburst),
      .o_m0_arcache(o_m0_arcache),
      .o_m0_arprot(o_m0_arprot),
      .o_m0_arvalid(m0_arvalid_unit),
      .i_m0_arready(i_m0_arready),
      .i_m0_rid(i_m0_rid),
      .i_m0_rdata(i_m0_rdata),
      .i_m0_rresp(i_m0_rresp),
      .i_m0_rlast(i_m0_rlast),
      .i_m0_rvalid(i_m0_rvalid),
      .o_m0_rready(m0_rready_unit),
      .o_m1_awid(o_m1_awid),
      .o_m1_awaddr(o_m1_awaddr),
      .o_m1_awlen(o_m1_awlen),
      .o_m1_awsize(o_m1_awsize),
      .o_m1_awburst(o_m1_awburst),
      .o_m1_awcache(o_m1_awcache),
      .o_m1_awprot(o_m1_awprot),
      .o_m1_awvalid(m1_awvalid_unit),
      .i_m1_awready(i_m1_awready),
      .o_m1_wdata(o_m1_wdata),
      .o_m1_wstrb(o_m1_wstrb),
      .o_m1_wlast(o_m1_wlast),
      .o_m1_wvalid(m1_wvalid_unit),
      .i_m1_wready(i_m1_wready),
      .i_m1_bid(i_m1_bid),
      .i_m1_bresp(i_m1_bresp),
      .i_m1_bvalid(i_m1_bvalid),
      .o_m1_bready(m1_bready_unit),
      .o_m1_arid(o_m1_arid),
      .o_m1_araddr(o_m1_araddr),
      .o_m1_arlen(o_m1_arlen),
      .o_m1_arsize(o_m1_arsize),
      .o_m1_arburst(o_m1_arburst),
      .o_m1_arcache(o_m1_arcache),
      .o_m1_arprot(o_m1_arprot),
      .o_m1_arvalid(m1_arvalid_unit),
      .i_m1_arready(i_m1_arready),
      .i_m1_rid(i_m1_rid),
      .i_m1_rdata(i_m1_rdata),
      .i_m1_rresp(i_m1_rresp),
      .i_m1_rlast(i_m1_rlast),
      .i_m1_rvalid(i_m1_rvalid),
      .o_m1_rready(m1_rready_unit),
      .i_job(job),
      .i_job_start(job_start),
      .i_term(term),
      .i_fetch_valid(fetch_valid),
      .i_fetch(fetch),
      .o_fetch_ready(fetch_ready),
      .o_fetch_done_valid(fetch_done_valid),
      .o_fetch_done_kind(fetch_done_kind),
      .o_hbuf_wr_valid(hbuf_wr_valid),
      .o_hbuf_wr(hbuf_wr),
      .i_hbuf_wr_ready(hbuf_wr_ready),
      .i_wr_req_valid(wr_req_valid),
      .i_wr_req(wr_req),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_beat_valid(wr_beat_valid),
      .i_wr_beat(wr_beat),
      .o_wr_beat_ready(wr_beat_ready),
      .o_wr_ack(wr_ack),
      .o_err(dma_err),
      .o_read_starved(read_starved),
      .o_idle(dma_idle)
  );

  sq_hbuf u_hbuf (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_HBUF]),
      .i_dma_wr_valid(hbuf_wr_valid),
      .i_dma_wr(hbuf_wr),
      .o_dma_wr_ready(hbuf_wr_ready),
      .i_ch_rd_en(ch_rd_en),
      .i_ch_rd_slot(ch_rd_slot),
      .i_ch_rd_word(ch_rd_word),
      .o_ch_rd_data(ch_rd_data),
      .i_smp_rd_en(smp_rd_en),
      .i_smp_rd_addr(smp_rd_addr),
      .o_smp_rd_data(smp_rd_data),
      .i_flt_wr_en(flt_wr_en),
      .i_flt_wr_slot(flt_wr_slot),
      .i_flt_wr_word(flt_wr_word),
      .i_flt_wr_data(flt_wr_data),
      .i_flt_rd_en(flt_rd_en),
      .i_flt_rd_slot(flt_rd_slot),
      .i_flt_rd_word(flt_rd_word),
      .o_flt_rd_data(flt_rd_data)
  );

  sq_sched #(
      .D(D)
  ) u_sched (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_SCHED]),
      .i_job(job),
      .i_job_start(job_start),
      .i_job_active(job_active),
      .i_term(term),
      .o_flush_done(flush_done),
      .o_fetch_valid(fetch_valid),
      .o_fetch(fetch),
      .i_fetch_ready(fetch_ready),
      .i_fetch_done_valid(fetch_done_valid),
      .i_fetch_done_kind(fetch_done_kind),
      .o_cmd_valid(cmd_valid),
      .o_cmd(cmd),
      .o_cmd_dl(cmd_dl),
      .i_cmd_ready(cmd_ready),
      .i_pass_done(pass_done),
      .i_retry_valid(retry_valid),
      .i_retry(retry),
      .o_retry_ready(retry_ready),
      .i_mat_free_valid(mat_free_valid),
      .i_mat_free_slot(mat_free_slot),
      .i_coef_done_valid(coef_done_valid),
      .i_coef_done_group(coef_done_group),
      .i_out_free(out_free),
      .i_dma_idle(dma_idle),
      .i_array_idle(array_idle),
      .i_cvt_idle(cvt_idle),
      .i_gj_idle(gj_idle),
      .i_post_idle(post_idle),
      .o_array_phase(array_phase),
      .o_idle(sched_idle)
  );

  sq_array #(
      .D(D)
  ) u_array (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_ARRAY]),
      .i_job(job),
      .i_term(term),
      .i_cmd_valid(cmd_valid),
      .i_cmd(cmd),
      .i_dl_cmd(cmd_dl),
      .o_cmd_ready(cmd_ready),
      .o_pass_done(pass_done),
      .o_ch_rd_en(ch_rd_en),
      .o_ch_rd_slot(ch_rd_slot),
      .o_ch_rd_word(ch_rd_word),
      .i_ch_rd_data(ch_rd_data),
      .o_smp_rd_en(smp_rd_en),
      .o_smp_rd_addr(smp_rd_addr),
      .i_smp_rd_data(smp_rd_data),
      .o_flt_wr_en(flt_wr_en),
      .o_flt_wr_slot(flt_wr_slot),
      .o_flt_wr_word(flt_wr_word),
      .o_flt_wr_data(flt_wr_data),
      .o_flt_rd_en(flt_rd_en),
      .o_flt_rd_slot(flt_rd_slot),
      .o_flt_rd_word(flt_rd_word),
      .i_flt_rd_data(flt_rd_data),
      .i_coef_valid(coef_valid),
      .i_coef(coef),
      .o_coef_ready(coef_ready),
      .o_gram_valid(gram_valid),
      .o_gram(gram),
      .o_det_valid(det_valid),
      .o_det(det),
      .o_norm_valid(norm_valid),
      .o_norm(norm),
      .o_pre_valid(pre_valid),
      .o_pre(pre),
      .o_idle(array_idle)
  );

  logic dmax_valid;
  dl_dmax_t dmax;
  logic dl_shift_valid;
  dl_shift_t dl_shift;

  sq_cvt u_cvt (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_CVT]),
      .i_job(job),
      .i_job_start(job_start),
      .i_cfg(cfg),
      .i_term(term),
      .i_gram_valid(gram_valid),
      .i_gram(gram),
      .o_mat_valid(mat_valid),
      .o_mat(mat),
      .i_mat_ready(mat_ready),
      .o_elem_valid(elem_valid),
      .o_elem(elem),
      .i_elem_ready(elem_ready),
      .i_rd_valid(rd_cvt_valid),
      .i_rd(rd),
      .o_rd_ready(rd_cvt_ready),
      .i_fac_valid(fac_valid),
      .i_fac(fac),
      .o_fac_ready(fac_ready),
      .o_coef_valid(coef_valid),
      .o_coef(coef),
      .i_coef_ready(coef_ready),
      .o_coef_done_valid(coef_done_valid),
      .o_coef_done_group(coef_done_group),
      .o_fpu_req_valid(fpu_req_valid[0]),
      .o_fpu_req(fpu_req[0]),
      .i_fpu_req_ready(fpu_req_ready[0]),
      .i_fpu_rsp(fpu_rsp[0]),
      .o_dmax_valid(dmax_valid),
      .o_dmax(dmax),
      .o_shift_valid(dl_shift_valid),
      .o_shift(dl_shift),
      .o_idle(cvt_idle)
  );

  sq_gj #(
      .LANES(GJ_LANES)
  ) u_gj (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_GJ]),
      .i_term(term),
      .i_job(job),
      .i_job_start(job_start),
      .i_mat_valid(mat_valid),
      .i_mat(mat),
      .o_mat_ready(mat_ready),
      .i_elem_valid(elem_valid),
      .i_elem(elem),
      .o_elem_ready(elem_ready),
      .o_rd_post_valid(rd_post_valid),
      .o_rd_cvt_valid(rd_cvt_valid),
      .o_rd(rd),
      .i_rd_post_ready(rd_post_ready),
      .i_rd_cvt_ready(rd_cvt_ready),
      .o_retry_valid(retry_valid),
      .o_retry(retry),
      .i_retry_ready(retry_ready),
      .o_mat_free_valid(mat_free_valid),
      .o_mat_free_slot(mat_free_slot),
      .o_lanes_busy(gj_lanes_busy),
      .o_retry_event(gj_retry_event),
      .o_idle(gj_idle)
  );

  sq_fpu u_fpu (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_FPU]),
      .i_req_valid(fpu_req_valid),
      .i_req(fpu_req),
      .o_req_ready(fpu_req_ready),
      .o_rsp(fpu_rsp)
  );

  sq_post u_post (
      .i_clk(i_clk),
      .i_rst_n(rst_n[RST_POST]),
      .i_job(job),
      .i_job_start(job_start),
      .i_cfg(cfg),
      .i_term(term),
      .i_term_status(term_status),
      .i_flush_done(flush_done),
      .i_rd_valid(rd_post_valid),
      .i_rd(rd),
      .o_rd_ready(rd_post_ready),
      .o_fac_valid(fac_valid),
      .o_fac(fac),
      .i_fac_ready(fac_ready),
      .o_fpu_req_valid(fpu_req_valid[1]),
      .o_fpu_req(fpu_req[1]),
      .i_fpu_req_ready(fpu_req_ready[1]),
      .i_fpu_rsp(fpu_rsp[1]),
      .i_det_valid(det_valid),
      .i_det(det),
      .o_out_free(out_free),
      .i_dmax_valid(dmax_valid),
      .i_dmax(dmax),
      .i_shift_valid(dl_shift_valid),
      .i_shift(dl_shift),
      .i_norm_valid(norm_valid),
      .i_norm(norm),
      .i_pre_valid(pre_valid),
      .i_pre(pre),
      .o_wr_req_valid(wr_req_valid),
      .o_wr_req(wr_req),
      .i_wr_req_ready(wr_req_ready),
      .o_wr_beat_valid(wr_beat_valid),
      .o_wr_beat(wr_beat),
      .i_wr_beat_ready(wr_beat_ready),
      .i_wr_ack(wr_ack),
      .o_out_backpressure(out_backpressure),
      .o_job_end(job_end),
      .o_job_end_flags(job_end_flags),
      .o_idle(post_idle)
  );

`ifndef SYNTHESIS
  // pready, irq and five handshake signals of each manager
  localparam int unsigned CONTROL_W = 2 + 3 * 5;

  logic [CONTROL_W-1:0] control_out;

  assign control_out = {
    o_pready,
    o_dm_awvalid,
    o_dm_wvalid,
    o_dm_bready,
    o_dm_arvalid,
    o_dm_rready,
    o_m0_awvalid,
    o_m0_wvalid,
    o_m0_bready,
    o_m0_arvalid,
    o_m0_rready,
    o_m1_awvalid,
    o_m1_wvalid,
    o_m1_bready,
    o_m1_arvalid,
    o_m1_rready,
    o_irq
  };

  // closed from the first edge of a reset by the port stage, and a cycle later by the copies
  control_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> control_out == '0 ##1 control_out == '0)
  else $error("sq_top: control output high during reset");

  control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(control_out))
  else $error("sq_top: control output unknown out of reset");
`endif

endmodule
