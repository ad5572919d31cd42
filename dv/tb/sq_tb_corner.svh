    // nominal channel rms 2^-6, noise for 30 dB SNR per antenna
    localparam real RMS_NOMINAL = 0.015625;
    localparam bit [31:0] NOISE_NOMINAL = 32'h3483_126f;
    localparam bit [31:0] NOISE_WEAK = 32'h2f86_694a;

    function automatic real gaussian();
      real u1 = (real'($urandom) + 1.0) / 4294967297.0;
      real u2 = real'($urandom) / 4294967296.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    function automatic bit [15:0] q15(real value);
      longint scaled = longint'(value * 32768.0);
      if (scaled > 32767) scaled = 32767;
      if (scaled < -32768) scaled = -32768;
      return scaled[15:0];
    endfunction

    // i.i.d. CN(0, rms^2) coefficients in Q1.15 for every group
    function automatic void rayleigh_channel(sq_tb_job job, real rms);
      for (int g = 0; g < job.groups; g++)
      for (int i = 0; i < job.antennas * job.layers; i++)
      memory.write32(job.h + job.h_block() * g + 4 * i,
                     {q15(gaussian() * rms / $sqrt(2.0)), q15(gaussian() * rms / $sqrt(2.0))});
    endfunction

    task automatic read_retries(output bit [31:0] value);
      read_reg(REG_CNT_RETRY, value);
    endtask

    function automatic bit [7:0] record_flags(sq_tb_job job, int g);
      return record_word(job, g, 0) >> 24;
    endfunction

    // every group flagged as listed, every other group without flags
    function automatic void expect_flags(sq_tb_job job, int flagged, bit [7:0] flags, string label);
      for (int g = 0; g < job.groups; g++) begin
        bit [7:0] want = g == flagged ? flags : 8'h00;
        if (record_flags(job, g) != want)
          fail($sformatf("%s: record of group %0d has flags 0x%02h, expected 0x%02h", label, g,
                         record_flags(job, g), want));
      end
    endfunction

    function automatic void expect_zero_outputs(sq_tb_job job, int g, string label);
      span_t spans[$];
      group_output_spans(job, g, spans);
      foreach (spans[i])
      for (longint unsigned addr = spans[i].low; addr < spans[i].high; addr += 4)
      if (memory.read32(addr) != 0) begin
        fail($sformatf("%s: group %0d output at 0x%0h is 0x%08h, expected 0", label, g, addr,
                       memory.read32(addr)));
        return;
      end
    endfunction

    // two identical user columns under ZF, one failed pivot and one retry with added loading
    task automatic test_ul_identical_zf();
      sq_tb_job jobs[$];
      bit [31:0] retries_before, retries_after, lambda;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      jobs.push_back(ul_job(MODE_MMSE, 16, 4, 0, 2, 1, 2));
      jobs.push_back(ul_job(MODE_ZF, 32, 4, 10, 14, 1, 2));
      jobs.push_back(ul_job(MODE_MMSE, 16, 4, 3, 5, 1, 2));
      foreach (jobs[i]) jobs[i].layout();
      identical_columns(jobs[1], 2);
      read_retries(retries_before);
      run_batch(jobs, "identical user columns in group 2 under ZF");
      read_retries(retries_after);
      if (retries_after - retries_before != 1) fail($sformatf("CNT_RETRY advanced by %0d, expected one retry", retries_after - retries_before));
      expect_flags(jobs[1], 2, FLAG_RETRIED, "identical columns");
      lambda = record_word(jobs[1], 2, REC_LAMBDA);
      if (lambda[31] || lambda[30:23] == 0) fail($sformatf("retried group loading 0x%08h is not positive", lambda));
      if (jobs[1].status_word[15:8] != FLAG_RETRIED)
        fail($sformatf("status word 0x%08h, expected the RETRIED flag alone", jobs[1].status_word));
      $display("identical columns: retried group loading 0x%08h, CNT_RETRY %0d", lambda, retries_after);
    endtask

    // one layer, with ordinary jobs before and after
    task automatic test_ul_layers_one();
      sq_tb_job jobs[$];
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      jobs.push_back(ul_job(MODE_MMSE, 16, 4, 0, 3, 1, 2));
      jobs.push_back(ul_job(MODE_MMSE, 64, 1, 20, 26, 2, 3));
      jobs.push_back(ul_job(MODE_ZF, 8, 1, 40, 43, 1, 2));
      jobs.push_back(ul_job(MODE_ZF, 32, 1, 50, 58, 4, 1));
      jobs.push_back(ul_job(MODE_MMSE, 16, 4, 4, 7, 1, 2));
      foreach (jobs[i]) jobs[i].layout();
      run_batch(jobs, "one layer between ordinary jobs");
      for (int i = 1; i <= 3; i++)
      for (int g = 0; g < jobs[i].groups; g++)
      for (int offset = 'h44; offset < 'h80; offset += 4)
      if (record_word(jobs[i], g, offset) != 0) begin
        fail($sformatf("one layer: job %0d group %0d record word 0x%02h is not 0", i, g, offset));
        break;
      end
    endtask

    // a square 8 x 8 ZF job, with ordinary jobs before and after
    task automatic test_ul_square_8x8_zf();
      sq_tb_job jobs[$];
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      jobs.push_back(ul_job(MODE_MMSE, 16, 4, 0, 3, 1, 2));
      jobs.push_back(ul_job(MODE_ZF, 8, 8, 100, 107, 1, 4));
      jobs.push_back(ul_job(MODE_ZF, 8, 8, 200, 205, 2, 2));
      jobs.push_back(ul_job(MODE_MMSE, 16, 4, 4, 7, 1, 2));
      foreach (jobs[i]) jobs[i].layout();
      rayleigh_channel(jobs[1], RMS_NOMINAL * 8);
      run_batch(jobs, "square 8 x 8 ZF between ordinary jobs");
    endtask

    // an all-zero channel group between ordinary groups, under MMSE and ZF
    task automatic test_ul_zero_group();
      sq_tb_job jobs[$];
      bit [31:0] retries_before, retries_after;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      jobs.push_back(ul_job(MODE_MMSE, 16, 4, 0, 6, 1, 2));
      jobs.push_back(ul_job(MODE_ZF, 16, 4, 10, 16, 1, 2));
      jobs.push_back(ul_job(MODE_MMSE, 64, 8, 20, 24, 1, 1));
      jobs.push_back(ul_job(MODE_ZF, 64, 8, 30, 34, 1, 1));
      foreach (jobs[i]) begin
        jobs[i].layout();
        zero_channel(jobs[i], 3);
      end
      read_retries(retries_before);
      run_batch(jobs, "all-zero channel in group 3, MMSE and ZF");
      read_retries(retries_after);
      if (retries_after != retries_before) fail($sformatf("CNT_RETRY advanced by %0d, an all-zero group is not retried", retries_after - retries_before));
      foreach (jobs[i]) begin
        string label = $sformatf("zero channel, job %0d", i);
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

    // Rayleigh channels 30 dB below the nominal level are never flagged
    task automatic test_ul_weak_rayleigh();
      sq_tb_job jobs[$];
      bit [31:0] retries_before, retries_after;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      for (int mode = 0; mode < 2; mode++) begin
        jobs.push_back(ul_job(mode, 64, 8, 0, 11, 1, 1));
        jobs[mode].noise = NOISE_WEAK;
        jobs[mode].layout();
        rayleigh_channel(jobs[mode], RMS_NOMINAL / 31.6);
      end
      read_retries(retries_before);
      run_batch(jobs, "Rayleigh 30 dB below the nominal level");
      read_retries(retries_after);
      if (retries_after != retries_before) fail($sformatf("CNT_RETRY advanced by %0d on weak channels", retries_after - retries_before));
      foreach (jobs[i]) expect_flags(jobs[i], -1, 8'h00, $sformatf("weak Rayleigh, mode %0d", i));
    endtask

    // one singular group in the middle of a run that keeps every matrix slot busy
    task automatic test_ul_singular_batch();
      sq_tb_job jobs[$];
      bit [31:0] retries_before, retries_after;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      jobs.push_back(ul_job(MODE_ZF, 16, 8, 0, 23, 1, 1));
      jobs[0].layout();
      rayleigh_channel(jobs[0], RMS_NOMINAL * 8);
      identical_columns(jobs[0], 11);
      read_retries(retries_before);
      run_batch(jobs, "singular group 11 of 24");
      read_retries(retries_after);
      if (retries_after - retries_before != 1) fail($sformatf("CNT_RETRY advanced by %0d, expected one retry", retries_after - retries_before));
      expect_flags(jobs[0], 11, FLAG_RETRIED, "singular batch");
    endtask

    // per-phase counters of a job without stalls against its admitted array cycles, which the
    // admission section states as an upper bound of what the passes occupy
    task automatic test_ul_phase_counters();
      sq_tb_job jobs[$];
      bit [31:0] start[3], stop[3];
      bit [11:0] counters[3] = '{REG_CNT_GRAM, REG_CNT_FILTER, REG_CNT_DETECT};
      string names[3] = '{"CNT_GRAM", "CNT_FILTER", "CNT_DETECT"};
      longint unsigned used = 0;
      sq_tb_job job;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      job = ul_job(MODE_MMSE, 64, 8, 0, 9, 1, 12);
      job.layout();
      jobs.push_back(job);
      foreach (counters[i]) read_reg(counters[i], start[i]);
      run_batch(jobs, "64 x 8 without stalls");
      foreach (counters[i]) begin
        read_reg(counters[i], stop[i]);
        $display("%s: %0d cycles", names[i], stop[i] - start[i]);
        if (stop[i] == start[i]) fail($sformatf("%s did not count", names[i]));
        used += longint'(stop[i] - start[i]);
      end
      $display("phase counters sum to %0d cycles, admitted %0d", used, job.cost_array);
      if (used > job.cost_array)
        fail($sformatf("phase counters sum to %0d cycles, above the admitted %0d", used, job.cost_array));
    endtask

    // abort while a retry is in flight
    task automatic test_abort_retry();
      sq_tb_job job = ul_job(MODE_ZF, 16, 4, 0, 23, 1, 2);
      sq_tb_job one[$];
      sq_tb_job next[$];
      bit [31:0] retries_before, retries, irq_status, value;
      longint unsigned start, aborted_at;
      longint waited;
      int phase;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      job.layout();
      for (int g = 4; g < job.groups; g++) identical_columns(job, g);
      one.push_back(job);
      sb_clear();
      read_retries(retries_before);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      post(job);
      kick();
      start = cycle;
      do read_retries(retries); while (retries == retries_before && cycle - start < 200000);
      if (retries == retries_before) begin
        fail("no retry seen");
        return;
      end
      phase = records_phase(job);
      request_abort();
      aborted_at = cycle;
      info($sformatf("abort written with CNT_RETRY at %0d, %0d records in memory", retries - retries_before,
                     records_written(job)));
      wait_irq_status(200000, waited, irq_status);
      if (waited < 0) begin
        fail("abort during a retry: no interrupt");
        return;
      end
      $display("abort during a retry: interrupt %0d cycles after the abort", cycle - aborted_at);
      cover_outcome(STATUS_ABORTED, 0, phase);
      if (irq_status != IRQ_FAIL) fail($sformatf("abort during a retry: interrupt status 0x%0h", irq_status));
      read_reg(REG_CTRL, value);
      if (value != 0) fail($sformatf("abort during a retry: CTRL reads 0x%0h", value));
      wait_idle(5000, waited);
      if (waited < 0) fail("abort during a retry: STATUS.IDLE not set");
      void'(sb_check_terminated(job, STATUS_ABORTED, 1'b0));
      sb_check_writes_inside(one);
      // RETRY_MAX at reset grants groups 4 to 11 their retry and denies the later ones
      for (int g = 0; g < job.groups; g++)
      if (int'(record_word(job, g, 0) >> 16 & 32'hff) == STATUS_DONE &&
          record_flags(job, g) != (g < 4 ? 8'h00 : g < 4 + int'(regs.retry_max) ? FLAG_RETRIED :
                                   FLAG_SINGULAR | FLAG_RETRY_DENIED))
        fail($sformatf("abort during a retry: group %0d flags 0x%02h", g, record_flags(job, g)));

      enable(1'b1);
      next.push_back(ul_job(MODE_ZF, 16, 4, 0, 3, 1, 1));
      next[0].layout();
      identical_columns(next[0], 1);
      sb_clear();
      run_batch(next, "ZF job with a retry after the abort");
    endtask

    // the record area unmapped from group 200 on, one record write per group
    task automatic test_err_record_unmapped();
      sq_tb_job job = ul_job(MODE_MMSE, 8, 2, 0, 219, 1, 1);
      sq_tb_job one[$];
      int tail, new_tail;
      bit [31:0] irq_status, code;
      longint unsigned addr;
      longint waited;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      job.layout();
      one.push_back(job);
      sb_clear();
      err_add(4, ERR_WRITE, RESP_DECERR, job.rec + REC_BYTES * 200, job.rec + longint'(REC_BYTES) * job.groups);
      read_tail(tail);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      post(job);
      kick();
      wait_irq_status(job_budget(one), waited, irq_status);
      if (waited < 0) begin
        fail("unmapped records: no interrupt");
        return;
      end
      cover_outcome(STATUS_BUS_ERROR, CH_REC_WRITE, 1);
      if (irq_status != IRQ_FAIL) fail($sformatf("unmapped records: interrupt status 0x%0h", irq_status));
      read_tail(new_tail);
      if (new_tail != ((tail + 1) & 15)) fail($sformatf("unmapped records: RING_TAIL %0d", new_tail));
      read_reg(REG_ERR_CODE, code);
      read_err_addr(addr);
      if (code != 32'(CH_REC_WRITE | (RESP_DECERR << ERR_RESP_SHIFT)))
        fail($sformatf("unmapped records: ERR_CODE 0x%0h", code));
      // write responses return in any order across ids, so the first error need not be group 200's
      if (err_events.size() == 0 || err_events[0].addr != addr || addr < job.rec + REC_BYTES * 200)
        fail($sformatf("unmapped records: ERR_ADDR 0x%0h, first error response for 0x%0h, record of group 200 at 0x%0h",
                       addr, err_events.size() != 0 ? err_events[0].addr : 0, job.rec + REC_BYTES * 200));
      wait_idle(5000, waited);
      if (waited < 0) fail("unmapped records: STATUS.IDLE not set");
      void'(sb_check_terminated(job, STATUS_BUS_ERROR, 1'b1));
      sb_check_writes_inside(one);
      for (int g = 0; g < job.groups; g++) begin
        longint unsigned unwritten = 0;
        int bursts = 0;
        foreach (wlog[i])
        if (wlog[i].addr >= job.rec + longint'(REC_BYTES) * g && wlog[i].addr < job.rec + longint'(REC_BYTES) * g + 64)
          bursts++;
        if (bursts != 1) fail($sformatf("unmapped records: %0d record bursts start in group %0d", bursts, g));
        if (sb_check_group_outputs(job, g, 1'b1, unwritten) != 0 || unwritten != 0)
          fail($sformatf("unmapped records: group %0d outputs", g));
        if (g < 200 && int'(record_word(job, g, 0) >> 16 & 32'hff) != STATUS_DONE)
          fail($sformatf("unmapped records: record %0d not DONE", g));
      end
      err_ranges.delete();
      clean_job("job after unmapped records");
    endtask

    // the reference shape on the layout size
    task automatic test_d4_ul_64x8();
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      run_one(MODE_MMSE, 64, 8, 0, 3, 1, 2, "64 x 8 at D = 4");
    endtask

    function automatic void list_corner_tests();
      $display("ul_identical_zf ul_layers_one ul_square_8x8_zf ul_zero_group ul_weak_rayleigh");
      $display("ul_singular_batch ul_phase_counters abort_retry err_record_unmapped d4_ul_64x8");
    endfunction

    task automatic run_corner_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "ul_identical_zf": test_ul_identical_zf();
        "ul_layers_one": test_ul_layers_one();
        "ul_square_8x8_zf": test_ul_square_8x8_zf();
        "ul_zero_group": test_ul_zero_group();
        "ul_weak_rayleigh": test_ul_weak_rayleigh();
        "ul_singular_batch": test_ul_singular_batch();
        "ul_phase_counters": test_ul_phase_counters();
        "abort_retry": test_abort_retry();
        "err_record_unmapped": test_err_record_unmapped();
        "d4_ul_64x8": test_d4_ul_64x8();
        default: found = 1'b0;
      endcase
    endtask
