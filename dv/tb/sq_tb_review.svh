    localparam bit [11:0] REG_CNT_DL_GRAM = 12'h090;
    localparam bit [11:0] REG_CNT_DL_FILTER = 12'h094;
    localparam bit [11:0] REG_CNT_STARVED = 12'h0a8;
    localparam bus_cfg_t BUS_SLOW_RESPONSES = '{400, 100, 100, 100, 100, 1};

    function automatic int ceil_div(int value, int divisor);
      return (value + divisor - 1) / divisor;
    endfunction

    // downlink terms of one group from the interface chapter's Downlink cost tables
    function automatic void dl_terms(sq_tb_job job, int g, output int gram, output int filter,
                                     output int precode);
      int n = job.antennas, l = job.layers;
      int a = n < 16 ? n : 16;
      int p = n / a;
      int e = 12 * job.group_size(g) * job.symbols;
      if (dim >= 16) begin
        if (n == 8) begin
          gram = 16;
          filter = 32;
          precode = ceil_div(e, 32) * 16;
        end else begin
          gram = l > 8 ? n : (p * l > 16 ? p * l : 16);
          filter = 2 * ((p - 1) * l + 16);
          precode = ceil_div(e, 16) * p * 16;
        end
      end else begin
        int t = ceil_div(l, 2);
        int c = n >= 16 ? 2 : 1;
        int v = n >= 16 ? 4 : 8;
        if (l > 8) gram = 32 * t * p;
        else begin
          int folds = l > 2 ? ceil_div(l, 2) : 1;
          int r = l > 2 ? a : a / 4;
          int w = n == 8 ? ceil_div(l, 2) : l;
          int window = l > 4 ? l : 4;
          if (r + (w > 4 ? w - 4 : 0) > window) window = r + (w > 4 ? w - 4 : 0);
          gram = folds * p * window;
        end
        filter = 2 * (c * t * l * p + 1);
        precode = ceil_div(e, v) * p * (4 * l > 16 ? 4 * l : 16);
      end
    endfunction

    // back-to-back groups at L = 9 to 16, which use the coefficient store as one slot
    task automatic test_dl_coef_single_slot();
      sq_tb_job jobs[$];
      int counts[3] = '{16, 32, 64};
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      for (int l = 9; l <= 16; l++) begin
        int n = dim < 16 ? counts[l%2] : counts[l%3];
        jobs.push_back(dl_job(l % 2 ? MODE_ZF : MODE_RZF, n, l, 10 * l, 10 * l + 3, 1, 1));
        jobs[jobs.size()-1].slot = l;
      end
      dl_layout(jobs);
      run_batch(jobs, "downlink L = 9 to 16, back-to-back single-symbol groups");
      expect_done(jobs, "single coefficient slot");

      // the same shapes with two symbols and the default backpressure
      jobs.delete();
      sb_clear();
      use_bus(BUS_DEFAULT, 0);
      for (int l = 9; l <= 16; l += 7) begin
        jobs.push_back(dl_job(MODE_RZF, 32, l, 200 + l, 205 + l, 1, 2));
        jobs[jobs.size()-1].slot = l;
      end
      dl_layout(jobs);
      run_batch(jobs, "downlink L = 9 and 16 under backpressure");
      expect_done(jobs, "single coefficient slot, backpressure");
    endtask

    // groups whose outputs are all issued and whose record is not yet issued, largest count
    function automatic int most_waiting(sq_tb_job job);
      longint unsigned out_at[$], rec_at[$];
      int most = 0;
      for (int g = 0; g < job.groups; g++) begin
        span_t spans[$];
        longint unsigned last_out = 0, record = 0;
        group_output_spans(job, g, spans);
        foreach (wlog[i]) begin
          if (wlog[i].port == PORT_DM) continue;
          if (wlog[i].addr == job.rec + longint'(REC_BYTES) * g) record = wlog[i].aw_cycle;
          foreach (spans[s])
          if (wlog[i].addr < spans[s].high && wlog[i].addr + 64 * longint'(wlog[i].beats) > spans[s].low &&
              wlog[i].aw_cycle > last_out)
            last_out = wlog[i].aw_cycle;
        end
        out_at.push_back(last_out);
        rec_at.push_back(record);
      end
      foreach (out_at[g]) begin
        int waiting = 0;
        foreach (out_at[k]) if (out_at[k] <= out_at[g] && rec_at[k] > out_at[g]) waiting++;
        if (waiting > most) most = waiting;
      end
      return most;
    endfunction

    // single-symbol groups with write responses offered in 1% of cycles
    task automatic test_dl_record_wait();
      sq_tb_job jobs[$];
      int waiting;
      set_watchdog(6000000);
      bring_up(RING_LOG2);
      use_bus(BUS_SLOW_RESPONSES, 4);
      jobs.push_back(dl_job(MODE_ZF, 16, 4, 0, 47, 1, 1));
      jobs.push_back(dl_job(MODE_RZF, 8, 2, 100, 139, 1, 1));
      foreach (jobs[i]) jobs[i].slot = i;
      dl_layout(jobs);
      run_batch(jobs, "downlink single-symbol groups with slow write responses");
      expect_done(jobs, "slow write responses");
      foreach (jobs[i]) begin
        waiting = most_waiting(jobs[i]);
        $display("dl_record_wait: job %0d, at most %0d groups with their outputs issued and no record", i,
                 waiting);
        if (waiting < 8)
          fail($sformatf("job %0d: at most %0d groups waited for their record, the case needs eight", i,
                         waiting));
      end
      print_bus_stats();
    endtask

    // one and two layers from an odd first resource block
    task automatic test_dl_odd_first();
      sq_tb_job jobs[$];
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_ZF, 16, 1, 7, 12, 1, 3));
      jobs.push_back(dl_job(MODE_RZF, 64, 2, 101, 106, 2, 2));
      jobs.push_back(dl_job(MODE_ZF, 8, 1, 33, 38, 4, 2));
      jobs.push_back(dl_job(MODE_RZF, 32, 2, 271, 272, 1, 14));
      jobs.push_back(dl_job(MODE_ZF, 16, 2, 3, 3, 1, 5));
      jobs.push_back(dl_job(MODE_RZF, 8, 2, 45, 52, 2, 3));
      foreach (jobs[i]) jobs[i].slot = i;
      dl_layout(jobs);
      run_batch(jobs, "downlink L = 1 and 2 from an odd resource block");
      expect_done(jobs, "odd first resource block");
      print_bus_stats();
    endtask

    // single-symbol jobs at L = 16 and L = 4
    task automatic test_dl_single_symbol();
      sq_tb_job jobs[$];
      set_watchdog(6000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_ZF, 64, 16, 0, 11, 1, 1));
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 21, 36, 1, 1));
      jobs.push_back(dl_job(MODE_ZF, 32, 16, 51, 58, 2, 1));
      jobs.push_back(dl_job(MODE_RZF, 64, 4, 101, 116, 1, 1));
      jobs.push_back(dl_job(MODE_ZF, 16, 16, 201, 212, 4, 1));
      jobs.push_back(dl_job(MODE_RZF, 8, 4, 150, 159, 1, 1));
      foreach (jobs[i]) jobs[i].slot = i;
      dl_layout(jobs);
      run_batch(jobs, "downlink single-symbol jobs at L = 16 and 4");
      expect_done(jobs, "single symbol");
      print_bus_stats();
    endtask

    // one symbol per layer of group g: layer j alone at -1.0 on subcarrier j of symbol 0
    function automatic void unit_symbols(sq_tb_job job, int g);
      int first_sub = 12 * job.group_first(g);
      for (int j = 0; j < job.layers; j++)
      for (int l = 0; l < job.layers_pad; l++)
      memory.write32(job.in_base + 4 * longint'(job.layers_pad * (first_sub + j) + l),
                     l == j ? 32'h0000_8000 : 32'h0);
    endfunction

    // finite binary32 values only, a subnormal counts as zero
    function automatic real binary32(bit [31:0] bits);
      real value;
      if (bits[30:23] == 0) return 0.0;
      value = (1.0 + real'(bits[22:0]) / 8388608.0) * $pow(2.0, real'(int'(bits[30:23]) - 127));
      return bits[31] ? -value : value;
    endfunction

    function automatic real h_part(bit [15:0] value);
      return real'($signed(value)) / 32768.0;
    endfunction

    // inverse of the loaded Gram in double precision, by Gauss-Jordan with partial pivoting
    function automatic void double_inverse(int n, ref real re[16][16], ref real im[16][16]);
      real ar[16][32], ai[16][32];
      for (int i = 0; i < n; i++)
      for (int j = 0; j < 2 * n; j++) begin
        ar[i][j] = j < n ? re[i][j] : (j - n == i ? 1.0 : 0.0);
        ai[i][j] = j < n ? im[i][j] : 0.0;
      end
      for (int k = 0; k < n; k++) begin
        int r = k;
        real pr, pi, m;
        for (int i = k + 1; i < n; i++)
        if (ar[i][k] * ar[i][k] + ai[i][k] * ai[i][k] > ar[r][k] * ar[r][k] + ai[r][k] * ai[r][k]) r = i;
        for (int j = 0; j < 2 * n; j++) begin
          real tr = ar[k][j], ti = ai[k][j];
          ar[k][j] = ar[r][j];
          ai[k][j] = ai[r][j];
          ar[r][j] = tr;
          ai[r][j] = ti;
        end
        m = ar[k][k] * ar[k][k] + ai[k][k] * ai[k][k];
        pr = ar[k][k] / m;
        pi = -ai[k][k] / m;
        for (int j = 0; j < 2 * n; j++) begin
          real tr = ar[k][j] * pr - ai[k][j] * pi;
          ai[k][j] = ar[k][j] * pi + ai[k][j] * pr;
          ar[k][j] = tr;
        end
        for (int i = 0; i < n; i++) begin
          real fr = ar[i][k], fi = ai[i][k];
          if (i == k) continue;
          for (int j = 0; j < 2 * n; j++) begin
            ar[i][j] -= fr * ar[k][j] - fi * ai[k][j];
            ai[i][j] -= fr * ai[k][j] + fi * ar[k][j];
          end
        end
      end
      for (int i = 0; i < n; i++)
      for (int j = 0; j < n; j++) begin
        re[i][j] = ar[i][j+n];
        im[i][j] = ai[i][j+n];
      end
    endfunction

    // c_j against double precision with the record's loading, column power of W from z
    function automatic void check_column_power(sq_tb_job job, int g, string label);
      real hr[64][16], hi[64][16], gr[16][16], gi[16][16];
      real lambda = binary32(record_word(job, g, REC_LAMBDA));
      int n = job.antennas, l = job.layers;
      longint unsigned block = job.h + job.h_block() * g;
      for (int a = 0; a < n; a++)
      for (int k = 0; k < l; k++) begin
        bit [31:0] word = memory.read32(block + 4 * longint'(job.per_plane * (l * (a / job.per_plane) + k) +
                                                             a % job.per_plane));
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
      for (int j = 0; j < l; j++) begin
        real norm = 0.0, power = 0.0, scale_db, power_db;
        real c_record = binary32(record_word(job, g, 'h40 + 4 * j));
        for (int a = 0; a < n; a++) begin
          real cr = 0.0, ci = 0.0;
          longint unsigned z_addr = job.out_base + longint'(a / job.per_plane) * job.ant_plane_stride +
              4 * longint'(job.per_plane * (12 * job.group_first(g) + j) + a % job.per_plane);
          bit [31:0] z = memory.read32(z_addr);
          for (int k = 0; k < l; k++) begin
            cr += hr[a][k] * gr[k][j] - hi[a][k] * gi[k][j];
            ci += hr[a][k] * gi[k][j] + hi[a][k] * gr[k][j];
          end
          norm += cr * cr + ci * ci;
          power += h_part(z[15:0]) * h_part(z[15:0]) + h_part(z[31:16]) * h_part(z[31:16]);
        end
        if (c_record <= 0.0) begin
          fail($sformatf("%s: group %0d layer %0d has column scale %g", label, g, j, c_record));
          continue;
        end
        scale_db = 20.0 * $log10(c_record * $sqrt(norm));
        power_db = 10.0 * $log10(power);
        $display("%s: group %0d layer %0d, c_j %.4f dB from double precision, column power %.4f dB", label, g,
                 j, scale_db, power_db);
        if (scale_db > 0.1 || scale_db < -0.1)
          fail($sformatf("%s: group %0d layer %0d column scale %.4f dB from double precision", label, g, j,
                         scale_db));
        if (power_db > 0.2 || power_db < -0.2)
          fail($sformatf("%s: group %0d layer %0d column power %.4f dB", label, g, j, power_db));
      end
    endfunction

    // identical users after the retry, column scale and written column power
    task automatic test_dl_identical_power();
      sq_tb_job jobs[$];
      int identical[3] = '{2, 1, 0};
      bit [31:0] retries_before, retries_after;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_ZF, 32, 4, 10, 14, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 8, 2, 20, 22, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 64, 8, 30, 31, 1, 1));
      foreach (jobs[i]) jobs[i].slot = i;
      dl_layout(jobs);
      rayleigh_channel(jobs[1], 0.5);
      foreach (jobs[i]) begin
        identical_columns(jobs[i], identical[i]);
        unit_symbols(jobs[i], identical[i]);
      end
      read_retries(retries_before);
      run_batch(jobs, "downlink identical users, column scale and power");
      read_retries(retries_after);
      if (retries_after - retries_before != 3)
        fail($sformatf("CNT_RETRY advanced by %0d, expected three retries", retries_after - retries_before));
      foreach (jobs[i]) begin
        string label = $sformatf("identical users, job %0d", i);
        expect_flags(jobs[i], identical[i], FLAG_RETRIED, label);
        check_column_power(jobs[i], identical[i], label);
      end
    endtask

    // phase counters of downlink jobs without backpressure against the Downlink cost tables
    task automatic test_dl_phase_counters();
      sq_tb_job jobs[$];
      bit [11:0] counters[6] = '{REG_CNT_DL_GRAM, REG_CNT_DL_FILTER, REG_CNT_PRECODE, REG_CNT_STARVED,
                                 REG_CNT_RETRY, REG_CNT_FIRST};
      string names[3] = '{"CNT_DL_GRAM", "CNT_DL_FILTER", "CNT_PRECODE"};
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      use_bus(BUS_LATENCY_ONLY, 2);
      set_param(REG_RETRY_MAX, 0);
      jobs.push_back(dl_job(MODE_ZF, 64, 4, 0, 9, 1, 1));
      jobs.push_back(dl_job(MODE_ZF, 64, 1, 20, 29, 1, 1));
      jobs.push_back(dl_job(MODE_RZF, 64, 16, 40, 43, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 8, 2, 50, 55, 2, 1));
      jobs.push_back(dl_job(MODE_RZF, 32, 12, 60, 63, 4, 1));
      jobs.push_back(dl_job(MODE_RZF, 16, 8, 70, 75, 2, 3));
      foreach (jobs[i]) begin
        sq_tb_job one[$];
        bit [31:0] start[6], stop[6];
        longint unsigned terms[3] = '{0, 0, 0};
        longint unsigned used = 0, table_cost;
        one.push_back(jobs[i]);
        jobs[i].slot = i;
        dl_layout(one);
        for (int g = 0; g < jobs[i].groups; g++) begin
          int gram, filter, precode;
          dl_terms(jobs[i], g, gram, filter, precode);
          terms[0] += gram;
          terms[1] += filter;
          terms[2] += precode;
        end
        table_cost = terms[0] + terms[1] + terms[2] + 20 * jobs[i].groups;
        foreach (counters[k]) read_reg(counters[k], start[k]);
        sb_clear();
        run_batch(one, $sformatf("stall-free downlink job %0d", i));
        foreach (counters[k]) read_reg(counters[k], stop[k]);
        if (jobs[i].cost_array != table_cost)
          fail($sformatf("job %0d (%s): model cost %0d, Downlink cost table %0d", i, jobs[i].shape(),
                         jobs[i].cost_array, table_cost));
        if (stop[4] != start[4]) fail($sformatf("job %0d: %0d retries at RETRY_MAX 0", i, stop[4] - start[4]));
        for (int k = 0; k < 3; k++) begin
          longint unsigned count = longint'(stop[k] - start[k]);
          used += count;
          $display("dl_phase_counters: job %0d %s, %s %0d cycles, table %0d", i, jobs[i].shape(), names[k], count,
                   terms[k]);
          if (count == 0) fail($sformatf("job %0d: %s did not count", i, names[k]));
          if (count > terms[k] + 20 * jobs[i].groups)
            fail($sformatf("job %0d: %s %0d cycles, above its table terms %0d and the gate allowance %0d", i,
                           names[k], count, terms[k], 20 * jobs[i].groups));
        end
        $display("dl_phase_counters: job %0d, phases %0d of %0d admitted, CNT_STARVED %0d, CNT_JOB %0d", i, used,
                 table_cost, stop[3] - start[3], stop[5] - start[5]);
        if (used > table_cost)
          fail($sformatf("job %0d: phase counters sum to %0d, above the admitted %0d", i, used, table_cost));
      end
    endtask

    // waits until transfers have been outstanding for two cycles, so that a reset meets traffic
    task automatic wait_traffic();
      int busy = 0;
      longint unsigned start = cycle;
      while (busy < 2 && cycle - start < 20000) begin
        @(negedge sys.i_clk);
        busy = axi_idle() ? 0 : busy + 1;
      end
      if (busy < 2) fail("no AXI traffic to reset into");
    endtask

    // reset with APB driven into it, then the first cycle out of reset
    task automatic reset_with_access(input int cycles, input bit [11:0] first_addr, input bit [31:0] first_data,
                                     input bit first_write);
      bit err;
      bit [31:0] value;
      sys.rst_n = 1'b0;
      apb.bus.psel = 1'b1;
      apb.bus.penable = 1'b0;
      apb.bus.pwrite = 1'b1;
      apb.bus.paddr = REG_CTRL;
      apb.bus.pwdata = CTRL_ENABLE;
      apb.bus.pstrb = 4'hf;
      @(negedge sys.i_clk);
      apb.bus.penable = 1'b1;
      repeat (cycles - 1) @(negedge sys.i_clk);
      apb.idle();
      release_reset();
      if (first_write) apb_write(first_addr, first_data, 4'hf, err);
      else apb_read(first_addr, value, err);
      if (err) fail($sformatf("0x%03h in the first cycle after reset: pslverr", first_addr));
      if (!first_write && value != first_data)
        fail($sformatf("0x%03h read in the first cycle after reset: 0x%08h, expected 0x%08h", first_addr, value,
                       first_data));
    endtask

    // cycles from now until the descriptor manager has issued a read of addr
    task automatic wait_fetch(input longint unsigned addr, input string label);
      longint unsigned start = cycle;
      int done;
      while (desc_read_count(addr, done) == 0 && cycle - start < 2000) wait_cycles(1);
      if (desc_read_count(addr, done) == 0) fail($sformatf("%s: no descriptor read of 0x%0h", label, addr));
      else $display("%s: descriptor read of 0x%0h issued %0d cycles later", label, addr, cycle - start);
    endtask

    // reset under traffic, then an APB access and a ring fetch in the first cycle out of reset
    task automatic test_reset_first_cycle();
      sq_tb_job jobs[$];
      sq_tb_job after[$];
      longint unsigned busy_before, base;
      bit [31:0] value;
      bit found;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      jobs.push_back(dl_job(MODE_RZF, 16, 4, 0, 9, 1, 2));
      dl_layout(jobs);
      memory.clear_counts();
      wlog.delete();
      post(jobs[0]);
      kick();
      wait_record(jobs[0], 2, 400000, found);
      if (!found) return;

      // an APB write held through the reset, an ID read in the first cycle
      wait_traffic();
      busy_before = reset_entries_busy;
      reset_with_access(4, REG_ID, ID_VALUE, 1'b0);
      if (reset_entries_busy == busy_before) fail("reset entered with no AXI traffic in flight");
      sb_check_writes_inside(jobs);
      read_reg(REG_CTRL, value);
      if (value != 0) fail($sformatf("CTRL written during reset reads 0x%08h", value));
      read_reg(REG_STATUS, value);
      if (value != STATUS_IDLE) fail($sformatf("STATUS after reset reads 0x%0h", value));

      // RING_HEAD in the first cycle, then the ring set up and enabled
      sb_reset();
      alloc_reset();
      base = alloc(64 << RING_LOG2);
      after.push_back(dl_job(MODE_ZF, 16, 4, 20, 23, 1, 1));
      ring_base = base;
      ring_log2 = RING_LOG2;
      ring_head = 0;
      reset_with_access(3, REG_RING_HEAD, 32'h1, 1'b1);
      read_reg(REG_RING_HEAD, value);
      if (value != 1) fail($sformatf("RING_HEAD written in the first cycle reads %0d", value));
      write_reg(REG_RING_BASE_LO, base[31:0]);
      write_reg(REG_RING_BASE_HI, base[63:32]);
      write_reg(REG_RING_SIZE, RING_LOG2);
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      dl_layout(after);
      desc_reads.delete();
      post(after[0]);
      memory.clear_counts();
      wlog.delete();
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      enable(1'b1);
      wait_fetch(after[0].desc, "RING_HEAD in the first cycle");
      finish_posted(after, "job posted by RING_HEAD in the first cycle after reset");

      // RING_BASE_LO in the first cycle, the fetch started by RING_HEAD with the ring enabled
      after.delete();
      sb_reset();
      base = alloc(64 << RING_LOG2);
      ring_base = base;
      ring_head = 0;
      reset_with_access(2, REG_RING_BASE_LO, base[31:0], 1'b1);
      write_reg(REG_RING_BASE_HI, base[63:32]);
      write_reg(REG_RING_SIZE, RING_LOG2);
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      enable(1'b1);
      after.push_back(dl_job(MODE_RZF, 16, 4, 30, 32, 1, 2));
      dl_layout(after);
      desc_reads.delete();
      run_batch(after, "job after RING_BASE_LO in the first cycle");
      if (desc_reads.size() == 0) fail("no descriptor read after the third reset");
    endtask

    // the jobs are posted and the ring is running, checks as run_batch
    task automatic finish_posted(input sq_tb_job jobs[$], input string label);
      int seen;
      longint unsigned irq_at;
      longint waited;
      wait_ring(job_budget(jobs), seen, irq_at);
      if (seen < 0) return;
      if (seen != expected_irq(jobs))
        fail($sformatf("%s: interrupt status 0x%0h, expected 0x%0h", label, seen, expected_irq(jobs)));
      check_last(jobs[jobs.size()-1]);
      wait_idle(2000, waited);
      if (waited < 0) fail($sformatf("%s: STATUS.IDLE not set after the ring drained", label));
      void'(sb_check_done(jobs));
      $display("%s: done", label);
    endtask

    // waits at the falling edge until the array has accepted `count` more commands of a kind
    task automatic wait_array_cmds(input int kind, input longint unsigned count, input longint unsigned max_cycles,
                                   output bit found);
      longint unsigned target = array_cmds[kind] + count;
      longint unsigned start = cycle;
      while (array_cmds[kind] < target && cycle - start < max_cycles) @(negedge sys.i_clk);
      found = array_cmds[kind] >= target;
    endtask

    // cycles from the norm command of group 1 to its first norm beat, in a job run to the end
    task automatic measure_norm_delay(input sq_tb_job job, output int delay);
      sq_tb_job one[$];
      longint unsigned beats, start;
      bit found;
      one.push_back(job);
      sb_clear();
      memory.clear_counts();
      wlog.delete();
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      post(job);
      kick();
      delay = -1;
      beats = norm_group_beats[1];
      wait_array_cmds(CMD_NORM, 2, 100000, found);
      start = cycle;
      while (found && norm_group_beats[1] == beats && cycle - start < 20000) @(negedge sys.i_clk);
      if (norm_group_beats[1] != beats) delay = int'(cycle - start);
      else fail("no norm beat of group 1");
      finish_posted(one, $sformatf("reference job at L = %0d", job.layers));
    endtask

    // aborts `delay` cycles after the norm command of group 1 is accepted
    task automatic abort_at_norm(input sq_tb_job job, input int delay, output int outcome);
      sq_tb_job one[$];
      int tail, new_tail;
      bit [31:0] irq_status, status, value;
      longint unsigned beats;
      longint waited;
      bit found;
      one.push_back(job);
      outcome = -1;
      sb_clear();
      memory.clear_counts();
      wlog.delete();
      read_tail(tail);
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      post(job);
      kick();
      beats = norm_group_beats[1];
      wait_array_cmds(CMD_NORM, 2, 100000, found);
      if (!found) begin
        fail($sformatf("no norm command for group 1, status 0x%08h", memory.read32(job.desc + DESC_STATUS)));
        return;
      end
      repeat (delay) @(negedge sys.i_clk);
      outcome = norm_group_beats[1] == beats ? 0 : 1;
      request_abort();
      wait_irq_status(200000, waited, irq_status);
      if (waited < 0) begin
        fail($sformatf("abort %0d cycles after the norm command: no interrupt", delay));
        outcome = -1;
        return;
      end
      status = memory.read32(job.desc + DESC_STATUS);
      if (int'(status[7:0]) == STATUS_DONE) begin
        void'(sb_check_done(one));
        outcome = 2;
        enable(1'b1);
        return;
      end
      if (int'(status[7:0]) != STATUS_ABORTED) fail($sformatf("abort: status 0x%08h", status));
      if (irq_status != IRQ_FAIL) fail($sformatf("abort: interrupt status 0x%0h", irq_status));
      read_reg(REG_CTRL, value);
      if (value != 0) fail($sformatf("abort: CTRL reads 0x%0h, ENABLE not cleared", value));
      read_tail(new_tail);
      if (new_tail != ((tail + 1) & 15))
        fail($sformatf("abort: RING_TAIL %0d, expected %0d", new_tail, (tail + 1) & 15));
      read_reg(REG_LAST_STATUS, value);
      if (value != status) fail($sformatf("abort: LAST_STATUS 0x%08h, descriptor 0x%08h", value, status));
      wait_idle(5000, waited);
      if (waited < 0) fail("abort: STATUS.IDLE not set");
      void'(sb_check_terminated(job, STATUS_ABORTED, 1'b0));
      sb_check_writes_inside(one);
      enable(1'b1);
    endtask

    // consecutive jobs alternate between two slots, so that the slot sums stay small
    function automatic sq_tb_job fold_job(int layers, int count);
      sq_tb_job job = dl_job(MODE_RZF, 16, layers, 0, 5, 1, 1);
      job.slot = count % 2;
      job.layout();
      return job;
    endfunction

    // abort swept from L + 16 cycles before group 1's first norm beat to four cycles after it
    task automatic test_d4_dl_fold_abort();
      sq_tb_job after[$];
      int layers[2] = '{3, 9};
      int count = 0;
      set_watchdog(6000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      foreach (layers[i]) begin
        int first_beat, before_beat = 0, after_beat = 0, late = 0;
        measure_norm_delay(fold_job(layers[i], count++), first_beat);
        $display("d4_dl_fold_abort: L = %0d, first norm beat of group 1 %0d cycles after its command", layers[i],
                 first_beat);
        for (int delay = first_beat - layers[i] - 16; delay <= first_beat + 4; delay++) begin
          int outcome;
          if (delay < 0) continue;
          abort_at_norm(fold_job(layers[i], count++), delay, outcome);
          if (outcome == 0) before_beat++;
          if (outcome == 1) after_beat++;
          if (outcome == 2) late++;
        end
        $display("d4_dl_fold_abort: L = %0d, aborts written before the first norm beat %0d, after it %0d, too late %0d",
                 layers[i], before_beat, after_beat, late);
        if (before_beat == 0 || after_beat == 0)
          fail($sformatf("L = %0d: the sweep did not straddle the first norm beat", layers[i]));
      end
      after.push_back(dl_job(MODE_ZF, 16, 9, 0, 2, 1, 1));
      after[0].slot = count % 2;
      after[0].layout();
      sb_clear();
      run_batch(after, "downlink job after the fold aborts");
    endtask

    // the same sweep with a reset, RING_SIZE written in the first cycle after each
    task automatic test_d4_dl_fold_reset();
      sq_tb_job after[$];
      int layers[2] = '{3, 9};
      int count = 0;
      set_watchdog(6000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      foreach (layers[i]) begin
        int first_beat, resets = 0;
        measure_norm_delay(fold_job(layers[i], count++), first_beat);
        $display("d4_dl_fold_reset: L = %0d, first norm beat of group 1 %0d cycles after its command", layers[i],
                 first_beat);
        for (int delay = first_beat - layers[i] - 16; delay <= first_beat + 4; delay += 2) begin
          sq_tb_job one[$];
          bit found, err;
          bit [31:0] value;
          if (delay < 0) continue;
          one.push_back(fold_job(layers[i], count++));
          sb_clear();
          memory.clear_counts();
          wlog.delete();
          post(one[0]);
          kick();
          wait_array_cmds(CMD_NORM, 2, 100000, found);
          if (!found) begin
            fail("no norm command for group 1");
            return;
          end
          repeat (delay) @(negedge sys.i_clk);
          reset_then_write(2 + delay % 3, REG_RING_SIZE, RING_LOG2, err);
          resets++;
          if (err) fail("RING_SIZE in the first cycle after reset: pslverr");
          sb_check_writes_inside(one);
          read_reg(REG_STATUS, value);
          if (value != STATUS_IDLE) fail($sformatf("STATUS after reset reads 0x%0h", value));
          sb_reset();
          write_reg(REG_IRQ_ENABLE, IRQ_ALL);
          write_reg(REG_RING_BASE_LO, ring_base[31:0]);
          write_reg(REG_RING_BASE_HI, ring_base[63:32]);
          ring_head = 0;
          enable(1'b1);
        end
        $display("d4_dl_fold_reset: L = %0d, %0d resets", layers[i], resets);
      end
      after.push_back(dl_job(MODE_RZF, 16, 9, 10, 12, 1, 1));
      after[0].layout();
      sb_clear();
      run_batch(after, "downlink job after the fold resets");
    endtask

    // retries at L = 2, 3, 4 and 9, the command before each retry counted
    task automatic test_d4_dl_fold_retry();
      sq_tb_job jobs[$];
      int counted[CMD_KINDS];
      bit [31:0] retries_before, retries_after;
      string kinds[CMD_KINDS] = '{"gram", "retry", "norm", "write", "precode", "other"};
      int failing[6] = '{2, 4, 5, 7, 9, 11};
      set_watchdog(6000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      jobs.push_back(dl_job(MODE_ZF, 16, 3, 0, 5, 1, 1));
      jobs.push_back(dl_job(MODE_ZF, 16, 9, 10, 15, 1, 1));
      jobs.push_back(dl_job(MODE_ZF, 32, 4, 20, 25, 1, 2));
      jobs.push_back(dl_job(MODE_ZF, 8, 2, 30, 35, 1, 1));
      foreach (jobs[i]) jobs[i].slot = i;
      dl_layout(jobs);
      foreach (jobs[i]) identical_columns(jobs[i], 1 + i);
      counted = retry_after;
      read_retries(retries_before);
      run_batch(jobs, "downlink retries at D = 4");
      read_retries(retries_after);
      if (retries_after - retries_before != jobs.size())
        fail($sformatf("CNT_RETRY advanced by %0d, expected %0d", retries_after - retries_before, jobs.size()));
      foreach (jobs[i]) expect_flags(jobs[i], 1 + i, FLAG_RETRIED, $sformatf("retry job %0d", i));

      // six failing groups of twelve with S = 3 under the default backpressure
      jobs.delete();
      sb_clear();
      use_bus(BUS_DEFAULT, 0);
      jobs.push_back(dl_job(MODE_ZF, 16, 9, 40, 51, 1, 3));
      jobs.push_back(dl_job(MODE_ZF, 16, 3, 60, 71, 1, 3));
      foreach (jobs[i]) jobs[i].slot = 4 + i;
      dl_layout(jobs);
      foreach (jobs[i]) foreach (failing[g]) identical_columns(jobs[i], failing[g]);
      read_retries(retries_before);
      run_batch(jobs, "downlink retries in six groups of twelve at D = 4");
      read_retries(retries_after);
      if (retries_after - retries_before != 12)
        fail($sformatf("CNT_RETRY advanced by %0d, expected 12", retries_after - retries_before));
      foreach (jobs[i])
      for (int g = 0; g < jobs[i].groups; g++) begin
        bit [7:0] want = 8'h00;
        foreach (failing[f]) if (failing[f] == g) want = FLAG_RETRIED;
        if (record_flags(jobs[i], g) != want)
          fail($sformatf("job %0d group %0d: flags 0x%02h, expected 0x%02h", i, g, record_flags(jobs[i], g), want));
      end
      foreach (kinds[k]) begin
        if (retry_after[k] != counted[k])
          $display("d4_dl_fold_retry: %0d retry Gram commands after a %s command", retry_after[k] - counted[k],
                   kinds[k]);
        if ((k == CMD_NORM || k == CMD_WRITE || k == CMD_PRECODE) && retry_after[k] == counted[k])
          fail($sformatf("no retry Gram command followed a %s command", kinds[k]));
      end
    endtask

    function automatic void list_review_tests();
      $display("dl_coef_single_slot dl_record_wait dl_odd_first dl_single_symbol dl_identical_power");
      $display("dl_phase_counters reset_first_cycle d4_dl_fold_abort d4_dl_fold_reset d4_dl_fold_retry");
    endfunction

    task automatic run_review_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "dl_coef_single_slot": test_dl_coef_single_slot();
        "dl_record_wait": test_dl_record_wait();
        "dl_odd_first": test_dl_odd_first();
        "dl_single_symbol": test_dl_single_symbol();
        "dl_identical_power": test_dl_identical_power();
        "dl_phase_counters": test_dl_phase_counters();
        "reset_first_cycle": test_reset_first_cycle();
        "d4_dl_fold_abort": test_d4_dl_fold_abort();
        "d4_dl_fold_reset": test_d4_dl_fold_reset();
        "d4_dl_fold_retry": test_d4_dl_fold_retry();
        default: found = 1'b0;
      endcase
    endtask
