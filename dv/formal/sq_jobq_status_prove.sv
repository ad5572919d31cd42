module sq_jobq_status_prove
  import sq_pkg::*;
#(
    // consecutive cycles a status write address or data beat may wait for ready
    parameter int unsigned STALL_MAX = 2,
    // consecutive cycles the status write may wait for its response
    parameter int unsigned ACK_WAIT_MAX = 3,
    // cycles from the job end to the report
    parameter int unsigned END_TO_STATUS = 9
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_dm_awready,
    input logic i_dm_wready,
    input logic [DESC_ID_W-1:0] i_dm_bid,
    input logic [1:0] i_dm_bresp,
    input logic i_dm_bvalid,
    input logic i_dm_arready,
    input logic [DESC_ID_W-1:0] i_dm_rid,
    input logic [DESC_DATA_W-1:0] i_dm_rdata,
    input logic [1:0] i_dm_rresp,
    input logic i_dm_rlast,
    input logic i_dm_rvalid,
    input cfg_t i_cfg,
    input logic i_abort,
    input dma_err_t i_dma_err,
    input logic i_job_end,
    input logic [RF_W-1:0] i_job_end_flags,
    input logic i_sched_idle
);

  logic [DESC_ID_W-1:0] dm_awid;
  logic [ADDR_W-1:0] dm_awaddr;
  logic [7:0] dm_awlen;
  logic [2:0] dm_awsize;
  logic [1:0] dm_awburst;
  logic [3:0] dm_awcache;
  logic [2:0] dm_awprot;
  logic dm_awvalid;
  logic [DESC_DATA_W-1:0] dm_wdata;
  logic [DESC_DATA_W/8-1:0] dm_wstrb;
  logic dm_wlast;
  logic dm_wvalid;
  logic dm_bready;
  logic [DESC_ID_W-1:0] dm_arid;
  logic [ADDR_W-1:0] dm_araddr;
  logic [7:0] dm_arlen;
  logic [2:0] dm_arsize;
  logic [1:0] dm_arburst;
  logic [3:0] dm_arcache;
  logic [2:0] dm_arprot;
  logic dm_arvalid;
  logic dm_rready;
  jobq_stat_t stat;
  job_report_t report;
  job_t job;
  logic job_start;
  logic job_active;
  logic term;
  status_e term_status;

  sq_jobq #(
      .D(4)
  ) u_jobq (
      .o_dm_awid(dm_awid),
      .o_dm_awaddr(dm_awaddr),
      .o_dm_awlen(dm_awlen),
      .o_dm_awsize(dm_awsize),
      .o_dm_awburst(dm_awburst),
      .o_dm_awcache(dm_awcache),
      .o_dm_awprot(dm_awprot),
      .o_dm_awvalid(dm_awvalid),
      .o_dm_wdata(dm_wdata),
      .o_dm_wstrb(dm_wstrb),
      .o_dm_wlast(dm_wlast),
      .o_dm_wvalid(dm_wvalid),
      .o_dm_bready(dm_bready),
      .o_dm_arid(dm_arid),
      .o_dm_araddr(dm_araddr),
      .o_dm_arlen(dm_arlen),
      .o_dm_arsize(dm_arsize),
      .o_dm_arburst(dm_arburst),
      .o_dm_arcache(dm_arcache),
      .o_dm_arprot(dm_arprot),
      .o_dm_arvalid(dm_arvalid),
      .o_dm_rready(dm_rready),
      .o_stat(stat),
      .o_report(report),
      .o_job(job),
      .o_job_start(job_start),
      .o_job_active(job_active),
      .o_term(term),
      .o_term_status(term_status),
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_dm_awready(i_dm_awready),
      .i_dm_wready(i_dm_wready),
      .i_dm_bid(i_dm_bid),
      .i_dm_bresp(i_dm_bresp),
      .i_dm_bvalid(i_dm_bvalid),
      .i_dm_arready(i_dm_arready),
      .i_dm_rid(i_dm_rid),
      .i_dm_rdata(i_dm_rdata),
      .i_dm_rresp(i_dm_rresp),
      .i_dm_rlast(i_dm_rlast),
      .i_dm_rvalid(i_dm_rvalid),
      .i_cfg(i_cfg),
      .i_abort(i_abort),
      .i_dma_err(i_dma_err),
      .i_job_end(i_job_end),
      .i_job_end_flags(i_job_end_flags),
      .i_sched_idle(i_sched_idle)
  );

  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // bounded descriptor write channel, whose response comes only for the outstanding write
  logic [1:0] aw_stall_r;
  logic [1:0] w_stall_r;
  logic [2:0] b_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_stall_r <= '0;
      w_stall_r  <= '0;
      b_wait_r   <= '0;
    end else begin
      aw_stall_r <= (dm_awvalid && !i_dm_awready) ? aw_stall_r + 1'b1 : '0;
      w_stall_r  <= (dm_wvalid && !i_dm_wready) ? w_stall_r + 1'b1 : '0;
      b_wait_r   <= (dm_bready && !i_dm_bvalid) ? b_wait_r + 1'b1 : '0;
    end
  end

  address_stall_bounded :
  assume property (@(posedge i_clk) !(dm_awvalid && !i_dm_awready) || 32'(aw_stall_r) < STALL_MAX);
  data_stall_bounded :
  assume property (@(posedge i_clk) !(dm_wvalid && !i_dm_wready) || 32'(w_stall_r) < STALL_MAX);
  response_bounded :
  assume property (@(posedge i_clk) !(dm_bready && !i_dm_bvalid) || 32'(b_wait_r) < ACK_WAIT_MAX);
  response_for_write :
  assume property (@(posedge i_clk) !(i_rst_n && i_dm_bvalid) || (dm_bready && i_dm_bid == '0));

  // cycles from the job end to the report
  logic timing_r;
  logic [7:0] clock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || report.valid) begin
      timing_r <= 1'b0;
    end else if (i_job_end && u_jobq.run_state_r == 2'd1) begin
      timing_r <= 1'b1;
    end
    if (i_job_end && u_jobq.run_state_r == 2'd1) begin
      clock_r <= '0;
    end else if (timing_r) begin
      clock_r <= clock_r + 1'b1;
    end
  end

  // cycles that wait for the descriptor write channel, each counted once
  logic waiting;
  logic [7:0] waited_r;

  assign waiting = (dm_awvalid && !i_dm_awready) || (dm_wvalid && !i_dm_wready) ||
      (dm_bready && !i_dm_bvalid);

  always_ff @(posedge i_clk) begin
    if (i_job_end && u_jobq.run_state_r == 2'd1) begin
      waited_r <= '0;
    end else if (timing_r && waiting) begin
      waited_r <= waited_r + 1'b1;
    end
  end

  formal_end_to_status :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) || 32'(clock_r) <= END_TO_STATUS);

  formal_end_steps_or_waits :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) || clock_r <= 8'd4 + waited_r);

  // strengthening: the steps of the status write against the clock
  localparam logic [1:0] R_STATUS = 2'd2;

  logic [1:0] run_state;
  logic write_start;
  logic write_busy;
  logic address_open;
  logic data_open;
  logic write_done;

  assign run_state = u_jobq.run_state_r;
  assign write_start = u_jobq.wr_start_r;
  assign write_busy = u_jobq.u_axi.wr_busy_r;
  assign address_open = u_jobq.u_axi.awvalid_r;
  assign data_open = u_jobq.u_axi.wvalid_r;
  assign write_done = u_jobq.u_axi.wr_done_r;

  formal_status_write_idle :
  assert property (@(posedge i_clk) !i_rst_n || run_state == R_STATUS ||
                   (!write_start && !write_busy && !address_open && !data_open && !write_done));
  formal_status_write_steps :
  assert property (@(posedge i_clk) !i_rst_n || ((!address_open && !data_open || write_busy) &&
                   (!write_start || !write_busy && !write_done) &&
                   (run_state != R_STATUS || write_start || write_busy || write_done)));
  formal_end_clock :
  assert property (@(posedge i_clk) !(i_rst_n && timing_r) ||
                   ((run_state == R_STATUS || report.valid) &&
                    (!write_start || clock_r == 8'd0) &&
                    (!address_open || 32'(clock_r) == 1 + 32'(aw_stall_r)) &&
                    (!data_open || 32'(clock_r) == 1 + 32'(w_stall_r)) &&
                    (!(write_busy && !address_open && !data_open) ||
                     32'(clock_r) <= 2 + STALL_MAX + 32'(b_wait_r)) &&
                    (!write_done || 32'(clock_r) <= 3 + STALL_MAX + ACK_WAIT_MAX) &&
                    (!report.valid || 32'(clock_r) <= END_TO_STATUS) &&
                    (!write_start || waited_r == '0) &&
                    (!address_open || waited_r == 8'(aw_stall_r)) &&
                    (!data_open || waited_r == 8'(w_stall_r)) &&
                    (!(address_open || data_open) || clock_r == 8'd1 + waited_r) &&
                    (!(write_busy && !address_open && !data_open) || clock_r == 8'd2 + waited_r) &&
                    (!write_done || clock_r == 8'd3 + waited_r) &&
                    (!report.valid || clock_r == 8'd4 + waited_r)));

endmodule
