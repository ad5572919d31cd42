module sq_jobq_tb;
  import sq_pkg::*;

  import "DPI-C" function void jobq_ring_init(input longint unsigned base);
  import "DPI-C" function int unsigned jobq_mem_read32(input longint unsigned addr);
  import "DPI-C" function void jobq_mem_write32(
    input longint unsigned addr,
    input int unsigned value,
    input int unsigned strobe
  );
  import "DPI-C" function void jobq_model_reset();
  import "DPI-C" function int unsigned jobq_model_consume(
    input longint unsigned desc_addr,
    input int unsigned slot_len,
    input int unsigned retry_max
  );
  import "DPI-C" function void jobq_model_cost(
    input int unsigned dir,
    input int unsigned antennas,
    input int unsigned layers,
    input int unsigned first,
    input int unsigned last,
    input int unsigned group_size,
    input int unsigned symbols,
    output longint unsigned array_cycles,
    output longint unsigned inv_cycles
  );

  localparam longint unsigned RING_BASE = 64'h0000_0012_3456_7000;
  localparam int unsigned RING_LOG2 = 3;
  localparam int unsigned RING_ENTRIES = 1 << RING_LOG2;
  localparam int unsigned TIMEOUT = 200000;

  typedef struct {
    int unsigned dir;
    int unsigned mode;
    int unsigned antennas;
    int unsigned layers;
    int unsigned group_size;
    int unsigned symbols;
    int unsigned slot;
    int unsigned first;
    int unsigned last;
    int unsigned noise;
    int unsigned tag;
    int unsigned ctrl_extra;
    int unsigned range_extra;
    longint unsigned h;
  } desc_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  // descriptor manager
  logic [DESC_ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [DESC_DATA_W-1:0] wdata;
  logic [DESC_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [DESC_ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [DESC_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // block side
  cfg_t cfg;
  logic abort;
  jobq_stat_t stat;
  job_report_t report;
  job_t job;
  logic job_start;
  logic job_active;
  logic term;
  status_e term_status;
  dma_err_t dma_err;
  logic job_end;
  logic [RF_W-1:0] job_end_flags;
  logic irq;
  logic dma_idle;
  logic sched_idle;
  // the array can run on for a few cycles after the last record
  int unsigned mock_tail;
  logic pipe_idle;
  phase_e array_phase;
  logic [2:0] lanes_busy;
  logic retry_event;
  logic read_starved;
  logic out_backpressure;

  sq_csr u_csr (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(3'b000),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_cfg(cfg),
      .o_abort(abort),
      .i_jobq_stat(stat),
      .i_report(report),
      .i_dma_idle(dma_idle),
      .i_sched_idle(sched_idle),
      .i_array_phase(array_phase),
      .i_gj_lanes_busy(lanes_busy),
      .i_retry_event(retry_event),
      .i_read_starved(read_starved),
      .i_out_backpressure(out_backpressure),
      .o_irq(irq)
  );

  sq_jobq u_jobq (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_dm_awid(awid),
      .o_dm_awaddr(awaddr),
      .o_dm_awlen(awlen),
      .o_dm_awsize(awsize),
      .o_dm_awburst(awburst),
      .o_dm_awcache(awcache),
      .o_dm_awprot(awprot),
      .o_dm_awvalid(awvalid),
      .i_dm_awready(awready),
      .o_dm_wdata(wdata),
      .o_dm_wstrb(wstrb),
      .o_dm_wlast(wlast),
      .o_dm_wvalid(wvalid),
      .i_dm_wready(wready),
      .i_dm_bid(1'b0),
      .i_dm_bresp(bresp),
      .i_dm_bvalid(bvalid),
      .o_dm_bready(bready),
      .o_dm_arid(arid),
      .o_dm_araddr(araddr),
      .o_dm_arlen(arlen),
      .o_dm_arsize(arsize),
      .o_dm_arburst(arburst),
      .o_dm_arcache(arcache),
      .o_dm_arprot(arprot),
      .o_dm_arvalid(arvalid),
      .i_dm_arready(arready),
      .i_dm_rid(1'b0),
      .i_dm_rdata(rdata),
      .i_dm_rresp(rresp),
      .i_dm_rlast(rlast),
      .i_dm_rvalid(rvalid),
      .o_dm_rready(rready),
      .i_cfg(cfg),
      .i_abort(abort),
      .o_stat(stat),
      .o_report(report),
      .o_job(job),
      .o_job_start(job_start),
      .o_job_active(job_active),
      .o_term(term),
      .o_term_status(term_status),
      .i_dma_err(dma_err),
      .i_job_end(job_end),
      .i_job_end_flags(job_end_flags),
      .i_sched_idle(pipe_idle)
  );

  // results
  int unsigned checks_failed = 0;
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned test_failures_at_start;
  string test_name;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      checks_failed++;
      $display("FAIL [%s] cycle %0d: %s", test_name, cycle, message);
    end
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    test_failures_at_start = checks_failed;
    $display("start %s at cycle %0d", name, cycle);
  endtask

  task automatic end_test();
    if (checks_failed == test_failures_at_start) begin
      tests_passed++;
      $display("pass %s", test_name);
    end else begin
      tests_failed++;
      $display("fail %s", test_name);
    end
  endtask

  // bus timing knobs
  int unsigned ready_percent = 70;
  int unsigned read_latency_max = 20;
  int unsigned write_latency_max = 20;

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // error injection by address
  logic [1:0] read_error [longint unsigned];
  logic [1:0] write_error[longint unsigned];

  // descriptor reads
  typedef struct {
    longint unsigned addr;
    longint unsigned due;
  } read_t;

  read_t read_queue[$];
  int unsigned read_beat;
  longint unsigned reads_of_entry[RING_ENTRIES];

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      read_queue.delete();
      read_beat = 0;
    end else begin
      if (arvalid && arready) begin
        read_t request;
        request.addr = araddr;
        request.due  = cycle + 1 + longint'($urandom % (read_latency_max + 1));
        read_queue.push_back(request);
        check(araddr >= RING_BASE && araddr < RING_BASE + 64 * RING_ENTRIES && araddr[5:0] == 6'd0,
              $sformatf("descriptor read outside the ring: %h", araddr));
        check(
            arlen == 8'd1 && arsize == 3'd5 && arburst == AXI_BURST_INCR
              && arcache == 4'b0011 && arprot == 3'b000 && arid == '0,
            "descriptor read attributes");
        reads_of_entry[(araddr-RING_BASE)/64]++;
      end
      arready <= chance(ready_percent);

      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (read_beat == 1) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end else begin
          read_beat = 1;
        end
      end
      if ((!rvalid || rready) && read_queue.size() > 0 && read_queue[0].due <= cycle && chance(
              ready_percent
          )) begin
        longint unsigned beat_addr;
        beat_addr = read_queue[0].addr + 32 * read_beat;
        for (int w = 0; w < 8; w++) begin
          rdata[32*w+:32] <= jobq_mem_read32(beat_addr + 4 * w);
        end
        rresp <= read_error.exists(
            read_queue[0].addr
        ) ? read_error[read_queue[0].addr] : AXI_RESP_OKAY;
        rlast <= read_beat == 1;
        rvalid <= 1'b1;
      end
    end
  end

  // status writes
  typedef struct {
    longint unsigned addr;
    logic [31:0] word;
    longint unsigned due;
    logic [1:0] resp;
  } write_t;

  longint unsigned aw_queue[$];
  logic [31:0] w_queue[$];
  write_t b_queue[$];
  int unsigned status_writes = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
    end else begin
      if (awvalid && awready) begin
        aw_queue.push_back(awaddr);
        check(
            awlen == 8'd0 && awsize == 3'd5 && awburst == AXI_BURST_INCR
              && awcache == 4'b0011 && awprot == 3'b000 && awid == '0,
            "status write attributes");
      end
      if (wvalid && wready) begin
        w_queue.push_back(wdata[255:224]);
        check(wstrb == {4'hf, 28'h0} && wlast, "status write strobe or last");
      end
      awready <= chance(ready_percent);
      wready  <= chance(ready_percent);

      if (aw_queue.size() > 0 && w_queue.size() > 0) begin
        write_t write;
        write.addr = aw_queue.pop_front();
        write.word = w_queue.pop_front();
        write.due  = cycle + 1 + longint'($urandom % (write_latency_max + 1));
        write.resp = write_error.exists(write.addr) ? write_error[write.addr] : AXI_RESP_OKAY;
        if (write.resp == AXI_RESP_OKAY) begin
          jobq_mem_write32(write.addr + 28, write.word, 32'hf);
        end
        status_writes++;
        score_status_write(write.addr, write.word);
        b_queue.push_back(write);
      end

      if (bvalid && bready) begin
        bvalid <= 1'b0;
        void'(b_queue.pop_front());
      end else if (!bvalid && b_queue.size() > 0 && b_queue[0].due <= cycle && chance(
              ready_percent
          )) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
      end
    end
  end

  // job execution stand-in
  int unsigned run_min = 5;
  int unsigned run_max = 60;
  int unsigned drain_max = 10;
  int unsigned plan_error_chan = 0;
  int unsigned plan_error_at = 0;
  logic [1:0] plan_error_resp = AXI_RESP_SLVERR;
  bit plan_end_error = 0;
  int unsigned mock_left;
  logic mock_active;
  logic mock_term_seen;
  int unsigned mock_age;
  int unsigned jobs_started = 0;

  assign pipe_idle = !mock_active && mock_tail == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mock_active <= 1'b0;
      mock_tail <= 0;
      job_end <= 1'b0;
      job_end_flags <= '0;
      dma_err <= '0;
    end else begin
      job_end <= 1'b0;
      dma_err <= '0;
      if (mock_tail != 0) mock_tail <= mock_tail - 1;

      if (job_start) begin
        mock_active <= 1'b1;
        mock_term_seen <= 1'b0;
        mock_left <= run_min + $urandom % (run_max - run_min + 1);
        mock_age <= 0;
      end else if (mock_active) begin
        mock_age <= mock_age + 1;
        if (plan_error_chan != 0 && mock_age == plan_error_at) begin
          dma_err.valid <= 1'b1;
          dma_err.chan  <= err_chan_e'(plan_error_chan);
          dma_err.resp  <= plan_error_resp;
          dma_err.addr  <= 64'h0000_00ab_cdef_0040 + 64'(mock_age) * 64;
        end
        if (term && !mock_term_seen) begin
          mock_term_seen <= 1'b1;
          if (mock_left > drain_max) begin
            mock_left <= 1 + $urandom % drain_max;
          end
        end else if (mock_left <= 1) begin
          mock_active <= 1'b0;
          mock_tail <= $urandom % 24;
          job_end <= 1'b1;
          // the latest a record error can arrive is the cycle of the job end
          if (plan_end_error) begin
            dma_err.valid <= 1'b1;
            dma_err.chan  <= CH_REC_WRITE;
            dma_err.resp  <= AXI_RESP_DECERR;
            dma_err.addr  <= 64'h0000_00ab_cdef_f000;
          end
          job_end_flags <= 8'($urandom % 32);
        end else begin
          mock_left <= mock_left - 1;
        end
      end
    end
  end

  // scoreboard
  typedef struct {
    bit active;
    bit ended;
    job_t job;
    longint unsigned start_cycle;
    bit term_seen;
    status_e term_status;
    longint unsigned term_cycle;
    bit record_error;
    bit error_seen;
    logic [5:0] error_code;
    longint unsigned error_addr;
    logic [31:0] expected_word;
    bit written;
  } sb_job_t;

  sb_job_t sb;
  int unsigned expected_tail = 0;
  logic [3:0] expected_epoch = 0;
  int unsigned completions = 0;
  int unsigned halts = 0;
  int unsigned starts = 0;
  int unsigned abort_with_error_hits = 0;
  int unsigned consumed_invalid = 0;
  int unsigned consumed_refused = 0;
  int unsigned model_slot_len = SLOT_LEN_RESET;

  // The reference model has no retry allowance yet, so its admission verdicts are compared at
  // RETRY_MAX = 0 only. Tests at other values set own_admission and check the codes themselves.
  bit own_admission = 0;
  int unsigned job_retry_max_expect = RETRY_MAX_RESET;
  logic [31:0] last_word;
  longint unsigned last_desc_addr;
  bit expect_halt_write = 0;

  function automatic longint unsigned entry_addr(input int unsigned index);
    return RING_BASE + 64 * longint'(index);
  endfunction

  task automatic score_status_write(input longint unsigned addr, input logic [31:0] word);
    longint unsigned desc_addr;
    desc_addr = addr - 32;
    check(addr[5:0] == 6'h20, $sformatf("status write address %h", addr));
    check(desc_addr == entry_addr(expected_tail), $sformatf(
          "status write for %h, expected entry %0d", desc_addr, expected_tail));
    if (sb.active) begin
      check(sb.ended, "status written before the job ended");
      check(desc_addr == sb.job.desc_addr, "status write to another descriptor than the job's");
      check(word == sb.expected_word, $sformatf(
            "job status word %h, expected %h", word, sb.expected_word));
      sb.written = 1;
    end else begin
      logic [31:0] expected;
      expected = jobq_model_consume(desc_addr, model_slot_len, job_retry_max_expect);
      if (!own_admission) begin
        check(expected != 0, $sformatf("status %h written for a descriptor the model accepts",
                                       word));
        check(word == expected, $sformatf("status word %h, model %h", word, expected));
      end
      if (word[7:0] == ST_INVALID) consumed_invalid++;
      if (word[7:0] == ST_REFUSED) consumed_refused++;
    end
    last_word = word;
    last_desc_addr = desc_addr;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sb.active = 0;
      expected_tail = 0;
      expected_epoch = 0;
    end else begin
      // start
      if (job_start) begin
        logic [31:0] model_word;
        check(!sb.active, "job started while another is active");
        starts++;
        sb.ended = 0;
        sb.written = 0;
        sb.term_seen = 0;
        sb.term_status = ST_PENDING;
        sb.record_error = 0;
        sb.error_seen = 0;
        sb.error_code = '0;
        sb.error_addr = 0;
        sb.active = 1;
        sb.job = job;
        sb.start_cycle = cycle;
        expected_epoch = expected_epoch + 1;
        check(job.epoch == expected_epoch, $sformatf(
              "epoch %0d, expected %0d", job.epoch, expected_epoch));
        check(job.desc_addr == entry_addr(expected_tail), $sformatf(
              "job from %h, expected entry %0d", job.desc_addr, expected_tail));
        model_word = jobq_model_consume(job.desc_addr, model_slot_len, job_retry_max_expect);
        if (!own_admission) begin
          check(model_word == 0, $sformatf("job started, model status %h", model_word));
        end
        check_job_fields(job);
      end else if (sb.active && !sb.ended) begin
        check(job == sb.job, "job changed while active");
      end

      // termination seen on the previous events
      if (sb.active && sb.term_seen && !sb.ended && cycle == sb.term_cycle + 1) begin
        check(term && term_status == sb.term_status, $sformatf(
              "o_term %0d status %0d, expected status %0d", term, term_status, sb.term_status));
      end
      if (term) begin
        check(sb.active && sb.term_seen && !sb.ended, "o_term without a termination");
      end

      // termination events seen by the job queue
      if (sb.active && !sb.ended) begin
        bit bus_now;
        bus_now = dma_err.valid && dma_err.chan != CH_REC_WRITE;
        if (bus_now && abort && !sb.term_seen) abort_with_error_hits++;
        if (dma_err.valid && !sb.error_seen) begin
          sb.error_seen = 1;
          sb.error_code = {dma_err.resp, dma_err.chan};
          sb.error_addr = dma_err.addr;
        end
        if (dma_err.valid && dma_err.chan == CH_REC_WRITE) sb.record_error = 1;
        if (!sb.term_seen && (bus_now || abort)) begin
          sb.term_seen   = 1;
          sb.term_status = bus_now ? ST_BUS_ERROR : ST_ABORTED;
          sb.term_cycle  = cycle;
        end
        if (job_end) begin
          status_e code;
          code = sb.term_seen ? sb.term_status : sb.record_error ? ST_BUS_ERROR : ST_DONE;
          sb.ended = 1;
          sb.expected_word = {7'd0, sb.job.groups, job_end_flags, code};
        end
      end

      // completion and halt reports
      if (report.valid) begin
        if (report.halt) begin
          halts++;
          sb.active = 0;
        end else begin
          completions++;
          check(report.status_word == last_word, "report status differs from the status write");
          if (sb.active) begin
            check(report.job_cycles == 32'(cycle - sb.start_cycle), $sformatf(
                  "job cycles %0d, expected %0d", report.job_cycles, cycle - sb.start_cycle));
            check(report.tag == sb.job.tag, "report tag");
            check(report.err_code == (sb.error_seen ? 32'(sb.error_code) : 0), $sformatf(
                  "report error code %h", report.err_code));
            if (sb.error_seen) begin
              check(report.err_addr == sb.error_addr, "report error address");
            end
            sb.active = 0;
          end else begin
            check(report.job_cycles == 0 && report.err_code == 0, "report of a job that never ran");
          end
          check(report.done == (report.status_word[7:0] == ST_DONE), "done flag");
          expected_tail = (expected_tail + 1) % RING_ENTRIES;
        end
      end
    end
  end

  task automatic check_job_fields(input job_t started);
    desc_t d;
    int unsigned lp;
    d.antennas = started.antennas;
    check(started.planes == ((started.antennas > 16) ? started.antennas / 16 : 1), "planes");
    lp = 1;
    while (lp < started.layers) lp = lp * 2;
    check(started.layers_pad == 6'(lp), "padded layers");
    check(
        started.groups == 9'((started.prb_last - started.prb_first + started.group_prb)
                               / started.group_prb),
        "group count");
    check(started.h_addr == 64'(jobq_mem_read32(started.desc_addr + 16)) + (64'(jobq_mem_read32(
          started.desc_addr + 20)) << 32), "channel address");
    check(started.tag == jobq_mem_read32(started.desc_addr + 12), "tag");
    check(started.noise == jobq_mem_read32(started.desc_addr + 8), "noise");
    check(started.lay_sym_stride == jobq_mem_read32(started.desc_addr + 56), "layer stride");
    check(started.retry_max == RETRY_MAX_W'(job_retry_max_expect), $sformatf(
          "job RETRY_MAX %0d, expected %0d", started.retry_max, job_retry_max_expect));
  endtask

  // retry charge of the Admission section, at D = 16
  function automatic longint unsigned retry_gram_cycles(input job_t j);
    int n;
    int l;
    int ants;
    int planes;
    int gram_folds;
    int det_folds;
    int reduce;
    int words;
    int window;
    int drain_left;
    n = int'(j.antennas);
    l = int'(j.layers);
    ants = (n < 16) ? n : 16;
    planes = n / ants;
    if (j.dir == DIR_DL) begin
      if (n == 8) return 16;
      return (l > 8) ? n : ((planes * l > 16) ? planes * l : 16);
    end
    gram_folds = (l > 8) ? (l + 7) / 8 : 1;
    det_folds = (l <= 8) ? 1 : (l <= 16) ? 2 : 4;
    reduce = (l > 8) ? ants : ants / 4;
    words = (n == 8) ? (l + 1) / 2 : l;
    window = (l > 4) ? l : 4;
    if (reduce + ((words > 4) ? words - 4 : 0) > window) begin
      window = reduce + ((words > 4) ? words - 4 : 0);
    end
    drain_left = ((l < 8) ? l : 8) - 1;
    if (16 / det_folds - 17 + ants > drain_left) drain_left = 16 / det_folds - 17 + ants;
    return gram_folds * planes * window +
        ((drain_left + 1 > planes * window) ? drain_left + 1 - planes * window : 0);
  endfunction

  function automatic longint unsigned inv_cycles_of(input int l);
    return (l <= 8) ? 20 * l : (75 * l * l * ((l + 3) / 4) + 63) / 64;
  endfunction

  function automatic int unsigned retries_of(input job_t j);
    return (int'(j.retry_max) < int'(j.groups)) ? int'(j.retry_max) : int'(j.groups);
  endfunction

  // every costed descriptor with valid fields, against the model plus the retry charge
  logic cost_valid_q;
  int unsigned costs_checked = 0;
  longint unsigned last_cost_array;
  longint unsigned last_cost_inv;

  always @(posedge clk) begin
    if (!rst_n) begin
      cost_valid_q <= 1'b0;
    end else begin
      cost_valid_q <= u_jobq.cost_valid;
      if (u_jobq.cost_valid && !cost_valid_q && u_jobq.check_cause == '0) begin
        job_t j;
        longint unsigned model_array;
        longint unsigned model_inv;
        longint unsigned want_array;
        longint unsigned want_inv;
        j = u_jobq.check_job;
        jobq_model_cost(j.dir, j.antennas, j.layers, j.prb_first, j.prb_last, j.group_prb,
                        j.symbols, model_array, model_inv);
        want_array = model_array + retries_of(j) * (retry_gram_cycles(j) + 16);
        want_inv = model_inv + retries_of(j) * inv_cycles_of(int'(j.layers));
        last_cost_array = longint'(u_jobq.cost_array_cycles);
        last_cost_inv = longint'(u_jobq.cost_inv_cycles);
        costs_checked++;
        check(last_cost_array == want_array && last_cost_inv == want_inv, $sformatf(
              "cost of %0dx%0d G%0d S%0d prb %0d-%0d at RETRY_MAX %0d: %0d/%0d, expected %0d/%0d",
              j.antennas, j.layers, j.group_prb, j.symbols, j.prb_first, j.prb_last,
              j.retry_max, last_cost_array, last_cost_inv, want_array, want_inv));
      end
    end
  end

  // register models of IRQ_STATUS and CTRL.ENABLE, from the port events
  logic [2:0] irq_model;
  logic enable_model;
  int unsigned irq_set_clear_hits = 0;
  int unsigned enable_halt_hits = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_model = '0;
      enable_model = 1'b0;
    end else begin
      logic write_done;
      logic [2:0] set;
      logic [2:0] clear;
      logic software_enable;
      logic software_write;
      logic abort_write;
      check(u_csr.irq_status_r == irq_model, $sformatf(
            "IRQ_STATUS %b, model %b", u_csr.irq_status_r, irq_model));
      check(cfg.enable == enable_model, $sformatf("ENABLE %b, model %b", cfg.enable, enable_model));
      write_done = psel && penable && pready && pwrite;
      set = report.valid ? {report.halt, report.fail, report.done} : 3'b000;
      clear = (write_done && paddr == REG_IRQ_STATUS && pstrb[0]) ? pwdata[2:0] : 3'b000;
      if ((set & clear) != 0) irq_set_clear_hits++;
      irq_model = (irq_model & ~clear) | set;
      software_write = write_done && paddr == REG_CTRL && pstrb[0];
      software_enable = pwdata[CTRL_ENABLE_BIT];
      abort_write = software_write && pwdata[CTRL_ABORT_BIT];
      if (software_write && software_enable && report.valid && report.halt) enable_halt_hits++;
      if (software_write) enable_model = software_enable;
      if (abort_write || (report.valid && report.halt)) enable_model = 1'b0;
    end
  end

  // apb driver
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= write ? strobe : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    read_data = prdata;
    error = pslverr;

    // one idle cycle, so that the next transfer never assigns psel in the same time step
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused_data;
    bit error;
    apb(1'b1, addr, data, 4'hf, unused_data, error);
    check(!error, $sformatf("pslverr on write of %h", addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, '0, 4'h0, data, error);
    check(!error, $sformatf("pslverr on read of %h", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    read_reg(addr, data);
    check(data == expected, $sformatf("%s reads %h, expected %h", what, data, expected));
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // descriptors
  function automatic desc_t small_job(input int unsigned tag);
    desc_t d;
    d.dir = $urandom % 2;
    d.mode = (d.dir == DIR_UL) ? $urandom % 2 : 1 + $urandom % 2;
    d.antennas = 8 << ($urandom % 4);
    d.layers = 1 + $urandom % ((d.dir == DIR_UL) ? 8 : 16);
    if (d.layers > d.antennas) d.layers = d.antennas;
    d.group_size = 1 << ($urandom % 3);
    d.symbols = 1 + $urandom % 14;
    d.slot = 0;
    d.first = $urandom % 270;
    d.last = d.first + $urandom % 3;
    d.noise = 32'h3c00_0000;
    d.tag = tag;
    d.ctrl_extra = 0;
    d.range_extra = 0;
    d.h = 64'h0000_0040_0000_0000;
    return d;
  endfunction

  task automatic put_desc(input int unsigned index, input desc_t d);
    longint unsigned base;
    base = entry_addr(index);
    jobq_mem_write32(base + 0,
                     d.dir | d.mode << 1 | d.antennas << 4 | d.layers << 11
                   | d.group_size << 16 | d.symbols << 20 | d.slot << 24 | d.ctrl_extra,
                     32'hf);
    jobq_mem_write32(base + 4, d.first | d.last << 16 | d.range_extra, 32'hf);
    jobq_mem_write32(base + 8, d.noise, 32'hf);
    jobq_mem_write32(base + 12, d.tag, 32'hf);
    jobq_mem_write32(base + 16, 32'(d.h), 32'hf);
    jobq_mem_write32(base + 20, 32'(d.h >> 32), 32'hf);
    jobq_mem_write32(base + 24, 32'h0010_0000, 32'hf);
    jobq_mem_write32(base + 28, 32'h0000_0050, 32'hf);
    jobq_mem_write32(base + 32, 32'h0020_0000, 32'hf);
    jobq_mem_write32(base + 36, 32'h0000_0050, 32'hf);
    jobq_mem_write32(base + 40, 32'h0030_0000, 32'hf);
    jobq_mem_write32(base + 44, 32'h0000_0050, 32'hf);
    jobq_mem_write32(base + 48, 32'h0000_c000, 32'hf);
    jobq_mem_write32(base + 52, 32'h0003_0000, 32'hf);
    jobq_mem_write32(base + 56, 32'h0000_4000, 32'hf);
    jobq_mem_write32(base + 60, 32'h0, 32'hf);
  endtask

  int unsigned head = 0;

  task automatic post(input desc_t d);
    put_desc(head, d);
    head = (head + 1) % RING_ENTRIES;
    write_reg(REG_RING_HEAD, head);
  endtask

  task automatic wait_drained(input int unsigned limit = TIMEOUT);
    logic [31:0] status;
    int unsigned waited;
    waited = 0;
    do begin
      wait_cycles(20);
      waited += 20;
      read_reg(REG_STATUS, status);
    end while (!(stat.ring_tail == head && status[STATUS_IDLE_BIT]) && waited < limit &&
               !stat.halted && cfg.enable);
    check(waited < limit, "ring did not drain");
  endtask

  task automatic wait_idle(input int unsigned limit = TIMEOUT);
    logic [31:0] status;
    int unsigned waited;
    waited = 0;
    do begin
      wait_cycles(10);
      waited += 10;
      read_reg(REG_STATUS, status);
    end while (!status[STATUS_IDLE_BIT] && waited < limit);
    check(waited < limit, "block did not become idle");
  endtask

  task automatic wait_start(input int unsigned limit = TIMEOUT);
    int unsigned waited;
    waited = 0;
    while (!job_start && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "no job started");
    if (waited >= limit) begin
      $display(
          "state: run %0d fetch %0d tail %0d head %0d cfg.head %0d enable %0d halted %0d size %0d",
          u_jobq.run_state_r, u_jobq.fetch_state_r, stat.ring_tail, head, cfg.ring_head,
          cfg.enable, stat.halted, cfg.ring_size_log2);
    end
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    wait_cycles(4);
    jobq_model_reset();
    model_slot_len = SLOT_LEN_RESET;
    job_retry_max_expect = RETRY_MAX_RESET;
    head = 0;
    rst_n <= 1'b1;
  endtask

  task automatic setup_ring();
    write_reg(REG_RING_BASE_LO, 32'(RING_BASE));
    write_reg(REG_RING_BASE_HI, 32'(RING_BASE >> 32));
    write_reg(REG_RING_SIZE, RING_LOG2);
    write_reg(REG_IRQ_ENABLE, 32'h7);
  endtask

  task automatic clear_irq(output logic [31:0] status);
    read_reg(REG_IRQ_STATUS, status);
    write_reg(REG_IRQ_STATUS, status);
  endtask

  task automatic set_retry_max(input int unsigned value);
    write_reg(REG_RETRY_MAX, value);
    job_retry_max_expect = value;
  endtask

  task automatic set_slot_len(input int unsigned value);
    write_reg(REG_SLOT_LEN, value);
    model_slot_len = value;
  endtask

  `include "sq_jobq_tests.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    rst_n = 1'b0;
    dma_idle = 1'b1;
    sched_idle = 1'b1;
    array_phase = PH_IDLE;
    lanes_busy = '0;
    retry_event = 1'b0;
    read_starved = 1'b0;
    out_backpressure = 1'b0;
    jobq_ring_init(RING_BASE);
    run_tests();
    $display("cost check: %0d descriptors costed against the model and the retry charge",
             costs_checked);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "sq_jobq_tb: failures");
    $finish(0);
  end

  // idle check of the ports during reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      check(!pready && !arvalid && !awvalid && !wvalid && !rready && !bready && !irq,
            "port active during reset");
    end
  end

  initial begin
    #(2 * 20_000_000);
    $display("sq_jobq_tb: global timeout");
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "timeout");
  end

endmodule
