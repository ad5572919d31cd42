    // identical user columns in the failing groups, one all-zero group that never counts
    function automatic void retry_channels(sq_tb_job job, int failing[$], int zero_group);
      foreach (failing[i]) identical_columns(job, failing[i]);
      if (zero_group >= 0) zero_channel(job, zero_group);
    endfunction

    // the first grants failing groups are retried, the later ones delivered with zero outputs and
    // the ZF loading of their first inversion
    function automatic void expect_allowance(sq_tb_job job, int failing[$], int zero_group, int grants,
                                             string label);
      for (int g = 0; g < job.groups; g++) begin
        bit [7:0] want = 8'h00;
        int rank = -1;
        foreach (failing[i]) if (failing[i] == g) rank = i;
        if (rank >= 0) want = rank < grants ? FLAG_RETRIED : FLAG_SINGULAR | FLAG_RETRY_DENIED;
        if (g == zero_group) want = FLAG_REF_FLOOR | FLAG_SINGULAR;
        if (record_flags(job, g) != want)
          fail($sformatf("%s: record of group %0d has flags 0x%02h, expected 0x%02h", label, g,
                         record_flags(job, g), want));
        if (rank >= grants) begin
          if (record_word(job, g, REC_LAMBDA) != 0)
            fail($sformatf("%s: denied group %0d has loading 0x%08h, expected its first loading 0", label, g,
                           record_word(job, g, REC_LAMBDA)));
          expect_zero_outputs(job, g, label);
        end
      end
    endfunction

    function automatic bit [7:0] allowance_flags(int failing, int grants, bit zero_group);
      bit [7:0] flags = zero_group ? FLAG_REF_FLOOR | FLAG_SINGULAR : 8'h00;
      if (grants > 0 && failing > 0) flags |= FLAG_RETRIED;
      if (failing > grants) flags |= FLAG_SINGULAR | FLAG_RETRY_DENIED;
      return flags;
    endfunction

    task automatic expect_retries(input bit [31:0] retries_start, input int want, input string label);
      bit [31:0] after;
      read_retries(after);
      if (after - retries_start != 32'(want))
        fail($sformatf("%s: CNT_RETRY advanced by %0d, expected %0d", label, after - retries_start, want));
    endtask

    // more failing groups than RETRY_MAX in one job, and a later job with its own allowance
    task automatic retry_allowance_case(input int dir, input string label);
      sq_tb_job jobs[$];
      int failing[$] = '{1, 4, 5, 8, 10};
      int second[$] = '{0, 2};
      int none[$];
      bit [31:0] retries_start;
      int n = dir == DIR_UL ? mid_antennas() : 16, l = dir == DIR_UL ? mid_layers() : 4;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      set_param(REG_RETRY_MAX, 2);
      if (dir == DIR_UL) begin
        jobs.push_back(ul_job(MODE_ZF, n, l, 0, 11, 1, 2));
        jobs.push_back(ul_job(MODE_MMSE, n, l, 20, 23, 1, 2));
        jobs.push_back(ul_job(MODE_ZF, n, l, 30, 33, 1, 2));
      end else begin
        jobs.push_back(dl_job(MODE_ZF, n, l, 0, 11, 1, 2));
        jobs.push_back(dl_job(MODE_RZF, n, l, 20, 23, 1, 2));
        jobs.push_back(dl_job(MODE_ZF, n, l, 30, 33, 1, 2));
      end
      foreach (jobs[i]) jobs[i].layout();
      retry_channels(jobs[0], failing, 3);
      retry_channels(jobs[2], second, -1);
      read_retries(retries_start);
      run_batch(jobs, label);
      expect_retries(retries_start, 4, label);
      expect_allowance(jobs[0], failing, 3, 2, $sformatf("%s, job 0", label));
      expect_allowance(jobs[1], none, -1, 0, $sformatf("%s, job 1", label));
      expect_allowance(jobs[2], second, -1, 2, $sformatf("%s, job 2", label));
      if (jobs[0].status_word[15:8] != allowance_flags(5, 2, 1'b1))
        fail($sformatf("%s: job 0 status word 0x%08h, expected flags 0x%02h", label, jobs[0].status_word,
                       allowance_flags(5, 2, 1'b1)));
      $display("%s: job 0 status 0x%08h, array cycles %0d, inversion cycles %0d", label,
               jobs[0].status_word, jobs[0].model_array, jobs[0].model_inv);
    endtask

    // a job posted once its predecessor runs with the new RETRY_MAX, which keeps its own
    task automatic retry_max_while_running();
      sq_tb_job a = ul_job(MODE_ZF, mid_antennas(), mid_layers(), 0, 23, 1, 2);
      sq_tb_job b = ul_job(MODE_ZF, mid_antennas(), mid_layers(), 40, 47, 1, 2);
      sq_tb_job jobs[$];
      int a_failing[$] = '{3, 9, 15, 21};
      int b_failing[$] = '{1, 3, 5, 7};
      bit [31:0] retries_start, value;
      longint unsigned start, irq_at;
      int seen;
      string label = "RETRY_MAX written while the previous job runs";
      a.layout();
      b.layout();
      retry_channels(a, a_failing, -1);
      retry_channels(b, b_failing, -1);
      jobs.push_back(a);
      jobs.push_back(b);
      sb_clear();
      read_retries(retries_start);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      set_param(REG_RETRY_MAX, 0);
      post(a);
      kick();
      start = cycle;
      do read_reg(REG_STATUS, value); while ((value & STATUS_BUSY) == 0 && cycle - start < 20000);
      if ((value & STATUS_BUSY) == 0) fail($sformatf("%s: the first job never ran", label));

      // b's entry is posted after the write, so it cannot have been fetched and costed retries_start it
      set_param(REG_RETRY_MAX, 3);
      read_reg(REG_STATUS, value);
      info($sformatf("%s: STATUS 0x%0h after the write, %0d records of the first job in memory", label,
                     value, records_written(a)));
      post(b);
      kick();
      wait_ring(job_budget(jobs), seen, irq_at);
      if (seen < 0) return;
      check_last(b);
      void'(sb_check_done(jobs));
      expect_retries(retries_start, 3, label);
      expect_allowance(a, a_failing, -1, 0, $sformatf("%s, RETRY_MAX 0", label));
      expect_allowance(b, b_failing, -1, 3, $sformatf("%s, RETRY_MAX 3", label));
    endtask

    // the same job refused with one retry in its cost and accepted without
    task automatic retry_max_admission();
      sq_tb_job probe = ul_job(MODE_MMSE, mid_antennas(), mid_layers(), 0, 3, 1, 1);
      sq_tb_job refused[$];
      sq_tb_job accepted[$];
      longint unsigned array_cycles, inv, bound;
      bit [31:0] slot_len;
      set_param(REG_RETRY_MAX, 0);
      array_cycles = probe.expected_cost(inv);
      bound = array_cycles > inv ? array_cycles : inv;
      slot_len = 32'((bound * 10 + 8) / 9);
      set_param(REG_SLOT_LEN, slot_len);
      set_param(REG_RETRY_MAX, 1);
      array_cycles = probe.expected_cost(inv);
      $display("retry admission: SLOT_LEN %0d, job costs %0d without a retry and %0d/%0d with one", slot_len,
               bound, array_cycles, inv);
      refused.push_back(ul_job(MODE_MMSE, mid_antennas(), mid_layers(), 0, 3, 1, 1));
      refused[0].slot = 5;
      refused[0].layout();
      sb_clear();
      run_batch(refused, "RETRY_MAX 1 takes the job over its slot");
      if (int'(refused[0].status_word[7:0]) != STATUS_REFUSED)
        fail($sformatf("retry admission: model status 0x%08h with RETRY_MAX 1, expected REFUSED",
                       refused[0].status_word));
      set_param(REG_RETRY_MAX, 0);
      accepted.push_back(ul_job(MODE_MMSE, mid_antennas(), mid_layers(), 0, 3, 1, 1));
      accepted[0].slot = 6;
      accepted[0].layout();
      sb_clear();
      run_batch(accepted, "RETRY_MAX 0 fits the same job");
      if (int'(accepted[0].status_word[7:0]) != STATUS_DONE)
        fail($sformatf("retry admission: model status 0x%08h with RETRY_MAX 0, expected DONE",
                       accepted[0].status_word));
      set_param(REG_SLOT_LEN, SLOT_LEN_RESET);
    endtask

    task automatic test_retry_max_zero();
      sq_tb_job jobs[$];
      int failing[$] = '{2, 6};
      bit [31:0] retries_start;
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      set_param(REG_RETRY_MAX, 0);
      jobs.push_back(ul_job(MODE_ZF, mid_antennas(), mid_layers(), 0, 7, 1, 2));
      if (dim >= 16) jobs.push_back(dl_job(MODE_ZF, 16, 4, 10, 17, 1, 2));
      foreach (jobs[i]) begin
        jobs[i].layout();
        retry_channels(jobs[i], failing, -1);
      end
      read_retries(retries_start);
      run_batch(jobs, "RETRY_MAX 0");
      expect_retries(retries_start, 0, "RETRY_MAX 0");
      foreach (jobs[i]) expect_allowance(jobs[i], failing, -1, 0, $sformatf("RETRY_MAX 0, job %0d", i));
      retry_max_while_running();
      retry_max_admission();
    endtask

    function automatic void list_retry_tests();
      $display("ul_retry_allowance dl_retry_allowance retry_max_zero");
    endfunction

    task automatic run_retry_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "ul_retry_allowance": retry_allowance_case(DIR_UL, "uplink retry allowance 2");
        "dl_retry_allowance": retry_allowance_case(DIR_DL, "downlink retry allowance 2");
        "retry_max_zero": test_retry_max_zero();
        default: found = 1'b0;
      endcase
    endtask
