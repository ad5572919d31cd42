    // flag bits that must be set in the record of group g
    function automatic void expect_flags_set(sq_tb_job job, int g, bit [7:0] flags, string label);
      if ((record_flags(job, g) & flags) != flags)
        fail($sformatf("%s: record of group %0d has flags 0x%02h, expected 0x%02h set", label, g,
                       record_flags(job, g), flags));
    endfunction

    // waits until every record of the job is in memory
    task automatic wait_all_records(input sq_tb_job job, input longint unsigned max_cycles, output bit found);
      longint unsigned start = cycle;
      while (records_written(job) < job.groups && cycle - start < max_cycles) wait_cycles(1);
      found = records_written(job) == job.groups;
      if (!found) fail($sformatf("%0d of %0d records written within %0d cycles", records_written(job),
                                 job.groups, max_cycles));
    endtask

    // MMSE with zero noise: a failed pivot is retried, and an all-zero group is at the floor
    task automatic test_ul_mmse_retry();
      sq_tb_job jobs[$];
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      jobs.push_back(ul_job(MODE_MMSE, 16, 4, 30, 35, 1, 2));
      jobs[0].noise = 32'h0;
      jobs[0].layout();
      identical_columns(jobs[0], 1);
      zero_channel(jobs[0], 4);
      run_batch(jobs, "MMSE without noise, identical columns in group 1, zero channel in group 4");
      expect_flags_set(jobs[0], 1, FLAG_RETRIED, "MMSE retry");
      expect_flags_set(jobs[0], 4, FLAG_REF_FLOOR | FLAG_SINGULAR, "MMSE zero channel");
      expect_zero_outputs(jobs[0], 4, "MMSE zero channel");
    endtask

    // the same with RZF and a regularization of zero
    task automatic test_dl_rzf_retry();
      sq_tb_job jobs[$];
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 30, 35, 1, 1));
      jobs[0].noise = 32'h0;
      dl_layout(jobs);
      identical_columns(jobs[0], 1);
      zero_channel(jobs[0], 4);
      run_batch(jobs, "RZF without regularization, identical columns in group 1, zero channel in group 4");
      expect_flags_set(jobs[0], 1, FLAG_RETRIED, "RZF retry");
      expect_flags_set(jobs[0], 4, FLAG_REF_FLOOR | FLAG_SINGULAR, "RZF zero channel");
      expect_zero_outputs(jobs[0], 4, "RZF zero channel");
    endtask

    // RETRY_LOAD 0 makes the retry fail again, in both directions
    task automatic test_retry_singular();
      sq_tb_job jobs[$];
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      set_param(REG_RETRY_LOAD, 32'h0);
      jobs.push_back(ul_job(MODE_ZF, 16, 4, 0, 3, 1, 1));
      jobs.push_back(dl_job(MODE_ZF, 16, 4, 10, 13, 1, 1));
      foreach (jobs[i]) begin
        jobs[i].layout();
        identical_columns(jobs[i], 1);
      end
      run_batch(jobs, "identical columns with RETRY_LOAD 0");
      foreach (jobs[i]) begin
        string label = $sformatf("RETRY_LOAD 0, job %0d", i);
        expect_flags_set(jobs[i], 1, FLAG_RETRIED | FLAG_SINGULAR, label);
        expect_zero_outputs(jobs[i], 1, label);
      end
    endtask

    // shapes that the other lists leave out
    task automatic test_ul_dl_shapes();
      sq_tb_job jobs[$];
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      jobs.push_back(ul_job(MODE_MMSE, 64, 2, 0, 2, 1, 2));
      jobs.push_back(ul_job(MODE_ZF, 64, 3, 5, 9, 2, 1));
      jobs.push_back(dl_job(MODE_RZF, 32, 7, 20, 22, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 32, 7, 30, 33, 4, 1));
      foreach (jobs[i]) jobs[i].layout();
      run_batch(jobs, "UL 64 x 2 and 64 x 3, DL 32 x 7");
      expect_done(jobs, "UL 64 x 2 and 64 x 3, DL 32 x 7");
    endtask

    // the downlink field checks
    task automatic test_dl_desc_invalid();
      sq_tb_job jobs[$];
      bit [31:0] causes[$];
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      for (int i = 0; i < 4; i++) begin
        jobs.push_back(dl_job(MODE_ZF, 32, 4, 4, 5, 1, 1));
        jobs[i].layout();
      end
      jobs[0].layers = 17;
      causes.push_back(INV_LAYERS);
      jobs[1].antennas = 8;
      jobs[1].layers = 9;
      causes.push_back(INV_LAYERS);
      jobs[2].mode = MODE_MMSE;
      causes.push_back(INV_MODE);
      jobs[3].layers = 0;
      jobs[3].mode = 3;
      causes.push_back(INV_LAYERS | INV_MODE);
      foreach (jobs[i]) jobs[i].derive();
      run_batch(jobs, "invalid downlink descriptors");
      foreach (jobs[i]) begin
        bit [31:0] status = memory.read32(jobs[i].desc + DESC_STATUS);
        if (int'(status[7:0]) != STATUS_INVALID || (status & 32'hff00) != causes[i])
          fail($sformatf("invalid DL job %0d: status 0x%08h, expected code 2 with causes 0x%04h", i, status,
                         causes[i]));
      end
    endtask

    // An abort once every record is in memory, while the last write response is still due, must
    // still apply. The bus model stores a record when it takes the data, so slow write responses
    // leave a window of many cycles.
    task automatic test_abort_last_record();
      sq_tb_job one[$];
      bit [31:0] irq_status, status, value;
      longint waited;
      bit found, aborted = 0;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      use_bus('{200, 100, 100, 100, 100, 10}, 4);
      for (int attempt = 0; attempt < 4 && !aborted; attempt++) begin
        sq_tb_job job = ul_job(MODE_MMSE, mid_antennas(), mid_layers(), 40 * attempt, 40 * attempt + 3, 1, 1);
        job.layout();
        one.delete();
        one.push_back(job);
        sb_clear();
        write_reg(REG_IRQ_STATUS, IRQ_ALL);
        post(job);
        kick();
        wait_all_records(job, 400000, found);
        if (!found) return;
        request_abort();
        wait_irq_status(200000, waited, irq_status);
        if (waited < 0) begin
          fail("abort after the last record: no interrupt");
          return;
        end
        status = memory.read32(job.desc + DESC_STATUS);
        if (int'(status[7:0]) == STATUS_ABORTED) begin
          aborted = 1;
          cover_outcome(STATUS_ABORTED, 0, 2);
          if (irq_status != IRQ_FAIL)
            fail($sformatf("abort after the last record: interrupt status 0x%0h", irq_status));
          void'(sb_check_terminated(job, STATUS_ABORTED, 1'b0));
          for (int g = 0; g < job.groups; g++)
          if (int'(record_word(job, g, 0) >> 16 & 32'hff) != STATUS_DONE)
            fail($sformatf("abort after the last record: record %0d not DONE", g));
        end else if (int'(status[7:0]) == STATUS_DONE) begin
          info($sformatf("abort after the last record, attempt %0d: the job completed", attempt));
          void'(sb_check_done(one));
        end else begin
          fail($sformatf("abort after the last record: status 0x%08h", status));
        end
        read_reg(REG_CTRL, value);
        if (value != 0) fail($sformatf("abort after the last record: CTRL reads 0x%0h", value));
        wait_idle(5000, waited);
        if (waited < 0) fail("abort after the last record: STATUS.IDLE not set");
        sb_check_writes_inside(one);
        enable(1'b1);
      end
      $display("abort after the last record: %s", aborted ? "ABORTED" : "every attempt completed");
    endtask

    // A channel read error on the last group, once earlier records are out. The channel blocks
    // are read well ahead of the groups, so the job uses the largest uplink block.
    task automatic test_err_chan_read_late();
      sq_tb_job job = ul_job(MODE_MMSE, 64, 8, 0, 23, 1, 1);
      sq_tb_job one[$];
      longint unsigned low, addr;
      bit [31:0] irq_status, code, value;
      longint waited;
      int first_stub;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      job.layout();
      one.push_back(job);
      sb_clear();
      low = job.h + job.h_block() * (job.groups - 1);
      err_add(6, ERR_READ, RESP_SLVERR, low, low + 64);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      post(job);
      kick();
      wait_irq_status(job_budget(one), waited, irq_status);
      if (waited < 0) begin
        fail("late channel read error: no interrupt");
        return;
      end
      if (irq_status != IRQ_FAIL) fail($sformatf("late channel read error: interrupt status 0x%0h", irq_status));
      read_reg(REG_ERR_CODE, code);
      read_err_addr(addr);
      if (code != 32'(CH_CHAN_READ | (RESP_SLVERR << ERR_RESP_SHIFT)))
        fail($sformatf("late channel read error: ERR_CODE 0x%0h", code));
      if (addr != low) fail($sformatf("late channel read error: ERR_ADDR 0x%0h, burst at 0x%0h", addr, low));
      wait_idle(5000, waited);
      if (waited < 0) fail("late channel read error: STATUS.IDLE not set");
      void'(sb_check_terminated(job, STATUS_BUS_ERROR, 1'b0));
      sb_check_writes_inside(one);
      first_stub = job.groups;
      for (int g = job.groups - 1; g >= 0; g--)
      if (int'(record_word(job, g, 0) >> 16 & 32'hff) != STATUS_DONE) first_stub = g;
      $display("late channel read error: first record not DONE is group %0d of %0d", first_stub, job.groups);
      cover_outcome(STATUS_BUS_ERROR, CH_CHAN_READ, first_stub == 0 ? 0 : first_stub < job.groups ? 1 : 2);
      read_reg(REG_CTRL, value);
      if ((value & CTRL_ENABLE) == 0) fail("late channel read error: ENABLE cleared by a job bus error");
      err_ranges.delete();
      clean_job("job after a late channel read error");
    endtask

    // An error on the read of the next descriptor while a job runs halts the ring. The running job
    // still completes, and the entry is read again after ENABLE is set.
    task automatic desc_prefetch_error(input bit after_records, output int phase);
      sq_tb_job a = ul_job(MODE_MMSE, mid_antennas(), mid_layers(), 0, 11, 1, 2);
      sq_tb_job b = ul_job(MODE_MMSE, 8, 2, 20, 21, 1, 1);
      sq_tb_job both[$];
      int tail, new_tail, seen;
      longint unsigned desc, addr, start, irq_at;
      bit [31:0] irq_status, value;
      longint waited;
      bit found;
      string label = after_records ? "descriptor error after the last record" : "descriptor error between records";
      phase = -1;
      a.layout();
      b.layout();
      both.push_back(a);
      both.push_back(b);
      sb_clear();
      err_events.delete();
      read_tail(tail);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      post(a);
      kick();
      if (after_records) wait_all_records(a, 400000, found);
      else wait_record(a, 2, 400000, found);
      if (!found) return;
      desc = desc_addr(ring_head);
      err_add(1, ERR_READ, RESP_SLVERR, desc, desc + DESC_BYTES);
      post(b);
      kick();
      start = cycle;
      while (err_events.size() == 0 && cycle - start < 400000) wait_cycles(1);
      if (err_events.size() == 0) begin
        fail($sformatf("%s: no error response", label));
        return;
      end
      phase = memory.written(a.desc + DESC_STATUS) != 0 ? 0 : records_phase(a);
      info($sformatf("%s: error response with %0d records in memory, phase %0d", label, records_written(a), phase));
      cover_outcome(-1, CH_DESC_READ, phase);
      wait_idle(400000, waited);
      if (waited < 0) fail($sformatf("%s: STATUS.IDLE not set", label));
      read_reg(REG_IRQ_STATUS, irq_status);
      write_reg(REG_IRQ_STATUS, irq_status);
      if ((irq_status & IRQ_HALT) == 0) fail($sformatf("%s: interrupt status 0x%0h without HALT", label, irq_status));
      read_reg(REG_STATUS, value);
      if ((value & STATUS_HALTED) == 0) fail($sformatf("%s: STATUS 0x%0h without HALTED", label, value));
      read_reg(REG_CTRL, value);
      if ((value & CTRL_ENABLE) != 0) fail($sformatf("%s: ENABLE still set", label));
      read_reg(REG_ERR_CODE, value);
      if (value != 32'(CH_DESC_READ | (RESP_SLVERR << ERR_RESP_SHIFT)))
        fail($sformatf("%s: ERR_CODE 0x%0h", label, value));
      read_err_addr(addr);
      if (addr != desc) fail($sformatf("%s: ERR_ADDR 0x%0h, descriptor 0x%0h", label, addr, desc));
      if (int'(memory.read32(a.desc + DESC_STATUS) & 32'hff) != STATUS_DONE)
        fail($sformatf("%s: running job status 0x%08h", label, memory.read32(a.desc + DESC_STATUS)));
      read_tail(new_tail);
      if (new_tail != ((tail + 1) & 15))
        fail($sformatf("%s: RING_TAIL %0d, expected %0d past the running job", label, new_tail, (tail + 1) & 15));

      // the entry is read again after the enable
      err_ranges.delete();
      enable(1'b0);
      enable(1'b1);
      wait_ring(job_budget(both), seen, irq_at);
      if (seen >= 0) check_last(b);
      void'(sb_check_done(both));
    endtask

    task automatic test_err_desc_prefetch();
      int phase;
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      desc_prefetch_error(1'b0, phase);
      for (int attempt = 0; attempt < 3; attempt++) begin
        desc_prefetch_error(1'b1, phase);
        if (phase == 2) break;
      end
    endtask

    // a status write error on a descriptor that failed its field checks
    task automatic test_err_status_write_invalid();
      sq_tb_job job = ul_job(MODE_MMSE, 8, 2, 0, 2, 1, 1);
      sq_tb_job one[$];
      int tail, new_tail, seen;
      longint unsigned desc, addr, irq_at;
      bit [31:0] irq_status, value;
      longint waited;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      job.layout();
      job.antennas = 12;
      job.derive();
      one.push_back(job);
      memory.clear_counts();
      wlog.delete();
      read_tail(tail);
      desc = desc_addr(ring_head);
      err_add(1, ERR_WRITE, RESP_DECERR, desc, desc + DESC_BYTES);
      post(job);
      kick();
      wait_irq_status(20000, waited, irq_status);
      if (waited < 0) begin
        fail("status write error of an invalid job: no interrupt");
        return;
      end
      cover_outcome(-1, CH_DESC_WRITE, records_phase(job));
      if ((irq_status & IRQ_HALT) == 0)
        fail($sformatf("status write error of an invalid job: interrupt status 0x%0h", irq_status));
      read_reg(REG_STATUS, value);
      if ((value & STATUS_HALTED) == 0) fail($sformatf("status write error of an invalid job: STATUS 0x%0h", value));
      read_reg(REG_CTRL, value);
      if ((value & CTRL_ENABLE) != 0) fail("status write error of an invalid job: ENABLE still set");
      read_tail(new_tail);
      if (new_tail != tail) fail($sformatf("status write error of an invalid job: RING_TAIL moved to %0d", new_tail));
      read_reg(REG_ERR_CODE, value);
      if (value != 32'(CH_DESC_WRITE | (RESP_DECERR << ERR_RESP_SHIFT)))
        fail($sformatf("status write error of an invalid job: ERR_CODE 0x%0h", value));
      read_err_addr(addr);
      if (addr != desc + 'h20)
        fail($sformatf("status write error of an invalid job: ERR_ADDR 0x%0h, burst at 0x%0h", addr, desc + 'h20));
      sb_check_writes_inside(one);

      // the entry runs again after the enable and completes as INVALID
      err_ranges.delete();
      enable(1'b0);
      enable(1'b1);
      wait_ring(20000, seen, irq_at);
      value = memory.read32(job.desc + DESC_STATUS);
      if (value[15:0] != 16'(STATUS_INVALID | INV_ANT))
        fail($sformatf("status write error of an invalid job: status 0x%08h after the enable", value));
      clean_job("job after a status write error");
    endtask

    // an error response to the last record only, reported to the job queue just before the job ends
    task automatic test_err_record_last();
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      bus_error_case("DECERR on the last record", CH_REC_WRITE, 4, ERR_WRITE, RESP_DECERR, 3, 15);
      clean_job("job after an error on the last record");
    endtask

    // ENABLE cleared while a descriptor read is outstanding, so its error response is ignored
    task automatic test_err_desc_discarded();
      sq_tb_job jobs[$];
      longint unsigned desc, start, disabled_at, irq_at;
      bit [31:0] value;
      longint waited;
      int tail, new_tail, reads, done, seen;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      use_bus('{200, 100, 100, 100, 5, 100}, 4);
      jobs.push_back(ul_job(MODE_MMSE, 8, 2, 0, 2, 1, 1));
      jobs[0].layout();
      memory.clear_counts();
      wlog.delete();
      err_events.delete();
      read_tail(tail);
      desc = desc_addr(ring_head);
      err_add(1, ERR_READ, RESP_SLVERR, desc, desc + DESC_BYTES);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      post(jobs[0]);
      kick();
      start = cycle;
      do begin
        wait_cycles(1);
        reads = desc_read_count(desc, done);
      end while (reads == 0 && cycle - start < 1000);
      if (reads == 0) begin
        fail("discarded descriptor: no read");
        return;
      end
      enable(1'b0);
      disabled_at = cycle;
      while (err_events.size() == 0 && cycle - start < 20000) wait_cycles(1);
      if (err_events.size() == 0 || err_events[0].cycle <= disabled_at) begin
        fail($sformatf("discarded descriptor: error response %s the disable",
                       err_events.size() == 0 ? "missing after" : "before"));
        return;
      end
      wait_idle(5000, waited);
      if (waited < 0) fail("discarded descriptor: STATUS.IDLE not set");
      read_reg(REG_IRQ_STATUS, value);
      if (value != 0) fail($sformatf("discarded descriptor: interrupt status 0x%0h", value));
      read_reg(REG_STATUS, value);
      if ((value & STATUS_HALTED) != 0) fail($sformatf("discarded descriptor: STATUS 0x%0h with HALTED", value));
      read_reg(REG_ERR_CODE, value);
      if (value != 0) fail($sformatf("discarded descriptor: ERR_CODE 0x%0h", value));
      read_tail(new_tail);
      if (new_tail != tail) fail($sformatf("discarded descriptor: RING_TAIL moved to %0d", new_tail));

      // the entry is read again after the enable and runs
      err_ranges.delete();
      enable(1'b1);
      wait_ring(job_budget(jobs), seen, irq_at);
      if (seen >= 0) check_last(jobs[0]);
      if (desc_read_count(desc, done) < 2) fail("discarded descriptor: the entry was not read again");
      void'(sb_check_done(jobs));
    endtask

    function automatic void list_cover_tests();
      $display("ul_mmse_retry dl_rzf_retry retry_singular ul_dl_shapes dl_desc_invalid abort_last_record");
      $display("err_chan_read_late err_desc_prefetch err_status_write_invalid err_record_last");
      $display("err_desc_discarded");
    endfunction

    task automatic run_cover_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "ul_mmse_retry": test_ul_mmse_retry();
        "dl_rzf_retry": test_dl_rzf_retry();
        "retry_singular": test_retry_singular();
        "ul_dl_shapes": test_ul_dl_shapes();
        "dl_desc_invalid": test_dl_desc_invalid();
        "abort_last_record": test_abort_last_record();
        "err_chan_read_late": test_err_chan_read_late();
        "err_desc_prefetch": test_err_desc_prefetch();
        "err_status_write_invalid": test_err_status_write_invalid();
        "err_record_last": test_err_record_last();
        "err_desc_discarded": test_err_desc_discarded();
        default: found = 1'b0;
      endcase
    endtask
