module sq_tb_cost_mon
  import sq_pkg::*;
#(
    parameter int unsigned D = 16,
    parameter bit SET_MODEL_DIM = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,

    // array command that owns the issue slot, taken from the array sequencer
    input logic i_slot_valid,
    input array_cmd_t i_slot_cmd,

    // command that the scheduler offers the array, and no output credit left for a precoding pass
    input logic i_cmd_valid,
    input logic i_cmd_ready,
    input array_cmd_t i_cmd,
    input logic i_out_wait,

    // admitted array and inversion cycles of the running job, sampled while valid
    input logic i_cost_valid,
    input logic [23:0] i_cost_cycles,
    input logic [23:0] i_cost_inv_cycles,

    // RETRY_MAX the job was costed with, all ones for a job the testbench never costed
    input logic [31:0] i_retry_max,

    // start and end of each read-out of the inversion engine, low where there is none
    input logic i_readout_start,
    input logic i_readout_done
);

  localparam int unsigned MAX_GROUPS = 1 << GROUP_W;
  localparam int unsigned Q = D / 2;

  longint owned[MAX_GROUPS];
  longint admitted[MAX_GROUPS];
  bit retried[MAX_GROUPS];
  longint retry_cycles;
  longint retry_allowance;
  int retries;
  int retries_allowed;
  array_cmd_t last_cmd;
  bit after_retry;
  int delay_left;
  longint job_total;
  longint job_owned;
  longint job_cycles;
  longint handoff_cycles;
  longint idle_cycles;
  longint out_wait_cycles;
  bit cmd_held;
  longint rtl_total;
  longint inv_total;
  longint group_inv;
  longint readout_cycles;
  longint readout_longest;
  bit readout_open;
  longint rtl_inv_total;
  bit rtl_seen;
  bit job_open;
  int groups;
  int jobs;
  int over;
  real worst_use;

  // the reference model costs admission for the array size of this build
  if (SET_MODEL_DIM) begin : g_model_dim
    import "DPI-C" function void sq_model_set_array_dim(input int dim);
    initial sq_model_set_array_dim(int'(D));
  end

  import "DPI-C" function int sq_model_dl_group_cost(
    input int antennas,
    input int layers,
    input int elements,
    input int last_group
  );

  import "DPI-C" function int sq_model_retry_array_cycles(
    input int dir,
    input int antennas,
    input int layers
  );

  import "DPI-C" function int sq_model_group_inversion_cycles(
    input int dir,
    input int antennas,
    input int layers
  );


  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // upper bound of the array cycles of one uplink group, as the array chapter gives it, or of its
  // Gram pass alone
  function automatic longint group_bound(input job_t job, input int group, input bit gram_only = 1'b0);
    int n;
    int l;
    int ants;
    int planes;
    int prbs;
    int elems;
    int row_tiles;
    int gram_folds;
    int flt_folds;
    int reduce;
    int words;
    int window;
    int layer_tiles;
    int drain_left;
    int flt_window;
    longint cycles;
    n = int'(job.antennas);
    l = int'(job.layers);
    ants = min2(n, 16);
    planes = n / ants;
    prbs = int'(job.prb_last) - int'(job.prb_first) + 1;
    prbs = min2(int'(job.group_prb), prbs - group * int'(job.group_prb));
    elems = 12 * prbs * int'(job.symbols);
    row_tiles = (l + int'(Q) - 1) / int'(Q);
    gram_folds = (l > int'(Q)) ? row_tiles : 1;
    flt_folds = (n > 8 && 16 > 2 * int'(D)) ? row_tiles * 16 / (2 * int'(D)) : row_tiles;
    reduce = (l > int'(Q)) ? ants : ants / 4;
    words = (n == 8) ? (l + 1) / 2 : l;
    window = max2(max2(l, 4), reduce + max2(words - 4, 0));
    layer_tiles = (l <= int'(Q)) ? 1 : (l <= int'(D)) ? 2 : 4;
    drain_left = max2(min2(l, int'(Q)) - 1, int'(D) / layer_tiles - 17 + ants);
    flt_window = (planes - 1) * min2(flt_folds * l, 16);
    cycles = gram_folds * planes * window + max2(0, drain_left + 1 - planes * window);
    if (gram_only) return cycles;
    cycles += flt_folds * planes * l + max2(0, drain_left + 1 - l);
    cycles += 2 * max2(0, int'(ARRAY_FLT_TAIL) - flt_window);
    cycles += longint'((elems + 2 * int'(D) - 1) / (2 * int'(D))) * layer_tiles * 16 * planes;
    return cycles;
  endfunction

  function automatic longint dl_group_bound(input job_t job, input int group);
    int prbs;
    prbs = int'(job.prb_last) - int'(job.prb_first) + 1;
    prbs = min2(int'(job.group_prb), prbs - group * int'(job.group_prb));
    return longint'(sq_model_dl_group_cost(
        int'(job.antennas),
        int'(job.layers),
        12 * prbs * int'(job.symbols),
        int'(group + 1 == int'(job.groups))
    ));
  endfunction

  // batch interval of the engine, which a retry adds
  function automatic longint batch_interval(input int l);
    return (l <= 8) ? 20 * l : (75 * l * l * ((l + 3) / 4) + 63) / 64;
  endfunction

  // totals of the job that ended
  task automatic close_job();
    if (!job_open) return;
    if (rtl_seen && rtl_total != job_total + retry_allowance) begin
      $error("cost monitor: admitted array cycles %0d, sum of the group bounds %0d and %0d retry cycles",
             rtl_total, job_total, retry_allowance);
    end
    if (rtl_seen && rtl_inv_total != inv_total) begin
      $error("cost monitor: admitted inversion cycles %0d, the model charges %0d", rtl_inv_total,
             inv_total);
    end
    if (retries > retries_allowed) begin
      $error("cost monitor: job %0d took %0d retries, RETRY_MAX allows %0d", jobs, retries,
             retries_allowed);
    end
    if (retry_cycles > retry_allowance) begin
      $error("cost monitor: retries and the passes they delayed own %0d cycles, admitted %0d",
             retry_cycles, retry_allowance);
      over++;
    end
    if (rtl_seen && job_owned + retry_cycles > rtl_total) begin
      $error("cost monitor: job %0d owns the array for %0d cycles, admitted %0d", jobs,
             job_owned + retry_cycles, rtl_total);
      over++;
    end
    $display(
        "cost monitor: job %0d, %0d cycles, array owned %0d of %0d admitted (%0d between two commands), %0d without a command (%0d of them without an output credit)",
        jobs, job_cycles, job_owned + retry_cycles, rtl_total, handoff_cycles, idle_cycles,
        out_wait_cycles);
    $display(
        "cost monitor: job %0d, %0d groups, highest use of a group bound %0.1f%%, %0d retries in %0d of %0d admitted cycles",
        jobs, groups, 100.0 * worst_use, retries, retry_cycles, retry_allowance);
    if (readout_longest != 0)
      $display(
          "cost monitor: job %0d, longest read-out of a group %0d cycles, %0d inversion cycles charged per group",
          jobs, readout_longest, group_inv);
    job_open = 1'b0;
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_open = 1'b0;
    end else begin
      if (i_job_start) begin
        close_job();
        jobs++;
        groups = int'(i_job.groups);
        job_total = 0;
        job_owned = 0;
        job_cycles = 0;
        handoff_cycles = 0;
        idle_cycles = 0;
        out_wait_cycles = 0;
        rtl_seen = 1'b0;
        retry_cycles = 0;
        retries = 0;
        after_retry = 1'b0;
        delay_left = 0;
        worst_use = 0.0;
        for (int g = 0; g < int'(MAX_GROUPS); g++) begin
          owned[g] = 0;
          admitted[g] = 0;
          retried[g] = 1'b0;
          if (g < groups) begin
            if (i_job.dir == DIR_UL) admitted[g] = group_bound(i_job, g);
            else admitted[g] = dl_group_bound(i_job, g);
            job_total += admitted[g];
          end
        end
        job_open = 1'b1;

        // every retry that RETRY_MAX allows the job, at its Gram pass and the 16-cycle drain wait
        if (job_open && i_retry_max == '1) begin
          $error("cost monitor: job tag 0x%08h was never costed by the testbench", i_job.tag);
        end
        retries_allowed = min2(int'(i_retry_max & 32'h1ff), groups);
        retry_allowance = !job_open ? 0 :
            retries_allowed * (i_job.dir == DIR_UL ? group_bound(i_job, 0, 1'b1) + 16 :
            longint'(sq_model_retry_array_cycles(1, int'(i_job.antennas), int'(i_job.layers))));

        // every group its read-out or batch interval, every retry one more batch interval
        group_inv = longint'(sq_model_group_inversion_cycles(int'(i_job.dir), int'(i_job.antennas),
                                                             int'(i_job.layers)));
        inv_total = longint'(groups) * group_inv +
            longint'(retries_allowed) * batch_interval(int'(i_job.layers));
        readout_longest = 0;
        readout_open = 1'b0;
      end
      // the read-out port's hold of each group, from its start to its last element
      if (job_open && readout_open) readout_cycles++;
      if (job_open && i_readout_done && readout_open) begin
        if (readout_cycles > readout_longest) readout_longest = readout_cycles;
        readout_open = 1'b0;
      end
      if (job_open && i_readout_start) begin
        readout_open   = 1'b1;
        readout_cycles = 0;
      end

      if (i_cost_valid && job_open) begin
        rtl_total = longint'(i_cost_cycles);
        rtl_inv_total = longint'(i_cost_inv_cycles);
        rtl_seen  = 1'b1;
      end

      // every owned cycle goes to the group of its command, a retry Gram to the retry allowance,
      // and so do the cycles by which the pass after a retry overruns its group's bound
      // slots of the previous job's last pass can run after the next job has started
      // A cycle in which the sequencer is empty while the scheduler still offers a command that
      // the sequencer refused before is the hand-off between two commands, and it goes to the
      // offered command, because the array cycles of the job include it. Other cycles without a
      // command wait for data, the inversion or an output credit, which admission does not
      // charge, and they are counted apart.
      if (job_open) job_cycles++;
      if (job_open && !(i_slot_valid && i_slot_cmd.epoch == i_job.epoch) &&
          !(cmd_held && i_cmd_valid && i_cmd.epoch == i_job.epoch)) begin
        idle_cycles++;
        if (i_out_wait) out_wait_cycles++;
      end
      if (job_open && (i_slot_valid && i_slot_cmd.epoch == i_job.epoch ||
                       cmd_held && i_cmd_valid && i_cmd.epoch == i_job.epoch)) begin
        bit new_pass;
        array_cmd_t cmd;
        cmd = (i_slot_valid && i_slot_cmd.epoch == i_job.epoch) ? i_slot_cmd : i_cmd;
        if (!(i_slot_valid && i_slot_cmd.epoch == i_job.epoch)) handoff_cycles++;
        new_pass = cmd != last_cmd;
        if (cmd.retry) begin
          if (!retried[cmd.group]) retries++;
          retried[cmd.group] = 1'b1;
          retry_cycles++;
          after_retry = 1'b1;
        end else begin
          int g;
          g = int'(cmd.group);
          job_owned++;
          if (new_pass) begin
            delay_left = after_retry ? 16 : 0;
            after_retry = 1'b0;
          end
          owned[g]++;
          if (owned[g] > admitted[g] && delay_left > 0) begin
            owned[g]--;
            job_owned--;
            retry_cycles++;
            delay_left--;
          end
          if (owned[g] > admitted[g]) begin
            $error("cost monitor: group %0d owns the array for %0d cycles, admitted %0d (%s)", g,
                   owned[g], admitted[g], cmd.phase.name());
            over++;
          end
          if (admitted[g] != 0 && real'(owned[g]) / real'(admitted[g]) > worst_use) begin
            worst_use = real'(owned[g]) / real'(admitted[g]);
          end
        end
        last_cmd = cmd;
      end
    end
    cmd_held = i_rst_n && i_cmd_valid && !i_cmd_ready;
  end

  final begin
    close_job();
    $display("cost monitor: %0d jobs, %0d groups over their bound", jobs, over);
  end

endmodule
