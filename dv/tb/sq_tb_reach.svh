    // total R-channel stalls of the two sample managers
    function automatic longint unsigned sample_r_stalls();
      return port_stats[PORT_M0].r_stalled + port_stats[PORT_M1].r_stalled;
    endfunction

    // Aborts a job a few cycles after the record builder has started reading the SINR values of
    // a record, so that the termination arrives while the read is in progress. That group has not
    // been issued and must get an ABORTED record.
    task automatic record_read_abort(input sq_tb_job job, input int record, input int delay,
                                     output bit reached);
      sq_tb_job one[$];
      longint unsigned start, reads, terms;
      bit [31:0] irq_status, status, value;
      longint waited;
      int phase, group;
      reached = 0;
      one.push_back(job);
      sb_clear();
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      reads = record_reads;
      terms = record_read_terms;
      post(job);
      kick();
      start = cycle;
      while (record_reads <= reads + longint'(record) && cycle - start < 400000) wait_cycles(1);
      if (record_reads <= reads + longint'(record)) begin
        fail($sformatf("record read %0d never started", record));
        return;
      end
      wait_cycles(delay);
      phase = records_phase(job);
      request_abort();
      wait_irq_status(200000, waited, irq_status);
      if (waited < 0) begin
        fail($sformatf("abort during record read %0d: no interrupt", record));
        return;
      end
      reached = record_read_terms > terms;
      group = record_read_term_group;
      if (reached)
        $display("record read abort: %s, delay %0d, termination while the record of group %0d was read",
                 job.shape(), delay, group);
      else $display("record read abort: %s, delay %0d, termination outside a record read", job.shape(), delay);
      status = memory.read32(job.desc + DESC_STATUS);
      if (int'(status[7:0]) != STATUS_ABORTED) begin
        fail($sformatf("abort during record read %0d: status 0x%08h", record, status));
        return;
      end
      cover_outcome(STATUS_ABORTED, 0, phase);
      if (irq_status != IRQ_FAIL) fail($sformatf("abort during a record read: interrupt status 0x%0h", irq_status));
      read_reg(REG_CTRL, value);
      if (value != 0) fail($sformatf("abort during a record read: CTRL reads 0x%0h", value));
      wait_idle(5000, waited);
      if (waited < 0) fail("abort during a record read: STATUS.IDLE not set");
      void'(sb_check_terminated(job, STATUS_ABORTED, 1'b0));
      sb_check_writes_inside(one);
      if (reached) begin
        int code = int'(record_word(job, group, 0) >> 16 & 32'hff);
        if (code != STATUS_ABORTED)
          fail($sformatf("group %0d, read when the abort arrived, has record status %0d", group, code));
        if (group > 0 && int'(record_word(job, group - 1, 0) >> 16 & 32'hff) != STATUS_DONE)
          fail($sformatf("group %0d, issued before the abort, has no DONE record", group - 1));
      end
      enable(1'b1);
    endtask

    function automatic sq_tb_job record_dl_job();
      sq_tb_job dl[$];
      dl.push_back(dl_job(MODE_ZF, mid_antennas(), mid_layers(), 0, 15, 1, 1));
      dl_layout(dl);
      return dl[0];
    endfunction

    task automatic test_abort_record_read();
      int ul_hits = 0, dl_hits = 0;
      bit reached;
      set_watchdog(6000000);
      bring_up(RING_LOG2);

      // the uplink reads eight SINR values, the downlink sixteen
      for (int delay = 0; delay < 4; delay++) begin
        record_read_abort(abort_job(), 2 + 3 * delay, delay, reached);
        ul_hits += int'(reached);
      end
      for (int delay = 0; delay < 8; delay += 2) begin
        record_read_abort(record_dl_job(), 2 + delay, delay, reached);
        dl_hits += int'(reached);
      end
      if (ul_hits == 0) fail("no uplink termination arrived while a record was read");
      if (dl_hits == 0) fail("no downlink termination arrived while a record was read");
      clean_job("job after the record read aborts");
    endtask

    // Under heavy backpressure RVALID is offered in one cycle of five, so RREADY falls only when
    // several beats in a row meet a landing queue held by array reads of its bank. A long job
    // with many detection passes gives that a chance, and further jobs run until it happens.
    task automatic test_ul_heavy_rready();
      longint unsigned stalls = sample_r_stalls();
      set_watchdog(20000000);
      bring_up(RING_LOG2);
      use_bus(BUS_HEAVY, 1);
      for (int attempt = 0; attempt < 3 && sample_r_stalls() == stalls; attempt++) begin
        sq_tb_job jobs[$];
        if (dim < 16) jobs.push_back(ul_job(MODE_MMSE, 64, 8, 40 * attempt, 40 * attempt + 5, 1, 14));
        else jobs.push_back(ul_job(MODE_MMSE, 64, 8, 40 * attempt, 40 * attempt + 23, 1, 14));
        jobs[0].layout();
        sb_clear();
        run_batch(jobs, $sformatf("heavy backpressure, attempt %0d", attempt));
        $display("heavy backpressure, attempt %0d: %0d R stalls on the sample managers", attempt,
                 sample_r_stalls() - stalls);
      end
      print_bus_stats();
      if (sample_r_stalls() == stalls) fail("RREADY never held a sample read beat under heavy backpressure");
    endtask

    function automatic void list_reach_tests();
      $display("abort_record_read ul_heavy_rready");
    endfunction

    task automatic run_reach_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "abort_record_read": test_abort_record_read();
        "ul_heavy_rready": test_ul_heavy_rready();
        default: found = 1'b0;
      endcase
    endtask
