    localparam bit [11:0] REG_CNT_PRECODE = 12'h098;
    localparam bit [31:0] RHO_SMALL = 32'h3380_0000;
    localparam bus_cfg_t BUS_OUTPUT_BACKPRESSURE = '{200, 15, 15, 70, 70, 20};

    function automatic sq_tb_job dl_job(int mode, int antennas, int layers, int first, int last,
                                        int group, int symbols);
      sq_tb_job job = new(mode, antennas, layers, first, last, group, symbols, DIR_DL);
      return job;
    endfunction

    function automatic void dl_layout(sq_tb_job jobs[$]);
      foreach (jobs[i]) begin
        jobs[i].layout();
        $display("job %0d: DL %s rho 0x%08h", i, jobs[i].shape(), jobs[i].noise);
      end
    endfunction

    // every column scale and filter shift of layers at and above L is zero
    function automatic void expect_unused_layers_zero(sq_tb_job job, string label);
      for (int g = 0; g < job.groups; g++) begin
        for (int k = job.layers; k < 16; k++) begin
          bit [31:0] shifts = record_word(job, g, 'h10 + 4 * (k / 4));
          if (record_word(job, g, 'h40 + 4 * k) != 0 || shifts[8*(k%4)+:8] != 0) begin
            fail($sformatf("%s: group %0d layer %0d has a column scale or shift in its record", label, g, k));
            return;
          end
        end
      end
    endfunction

    // antenna counts 8 to 64, layers up to 16, partial last groups
    function automatic void dl_shapes(int mode, ref sq_tb_job jobs[$]);
      jobs.push_back(dl_job(mode, 8, 5, 10, 14, 2, 2));
      jobs.push_back(dl_job(mode, 16, 12, 0, 6, 4, 3));
      jobs.push_back(dl_job(mode, 32, 16, 100, 102, 1, 2));
      jobs.push_back(dl_job(mode, 64, 16, 268, 272, 2, 2));
      jobs.push_back(dl_job(mode, 64, 9, 40, 45, 4, 1));
      jobs.push_back(dl_job(mode, 32, 3, 150, 150, 1, 4));
    endfunction

    task automatic test_dl_smoke();
      sq_tb_job jobs[$];
      set_watchdog(400000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      jobs.push_back(dl_job(MODE_ZF, 16, 4, 0, 1, 1, 1));
      dl_layout(jobs);
      run_batch(jobs, "dl_smoke N=16 L=4 PRB 0-1 G=1 S=1");
      print_bus_stats();
    endtask

    // one small job each way, short enough for the netlist of the block
    task automatic test_gate_smoke();
      sq_tb_job jobs[$];
      set_watchdog(400000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      jobs.push_back(ul_job(MODE_MMSE, 8, 2, 0, 1, 1, 1));
      jobs.push_back(dl_job(MODE_ZF, 8, 2, 0, 1, 1, 1));
      foreach (jobs[i]) jobs[i].layout();
      run_batch(jobs, "gate_smoke UL N=8 L=2 then DL N=8 L=2, PRB 0-1 G=1 S=1");
      foreach (jobs[i])
      if (int'(memory.read32(jobs[i].desc + DESC_STATUS) & 32'hff) != STATUS_DONE)
        fail($sformatf("job %0d status 0x%08h", i, memory.read32(jobs[i].desc + DESC_STATUS)));
      print_bus_stats();
    endtask

    task automatic test_dl_zf();
      sq_tb_job jobs[$];
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      dl_shapes(MODE_ZF, jobs);
      dl_layout(jobs);
      run_batch(jobs, "downlink ZF, N 8 to 64, L up to 16");
      print_bus_stats();
    endtask

    task automatic test_dl_rzf();
      sq_tb_job jobs[$];
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      dl_shapes(MODE_RZF, jobs);
      jobs[1].noise = RHO_SMALL;
      jobs[3].noise = RHO_SMALL;
      jobs[4].noise = 32'h3c23_d70a;
      jobs[5].noise = 32'h0;
      dl_layout(jobs);
      run_batch(jobs, "downlink RZF, N 8 to 64, L up to 16, small regularization");
      print_bus_stats();
    endtask

    task automatic test_dl_random();
      sq_tb_job jobs[$];
      int counts[4] = '{8, 16, 32, 64};
      set_watchdog(8000000);
      bring_up(RING_LOG2);
      for (int i = 0; i < 12; i++) begin
        int n = counts[$urandom%4];
        int top = n < 16 ? n : 16;
        int l = 1 + int'($urandom % top);
        int g = 1 << ($urandom % 3);
        int first = int'($urandom % 273);
        int last = first + int'($urandom % 7);
        int mode = $urandom % 2 ? MODE_ZF : MODE_RZF;
        fill_t fill;
        if (last > 272) last = 272;
        jobs.push_back(dl_job(mode, n, l, first, last, g, 1 + int'($urandom % 14)));
        jobs[i].noise = random_noise();
        jobs[i].slot = int'($urandom % 4);
        fill = '{256 + int'($urandom % 12000), 256 + int'($urandom % 12000), int'($urandom % 3),
                 int'($urandom % 2)};
        jobs[i].layout(fill);
        $display("random job %0d: DL %s rho 0x%08h", i, jobs[i].shape(), jobs[i].noise);
      end
      use_bus('{int'($urandom % 201), 30 + int'($urandom % 70), 30 + int'($urandom % 70),
                30 + int'($urandom % 70), 30 + int'($urandom % 70), 30 + int'($urandom % 70)}, 4);
      run_batch(jobs, "random downlink configurations");
      print_bus_stats();
    endtask

    task automatic test_dl_layers_one();
      sq_tb_job jobs[$];
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_ZF, 16, 4, 0, 3, 1, 2));
      jobs.push_back(dl_job(MODE_RZF, 64, 1, 20, 26, 2, 3));
      jobs.push_back(dl_job(MODE_ZF, 8, 1, 40, 43, 1, 2));
      jobs.push_back(dl_job(MODE_RZF, 32, 1, 50, 58, 4, 1));
      jobs.push_back(dl_job(MODE_ZF, 64, 1, 60, 61, 1, 5));
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 4, 7, 1, 2));
      dl_layout(jobs);
      run_batch(jobs, "downlink with one layer between ordinary jobs");
      for (int i = 1; i <= 4; i++) expect_unused_layers_zero(jobs[i], $sformatf("one layer, job %0d", i));
    endtask

    task automatic test_dl_square_8x8_zf();
      sq_tb_job jobs[$];
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 0, 3, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 8, 8, 100, 107, 1, 4));
      jobs.push_back(dl_job(MODE_ZF, 8, 8, 200, 205, 2, 2));
      jobs.push_back(dl_job(MODE_ZF, 16, 4, 4, 7, 1, 2));
      dl_layout(jobs);
      rayleigh_channel(jobs[1], RMS_NOMINAL * 8);
      run_batch(jobs, "downlink square 8 x 8 ZF between ordinary jobs");
    endtask

    // group 3 all zero, under ZF and RZF
    task automatic test_dl_zero_group();
      sq_tb_job jobs[$];
      bit [31:0] retries_before, retries_after;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_ZF, 16, 4, 0, 6, 1, 2));
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 10, 16, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 64, 16, 20, 24, 1, 1));
      jobs.push_back(dl_job(MODE_RZF, 64, 16, 30, 34, 1, 1));
      dl_layout(jobs);
      foreach (jobs[i]) zero_channel(jobs[i], 3);
      read_retries(retries_before);
      run_batch(jobs, "downlink all-zero channel in group 3, ZF and RZF");
      read_retries(retries_after);
      if (retries_after != retries_before)
        fail($sformatf("CNT_RETRY advanced by %0d, an all-zero group is not retried", retries_after - retries_before));
      foreach (jobs[i]) begin
        string label = $sformatf("zero channel, job %0d", i);
        $display("%s: record flags 0x%02h, floor mask 0x%04h", label, record_flags(jobs[i], 3),
                 record_word(jobs[i], 3, 'h0c));
        if (jobs[i].mode == MODE_ZF) begin
          expect_flags(jobs[i], 3, FLAG_REF_FLOOR | FLAG_SINGULAR, label);
        end else begin
          expect_flags(jobs[i], 3, FLAG_LAYER_FLOOR, label);
          if (record_word(jobs[i], 3, 'h0c) != (1 << jobs[i].layers) - 1)
            fail($sformatf("%s: floor mask 0x%0h, expected every layer", label, record_word(jobs[i], 3, 'h0c)));
        end
        expect_zero_outputs(jobs[i], 3, label);
      end
    endtask

    // users 0 and 1 identical in group 2, one failed pivot and one retry
    task automatic test_dl_identical_zf();
      sq_tb_job jobs[$];
      bit [31:0] retries_before, retries_after, lambda;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 0, 2, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 32, 4, 10, 14, 1, 2));
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 3, 5, 1, 2));
      dl_layout(jobs);
      identical_columns(jobs[1], 2);
      read_retries(retries_before);
      run_batch(jobs, "downlink identical user columns in group 2 under ZF");
      read_retries(retries_after);
      lambda = record_word(jobs[1], 2, REC_LAMBDA);
      $display("identical columns: record flags 0x%02h, loading 0x%08h, floor mask 0x%04h, CNT_RETRY %0d",
               record_flags(jobs[1], 2), lambda, record_word(jobs[1], 2, 'h0c), retries_after - retries_before);
      if (retries_after - retries_before != 1)
        fail($sformatf("CNT_RETRY advanced by %0d, expected one retry", retries_after - retries_before));
      expect_flags(jobs[1], 2, FLAG_RETRIED, "identical columns");
      if (lambda[31] || lambda[30:23] == 0) fail($sformatf("retried group loading 0x%08h is not positive", lambda));
      if (jobs[1].status_word[15:8] != FLAG_RETRIED)
        fail($sformatf("status word 0x%08h, expected the RETRIED flag alone", jobs[1].status_word));
    endtask

    task automatic test_ul_dl_switch();
      sq_tb_job jobs[$];
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      use_bus(BUS_OUTPUT_BACKPRESSURE, 4);
      jobs.push_back(ul_job(MODE_MMSE, 64, 8, 30, 35, 2, 3));
      jobs.push_back(dl_job(MODE_RZF, 64, 16, 30, 35, 2, 3));
      jobs.push_back(ul_job(MODE_ZF, 16, 4, 0, 2, 1, 2));
      foreach (jobs[i]) jobs[i].layout();
      run_batch(jobs, "uplink then downlink under output backpressure");
      foreach (jobs[i])
      if (int'(memory.read32(jobs[i].desc + DESC_STATUS) & 32'hff) != STATUS_DONE)
        fail($sformatf("job %0d status 0x%08h", i, memory.read32(jobs[i].desc + DESC_STATUS)));
      print_bus_stats();
    endtask

    function automatic sq_tb_job dl_abort_job();
      sq_tb_job job = dl_job(MODE_RZF, 16, 8, 0, 23, 1, 2);
      job.layout();
      return job;
    endfunction

    task automatic test_dl_abort();
      sq_tb_job after[$];
      set_watchdog(5000000);
      bring_up(RING_LOG2);
      abort_at(dl_abort_job(), -1, 40);
      abort_at(dl_abort_job(), 2, 0);
      abort_at(dl_abort_job(), 11, 7);
      abort_at(dl_abort_job(), 22, 0);
      after.push_back(dl_job(MODE_ZF, 16, 4, 0, 2, 1, 1));
      after[0].layout();
      sb_clear();
      run_batch(after, "downlink job after the aborts");
    endtask

    // SLVERR on a symbol line of group g in symbol 1. Groups are large because the symbols of
    // small groups are read far ahead, and the error would then come before the first record.
    task automatic test_dl_err_read();
      sq_tb_job job = dl_job(MODE_ZF, 64, 16, 0, 31, 4, 14);
      sq_tb_job one[$];
      sq_tb_job after[$];
      longint unsigned low, addr;
      int tail, new_tail, g = 5, first_stub = 8;
      bit [31:0] irq_status, code, value;
      longint waited;
      bit known = 0;
      set_watchdog(3000000);
      bring_up(RING_LOG2);

      // at D = 4 the eight groups cost about 369,000 array cycles, more than the default slot admits
      if (dim < 16) set_param(REG_SLOT_LEN, 32'h0010_0000);
      job.layout();
      one.push_back(job);
      sb_clear();
      err_ranges.delete();
      low = job.in_base + job.lay_sym_stride + 4 * longint'(job.layers_pad) * 12 * job.group_first(g);
      err_add(6, ERR_READ, RESP_SLVERR, low, low + 64);
      memory.clear_counts();
      wlog.delete();
      read_tail(tail);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      post(job);
      kick();
      wait_irq_status(job_budget(one), waited, irq_status);
      if (waited < 0) begin
        fail("symbol read error: no interrupt");
        return;
      end
      if (irq_status != IRQ_FAIL) fail($sformatf("symbol read error: interrupt status 0x%0h", irq_status));
      read_tail(new_tail);
      if (new_tail != ((tail + 1) & 15)) fail($sformatf("symbol read error: RING_TAIL %0d", new_tail));
      read_reg(REG_ERR_CODE, code);
      read_err_addr(addr);
      foreach (err_events[i]) if (err_events[i].addr == addr) known = 1;
      $display("symbol read error: ERR_CODE 0x%02h, ERR_ADDR 0x%0h, %0d error responses, records %0d",
               code, addr, err_events.size(), records_written(job));
      if (code != 32'(CH_SMP_READ | (RESP_SLVERR << ERR_RESP_SHIFT)))
        fail($sformatf("symbol read error: ERR_CODE 0x%0h", code));
      if (err_events.size() == 0) fail("symbol read error: the erroring line was never read");
      else if (!known || err_events[0].addr != addr)
        fail($sformatf("symbol read error: ERR_ADDR 0x%0h, first error response for 0x%0h", addr,
                       err_events[0].addr));
      wait_idle(5000, waited);
      if (waited < 0) fail("symbol read error: STATUS.IDLE not set");
      void'(sb_check_terminated(job, STATUS_BUS_ERROR, 1'b0));
      sb_check_writes_inside(one);
      for (int k = job.groups - 1; k >= 0; k--)
      if (int'(record_word(job, k, 0) >> 16 & 32'hff) != STATUS_DONE) first_stub = k;
      cover_outcome(STATUS_BUS_ERROR, CH_SMP_READ, first_stub == 0 ? 0 : first_stub < job.groups ? 1 : 2);
      err_ranges.delete();
      read_reg(REG_CTRL, value);
      if ((value & CTRL_ENABLE) == 0) fail("symbol read error: ENABLE cleared by a job bus error");
      after.push_back(dl_job(MODE_RZF, 16, 4, 0, 2, 1, 1));
      after[0].layout();
      sb_clear();
      run_batch(after, "downlink job after the read error");
    endtask

    // the largest accepted 64 x 16 job at G = 4 and the next larger one
    task automatic test_dl_budget();
      sq_tb_job jobs[$];
      bit [31:0] precode_start, precode_stop, job_cycles;
      longint unsigned elements, inv;
      bit [11:0] phase_counters[6] = '{12'h080, 12'h090, 12'h094, 12'h09c, 12'h0a8, 12'h0ac};
      string phase_names[6] = '{"CNT_JOB", "CNT_DL_GRAM", "CNT_DL_FILTER", "CNT_ARRAY_IDLE", "CNT_STARVED",
                                "CNT_BACKPRESSURE"};
      bit [31:0] phase_start[6], phase_stop[6];
      longint unsigned sample_wait, channel_wait;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      use_bus(BUS_LATENCY_ONLY, 2);
      jobs.push_back(dl_job(MODE_ZF, 64, 16, 0, 272, 4, 12));
      jobs.push_back(dl_job(MODE_ZF, 64, 16, 0, 272, 4, 11));
      jobs[0].slot = 1;
      jobs[1].slot = 2;
      dl_layout(jobs);
      // the figures of the Downlink cost table, a retry of 80 and 1,200 cycles for each group
      if (jobs[1].expected_cost(inv) != 164340 || inv != 165600)
        fail($sformatf("S = 11 costs %0d array and %0d inversion cycles, expected 164,340 and 165,600",
                       jobs[1].expected_cost(inv), inv));
      if (jobs[0].expected_cost(inv) != 177396)
        fail($sformatf("S = 12 costs %0d array cycles, expected 177,396", jobs[0].expected_cost(inv)));
      foreach (phase_counters[i]) read_reg(phase_counters[i], phase_start[i]);
      read_reg(REG_CNT_PRECODE, precode_start);
      sample_wait = sample_wait_cycles;
      channel_wait = channel_wait_cycles;
      run_batch(jobs, "largest accepted 64 x 16 job at G = 4");
      read_reg(REG_CNT_PRECODE, precode_stop);
      $display("dl_budget: array idle waiting for samples %0d cycles, for a channel block %0d cycles",
               sample_wait_cycles - sample_wait, channel_wait_cycles - channel_wait);
      foreach (phase_counters[i]) begin
        read_reg(phase_counters[i], phase_stop[i]);
        $display("dl_budget: %s %0d cycles", phase_names[i], phase_stop[i] - phase_start[i]);
      end
      read_reg(REG_JOB_CYCLES, job_cycles);
      if (int'(memory.read32(jobs[0].desc + DESC_STATUS) & 32'hff) != STATUS_REFUSED)
        fail($sformatf("S = 12: status 0x%08h, expected REFUSED", memory.read32(jobs[0].desc + DESC_STATUS)));
      if (int'(memory.read32(jobs[1].desc + DESC_STATUS) & 32'hff) != STATUS_DONE)
        fail($sformatf("S = 11: status 0x%08h, expected DONE", memory.read32(jobs[1].desc + DESC_STATUS)));
      if (job_cycles > regs.slot_len)
        fail($sformatf("JOB_CYCLES %0d exceeds SLOT_LEN %0d", job_cycles, regs.slot_len));
      elements = 12 * 273 * longint'(jobs[1].symbols);
      $display("dl_budget: JOB_CYCLES %0d of SLOT_LEN %0d, CNT_PRECODE %0d cycles for %0d resource elements (%.3f per element)",
               job_cycles, regs.slot_len, precode_stop - precode_start, elements,
               real'(precode_stop - precode_start) / real'(elements));
    endtask

    // The same 64 x 16 job under the default bus, every ready and valid line high 70 % of the
    // cycles. Precoding writes one beat per array cycle, so the job ends within SLOT_LEN only if
    // the two managers together take more than one manager alone can.
    task automatic test_dl_budget_backpressure();
      sq_tb_job jobs[$];
      bit [31:0] job_cycles, held_start, held_stop;
      longint unsigned beats_start[2], beats[2];
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      use_bus(BUS_DEFAULT, 0);
      jobs.push_back(dl_job(MODE_ZF, 64, 16, 0, 272, 4, 11));
      dl_layout(jobs);
      read_reg(REG_CNT_BACKPRESSURE, held_start);
      beats_start = '{port_stats[PORT_M0].w_beats, port_stats[PORT_M1].w_beats};
      run_batch(jobs, "64 x 16 job at G = 4 under backpressure");
      expect_done(jobs, "64 x 16 job at G = 4 under backpressure");
      read_reg(REG_CNT_BACKPRESSURE, held_stop);
      read_reg(REG_JOB_CYCLES, job_cycles);
      beats = '{port_stats[PORT_M0].w_beats - beats_start[0],
                port_stats[PORT_M1].w_beats - beats_start[1]};
      $display("dl_budget_backpressure: JOB_CYCLES %0d of SLOT_LEN %0d, CNT_BACKPRESSURE %0d, write beats %0d on m0 and %0d on m1",
               job_cycles, regs.slot_len, held_stop - held_start, beats[0], beats[1]);
      if (job_cycles > regs.slot_len)
        fail($sformatf("dl_budget_backpressure: JOB_CYCLES %0d exceeds SLOT_LEN %0d", job_cycles, regs.slot_len));
      // the bursts are balanced on beats owed, so each manager carries close to half
      if (5 * beats[0] < 2 * (beats[0] + beats[1]) || 5 * beats[1] < 2 * (beats[0] + beats[1]))
        fail($sformatf("dl_budget_backpressure: write beats split %0d and %0d between the managers", beats[0],
                       beats[1]));
      print_bus_stats();
    endtask

    // reset while precoding and output writes are in flight, the memory models reset with the block
    task automatic test_dl_reset_mid_job();
      sq_tb_job interrupted[$];
      sq_tb_job next[$];
      sq_tb_job second[$];
      sq_tb_job last[$];
      bit [31:0] value;
      bit found, err;
      longint unsigned busy_resets;
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      use_bus('{int'($urandom % 201), 30 + int'($urandom % 70), 30 + int'($urandom % 70),
                30 + int'($urandom % 70), 30 + int'($urandom % 70), 30 + int'($urandom % 70)}, 4);
      interrupted.push_back(dl_job(MODE_RZF, 32, 8, 0, 13, 1, 4));
      dl_layout(interrupted);

      // first reset after the fifth record
      memory.clear_counts();
      wlog.delete();
      post(interrupted[0]);
      kick();
      wait_record(interrupted[0], 4, 400000, found);
      if (!found) return;
      info($sformatf("reset with %0d of %0d records in memory", records_written(interrupted[0]),
                     interrupted[0].groups));
      wait_traffic();
      busy_resets = reset_entries_busy;
      reset_then_write(5, REG_CTRL, CTRL_ENABLE, err);
      if (err) fail("CTRL write in the first cycle after reset: pslverr");
      if (reset_entries_busy == busy_resets) fail("first reset entered with no AXI traffic in flight");
      sb_check_writes_inside(interrupted);
      read_reg(REG_CTRL, value);
      if (value != CTRL_ENABLE) fail($sformatf("CTRL written in the first cycle after reset reads 0x%08h", value));
      read_reg(REG_RING_TAIL, value);
      if (value != 0) fail($sformatf("RING_TAIL after reset reads %0d", value));
      read_reg(REG_STATUS, value);
      if (value != STATUS_IDLE) fail($sformatf("STATUS after reset reads 0x%0h", value));
      if (sys.irq) fail("interrupt after reset");

      sb_reset();
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      ring_setup(alloc(64 << RING_LOG2), RING_LOG2);
      next.push_back(dl_job(MODE_ZF, 32, 8, 40, 51, 1, 3));
      dl_layout(next);
      run_batch(next, "downlink job after a mid-job reset");

      // second reset after the third record, RING_BASE_LO written in the first cycle
      second.push_back(dl_job(MODE_ZF, 32, 8, 60, 71, 1, 3));
      dl_layout(second);
      memory.clear_counts();
      wlog.delete();
      post(second[0]);
      kick();
      wait_record(second[0], 2, 400000, found);
      if (!found) return;
      info($sformatf("second reset with %0d of %0d records in memory", records_written(second[0]),
                     second[0].groups));
      wait_traffic();
      busy_resets = reset_entries_busy;
      reset_then_write(3, REG_RING_BASE_LO, ring_base[31:0], err);
      if (err) fail("RING_BASE_LO in the first cycle: pslverr");
      if (reset_entries_busy == busy_resets) fail("second reset entered with no AXI traffic in flight");
      sb_check_writes_inside(second);
      sb_reset();
      last.push_back(dl_job(MODE_RZF, 32, 8, 80, 91, 1, 3));
      dl_layout(last);
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      write_reg(REG_RING_BASE_HI, ring_base[63:32]);
      write_reg(REG_RING_SIZE, RING_LOG2);
      ring_head = 0;
      enable(1'b1);
      run_batch(last, "downlink job after a second mid-job reset");
      print_bus_stats();
    endtask

    function automatic void expect_done(sq_tb_job jobs[$], string label);
      foreach (jobs[i]) begin
        bit [31:0] status = memory.read32(jobs[i].desc + DESC_STATUS);
        if (int'(status & 32'hff) != STATUS_DONE) fail($sformatf("%s: job %0d status 0x%08h", label, i, status));
      end
    endfunction

    // the largest downlink shape on the layout size, each job in its own slot
    task automatic test_d4_dl_64x16();
      sq_tb_job jobs[$];
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      use_bus(BUS_DEFAULT, 0);
      jobs.push_back(dl_job(MODE_ZF, 64, 16, 40, 43, 1, 3));
      jobs.push_back(dl_job(MODE_RZF, 64, 16, 263, 272, 4, 2));
      jobs.push_back(dl_job(MODE_ZF, 64, 16, 100, 104, 2, 2));
      foreach (jobs[i]) jobs[i].slot = i;
      dl_layout(jobs);
      run_batch(jobs, "downlink 64 x 16, G = 1, 4 and 2");
      expect_done(jobs, "64 x 16");
      print_bus_stats();
    endtask

    // short jobs of every antenna count, layer count and group size, each in its own slot
    task automatic test_d4_dl_shapes();
      sq_tb_job jobs[$];
      int counts[4] = '{8, 16, 32, 64};
      set_watchdog(6000000);
      bring_up(RING_LOG2);
      for (int i = 0; i < 12; i++) begin
        int n = counts[i%4];
        int top = n < 16 ? n : 16;
        int l = 1 + int'($urandom % top);
        int g = 1 << ($urandom % 3);
        int first = int'($urandom % 273);
        int last = first + int'($urandom % (2 * g));
        int mode = $urandom % 2 ? MODE_ZF : MODE_RZF;
        fill_t fill;
        if (i == 3) l = 16;
        if (i == 4) l = 1;
        if (last > 272) last = 272;
        jobs.push_back(dl_job(mode, n, l, first, last, g, 1 + int'($urandom % 2)));
        jobs[i].noise = random_noise();
        jobs[i].slot  = i;
        fill = '{256 + int'($urandom % 12000), 256 + int'($urandom % 12000), int'($urandom % 3),
                 int'($urandom % 2)};
        jobs[i].layout(fill);
        $display("shape job %0d: DL %s rho 0x%08h", i, jobs[i].shape(), jobs[i].noise);
      end
      use_bus('{int'($urandom % 201), 30 + int'($urandom % 70), 30 + int'($urandom % 70),
                30 + int'($urandom % 70), 30 + int'($urandom % 70), 30 + int'($urandom % 70)}, 4);
      run_batch(jobs, "downlink shapes");
      expect_done(jobs, "downlink shapes");
      print_bus_stats();
    endtask

    localparam real UNEQUAL_RMS = 0.125;
    localparam real PRECODE_ERROR_MAX_DB = -40.0;

    // Rayleigh columns of group g, layer k at level_db[k] below UNEQUAL_RMS
    function automatic void unequal_channel(sq_tb_job job, int g, real level_db[16]);
      longint unsigned block = job.h + job.h_block() * g;
      for (int a = 0; a < job.antennas; a++)
      for (int k = 0; k < job.layers; k++) begin
        real rms = UNEQUAL_RMS * $pow(10.0, -level_db[k] / 20.0) / $sqrt(2.0);
        memory.write32(block + 4 * longint'(job.per_plane * (job.layers * (a / job.per_plane) + k) + a % job.per_plane),
                       {q15(gaussian() * rms), q15(gaussian() * rms)});
      end
    endfunction

    // levels evenly spaced over the spread, in a random layer order per group
    function automatic void spread_levels(sq_tb_job job, int g, real spread_db, output real level_db[16]);
      int order[16];
      for (int k = 0; k < 16; k++) order[k] = k;
      for (int k = job.layers - 1; k > 0; k--) begin
        int other = int'($urandom % (k + 1));
        int swap = order[k];
        order[k] = order[other];
        order[other] = swap;
      end
      level_db = '{default: 0.0};
      for (int k = 0; k < job.layers; k++)
      level_db[k] = job.layers > 1 ? spread_db * real'(order[k]) / real'(job.layers - 1) : 0.0;
      $display("group %0d levels (dB below the strongest): %s", g, levels_text(level_db, job.layers));
    endfunction

    function automatic string levels_text(real level_db[16], int layers);
      string text = "";
      for (int k = 0; k < layers; k++) text = {text, $sformatf(" %.1f", level_db[k])};
      return text;
    endfunction

    function automatic longint unsigned symbol_addr(sq_tb_job job, int g, int e, int l);
      int width = 12 * job.group_size(g);
      int subcarrier = 12 * job.group_first(g) + e % width;
      return job.in_base + longint'(e / width) * job.lay_sym_stride + 4 * longint'(job.layers_pad * subcarrier + l);
    endfunction

    function automatic longint unsigned sample_addr(sq_tb_job job, int g, int e, int a);
      int width = 12 * job.group_size(g);
      int subcarrier = 12 * job.group_first(g) + e % width;
      return job.out_base + longint'(e / width) * job.ant_sym_stride +
          longint'(a / job.per_plane) * job.ant_plane_stride + 4 * longint'(job.per_plane * subcarrier + a % job.per_plane);
    endfunction

    // layer j alone at -1.0 in resource element j of group g, so z there is minus column j of W
    function automatic void layer_probes(sq_tb_job job, int g);
      if (job.layers > 12 * job.group_size(g) * job.symbols)
        fail($sformatf("group %0d has fewer resource elements than layers", g));
      for (int j = 0; j < job.layers; j++)
      for (int l = 0; l < job.layers_pad; l++)
      memory.write32(symbol_addr(job, g, j, l), l == j ? 32'h0000_8000 : 32'h0);
    endfunction

    function automatic real error_db(real error, real signal);
      if (error <= 0.0) return -300.0;
      return 10.0 * $log10(error / signal);
    endfunction

    // Written column and every output of group g against P s in double precision, P = H B with
    // each column scaled to unit norm and B the inverse of the Gram with the job's own loading.
    function automatic void check_precoder_double(sq_tb_job job, int g, ref real worst_db);
      real hr[64][16], hi[64][16], gr[16][16], gi[16][16], pr[64][16], pi[64][16];
      real lambda = job.mode == MODE_RZF ? binary32(job.noise) : 0.0;
      real signal = 0.0, error = 0.0, group_db;
      int n = job.antennas, l = job.layers;
      int elements = 12 * job.group_size(g) * job.symbols;
      bit [31:0] shifts[4];
      int shift_low = 127, shift_high = -128;
      longint unsigned block = job.h + job.h_block() * g;

      // channel and loaded Gram
      for (int a = 0; a < n; a++)
      for (int k = 0; k < l; k++) begin
        bit [31:0] word = memory.read32(
            block + 4 * longint'(job.per_plane * (l * (a / job.per_plane) + k) + a % job.per_plane)
        );
        hr[a][k] = h_part(word[15:0]);
        hi[a][k] = h_part(word[31:16]);
      end
      for (int i = 0; i < l; i++)
      for (int j = 0; j < l; j++) begin
        gr[i][j] = i == j ? lambda : 0.0;
        gi[i][j] = 0.0;
        for (int a = 0; a < n; a++) begin
          gr[i][j] += hr[a][i] * hr[a][j] + hi[a][i] * hi[a][j];
          gi[i][j] += hr[a][i] * hi[a][j] - hi[a][i] * hr[a][j];
        end
      end
      double_inverse(l, gr, gi);

      // unit-norm columns of H B
      for (int j = 0; j < l; j++) begin
        real norm = 0.0;
        for (int a = 0; a < n; a++) begin
          pr[a][j] = 0.0;
          pi[a][j] = 0.0;
          for (int k = 0; k < l; k++) begin
            pr[a][j] += hr[a][k] * gr[k][j] - hi[a][k] * gi[k][j];
            pi[a][j] += hr[a][k] * gi[k][j] + hi[a][k] * gr[k][j];
          end
          norm += pr[a][j] * pr[a][j] + pi[a][j] * pi[a][j];
        end
        norm = $sqrt(norm);
        for (int a = 0; a < n; a++) begin
          pr[a][j] /= norm;
          pi[a][j] /= norm;
        end
      end

      // each layer alone
      for (int k = 0; k < 4; k++) shifts[k] = record_word(job, g, 'h10 + 4 * k);
      for (int j = 0; j < l; j++) begin
        real power = 0.0, column_error = 0.0, column_db;
        int shift = int'($signed(shifts[j/4][8*(j%4)+:8]));
        for (int a = 0; a < n; a++) begin
          bit [31:0] z = memory.read32(sample_addr(job, g, j, a));
          real zr = h_part(z[15:0]), zi = h_part(z[31:16]);
          power += zr * zr + zi * zi;
          column_error += (zr + pr[a][j]) * (zr + pr[a][j]) + (zi + pi[a][j]) * (zi + pi[a][j]);
        end
        column_db = error_db(column_error, 1.0);
        if (column_db > worst_db) worst_db = column_db;
        if (shift < shift_low) shift_low = shift;
        if (shift > shift_high) shift_high = shift;
        $display("group %0d layer %2d: filter shift %0d, column power %.4f dB, error %.1f dB against double precision",
                 g, j, shift, 10.0 * $log10(power), column_db);
        if (column_db > PRECODE_ERROR_MAX_DB)
          fail($sformatf("group %0d layer %0d: written column error %.1f dB against double precision", g, j,
                         column_db));
      end
      if (l > 1 && shift_high - shift_low < 2)
        fail($sformatf("group %0d: filter shifts %0d to %0d, fewer than 2 apart", g, shift_low, shift_high));

      // every resource element with one output scale
      for (int e = 0; e < elements; e++) begin
        real sr[16], si[16];
        for (int j = 0; j < l; j++) begin
          bit [31:0] s = memory.read32(symbol_addr(job, g, e, j));
          sr[j] = h_part(s[15:0]);
          si[j] = h_part(s[31:16]);
        end
        for (int a = 0; a < n; a++) begin
          bit [31:0] z = memory.read32(sample_addr(job, g, e, a));
          real rr = 0.0, ri = 0.0;
          for (int j = 0; j < l; j++) begin
            rr += pr[a][j] * sr[j] - pi[a][j] * si[j];
            ri += pr[a][j] * si[j] + pi[a][j] * sr[j];
          end
          signal += rr * rr + ri * ri;
          error += (h_part(z[15:0]) - rr) * (h_part(z[15:0]) - rr) + (h_part(z[31:16]) - ri) * (h_part(z[31:16]) - ri);
        end
      end
      group_db = error_db(error, signal);
      if (group_db > worst_db) worst_db = group_db;
      $display("group %0d: z over %0d resource elements, error %.1f dB against double precision", g, elements,
               group_db);
      if (group_db > PRECODE_ERROR_MAX_DB)
        fail($sformatf("group %0d: z error %.1f dB against double precision", g, group_db));
    endfunction

    // layer levels spread over 24 or 30 dB under ZF and RZF, bit-exact and against double precision
    task automatic test_dl_unequal_layers();
      sq_tb_job jobs[$];
      real spread_db[6] = '{30.0, 24.0, 30.0, 30.0, 24.0, 30.0};
      set_watchdog(6000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_ZF, 16, 4, 0, 2, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 32, 8, 10, 13, 2, 1));
      jobs.push_back(dl_job(MODE_ZF, 64, 16, 20, 23, 2, 1));
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 30, 33, 2, 1));
      jobs.push_back(dl_job(MODE_RZF, 32, 8, 40, 41, 1, 2));
      jobs.push_back(dl_job(MODE_RZF, 64, 16, 50, 51, 2, 2));
      // regularization near the weakest layer's Gram diagonal, then near ZF
      jobs[3].noise = 32'h3980_0000;
      jobs[4].noise = 32'h3a80_0000;
      jobs[5].noise = 32'h3580_0000;
      foreach (jobs[i]) jobs[i].slot = i;
      dl_layout(jobs);
      foreach (jobs[i])
        for (int g = 0; g < jobs[i].groups; g++) begin
          real level_db[16];
          spread_levels(jobs[i], g, spread_db[i], level_db);
          unequal_channel(jobs[i], g, level_db);
          layer_probes(jobs[i], g);
        end
      run_batch(jobs, "downlink layers of unequal channel energy");
      expect_done(jobs, "unequal layers");
      foreach (jobs[i]) begin
        string label = $sformatf("unequal layers, job %0d", i);
        real   worst_db = -300.0;
        expect_flags(jobs[i], -1, 8'h00, label);
        $display("%s: DL %s rho 0x%08h, spread %.0f dB", label, jobs[i].shape(), jobs[i].noise, spread_db[i]);
        for (int g = 0; g < jobs[i].groups; g++) check_precoder_double(jobs[i], g, worst_db);
        $display("%s: largest error against double precision %.1f dB", label, worst_db);
      end
    endtask

    function automatic void list_downlink_tests();
      $display("gate_smoke dl_smoke dl_zf dl_rzf dl_random dl_layers_one dl_square_8x8_zf dl_zero_group dl_identical_zf");
      $display("ul_dl_switch dl_abort dl_err_read dl_budget dl_budget_backpressure dl_reset_mid_job d4_dl_64x16");
      $display("d4_dl_shapes dl_unequal_layers");
    endfunction

    task automatic run_downlink_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "gate_smoke": test_gate_smoke();
        "dl_smoke": test_dl_smoke();
        "dl_zf": test_dl_zf();
        "dl_rzf": test_dl_rzf();
        "dl_random": test_dl_random();
        "dl_layers_one": test_dl_layers_one();
        "dl_square_8x8_zf": test_dl_square_8x8_zf();
        "dl_zero_group": test_dl_zero_group();
        "dl_identical_zf": test_dl_identical_zf();
        "ul_dl_switch": test_ul_dl_switch();
        "dl_abort": test_dl_abort();
        "dl_err_read": test_dl_err_read();
        "dl_budget": test_dl_budget();
        "dl_budget_backpressure": test_dl_budget_backpressure();
        "dl_reset_mid_job": test_dl_reset_mid_job();
        "d4_dl_64x16": test_d4_dl_64x16();
        "d4_dl_shapes": test_d4_dl_shapes();
        "dl_unequal_layers": test_dl_unequal_layers();
        default: found = 1'b0;
      endcase
    endtask
