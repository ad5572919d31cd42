    // Job changes while the last detection pass of a job has folds without elements. At D = 4 a
    // group of N = 64, L = 6 and 12 elements takes one full pass and one of four elements, whose
    // last two folds hold nothing.
    task automatic test_d4_fold_credit();
      sq_tb_job jobs[$];
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      for (int i = 0; i < 10; i++) jobs.push_back(ul_job(MODE_MMSE, 64, 6, 0, 0, 1, 1));
      foreach (jobs[i]) jobs[i].layout();
      run_batch(jobs, "ten 64 x 6 single-group jobs");
      expect_done(jobs, "ten 64 x 6 single-group jobs");

      // the same passes ahead of downlink jobs, whose precoding windows at N = 8 also end short
      jobs.delete();
      sb_clear();
      for (int i = 0; i < 6; i++) begin
        if (i % 2 == 0) jobs.push_back(ul_job(MODE_MMSE, 64, 6, 0, 0, 1, 1));
        else jobs.push_back(dl_job(i % 4 == 1 ? MODE_ZF : MODE_RZF, 8, 2, 0, 0, 1, 1));
      end
      foreach (jobs[i]) jobs[i].layout();
      run_batch(jobs, "uplink 64 x 6 and downlink 8 x 2 in turn");
      expect_done(jobs, "uplink 64 x 6 and downlink 8 x 2 in turn");
    endtask

    // an invalid descriptor of another shape or direction between the jobs
    task automatic test_d4_fold_invalid();
      sq_tb_job jobs[$];
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      for (int i = 0; i < 6; i++) begin
        jobs.push_back(ul_job(MODE_MMSE, 64, 6, 0, 0, 1, 1));
        if (i == 4) jobs.push_back(dl_job(MODE_ZF, 16, 2, 0, 0, 1, 1));
        else jobs.push_back(ul_job(MODE_MMSE, 64, 2, 0, 0, 1, 1));
      end
      foreach (jobs[i]) jobs[i].layout();
      for (int i = 0; i < 6; i++) begin
        sq_tb_job bad = jobs[2*i+1];
        if (i % 2 == 0) bad.h += 32;
        else bad.noise = 32'hbf80_0000;
      end
      run_batch(jobs, "64 x 6 jobs with invalid descriptors between them");
      foreach (jobs[i]) begin
        int want = i % 2 == 0 ? STATUS_DONE : STATUS_INVALID;
        if (int'(jobs[i].status_word[7:0]) != want)
          fail($sformatf("job %0d: model status 0x%08h, the case expects code 0x%02h", i,
                         jobs[i].status_word, want));
      end
    endtask

    // A job with fewer detection folds right after a job with four. The same job runs a few cycles
    // longer or shorter with its data and with the state that earlier jobs leave (13 cycles apart
    // at seeds 1 to 4), so it is compared within half a detection fold, 32 cycles at P = 4.
    task automatic test_d4_fold_shrink();
      localparam int SLACK = 32;
      sq_tb_job jobs[$];
      sq_tb_job second;
      bit [31:0] alone[2], after;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      second = ul_job(MODE_MMSE, 64, 2, 0, 0, 1, 1);
      second.layout();
      for (int i = 0; i < 2; i++) begin
        jobs.delete();
        sb_clear();
        jobs.push_back(second);
        run_batch(jobs, "64 x 2 alone");
        read_reg(REG_JOB_CYCLES, alone[i]);
      end

      jobs.delete();
      sb_clear();
      jobs.push_back(ul_job(MODE_MMSE, 64, 6, 0, 0, 1, 1));
      jobs[0].layout();
      jobs.push_back(second);
      run_batch(jobs, "64 x 2 after 64 x 6");
      read_reg(REG_JOB_CYCLES, after);
      expect_done(jobs, "64 x 2 after 64 x 6");
      $display("64 x 2: JOB_CYCLES %0d and %0d alone, %0d after a 64 x 6 job", alone[0], alone[1], after);
      if (after > alone[1] + SLACK || after + SLACK < alone[1])
        fail($sformatf("64 x 2 after 64 x 6 took %0d cycles, %0d alone", after, alone[1]));
    endtask

    // A negative retry loading turns a loaded diagonal negative. The reference must still be the
    // largest loaded diagonal as a binary32 value.
    task automatic test_ul_retry_negative_load();
      sq_tb_job jobs[$];
      sq_tb_job job;
      longint unsigned block;
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      set_param(REG_RETRY_LOAD, 32'hbf00_0000);
      job = ul_job(MODE_ZF, 8, 2, 0, 0, 1, 1);
      job.layout();
      // column 0 at 0.5 and column 1 at 0.25 on every antenna, G = [[2, 1], [1, 0.5]]
      block = job.h;
      for (int a = 0; a < job.per_plane; a++) begin
        memory.write32(block + 4 * longint'(a), 32'h0000_4000);
        memory.write32(block + 4 * longint'(job.per_plane + a), 32'h0000_2000);
      end
      jobs.push_back(job);
      run_batch(jobs, "singular ZF group with retry loading -0.5");
      if (job.flags_or != 32'(FLAG_RETRIED))
        fail($sformatf("model flags 0x%02h, the case expects a granted retry alone", job.flags_or));
      expect_flags(job, 0, job.flags_or[7:0], "retry loading -0.5");
    endtask

    function automatic void list_fold_tests();
      $display("d4_fold_credit d4_fold_invalid d4_fold_shrink ul_retry_negative_load");
    endfunction

    task automatic run_fold_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "d4_fold_credit": test_d4_fold_credit();
        "d4_fold_invalid": test_d4_fold_invalid();
        "d4_fold_shrink": test_d4_fold_shrink();
        "ul_retry_negative_load": test_ul_retry_negative_load();
        default: found = 1'b0;
      endcase
    endtask
