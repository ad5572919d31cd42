    // A 12-element uplink group at D = 4 and L = 8 ends with a pass whose last two folds hold no
    // elements. The pass ends at its last held fold, so its record is normally written after the
    // command has left the sequencer, and a downlink job that follows must never start while it
    // is still there.
    task automatic test_d4_switch_fold_tail();
      sq_tb_job jobs[$];
      set_watchdog(4000000);
      bring_up(RING_LOG2);
      if (dim != 4) begin
        fail($sformatf("d4_switch_fold_tail needs the 4 by 4 array, this build has D = %0d", dim));
        return;
      end
      use_bus(BUS_STALL_FREE, 3);
      for (int i = 0; i < 3; i++) begin
        jobs.push_back(ul_job(MODE_MMSE, 64, 8, 20 * i, 20 * i, 1, 1));
        jobs.push_back(dl_job(i == 1 ? MODE_RZF : MODE_ZF, 16, 4, 100 + 20 * i, 100 + 20 * i, 1, 1));
      end
      jobs.push_back(ul_job(MODE_ZF, 16, 4, 200, 201, 1, 1));
      foreach (jobs[i]) jobs[i].layout();
      seq_busy_ends = 0;
      seq_busy_starts = 0;
      run_batch(jobs, "uplink with empty last folds, then downlink");
      expect_done(jobs, "switch after empty folds");
      $display("d4_switch_fold_tail: %0d job ends with their last pass in the sequencer, %0d job starts %s",
               seq_busy_ends, seq_busy_starts, "on a busy sequencer");
      if (seq_busy_starts != 0)
        fail($sformatf("%0d jobs started with a command in the array sequencer", seq_busy_starts));
    endtask

    function automatic void list_switch_tests();
      $display("d4_switch_fold_tail");
    endfunction

    task automatic run_switch_test(input string name, output bit found);
      found = 1'b1;
      case (name)
        "d4_switch_fold_tail": test_d4_switch_fold_tail();
        default: found = 1'b0;
      endcase
    endtask
