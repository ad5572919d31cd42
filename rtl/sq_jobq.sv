module sq_jobq
  import sq_pkg::*;
#(
    parameter int unsigned D = 16,
    parameter int unsigned GJ_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // descriptor manager
    output logic [DESC_ID_W-1:0] o_dm_awid,
    output logic [ADDR_W-1:0] o_dm_awaddr,
    output logic [7:0] o_dm_awlen,
    output logic [2:0] o_dm_awsize,
    output logic [1:0] o_dm_awburst,
    output logic [3:0] o_dm_awcache,
    output logic [2:0] o_dm_awprot,
    output logic o_dm_awvalid,
    input logic i_dm_awready,
    output logic [DESC_DATA_W-1:0] o_dm_wdata,
    output logic [DESC_DATA_W/8-1:0] o_dm_wstrb,
    output logic o_dm_wlast,
    output logic o_dm_wvalid,
    input logic i_dm_wready,
    input logic [DESC_ID_W-1:0] i_dm_bid,
    input logic [1:0] i_dm_bresp,
    input logic i_dm_bvalid,
    output logic o_dm_bready,
    output logic [DESC_ID_W-1:0] o_dm_arid,
    output logic [ADDR_W-1:0] o_dm_araddr,
    output logic [7:0] o_dm_arlen,
    output logic [2:0] o_dm_arsize,
    output logic [1:0] o_dm_arburst,
    output logic [3:0] o_dm_arcache,
    output logic [2:0] o_dm_arprot,
    output logic o_dm_arvalid,
    input logic i_dm_arready,
    input logic [DESC_ID_W-1:0] i_dm_rid,
    input logic [DESC_DATA_W-1:0] i_dm_rdata,
    input logic [1:0] i_dm_rresp,
    input logic i_dm_rlast,
    input logic i_dm_rvalid,
    output logic o_dm_rready,

    // registers
    input cfg_t i_cfg,
    input logic i_abort,
    output jobq_stat_t o_stat,
    output job_report_t o_report,

    // job
    output job_t o_job,
    output logic o_job_start,
    output logic o_job_active,
    output logic o_term,
    output status_e o_term_status,
    input dma_err_t i_dma_err,
    input logic i_job_end,
    input logic [RF_W-1:0] i_job_end_flags,
    input logic i_sched_idle
);

  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned STATUS_CODE_LSB = 0;
  localparam int unsigned STATUS_CAUSE_LSB = 8;
  localparam int unsigned STATUS_GROUPS_LSB = 16;

  typedef enum logic [1:0] {
    F_IDLE,
    F_ISSUE,
    F_READ,
    F_READY
  } fetch_state_e;

  typedef enum logic [1:0] {
    R_IDLE,
    R_RUN,
    R_STATUS
  } run_state_e;

  // ring pointers
  logic [RING_INDEX_W-1:0] ring_mask;
  logic [RING_INDEX_W-1:0] tail_r;
  logic [RING_INDEX_W-1:0] fetch_index;
  logic [RING_INDEX_W-1:0] fetch_index_r;
  logic [ADDR_W-1:0] fetch_addr;
  logic [ADDR_W-1:0] fetch_addr_r;
  logic ring_empty;
  logic enable_q_r;
  logic enable_rise;
  logic halted_r;
  logic discard;

  // fetch
  fetch_state_e fetch_state_r;
  fetch_state_e fetch_state_nxt;
  logic drop_read_r;
  logic pend_error_r;
  logic [1:0] pend_resp_r;
  logic rd_start;
  logic rd_busy;
  logic rd_done;
  logic [1:0] rd_resp;
  logic [8*DESC_BYTES-1:0] rd_data;
  logic check_start;
  logic check_valid;
  job_t check_job;
  logic [INV_W-1:0] check_cause;
  logic cost_valid;
  logic cost_refuse;
  logic cost_flush;
  logic [23:0] cost_array_cycles;
  logic [23:0] cost_inv_cycles;

  // run
  run_state_e run_state_r;
  logic consume;
  logic accept;
  logic invalid;
  logic accepted_r;
  job_t job_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic job_start_r;
  logic [31:0] cycles_r;
  logic term_r;
  status_e term_status_r;
  logic bus_error_now;
  logic record_error_now;
  logic record_error_r;
  logic err_seen_r;
  err_chan_e err_chan_r;
  logic [1:0] err_resp_r;
  logic [ADDR_W-1:0] err_addr_r;
  status_e end_status;
  logic [31:0] status_word_r;
  logic [31:0] invalid_word;
  logic [31:0] refused_word;
  logic [31:0] end_word;
  logic wr_start_r;
  logic wr_busy;
  logic wr_done;
  logic [1:0] wr_resp;
  logic [ADDR_W-1:0] wr_burst_addr;
  job_report_t report_r;

  // costs are kept for waveforms only, numeric settings belong to other units
  logic unused;
  assign unused = ^{cost_array_cycles, cost_inv_cycles, i_cfg.pivot_thresh, i_cfg.retry_load,
      i_cfg.mmse_floor, i_cfg.ref_floor};

  sq_jobq_axi u_axi (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_dm_awid(o_dm_awid),
      .o_dm_awaddr(o_dm_awaddr),
      .o_dm_awlen(o_dm_awlen),
      .o_dm_awsize(o_dm_awsize),
      .o_dm_awburst(o_dm_awburst),
      .o_dm_awcache(o_dm_awcache),
      .o_dm_awprot(o_dm_awprot),
      .o_dm_awvalid(o_dm_awvalid),
      .i_dm_awready(i_dm_awready),
      .o_dm_wdata(o_dm_wdata),
      .o_dm_wstrb(o_dm_wstrb),
      .o_dm_wlast(o_dm_wlast),
      .o_dm_wvalid(o_dm_wvalid),
      .i_dm_wready(i_dm_wready),
      .i_dm_bid(i_dm_bid),
      .i_dm_bresp(i_dm_bresp),
      .i_dm_bvalid(i_dm_bvalid),
      .o_dm_bready(o_dm_bready),
      .o_dm_arid(o_dm_arid),
      .o_dm_araddr(o_dm_araddr),
      .o_dm_arlen(o_dm_arlen),
      .o_dm_arsize(o_dm_arsize),
      .o_dm_arburst(o_dm_arburst),
      .o_dm_arcache(o_dm_arcache),
      .o_dm_arprot(o_dm_arprot),
      .o_dm_arvalid(o_dm_arvalid),
      .i_dm_arready(i_dm_arready),
      .i_dm_rid(i_dm_rid),
      .i_dm_rdata(i_dm_rdata),
      .i_dm_rresp(i_dm_rresp),
      .i_dm_rlast(i_dm_rlast),
      .i_dm_rvalid(i_dm_rvalid),
      .o_dm_rready(o_dm_rready),
      .i_rd_start(rd_start),
      .i_rd_addr(fetch_addr),
      .o_rd_busy(rd_busy),
      .o_rd_done(rd_done),
      .o_rd_resp(rd_resp),
      .o_rd_data(rd_data),
      .i_wr_start(wr_start_r),
      .i_wr_addr(job_r.desc_addr),
      .i_wr_status(status_word_r),
      .o_wr_busy(wr_busy),
      .o_wr_done(wr_done),
      .o_wr_resp(wr_resp),
      .o_wr_burst_addr(wr_burst_addr)
  );

  sq_jobq_check u_check (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(check_start),
      .i_desc(rd_data),
      .i_desc_addr(fetch_addr_r),
      .i_retry_max(i_cfg.retry_max),
      .o_valid(check_valid),
      .o_job(check_job),
      .o_cause(check_cause)
  );

  sq_jobq_cost #(
      .D(D),
      .GJ_LANES(GJ_LANES)
  ) u_cost (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(check_valid),
      .i_job(check_job),
      .i_slot_len(i_cfg.slot_len),
      .i_flush(cost_flush),
      .i_commit(consume && accept),
      .o_valid(cost_valid),
      .o_refuse(cost_refuse),
      .o_array_cycles(cost_array_cycles),
      .o_inv_cycles(cost_inv_cycles)
  );

  // ring state
  assign ring_mask = RING_INDEX_W'((32'd1 << i_cfg.ring_size_log2) - 1);
  assign fetch_index = (tail_r + RING_INDEX_W'(run_state_r != R_IDLE)) & ring_mask;
  assign ring_empty = fetch_index == (i_cfg.ring_head & ring_mask);
  assign enable_rise = i_cfg.enable && !enable_q_r;

  // a fetched descriptor never outlives a disable, an abort or a halt
  assign discard = !i_cfg.enable || i_abort || halted_r;

  // descriptor fetch
  assign fetch_addr = i_cfg.ring_base + (ADDR_W'(fetch_index_r) << DESC_SHIFT);
  assign rd_start = fetch_state_r == F_ISSUE && !discard;
  assign check_start = rd_done && fetch_state_r == F_READ && !drop_read_r && !discard
      && !rd_resp[1];

  always_comb begin
    fetch_state_nxt = fetch_state_r;
    unique case (fetch_state_r)
      F_IDLE: begin
        if (!discard && !ring_empty) begin
          fetch_state_nxt = F_ISSUE;
        end
      end
      F_ISSUE: fetch_state_nxt = discard ? F_IDLE : F_READ;
      F_READ: begin
        if (rd_done) begin
          fetch_state_nxt = (drop_read_r || discard) ? F_IDLE : F_READY;
        end
      end
      F_READY: begin
        if (discard || consume) begin
          fetch_state_nxt = F_IDLE;
        end
      end
      default: fetch_state_nxt = F_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_state_r <= F_IDLE;
      drop_read_r   <= 1'b0;
      pend_error_r  <= 1'b0;
      pend_resp_r   <= AXI_RESP_OKAY;
      fetch_index_r <= '0;
      fetch_addr_r  <= '0;
    end else begin
      fetch_state_r <= fetch_state_nxt;
      if (fetch_state_r == F_IDLE) begin
        fetch_index_r <= fetch_index;
      end
      if (rd_start) begin
        fetch_addr_r <= fetch_addr;
        drop_read_r  <= 1'b0;
      end else if (fetch_state_r == F_READ && discard) begin
        drop_read_r <= 1'b1;
      end
      if (fetch_state_r == F_READ && rd_done) begin
        pend_error_r <= rd_resp[1];
        pend_resp_r  <= rd_resp;
      end
    end
  end

  // pending descriptor outcome, ready once its cost is known
  assign invalid = check_cause != '0;
  assign accept = !pend_error_r && !invalid && !cost_refuse;
  // The job ends on its last record while a precoding pass at D = 4 can still run its empty
  // folds, so the next descriptor waits for the scheduler and the array to be idle.
  assign consume = run_state_r == R_IDLE && fetch_state_r == F_READY && !discard
      && (pend_error_r || cost_valid) && i_sched_idle;
  assign cost_flush = discard || (consume && !accept);

  // status words
  assign invalid_word = 32'(check_cause) << STATUS_CAUSE_LSB | 32'(ST_INVALID);
  assign refused_word = 32'(ST_REFUSED);

  // terminating events
  assign bus_error_now = i_dma_err.valid && i_dma_err.chan != CH_REC_WRITE;
  assign record_error_now = i_dma_err.valid && i_dma_err.chan == CH_REC_WRITE;

  always_comb begin
    if (term_r) begin
      end_status = term_status_r;
    end else if (bus_error_now) begin
      end_status = ST_BUS_ERROR;
    end else if (i_abort) begin
      end_status = ST_ABORTED;
    end else if (record_error_r || record_error_now) begin
      end_status = ST_BUS_ERROR;
    end else begin
      end_status = ST_DONE;
    end
  end

  // the error of the last record reaches the job queue no later than the end of the job
  assign end_word = 32'(job_r.groups) << STATUS_GROUPS_LSB
      | 32'(i_job_end_flags) << STATUS_CAUSE_LSB | 32'(end_status) << STATUS_CODE_LSB;

  // job sequencing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_state_r <= R_IDLE;
      accepted_r <= 1'b0;
      epoch_r <= '0;
      job_start_r <= 1'b0;
      wr_start_r <= 1'b0;
      tail_r <= '0;
      enable_q_r <= 1'b0;
      halted_r <= 1'b0;
      term_r <= 1'b0;
      term_status_r <= ST_PENDING;
      record_error_r <= 1'b0;
      err_seen_r <= 1'b0;
      err_chan_r <= CH_NONE;
      err_resp_r <= AXI_RESP_OKAY;
      err_addr_r <= '0;
      status_word_r <= '0;
      cycles_r <= '0;
      report_r <= '0;
    end else begin
      job_start_r <= 1'b0;
      wr_start_r <= 1'b0;
      report_r <= '0;
      enable_q_r <= i_cfg.enable;
      cycles_r <= cycles_r + 32'd1;
      // a halt reported in the cycle ENABLE rises wins, as the CSR clears ENABLE on that report
      if (enable_rise && !(report_r.valid && report_r.halt)) begin
        halted_r <= 1'b0;
      end

      unique case (run_state_r)
        R_IDLE: begin
          if (consume) begin
            if (pend_error_r) begin
              halted_r <= 1'b1;
              report_r.valid <= 1'b1;
              report_r.halt <= 1'b1;
              report_r.err_code <= 32'({pend_resp_r, CH_DESC_READ});
              report_r.err_addr <= fetch_addr_r;
            end else if (accept) begin
              run_state_r <= R_RUN;
              accepted_r <= 1'b1;
              epoch_r <= epoch_r + EPOCH_W'(1);
              job_start_r <= 1'b1;
              cycles_r <= '0;
              term_r <= 1'b0;
              record_error_r <= 1'b0;
              err_seen_r <= 1'b0;
              err_chan_r <= CH_NONE;
              err_resp_r <= AXI_RESP_OKAY;
              err_addr_r <= '0;
            end else begin
              run_state_r <= R_STATUS;
              accepted_r <= 1'b0;
              wr_start_r <= 1'b1;
              status_word_r <= invalid ? invalid_word : refused_word;
              err_seen_r <= 1'b0;
            end
          end
        end

        R_RUN: begin
          if (i_dma_err.valid && !err_seen_r) begin
            err_seen_r <= 1'b1;
            err_chan_r <= i_dma_err.chan;
            err_resp_r <= i_dma_err.resp;
            err_addr_r <= i_dma_err.addr;
          end
          if (record_error_now) begin
            record_error_r <= 1'b1;
          end
          if (i_job_end) begin
            run_state_r <= R_STATUS;
            term_r <= 1'b0;
            wr_start_r <= 1'b1;
            status_word_r <= end_word;
          end else if (!term_r && (bus_error_now || i_abort)) begin
            term_r <= 1'b1;
            term_status_r <= bus_error_now ? ST_BUS_ERROR : ST_ABORTED;
          end
        end

        R_STATUS: begin
          if (wr_done) begin
            run_state_r <= R_IDLE;
            accepted_r <= 1'b0;
            report_r.valid <= 1'b1;
            if (wr_resp[1]) begin
              halted_r <= 1'b1;
              report_r.halt <= 1'b1;
              report_r.err_code <= 32'({wr_resp, CH_DESC_WRITE});
              report_r.err_addr <= wr_burst_addr;
            end else begin
              tail_r <= (tail_r + RING_INDEX_W'(1)) & ring_mask;
              report_r.done <= status_word_r[STATUS_CODE_LSB+:8] == ST_DONE;
              report_r.fail <= status_word_r[STATUS_CODE_LSB+:8] != ST_DONE;
              report_r.tag <= job_r.tag;
              report_r.status_word <= status_word_r;
              report_r.job_cycles <= accepted_r ? cycles_r + 32'd1 : '0;
              if (err_seen_r) begin
                report_r.err_code <= 32'({err_resp_r, err_chan_r});
                report_r.err_addr <= err_addr_r;
              end
            end
          end
        end

        default: run_state_r <= R_IDLE;
      endcase
    end
  end

  // job record, held for the whole job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r.epoch <= '0;
      job_r.dir <= DIR_UL;
      job_r.mode <= MODE_MMSE;
      job_r.antennas <= '0;
      job_r.planes <= '0;
      job_r.layers <= '0;
      job_r.layers_pad <= '0;
      job_r.prb_first <= '0;
      job_r.prb_last <= '0;
      job_r.group_prb <= '0;
      job_r.groups <= '0;
      job_r.symbols <= '0;
      job_r.slot <= '0;
      job_r.retry_max <= '0;
    end else if (consume && !pend_error_r) begin
      job_r <= check_job;
      job_r.epoch <= epoch_r + EPOCH_W'(accept);
    end
  end

  // outputs
  assign o_job = job_r;
  assign o_job_start = job_start_r;
  assign o_job_active = accepted_r;
  assign o_term = term_r;
  assign o_term_status = term_status_r;
  assign o_report = report_r;

  always_comb begin
    o_stat = '0;
    o_stat.ring_tail = tail_r;
    o_stat.busy = run_state_r != R_IDLE;
    o_stat.halted = halted_r;
    o_stat.idle = run_state_r == R_IDLE && fetch_state_r == F_IDLE && !rd_busy && !wr_busy;
  end

`ifndef SYNTHESIS
  // one job at a time
  start_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_start |-> !$past(o_job_active))
  else $error("sq_jobq: job started while another was active");

  start_is_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_start |=> !o_job_start)
  else $error("sq_jobq: job start longer than one cycle");

  job_stable_while_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_active && !o_job_start |-> $stable(
      o_job
  ))
  else $error("sq_jobq: job changed while active");

  term_only_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_term |-> o_job_active)
  else $error("sq_jobq: termination outside a job");

  term_status_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_term |-> o_term_status inside {ST_ABORTED, ST_BUS_ERROR})
  else $error("sq_jobq: termination with an unexpected status");

  term_held_until_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_term && !i_job_end |=> o_term && $stable(
      o_term_status
  ))
  else $error("sq_jobq: termination dropped before the end of the job");

  // events from the other units
  job_end_only_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_end |-> run_state_r == R_RUN && !o_job_start)
  else $error("sq_jobq: job end without a running job");

  // sq_dma reports a record error two cycles after its response and sq_post ends the job three
  // cycles after it, so no error of a job can arrive once the job has ended
  dma_error_only_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dma_err.valid |-> run_state_r == R_RUN)
  else $error("sq_jobq: bus error reported outside a running job");

  // ring order
  tail_moves_on_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && tail_r != $past(
      tail_r
  ) |-> report_r.valid && !report_r.halt)
  else $error("sq_jobq: ring tail moved without a completion");

  no_fetch_while_halted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halted_r |-> !rd_start && !consume)
  else $error("sq_jobq: descriptor fetched or run while halted");

  report_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_report.valid |-> $onehot(
      {o_report.done, o_report.fail, o_report.halt}
  ))
  else $error("sq_jobq: report with no or several outcomes");

  pending_entry_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch_state_r inside {F_READ, F_READY} && !drop_read_r && !halted_r
      |-> fetch_index_r == fetch_index)
  else $error("sq_jobq: fetched entry is not the next one in ring order");

  status_write_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_start_r |-> run_state_r == R_STATUS && !wr_busy)
  else $error("sq_jobq: status write outside the status state");
`endif

endmodule
