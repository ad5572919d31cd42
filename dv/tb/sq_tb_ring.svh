    // field checks of the interface chapter, from the descriptor bytes as posted
    function automatic bit [31:0] spec_causes(bit [7:0] bytes[64]);
      bit [31:0] words[16];
      bit [31:0] causes = 0;
      int dir, mode, n, l, g, s, first, last;
      bit [31:0] noise;
      for (int i = 0; i < 64; i++) words[i/4][8*(i%4)+:8] = bytes[i];
      dir = int'(words[0][0]);
      mode = int'(words[0][2:1]);
      n = int'(words[0][10:4]);
      l = int'(words[0][15:11]);
      g = int'(words[0][18:16]);
      s = int'(words[0][23:20]);
      first = int'(words[1][8:0]);
      last = int'(words[1][24:16]);
      noise = words[2];
      if (!(n == 8 || n == 16 || n == 32 || n == 64)) causes |= INV_ANT;
      if (l < 1 || l > n || l > (dir == DIR_UL ? 8 : 16)) causes |= INV_LAYERS;
      if (first > last || last > 272) causes |= INV_RANGE;
      if (!(g == 1 || g == 2 || g == 4)) causes |= INV_GROUP;
      if (s < 1 || s > 14) causes |= INV_SYMBOLS;
      for (int w = 4; w <= 14; w++)
      if (w != 5 && w != 7 && w != 9 && w != 11 && words[w][5:0] != 0) causes |= INV_ALIGN;
      if (words[0][3] || words[0][19] || (words[1] & 32'hfe00_fe00) != 0) causes |= INV_ALIGN;
      if (noise[30:23] == 8'hff || (noise[31] && noise[30:23] != 0)) causes |= INV_NOISE;
      if (dir == DIR_UL ? mode > MODE_ZF : !(mode == MODE_ZF || mode == MODE_RZF)) causes |= INV_MODE;
      return causes;
    endfunction

    // a small job of one resource block
    function automatic sq_tb_job tiny_job(int dir);
      sq_tb_job job = new(
          dir == DIR_UL ? MODE_MMSE : MODE_ZF, 8, 1 + int'($urandom % 2), int'($urandom % 273), 0, 1, 1, dir
      );
      job.last = job.first;
      job.derive();
      return job;
    endfunction

    // one of the field checks broken at random, the descriptor never runs
    function automatic void break_field(sq_tb_job job);
      case ($urandom % 8)
        0: job.antennas = 24;
        1: job.layers = 0;
        2: job.last = job.first - 1;
        3: job.group = 5;
        4: job.symbols = 0;
        5: job.rec += 8;
        6: job.noise = 32'h7fc0_0000;
        default: job.mode = 3;
      endcase
      job.derive();
    endfunction

    // Ring corners: two entries wrapped several times, one entry that never runs, and a full ring
    // of 256 entries across the 4 GB boundary that wraps while it runs.
    task automatic test_ring_corners();
      sq_tb_job jobs[$];
      sq_tb_job more[$];
      longint unsigned base = 64'h3_ffff_e000, small_cost, start, irq_at;
      bit [31:0] value;
      int tail, seen, done_jobs = 0;
      set_watchdog(400000);

      // two entries, one usable
      bring_up(1);
      use_bus(random_bus_cfg(), 4);
      for (int i = 0; i < 6; i++) begin
        sq_tb_job one[$];
        one.push_back(tiny_job(i % 2));
        one[0].layout();
        sb_clear();
        run_batch(one, $sformatf("ring of two, job %0d", i));
        read_tail(tail);
        if (tail != (i + 1) % 2) fail($sformatf("ring of two: RING_TAIL %0d after job %0d", tail, i));
      end

      // one entry: the ring is always empty
      hold_reset(4);
      sb_reset();
      regs = REGS_RESET;
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      ring_setup(alloc(64), 0);
      desc_reads.delete();
      enable(1'b1);
      write_reg(REG_RING_HEAD, 0);
      wait_cycles(2000);
      if (desc_reads.size() != 0) fail($sformatf("ring of one entry: %0d descriptor reads", desc_reads.size()));
      read_reg(REG_STATUS, value);
      if (value != STATUS_IDLE) fail($sformatf("ring of one entry: STATUS 0x%0h", value));

      // 255 entries at once, the base below 4 GB and the last half above it
      hold_reset(4);
      sb_reset();
      regs = REGS_RESET;
      err_ranges.delete();
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      ring_setup(base, 8);
      enable(1'b1);
      small_cost = larger_cost(tiny_job(DIR_DL));
      if (larger_cost(tiny_job(DIR_UL)) > small_cost) small_cost = larger_cost(tiny_job(DIR_UL));
      set_param(REG_SLOT_LEN, 32'((30 * small_cost + 8) / 9));
      use_bus('{int'($urandom % 61), 70, 70, 70, 70, 70}, 4);
      for (int i = 0; i < 255; i++) begin
        sq_tb_job job = tiny_job(int'($urandom % 2));
        job.slot = int'($urandom % 2);
        if ($urandom % 4 != 0) begin
          if ($urandom % 2) break_field(job);
          else begin
            job.first = 0;
            job.last = 272;
            job.symbols = 14;
            job.derive();
          end
          layout_empty(job);
        end else job.layout();
        jobs.push_back(job);
      end
      desc_reads.delete();
      set_watchdog(job_budget(jobs));
      run_batch(jobs, "full ring of 256 entries");
      read_tail(tail);
      if (tail != 255) fail($sformatf("full ring: RING_TAIL %0d, expected 255", tail));
      foreach (desc_reads[i])
        if (desc_reads[i].addr < base || desc_reads[i].addr >= base + 64 * 256 || desc_reads[i].addr[5:0] != 0)
          fail($sformatf("full ring: descriptor read at 0x%0h outside the ring", desc_reads[i].addr));
      foreach (jobs[i]) begin
        int code = status_code(jobs[i]);
        done_jobs += int'(code == STATUS_DONE);
      end
      $display("ring_corners: %0d of 255 entries DONE, %0d descriptor reads", done_jobs, desc_reads.size());

      // wrap while running: entries 255 and 0 to 38, posted in small batches
      sb_clear();
      for (int i = 0; i < 40; i++) begin
        sq_tb_job job = tiny_job(int'($urandom % 2));
        job.slot = 2 + i % 2;
        if (i % 3 == 2) begin
          break_field(job);
          layout_empty(job);
        end else job.layout();
        more.push_back(job);
      end
      write_reg(REG_IRQ_STATUS, IRQ_ALL);
      set_watchdog(job_budget(more));
      start = cycle;
      for (int posted = 0; posted < 40;) begin
        int free;
        longint waited;
        bit [31:0] status;
        ring_free(free);
        for (int k = 0; k < free && k < 7 && posted < 40; k++) post(more[posted++]);
        kick();
        if (posted < 40) wait_irq_status(200000, waited, status);
      end
      wait_ring(job_budget(more), seen, irq_at);
      read_tail(tail);
      if (tail != 39) fail($sformatf("ring wrap: RING_TAIL %0d, expected 39", tail));
      if (seen >= 0) check_last(more[39]);
      if (memory.read32(more[1].desc + DESC_STATUS) != more[1].status_word || more[1].desc != base)
        fail($sformatf(
             "ring wrap: entry 0 at 0x%0h holds 0x%08h", more[1].desc, memory.read32(more[1].desc + DESC_STATUS)));
      void'(sb_check_done(more));
      $display("ring_corners: 40 more entries across the wrap in %0d cycles", cycle - start);
    endtask

    // Every field check of the interface chapter with several values in both directions, with the
    // accepted edges of each field run between them.
    task automatic test_desc_fields();
      sq_tb_job jobs[$];
      bit [31:0] want[$];
      int bad_n[8] = '{0, 4, 12, 24, 48, 72, 96, 127};
      bit [31:0] bad_noise[7] = '{
          32'h7f80_0000,
          32'hff80_0000,
          32'h7fc0_0000,
          32'hffc0_0000,
          32'h7f80_0001,
          32'h8080_0000,
          32'hbf80_0000
      };
      bit [31:0] good_noise[5] = '{32'h8000_0001, 32'h807f_ffff, 32'h0000_0001, 32'h007f_ffff, 32'h8000_0000};
      bit [31:0] value;
      set_watchdog(1500000);
      bring_up(7);

      // a failed record write first, so ERR_CODE holds a bus error when the INVALID jobs end
      record_error_job(0, "record error ahead of the field checks");

      for (int dir = 0; dir < 2; dir++) begin
        for (int i = 0; i < 8; i++) begin
          sq_tb_job job = tiny_job(dir);
          job.antennas = bad_n[i];
          jobs.push_back(job);
        end
        foreach (bad_noise[i]) begin
          sq_tb_job job = tiny_job(dir);
          job.noise = bad_noise[i];
          jobs.push_back(job);
        end
        for (int i = 0; i < 4; i++) begin
          sq_tb_job job = tiny_job(dir);
          int values[4] = '{0, 5, 6, 7};
          job.group = values[i];
          jobs.push_back(job);
        end
        for (int i = 0; i < 3; i++) begin
          sq_tb_job job = tiny_job(dir);
          int values[3] = '{0, 15, 0};
          job.symbols = values[i];
          if (i == 2) job.group = 3;
          jobs.push_back(job);
        end
        for (int i = 0; i < 5; i++) begin
          sq_tb_job job = tiny_job(dir);
          int firsts[5] = '{6, 0, 273, 511, 100};
          int lasts[5] = '{5, 273, 273, 511, 511};
          job.first = firsts[i];
          job.last  = lasts[i];
          jobs.push_back(job);
        end
        for (int i = 0; i < 4; i++) begin
          sq_tb_job job = tiny_job(dir);
          int values[4] = '{0, 31, 17, 9};
          job.layers = values[i];
          if (i == 3) job.antennas = 8;
          jobs.push_back(job);
        end
        for (int i = 0; i < 3; i++) begin
          sq_tb_job job = tiny_job(dir);
          job.mode = dir == DIR_UL ? 2 + i % 2 : (i == 0 ? MODE_MMSE : 3);
          jobs.push_back(job);
        end
      end
      foreach (jobs[i]) begin
        jobs[i].derive();
        layout_empty(jobs[i]);
      end
      for (int i = 0; i < 8; i++) begin
        sq_tb_job job = tiny_job(i % 2);
        job.layout();
        jobs.push_back(job);
      end

      // alignment of each address and stride, reserved bits, one per descriptor
      for (int i = 0; i < 12; i++) begin
        sq_tb_job job = tiny_job(i % 2);
        layout_empty(job);
        case (i)
          0: job.h += 1;
          1: job.in_base += 32;
          2: job.out_base += 16;
          3: job.rec += 4;
          4: job.ant_sym_stride += 32;
          5: job.ant_plane_stride += 8;
          6: job.lay_sym_stride += 2;
          7: job.h += 64'h8000_0020;
          8: begin
            job.ctrl_raw = job.ctrl_word() | 32'h0000_0008;
            job.use_ctrl_raw = 1'b1;
          end
          9: begin
            job.ctrl_raw = job.ctrl_word() | 32'h0008_0000;
            job.use_ctrl_raw = 1'b1;
          end
          10: job.rec += 64'h1_0000_0001;
          default: job.out_base += 63;
        endcase
        jobs.push_back(job);
      end

      // bits of the range word outside the two fields
      for (int i = 0; i < 4; i++) begin
        bit [31:0] extra[4] = '{32'h0000_0200, 32'h0000_8000, 32'h0200_0000, 32'h8000_0000};
        bit [7:0] bytes[64];
        sq_tb_job job = tiny_job(i % 2);
        layout_empty(job);
        job.encode(bytes);
        for (int b = 0; b < 4; b++) bytes[4+b] |= extra[i][8*b+:8];
        job.decode(bytes);
        jobs.push_back(job);
      end

      // accepted edges, run and compared with the model
      foreach (good_noise[i]) begin
        sq_tb_job job = tiny_job(i % 2);
        job.noise = good_noise[i];
        job.layout();
        jobs.push_back(job);
      end
      begin
        sq_tb_job edge_jobs[5];
        edge_jobs[0] = ul_job(MODE_ZF, 8, 8, 272, 272, 4, 1);
        edge_jobs[1] = dl_job(MODE_RZF, 8, 8, 0, 0, 2, 14);
        edge_jobs[2] = dl_job(MODE_ZF, 16, 16, 271, 272, 4, 1);
        edge_jobs[3] = ul_job(MODE_MMSE, 64, 1, 272, 272, 1, 1);
        edge_jobs[4] = dl_job(MODE_ZF, 64, 1, 0, 0, 1, 1);
        edge_jobs[4].noise = 32'h7f7f_ffff;
        foreach (edge_jobs[i]) begin
          edge_jobs[i].layout();
          jobs.push_back(edge_jobs[i]);
        end
      end

      // jobs in random order, each with the causes the interface chapter gives it
      jobs.shuffle();
      foreach (jobs[i]) begin
        bit [7:0] bytes[64];
        jobs[i].slot = i;
        if (jobs[i].use_raw) bytes = jobs[i].raw;
        else jobs[i].encode(bytes);
        want.push_back(spec_causes(bytes));
      end
      sb_clear();
      run_batch(jobs, "field checks");
      foreach (jobs[i]) begin
        bit [31:0] status = memory.read32(jobs[i].desc + DESC_STATUS);
        bit [31:0] expected = want[i] != 0 ? (32'(STATUS_INVALID) | want[i]) : 32'(STATUS_DONE);
        bit [31:0] mask = want[i] != 0 ? 32'hffff_ffff : 32'h0000_00ff;
        if ((status & mask) != expected)
          fail($sformatf(
               "job %0d (%s dir %0d noise 0x%08h): status 0x%08h, expected 0x%08h",
               i,
               jobs[i].shape(),
               jobs[i].dir,
               jobs[i].noise,
               status,
               expected
               ));
        if ((jobs[i].status_word & mask) != expected)
          fail($sformatf("job %0d: model status 0x%08h, expected 0x%08h", i, jobs[i].status_word, expected));
      end

      // the last job decides JOB_CYCLES, an INVALID job leaves ERR_CODE clear
      begin
        sq_tb_job tail_jobs[$];
        tail_jobs.push_back(tiny_job(DIR_UL));
        tail_jobs[0].symbols = 0;
        tail_jobs[0].derive();
        layout_empty(tail_jobs[0]);
        sb_clear();
        run_batch(tail_jobs, "INVALID job after a bus error");
      end
      read_reg(REG_JOB_CYCLES, value);
      if (value != 0) fail($sformatf("JOB_CYCLES %0d after an INVALID job", value));
      read_reg(REG_ERR_CODE, value);
      if (value != 0) fail($sformatf("ERR_CODE 0x%0h after an INVALID job, a failed job without a bus error", value));
    endtask

    // the status code of each job against the list
    function automatic void expect_codes(sq_tb_job jobs[$], int codes[$], string label);
      foreach (jobs[i]) begin
        bit [31:0] word = memory.read32(jobs[i].desc + DESC_STATUS);
        if (int'(jobs[i].status_word[7:0]) != codes[i])
          fail($sformatf("%s job %0d: model status 0x%08h, expected code %0d", label, i, jobs[i].status_word, codes[i]
               ));
        if (int'(word[7:0]) != codes[i])
          fail($sformatf(
               "%s job %0d (%s, slot %0d): status 0x%08h, expected code %0d",
               label,
               i,
               jobs[i].shape(),
               jobs[i].slot,
               word,
               codes[i]
               ));
      end
    endfunction

    task automatic run_codes(input sq_tb_job jobs[$], input int codes[$], input string label);
      set_watchdog(job_budget(jobs) + 100000);
      sb_clear();
      run_batch(jobs, label);
      expect_codes(jobs, codes, label);
    endtask

    // SLOT_LEN that admits a cost exactly, one less refuses it
    function automatic bit [31:0] edge_slot_len(longint unsigned cost);
      return 32'((10 * cost + 8) / 9);
    endfunction

    function automatic sq_tb_job same_shape(sq_tb_job job);
      sq_tb_job copy = new(job.mode, job.antennas, job.layers, job.first, job.last, job.group, job.symbols, job.dir);
      return copy;
    endfunction

    // Admission at the edge for array- and inversion-bound jobs of both directions, a pair at the
    // edge, sums across refused and invalid jobs of other slots, and extreme slot lengths.
    task automatic test_admission_edge();
      sq_tb_job candidates[$];
      int slot = 10;
      int bounds = 0;
      set_watchdog(1500000);
      bring_up(RING_LOG2);
      candidates.push_back(ul_job(MODE_MMSE, 16, 2, 10, 17, 1, 6));
      candidates.push_back(ul_job(MODE_ZF, 8, 8, 40, 45, 1, 1));
      candidates.push_back(dl_job(MODE_RZF, 16, 4, 60, 67, 2, 5));
      candidates.push_back(dl_job(MODE_ZF, 16, 16, 80, 81, 1, 1));
      candidates.push_back(ul_job(MODE_ZF, 8, 6, 100, 104, 1, 1));
      candidates.push_back(dl_job(MODE_ZF, 8, 8, 120, 123, 1, 1));

      // each job one cycle over the limit, then at it
      foreach (candidates[i]) begin
        sq_tb_job over[$];
        sq_tb_job at  [$];
        longint unsigned inv, array_cycles = candidates[i].expected_cost(inv);
        longint unsigned cost = array_cycles > inv ? array_cycles : inv;
        string label = $sformatf(
            "%s %s, %s-bound, %0d/%0d",
            candidates[i].dir == DIR_UL ? "UL" : "DL",
            candidates[i].shape(),
            array_cycles >= inv ? "array" : "inversion",
            array_cycles,
            inv
        );
        bounds |= array_cycles >= inv ? 1 : 2;
        over.push_back(candidates[i]);
        over[0].slot = slot++;
        layout_empty(over[0]);
        set_param(REG_SLOT_LEN, edge_slot_len(cost) - 1);
        run_codes(over, '{STATUS_REFUSED}, {label, " one cycle over"});
        at.push_back(same_shape(candidates[i]));
        at[0].slot = slot++;
        at[0].layout();
        set_param(REG_SLOT_LEN, edge_slot_len(cost));
        run_codes(at, '{STATUS_DONE}, {label, " at the limit"});
      end
      if (bounds != 3) fail($sformatf("admission_edge: candidates cover bounds 0x%0h, not both", bounds));

      // a UL and a DL job of one slot summing exactly to the limit, then one cycle over
      for (int over = 0; over < 2; over++) begin
        sq_tb_job pair[$];
        longint unsigned a_inv, b_inv, a_array, b_array, sum;
        pair.push_back(ul_job(MODE_MMSE, 8, 2, 0, 5, 1, 3));
        pair.push_back(dl_job(MODE_ZF, 16, 4, 10, 13, 1, 2));
        a_array = pair[0].expected_cost(a_inv);
        b_array = pair[1].expected_cost(b_inv);
        sum = a_array + b_array > a_inv + b_inv ? a_array + b_array : a_inv + b_inv;
        foreach (pair[i]) begin
          pair[i].slot = slot;
          pair[i].layout();
        end
        slot++;
        set_param(REG_SLOT_LEN, edge_slot_len(sum) - 32'(over));
        run_codes(pair, '{STATUS_DONE, over ? STATUS_REFUSED : STATUS_DONE},
                  over ? "pair one cycle over" : "pair at the limit");
      end

      // a refused and an INVALID job of other slots between two jobs of one slot
      begin
        sq_tb_job jobs[$];
        longint unsigned cost;
        jobs.push_back(ul_job(MODE_MMSE, 8, 2, 20, 25, 1, 2));
        jobs.push_back(dl_job(MODE_ZF, 64, 16, 0, 272, 1, 14));
        jobs.push_back(ul_job(MODE_MMSE, 8, 2, 30, 31, 3, 2));
        jobs.push_back(ul_job(MODE_MMSE, 8, 2, 20, 25, 1, 2));
        jobs.push_back(ul_job(MODE_MMSE, 8, 2, 40, 41, 1, 1));
        jobs[0].slot = 40;
        jobs[1].slot = 41;
        jobs[2].slot = 42;
        jobs[3].slot = 40;
        jobs[4].slot = 41;
        jobs[0].layout();
        layout_empty(jobs[1]);
        layout_empty(jobs[2]);
        layout_empty(jobs[3]);
        jobs[4].layout();
        cost = larger_cost(jobs[0]);
        // the first job takes 55 % of the limit, twice that is over
        set_param(REG_SLOT_LEN, 32'((10 * cost * 100 + 9 * 55 - 1) / (9 * 55)));
        run_codes(jobs, '{STATUS_DONE, STATUS_REFUSED, STATUS_INVALID, STATUS_REFUSED, STATUS_DONE},
                  "slot sums across other slots");
      end

      // slot lengths at the ends of the register
      begin
        bit [31:0] lengths[6] = '{32'h1c71_c71d, 32'hffff_ffff, 32'h8000_0000, 32'h1c71_c71c, 32'h0, 32'h1};
        int codes[6] = '{STATUS_DONE, STATUS_DONE, STATUS_DONE, STATUS_DONE, STATUS_REFUSED, STATUS_REFUSED};
        foreach (lengths[i]) begin
          sq_tb_job one[$];
          one.push_back(tiny_job(i % 2));
          one[0].slot = slot++;
          if (codes[i] == STATUS_DONE) one[0].layout();
          else layout_empty(one[0]);
          set_param(REG_SLOT_LEN, lengths[i]);
          run_codes(one, '{codes[i]}, $sformatf("SLOT_LEN 0x%08h", lengths[i]));
        end
      end

      // the largest shapes at the reset slot length, refused whatever D is
      begin
        sq_tb_job big[$];
        sq_tb_job over[$];
        int codes[$];
        set_param(REG_SLOT_LEN, SLOT_LEN_RESET);
        big.push_back(dl_job(MODE_ZF, 64, 16, 0, 272, 1, 14));
        big.push_back(dl_job(MODE_RZF, 64, 16, 0, 272, 2, 14));
        big.push_back(ul_job(MODE_MMSE, 64, 8, 0, 272, 1, 14));
        big.push_back(dl_job(MODE_ZF, 8, 8, 0, 272, 1, 14));
        big.push_back(dl_job(MODE_ZF, 64, 16, 0, 272, 4, 12));
        foreach (big[i]) begin
          $display("admission_edge: largest shape %s %s costs %0d", big[i].dir == DIR_UL ? "UL" : "DL", big[i].shape(),
                   larger_cost(big[i]));
          if (10 * larger_cost(big[i]) > 9 * longint'(SLOT_LEN_RESET)) begin
            big[i].slot = slot++;
            layout_empty(big[i]);
            over.push_back(big[i]);
            codes.push_back(STATUS_REFUSED);
          end
        end
        if (over.size() < 3) fail($sformatf("admission_edge: only %0d largest shapes over the limit", over.size()));
        run_codes(over, codes, "largest shapes");
      end
    endtask

    // write response of the status word and the last record of a job, in testbench cycles
    function automatic longint unsigned status_response(sq_tb_job job);
      foreach (wlog[i])
      if (wlog[i].port == PORT_DM && wlog[i].addr == job.desc + 'h20 && wlog[i].b_cycle != 0)
        return wlog[i].b_cycle + reset_release;
      return 0;
    endfunction

    task automatic wait_irq_rise(input longint unsigned max_cycles, output longint unsigned rise);
      longint unsigned start = cycle;
      while (!sys.irq && cycle - start < max_cycles) @(negedge sys.i_clk);
      rise = sys.irq ? cycle : 0;
    endtask

    // An IRQ_STATUS clear whose APB transfer falls in the cycle in which the block sets the same
    // bit. The set cycle of each job is found from its status write response, with the delay
    // measured on a job whose bit was clear.
    task automatic test_irq_clear_race();
      localparam int TRIALS = 27;
      longint unsigned to_status = 0, to_record = 0;
      int reached = 0, late = 0;
      set_watchdog(3000000);
      bring_up(RING_LOG2);
      use_bus(BUS_STALL_FREE, 3);
      for (int trial = 0; trial < TRIALS; trial++) begin
        int offset = trial % 9 - 4;
        sq_tb_job first[$];
        sq_tb_job second[$];
        longint unsigned rise, record_at, set_at, clear_at, target;
        longint waited;
        bit [31:0] value;

        // the DONE bit clear, the cycle it is set
        first.push_back(tiny_job(DIR_UL));
        first[0].layout();
        sb_clear();
        write_reg(REG_IRQ_STATUS, IRQ_ALL);
        post(first[0]);
        kick();
        wait_irq_rise(100000, rise);
        wait_idle(5000, waited);
        if (rise == 0 || status_response(first[0]) == 0) begin
          fail($sformatf("trial %0d: no interrupt or no status write response", trial));
          return;
        end
        to_status = rise - status_response(first[0]);
        to_record = rise - (last_record_response(first[0]) + reset_release);
        void'(sb_check_done(first));

        // the DONE bit set, cleared near the cycle the next job sets it
        second.push_back(tiny_job(DIR_UL));
        second[0].layout();
        sb_clear();
        post(second[0]);
        kick();
        record_at = 0;
        for (int wait_count = 0; record_at == 0 && wait_count < 100000; wait_count++) begin
          @(negedge sys.i_clk);
          if (records_written(second[0]) == second[0].groups && last_record_response(second[0]) != 0)
            record_at = last_record_response(second[0]) + reset_release;
        end
        target = record_at + to_record + longint'(offset);
        if (record_at == 0 || cycle + 3 > target) begin
          late++;
          wait_idle(5000, waited);
          void'(sb_check_done(second));
          continue;
        end
        wait_cycles(target - 3 - cycle);
        write_reg(REG_IRQ_STATUS, IRQ_DONE);
        clear_at = cycle;
        wait_idle(5000, waited);
        set_at = status_response(second[0]) + to_status;
        read_reg(REG_IRQ_STATUS, value);
        info($sformatf("trial %0d: clear at %0d, set at %0d, IRQ_STATUS 0x%0h", trial, clear_at, set_at, value));
        if (clear_at == set_at) reached++;
        if (((value & IRQ_DONE) != 0) != (clear_at <= set_at))
          fail($sformatf(
               "trial %0d: IRQ_STATUS 0x%0h after a clear at cycle %0d and a set at %0d", trial, value, clear_at, set_at
               ));
        void'(sb_check_done(second));
      end
      $display(
          "irq_clear_race: %0d trials, %0d with the clear in the cycle of the set, %0d too late to aim, %0d and %0d cycles from the status and record responses to the set",
          TRIALS, reached, late, to_status, to_record);
      if (reached == 0) fail("no clear fell in the cycle of the set");
    endtask

    // A status write error halts the ring with the tail on the job, and ENABLE runs the entry
    // again, costed again in its own slot: with room for both runs, then with room for one.
    task automatic test_halt_rerun();
      set_watchdog(2000000);
      bring_up(RING_LOG2);
      for (int part = 0; part < 2; part++) begin
        sq_tb_job job = new(
            part == 0 ? MODE_MMSE : MODE_RZF, mid_antennas(), mid_layers(), 10 + 10 * part, 13 + 10 * part, 1, 2, part
        );
        sq_tb_job one[$];
        longint unsigned desc, addr;
        bit [31:0] irq_status, value;
        int tail, new_tail, seen;
        longint unsigned irq_at;
        longint waited;
        string label = part == 0 ? "rerun with room" : "rerun over the slot";
        job.slot = 50 + part;
        job.layout();
        one.push_back(job);
        set_param(REG_SLOT_LEN, part == 0 ? 32'h0100_0000 : 32'((15 * larger_cost(job) + 8) / 9));
        sb_clear();
        read_tail(tail);
        desc = desc_addr(ring_head);
        err_add(1, ERR_WRITE, RESP_SLVERR, desc, desc + DESC_BYTES);
        write_reg(REG_IRQ_STATUS, IRQ_ALL);
        post(job);
        kick();
        wait_irq_status(job_budget(one), waited, irq_status);
        if (waited < 0) begin
          fail($sformatf("%s: no interrupt", label));
          return;
        end
        wait_idle(5000, waited);
        if ((irq_status & IRQ_HALT) == 0) fail($sformatf("%s: interrupt status 0x%0h", label, irq_status));
        read_reg(REG_STATUS, value);
        if ((value & STATUS_HALTED) == 0) fail($sformatf("%s: STATUS 0x%0h", label, value));
        read_tail(new_tail);
        if (new_tail != tail) fail($sformatf("%s: RING_TAIL moved to %0d", label, new_tail));
        read_reg(REG_ERR_CODE, value);
        if (value != 32'(CH_DESC_WRITE | (RESP_SLVERR << ERR_RESP_SHIFT)))
          fail($sformatf("%s: ERR_CODE 0x%0h", label, value));
        read_err_addr(addr);
        if (addr != desc + 'h20) fail($sformatf("%s: ERR_ADDR 0x%0h", label, addr));

        // the same entry again
        err_ranges.delete();
        sb_predict(job);
        job.cost_array = job.expected_cost(job.cost_inv);
        enable(1'b0);
        enable(1'b1);
        read_reg(REG_STATUS, value);
        if ((value & STATUS_HALTED) != 0) fail($sformatf("%s: HALTED not cleared by ENABLE", label));
        wait_ring(job_budget(one), seen, irq_at);
        if (seen >= 0) begin
          if (seen != expected_irq(one)) fail($sformatf("%s: interrupt status 0x%0h", label, seen));
          check_last(job);
        end
        read_tail(new_tail);
        if (new_tail != ((tail + 1) & 15)) fail($sformatf("%s: RING_TAIL %0d after the rerun", label, new_tail));
        if (int'(job.status_word[7:0]) != (part == 0 ? STATUS_DONE : STATUS_REFUSED))
          fail($sformatf("%s: model status 0x%08h for the rerun", label, job.status_word));

        // listed twice, so that the record order check takes each run's outputs apart
        one.push_back(job);
        void'(sb_check_done(one));

        // the halt stays the last failure after a DONE run, a REFUSED run is a failure without a bus error
        read_reg(REG_ERR_CODE, value);
        if (value != (part == 0 ? 32'(CH_DESC_WRITE | (RESP_SLVERR << ERR_RESP_SHIFT)) : 32'h0))
          fail($sformatf("%s: ERR_CODE 0x%0h after the rerun", label, value));
      end
    endtask

    // one-cycle resets in the first groups of a job, after a job and in mid-job
    task automatic test_reset_one_cycle();
      sq_tb_job jobs[$];
      sq_tb_job next[$];
      sq_tb_job last[$];
      first_access_t first = '{REG_ID, ID_VALUE, 1'b0};
      bit [31:0] value;
      bit err, found;
      set_watchdog(2000000);
      bring_up(RING_LOG2);

      // every 7 cycles from 100 to 600 after the ring head of a UL job, RING_TAIL still 0
      use_bus(BUS_STALL_FREE, 3);
      for (int delay = 100; delay <= 600; delay += 7) begin
        sq_tb_job one[$];
        one.push_back(ul_job(MODE_MMSE, 16, 7, 92, 102, 2, 3));
        one[0].layout();
        sb_clear();
        post(one[0]);
        kick();
        wait_cycles(delay);
        hold_reset(1);
        apb_read(REG_ID, value, err);
        if (err || value != ID_VALUE)
          fail($sformatf("ID read in the first cycle after a one-cycle reset: 0x%08h", value));
        sb_check_writes_inside(one);
        check_reset_values(first, $sformatf("one-cycle reset %0d cycles into a job", delay));
        regs = REGS_RESET;
        sb_reset();
        write_reg(REG_IRQ_ENABLE, IRQ_ALL);
        ring_setup(alloc(64 << RING_LOG2), RING_LOG2);
        enable(1'b1);
      end
      use_bus(BUS_DEFAULT, 0);
      jobs.push_back(tiny_job(DIR_UL));
      jobs[0].layout();
      run_batch(jobs, "job before a one-cycle reset");

      // RING_TAIL is 1 when the reset comes
      hold_reset(1);
      apb_read(REG_ID, value, err);
      if (err || value != ID_VALUE)
        fail($sformatf("ID read in the first cycle after a one-cycle reset: 0x%08h", value));
      check_reset_values(first, "one-cycle reset after a job");
      regs = REGS_RESET;
      sb_reset();
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      ring_setup(alloc(64 << RING_LOG2), RING_LOG2);
      enable(1'b1);
      next.push_back(ul_job(MODE_MMSE, mid_antennas(), mid_layers(), 0, 5, 1, 2));
      next[0].layout();
      sb_clear();
      post(next[0]);
      kick();
      wait_record(next[0], 1, 200000, found);
      if (!found) return;

      // the same in mid-job, CTRL written in the first cycle
      hold_reset(1);
      apb_write(REG_CTRL, CTRL_ENABLE, 4'hf, err);
      if (err) fail("CTRL written in the first cycle after a one-cycle reset: pslverr");
      sb_check_writes_inside(next);
      first = '{REG_CTRL, CTRL_ENABLE, 1'b1};
      check_reset_values(first, "one-cycle reset in mid-job");
      enable(1'b0);
      regs = REGS_RESET;
      sb_reset();
      write_reg(REG_IRQ_ENABLE, IRQ_ALL);
      ring_setup(alloc(64 << RING_LOG2), RING_LOG2);
      enable(1'b1);
      last.push_back(dl_job(MODE_ZF, mid_antennas(), mid_layers(), 30, 33, 1, 2));
      last[0].layout();
      run_batch(last, "job after a one-cycle reset in mid-job");
    endtask

    // a job at chosen bases and strides, with its channel and inputs filled where it reads them
    function automatic void place_job(sq_tb_job job, longint unsigned h, longint unsigned in_base,
                                      longint unsigned out_base, longint unsigned rec, bit [31:0] ant_sym,
                                      bit [31:0] ant_plane, bit [31:0] lay_sym);
      longint unsigned first_k = 12 * longint'(job.first);
      longint unsigned count_k = 12 * longint'(job.last - job.first + 1);
      job.derive();
      job.h = h;
      job.in_base = in_base;
      job.out_base = out_base;
      job.rec = rec;
      job.ant_sym_stride = ant_sym;
      job.ant_plane_stride = ant_plane;
      job.lay_sym_stride = lay_sym;
      fill_random(h, job.h_block() * job.groups, 4096);
      for (int s = 0; s < job.symbols; s++)
      if (job.dir == DIR_UL)
        for (int p = 0; p < job.planes; p++)
        fill_random(in_base + longint'(s) * ant_sym + longint'(p) * ant_plane + 4 * longint'(job.per_plane) * first_k,
                    4 * longint'(job.per_plane) * count_k, 8192);
      else
        fill_random(in_base + longint'(s) * lay_sym + 4 * longint'(job.layers_pad) * first_k,
                    4 * longint'(job.layers_pad) * count_k, 8192);
      info($sformatf(
           "placed: h 0x%0h in 0x%0h out 0x%0h rec 0x%0h, strides 0x%0h 0x%0h 0x%0h",
           h,
           in_base,
           out_base,
           rec,
           ant_sym,
           ant_plane,
           lay_sym
           ));
    endfunction

    // a base whose first bytes of data lie below a 4 GB boundary and the rest above it
    function automatic longint unsigned straddle(longint unsigned boundary, longint unsigned skip,
                                                 longint unsigned bytes);
      return (boundary - skip - bytes / 2) & ~64'd63;
    endfunction

    // Regions across 4 GB boundaries, strides with bit 31 set and up to 4 GB, and bases with
    // bit 63 set, in both directions.
    task automatic test_addr_carry();
      sq_tb_job jobs[$];
      sq_tb_job job;
      longint unsigned first_k, h, in_base, out_base, rec;
      set_watchdog(2000000);
      bring_up(RING_LOG2);

      // every region across a 4 GB boundary, ordinary strides
      job = ul_job(MODE_MMSE, 16, 4, 100, 107, 2, 3);
      first_k = 12 * 100;
      h = straddle(64'h5_0000_0000, 0, job.h_block() * 4);
      in_base = straddle(64'h6_0000_0000, 4 * 16 * first_k, 4 * 16 * 96);
      out_base = straddle(64'h7_0000_0000, 4 * 4 * first_k, 4 * 4 * 96);
      rec = straddle(64'h8_0000_0000, 64, REC_BYTES * 4);
      place_job(job, h, in_base, out_base, rec, 32'h0001_0000, 32'h0001_0000, 32'h0001_0000);
      jobs.push_back(job);
      job = dl_job(MODE_RZF, 16, 5, 40, 45, 1, 2);
      first_k = 12 * 40;
      h = straddle(64'h9_0000_0000, 0, job.h_block() * 6);
      in_base = straddle(64'ha_0000_0000, 4 * 8 * first_k, 4 * 8 * 72);
      out_base = straddle(64'hb_0000_0000, 4 * 16 * first_k, 4 * 16 * 72);
      rec = straddle(64'hc_0000_0000, 0, REC_BYTES * 6);
      place_job(job, h, in_base, out_base, rec, 32'h0001_0000, 32'h0001_0000, 32'h0001_0000);
      jobs.push_back(job);

      // strides of 2 to 4 GB, so that symbols and planes lie 4 GB apart
      job = ul_job(MODE_ZF, 32, 3, 200, 203, 2, 4);
      place_job(job, 64'h10_0000_0040, 64'h11_0000_0080, 64'h12_0000_00c0, 64'h13_0000_0100, 32'hffff_ffc0,
                32'h8000_0000, 32'hc000_0040);
      jobs.push_back(job);
      job = dl_job(MODE_ZF, 64, 4, 10, 12, 1, 3);
      place_job(job, 64'h20_0000_0040, 64'h21_0000_0080, 64'h22_0000_00c0, 64'h23_0000_0100, 32'hffff_ffc0,
                32'h4000_0000, 32'h8000_0040);
      jobs.push_back(job);

      // bit 63 set
      job = ul_job(MODE_MMSE, 64, 2, 0, 1, 1, 2);
      place_job(job, 64'hffff_ff00_0000_0000, 64'hffff_ff01_0000_0040, 64'hffff_ff02_0000_0080, 64'hffff_ff03_0000_00c0,
                32'h8000_0000, 32'h2000_0000, 32'h8000_0000);
      jobs.push_back(job);
      job = dl_job(MODE_RZF, 32, 8, 270, 272, 2, 2);
      place_job(job, 64'h8000_0000_0000_0040, 64'h8000_0001_0000_0080, 64'h8000_0002_0000_00c0, 64'h8000_0003_ffff_ffc0,
                32'h8000_0000, 32'h4000_0000, 32'h8000_0000);
      jobs.push_back(job);

      use_bus(random_bus_cfg(), 4);
      run_batch(jobs, "regions across 4 GB boundaries, wide strides, bit 63 set");
      expect_done(jobs, "address carries");
    endtask

    function automatic void list_ring_tests();
      $display("ring_corners desc_fields admission_edge irq_clear_race halt_rerun reset_one_cycle addr_carry");
    endfunction

    task automatic run_ring_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "ring_corners": test_ring_corners();
        "desc_fields": test_desc_fields();
        "admission_edge": test_admission_edge();
        "irq_clear_race": test_irq_clear_race();
        "halt_rerun": test_halt_rerun();
        "reset_one_cycle": test_reset_one_cycle();
        "addr_carry": test_addr_carry();
        default: found = 1'b0;
      endcase
    endtask
