    localparam bit [11:0] REG_CNT_JOB = 12'h080;

    typedef struct {
      string name;
      bit [11:0] addr;
    } counter_t;

    localparam int FETCH_COUNTERS = 8;

    function automatic void fetch_counters(output counter_t list[FETCH_COUNTERS]);
      list = '{
          '{"CNT_JOB", REG_CNT_JOB},
          '{"CNT_DL_GRAM", 12'h090},
          '{"CNT_DL_FILTER", 12'h094},
          '{"CNT_PRECODE", 12'h098},
          '{"CNT_ARRAY_IDLE", 12'h09c},
          '{"CNT_GJ_BUSY", 12'h0a0},
          '{"CNT_STARVED", 12'h0a8},
          '{"CNT_BACKPRESSURE", 12'h0ac}
      };
    endfunction

    // counters and fetch monitor figures over one batch
    typedef struct {
      bit [31:0] count[FETCH_COUNTERS];
      longint unsigned sample_wait;
      longint unsigned channel_wait;
      longint unsigned fetch_full;
      longint unsigned matrix_full;
    } fetch_snap_t;

    task automatic fetch_snapshot(output fetch_snap_t snap);
      counter_t list[FETCH_COUNTERS];
      fetch_counters(list);
      foreach (list[i]) read_reg(list[i].addr, snap.count[i]);
      snap.sample_wait  = sample_wait_cycles;
      snap.channel_wait = channel_wait_cycles;
      snap.fetch_full   = fetch_full_cycles;
      snap.matrix_full  = matrix_full_cycles;
    endtask

    function automatic void fetch_report(string label, fetch_snap_t opened, fetch_snap_t closed);
      counter_t list[FETCH_COUNTERS];
      fetch_counters(list);
      foreach (list[i]) $display("%s: %s %0d cycles", label, list[i].name, closed.count[i] - opened.count[i]);
      $display("%s: array idle waiting for samples %0d cycles, for a channel block %0d cycles", label,
               closed.sample_wait - opened.sample_wait, closed.channel_wait - opened.channel_wait);
      $display("%s: sample fetch request held by a full fetch table %0d cycles, %0d of its entries in use at most",
               label, closed.fetch_full - opened.fetch_full, fetch_peak);
      $display("%s: every Gauss-Jordan matrix slot taken %0d cycles", label,
               closed.matrix_full - opened.matrix_full);
    endfunction

    // The downlink shapes with the shortest symbol runs, 3 beats (Ls = 4) or 6 beats (Ls = 8) at
    // N = 8 and G = 1, over 273 resource blocks at S = 14, the largest S a descriptor can hold.
    // Admission accepts every S there, so the job is bound by the field check and not the budget.
    task automatic test_dl_fetch_n8(input int layers, input string label);
      sq_tb_job jobs[$];
      fetch_snap_t opened, closed;
      bit [31:0] job_cycles;
      longint unsigned array_cycles, inv, array_plain, inv_plain, group_array, group_inv;
      longint unsigned sample_wait;
      bit [31:0] status;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      if (dim < 16) begin
        fail($sformatf("%s: the measurement is made at D = 16 only", label));
        return;
      end
      use_bus(BUS_LATENCY_ONLY, 2);

      // L = 16 is refused at N = 8 by the layer check (L <= N), so it takes no part
      jobs.push_back(dl_job(MODE_ZF, 8, 16, 0, 272, 1, 14));
      jobs.push_back(dl_job(layers == 8 ? MODE_ZF : MODE_RZF, 8, layers, 0, 272, 1, 14));
      dl_layout(jobs);

      // admitted cost from the Admission and Downlink cost sections of the interface chapter, with
      // the read-out of a group (its 16-cycle norm pass and two 16-cycle commands ahead of it)
      // above the batch interval of 20 L
      group_array = 16 + 32 + (12 * 14 + 31) / 32 * 16 + 20;
      group_inv = 2 * layers * layers + 8 * layers + 112 + 16 + 2 * 16;
      array_cycles = jobs[1].expected_cost(inv);
      sq_tb_model_cost(DIR_DL, 8, layers, 0, 272, 1, 14, 0, array_plain, inv_plain);
      if (array_plain != 273 * group_array || inv_plain != 273 * group_inv)
        fail($sformatf("%s: model costs %0d array and %0d inversion cycles without retries, expected %0d and %0d",
                       label, array_plain, inv_plain, 273 * group_array, 273 * group_inv));
      if (array_cycles != array_plain + 273 * 32 || inv != inv_plain + 273 * 20 * layers)
        fail($sformatf("%s: model costs %0d array and %0d inversion cycles with a retry per group", label,
                       array_cycles, inv));
      if (10 * array_cycles > 9 * longint'(regs.slot_len) || 10 * inv > 9 * longint'(regs.slot_len))
        fail($sformatf("%s: the job would be refused at SLOT_LEN %0d", label, regs.slot_len));

      fetch_peak = 0;
      fetch_snapshot(opened);
      run_batch(jobs, label);
      fetch_snapshot(closed);
      read_reg(REG_JOB_CYCLES, job_cycles);

      status = memory.read32(jobs[0].desc + DESC_STATUS);
      if (int'(status & 32'hff) != STATUS_INVALID || status[9] != 1'b1)
        fail($sformatf("%s: N = 8, L = 16 status 0x%08h, expected INVALID with the layer check", label, status));
      status = memory.read32(jobs[1].desc + DESC_STATUS);
      if (int'(status & 32'hff) != STATUS_DONE) fail($sformatf("%s: status 0x%08h, expected DONE", label, status));

      fetch_report(label, opened, closed);
      $display("%s: JOB_CYCLES %0d of SLOT_LEN %0d, admitted %0d array and %0d inversion cycles (%0d and %0d without retries)",
               label, job_cycles, regs.slot_len, array_cycles, inv, array_plain, inv_plain);
      $display("%s: JOB_CYCLES per group %.1f, admitted per group %0d array and %0d inversion cycles", label,
               real'(job_cycles) / 273.0, group_array, group_inv);
      if (job_cycles > regs.slot_len)
        fail($sformatf("%s: JOB_CYCLES %0d exceeds SLOT_LEN %0d", label, job_cycles, regs.slot_len));

      // the cost counts no wait for landed data, so the array never waits on the fetch
      sample_wait = closed.sample_wait - opened.sample_wait;
      if (sample_wait != 0)
        fail($sformatf("%s: the array waited %0d cycles for symbols", label, sample_wait));
      print_bus_stats();
    endtask

    // Three of the N = 8, L = 8 jobs in one slot with RETRY_MAX = 0. Each group is charged its
    // read-out of 352 cycles, so the first job takes 96,096 of the 165,888 inversion cycles that
    // the slot allows and the two after it are refused. The jobs that are admitted must end within
    // SLOT_LEN.
    task automatic test_dl_n8_slot_shared();
      sq_tb_job jobs[$];
      fetch_snap_t opened, closed;
      longint unsigned array_sum = 0, inv_sum = 0, busy, group_inv, limit;
      int want[3];
      int admitted = 0;
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      if (dim < 16) begin
        fail("dl_n8_slot_shared: the measurement is made at D = 16 only");
        return;
      end
      use_bus(BUS_LATENCY_ONLY, 2);
      set_param(REG_RETRY_MAX, 0);
      for (int i = 0; i < 3; i++) begin
        jobs.push_back(dl_job(MODE_ZF, 8, 8, 0, 272, 1, 14));
        jobs[i].slot = 5;
      end
      dl_layout(jobs);

      // the slot sums of the interface chapter (Admission) decide each job
      group_inv = 2 * 64 + 8 * 8 + 112 + 16 + 2 * 16;
      limit = 9 * longint'(regs.slot_len);
      foreach (jobs[i]) begin
        longint unsigned array_cycles, inv;
        array_cycles = jobs[i].expected_cost(inv);
        if (inv != 273 * group_inv)
          fail($sformatf("dl_n8_slot_shared: model charges %0d inversion cycles, expected 273 x %0d", inv,
                         group_inv));
        if (10 * (array_sum + array_cycles) > limit || 10 * (inv_sum + inv) > limit) begin
          want[i] = STATUS_REFUSED;
        end else begin
          want[i] = STATUS_DONE;
          array_sum += array_cycles;
          inv_sum += inv;
          admitted++;
        end
      end
      if (want[2] != STATUS_REFUSED)
        fail("dl_n8_slot_shared: the slot sums admit the third job, which the slot cannot run");

      fetch_peak = 0;
      fetch_snapshot(opened);
      run_batch(jobs, "dl_n8_slot_shared");
      fetch_snapshot(closed);
      foreach (jobs[i]) begin
        bit [31:0] status = memory.read32(jobs[i].desc + DESC_STATUS);
        if (int'(jobs[i].status_word[7:0]) != want[i] || int'(status[7:0]) != want[i])
          fail($sformatf("dl_n8_slot_shared: job %0d status 0x%08h, model 0x%08h, expected code %0d", i, status,
                         jobs[i].status_word, want[i]));
      end
      fetch_report("dl_n8_slot_shared", opened, closed);
      busy = longint'(closed.count[0] - opened.count[0]);
      $display("dl_n8_slot_shared: %0d of 3 jobs admitted, CNT_JOB %0d of SLOT_LEN %0d, admitted %0d array and %0d inversion cycles",
               admitted, busy, regs.slot_len, array_sum, inv_sum);
      if (busy > longint'(regs.slot_len))
        fail($sformatf("dl_n8_slot_shared: the jobs of one slot ran %0d cycles, SLOT_LEN %0d", busy,
                       regs.slot_len));
    endtask

    // The largest 64 x 1 job at G = 1 and S = 14 that admission accepts at the reset value of
    // RETRY_MAX. One layer makes the Gram and filter passes short, so precoding holds the array for
    // nearly the whole job, and the array cycles must stay within the admitted cost.
    task automatic test_dl_small_l_budget();
      sq_tb_job jobs[$];
      fetch_snap_t opened, closed;
      bit [31:0] job_cycles;
      bit [31:0] status;
      longint unsigned array_cycles, inv, busy, next_array, next_inv, limit;
      int groups;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      if (dim < 16) begin
        fail("dl_small_l_budget: the measurement is made at D = 16 only");
        return;
      end
      use_bus(BUS_LATENCY_ONLY, 2);

      // the job is the largest at this shape, so one group more is refused
      groups = 204;
      limit = 9 * longint'(regs.slot_len);
      sq_tb_model_cost(DIR_DL, 64, 1, 0, groups, 1, 14, regs.retry_max, next_array, next_inv);
      jobs.push_back(dl_job(MODE_ZF, 64, 1, 0, groups - 1, 1, 14));
      dl_layout(jobs);
      array_cycles = jobs[0].expected_cost(inv);
      if (10 * array_cycles > limit || 10 * inv > limit)
        fail($sformatf("dl_small_l_budget: %0d groups cost %0d array and %0d inversion cycles, refused at SLOT_LEN %0d",
                       groups, array_cycles, inv, regs.slot_len));
      if (inv >= array_cycles)
        fail($sformatf("dl_small_l_budget: %0d inversion cycles against %0d array cycles, the job is not array-bound",
                       inv, array_cycles));
      if (10 * next_array <= limit && 10 * next_inv <= limit)
        fail($sformatf("dl_small_l_budget: %0d groups cost %0d array cycles and would be accepted", groups + 1,
                       next_array));

      fetch_peak = 0;
      fetch_snapshot(opened);
      run_batch(jobs, "dl_small_l_budget");
      fetch_snapshot(closed);
      read_reg(REG_JOB_CYCLES, job_cycles);
      status = memory.read32(jobs[0].desc + DESC_STATUS);
      if (int'(status & 32'hff) != STATUS_DONE)
        fail($sformatf("dl_small_l_budget: status 0x%08h, expected DONE", status));

      fetch_report("dl_small_l_budget", opened, closed);
      busy = longint'(job_cycles) - longint'(closed.count[4] - opened.count[4]);
      $display("dl_small_l_budget: JOB_CYCLES %0d of SLOT_LEN %0d, array owned %0d of %0d admitted array cycles, %0d inversion cycles admitted",
               job_cycles, regs.slot_len, busy, array_cycles, inv);
      if (job_cycles > regs.slot_len)
        fail($sformatf("dl_small_l_budget: JOB_CYCLES %0d exceeds SLOT_LEN %0d", job_cycles, regs.slot_len));
      // the job is bound by its array cycles, so the whole job stays within them
      if (job_cycles > array_cycles)
        fail($sformatf("dl_small_l_budget: JOB_CYCLES %0d exceeds the %0d admitted array cycles", job_cycles,
                       array_cycles));
      if (busy > array_cycles)
        fail($sformatf("dl_small_l_budget: the array was owned %0d cycles, admitted %0d", busy, array_cycles));
      print_bus_stats();
    endtask

    function automatic void list_fetch_tests();
      $display("dl_fetch_n8_l4 dl_fetch_n8_l8 dl_n8_slot_shared dl_small_l_budget");
    endfunction

    task automatic run_fetch_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "dl_fetch_n8_l4": test_dl_fetch_n8(4, "dl_fetch_n8_l4");
        "dl_fetch_n8_l8": test_dl_fetch_n8(8, "dl_fetch_n8_l8");
        "dl_n8_slot_shared": test_dl_n8_slot_shared();
        "dl_small_l_budget": test_dl_small_l_budget();
        default: found = 1'b0;
      endcase
    endtask
