module tb_sched_dl;

  import sq_pkg::*;

  parameter int unsigned D = 16;
  parameter int unsigned SEED = 5;

  localparam int unsigned Q = D / 2;
  localparam int unsigned MAX_GROUPS = 300;
  localparam int unsigned GJ_LATENCY = 300;
  localparam int unsigned DMA_LAT_MIN = 40;
  localparam int unsigned DMA_LAT_MAX = 200;
  localparam int unsigned DRAIN_LATENCY = 20;
  localparam int unsigned POST_LATENCY = 120;
  localparam int unsigned RETRY_LATENCY = 150;
  localparam int unsigned RETRY_BOUND = 256 * (16 / D) * (16 / D);
  // the downlink Gram and filter passes of the folded array take the cell ratio longer
  localparam int unsigned DL_PASS_SCALE = (16 / D) * (16 / D);
  localparam int unsigned ARRAY_QUEUE = 2;

  typedef struct {
    array_cmd_t cmd;
    array_dl_cmd_t dl;
    int cycles;
    bit window_last;
    array_cmd_t window;
    int words;
  } array_entry_t;

  typedef struct {
    array_entry_t entry;
    longint done_at;
  } done_entry_t;

  typedef struct {
    int group;
    int mat_slot;
    longint ready_at;
    bit retry_pending;
    int stage;
  } inv_entry_t;

  typedef struct {
    longint at;
    int group;
  } event_t;

  `include "sq_tb_array_cmd.svh"
  `include "sq_tb_sched_dut.svh"

  // direction and bench settings of the job
  bit dl;
  int layer_slots;
  int out_lat_min;
  int out_lat_max;
  bit array_stall;

  function automatic int window_elems();
    return (dl && ants > 8) ? D : 2 * D;
  endfunction

  function automatic int elem_words(int elems);
    if (dl) return elems * layer_slots / 16;
    return (ants == 8) ? elems / 2 : elems * planes;
  endfunction

  function automatic int fetch_words(int g);
    if (dl) return 3 * layer_slots * group_prbs(g) / 4;
    return (ants == 8) ? 6 * group_prbs(g) : 12 * planes * group_prbs(g);
  endfunction

  function automatic bit in_direction(phase_e phase);
    if (dl) return phase == PH_DL_GRAM || phase == PH_DL_FILTER || phase == PH_PRECODE;
    return phase == PH_GRAM || phase == PH_FILTER || phase == PH_DETECT;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL %s (cycle %0d)", what, now);
    end
  endtask

  // per-group stage times, -1 until seen
  longint t_chan[MAX_GROUPS];
  longint t_landed[MAX_GROUPS];
  longint t_gram[MAX_GROUPS];
  longint t_norm_load[MAX_GROUPS];
  longint t_norm[MAX_GROUPS];
  longint t_norm_done[MAX_GROUPS];
  longint t_write_load[MAX_GROUPS];
  longint t_write[MAX_GROUPS];
  longint t_write_done[MAX_GROUPS];
  longint t_pre_first[MAX_GROUPS];
  longint t_pre_issued[MAX_GROUPS];
  longint t_pre_done[MAX_GROUPS];
  int symbols_landed[MAX_GROUPS];
  int group_base[MAX_GROUPS];

  // bench state
  fetch_entry_t chan_q[$];
  fetch_entry_t smp_q[$];
  longint last_fetch_done[2];
  int chan_next;
  int smp_next_g;
  int smp_next_s;
  int smp_ptr;
  int landed_g;
  int landed_s;
  int ring_used;
  int ring_peak;

  array_entry_t array_q[$];
  bit array_busy;
  array_entry_t array_cur;
  longint array_end;
  done_entry_t done_q[$];
  int owner_cycles[8];

  inv_entry_t inv_q[$];
  longint inv_next_ready;
  longint port_free_at;
  event_t coef_q[$];
  event_t free_q[$];
  longint scale_at[MAX_GROUPS];
  bit mat_busy[MAT_SLOTS];
  int mat_of_group[MAX_GROUPS];

  longint out_q[$];
  int pre_outstanding;
  int out_peak;

  int gram_next;
  int norm_next;
  int write_next;
  int write_done;
  int filter_done;
  int cov_g;
  int cov_e;
  int groups_issued;
  int windows;
  int pre_cmds;
  int expect_plane;
  array_cmd_t window_cmd;
  longint last_pre_done;
  longint retry_since;
  int retry_waited;
  bit retry_served;
  int loads_in_term;
  int fetches_in_term;
  int flush_pulses;
  bit other_dir_seen;

  task automatic clear_job_state();
    for (int g = 0; g < MAX_GROUPS; g++) begin
      t_chan[g] = -1;
      t_landed[g] = -1;
      t_gram[g] = -1;
      t_norm_load[g] = -1;
      t_norm[g] = -1;
      t_norm_done[g] = -1;
      t_write_load[g] = -1;
      t_write[g] = -1;
      t_write_done[g] = -1;
      t_pre_first[g] = -1;
      t_pre_issued[g] = -1;
      t_pre_done[g] = -1;
      symbols_landed[g] = 0;
      group_base[g] = 0;
      scale_at[g] = -1;
      mat_of_group[g] = -1;
    end
    for (int s = 0; s < int'(MAT_SLOTS); s++) mat_busy[s] = 1'b0;
    for (int p = 0; p < 8; p++) owner_cycles[p] = 0;
    chan_q.delete();
    smp_q.delete();
    array_q.delete();
    done_q.delete();
    inv_q.delete();
    coef_q.delete();
    free_q.delete();
    out_q.delete();
    array_busy = 1'b0;
    last_fetch_done[0] = 0;
    last_fetch_done[1] = 0;
    chan_next = 0;
    smp_next_g = 0;
    smp_next_s = 0;
    smp_ptr = 0;
    landed_g = 0;
    landed_s = 0;
    ring_used = 0;
    ring_peak = 0;
    inv_next_ready = 0;
    port_free_at = 0;
    pre_outstanding = 0;
    out_peak = 0;
    gram_next = 0;
    norm_next = 0;
    write_next = 0;
    write_done = 0;
    filter_done = 0;
    cov_g = 0;
    cov_e = 0;
    groups_issued = 0;
    windows = 0;
    pre_cmds = 0;
    expect_plane = 0;
    last_pre_done = -1;
    retry_served = 1'b0;
    retry_waited = 0;
    retry_since = 64'h7fff_ffff_ffff_ffff;
    other_dir_seen = 1'b0;
  endtask

  // fetch requests: order, ring position, channel and sample credits
  task automatic take_fetch(fetch_req_t req);
    fetch_entry_t entry;
    longint t;
    int g;
    g = int'(req.group);
    if (req.kind == FETCH_CHAN) begin
      check(g == chan_next, $sformatf(
            "channel fetch of group %0d in order (expected %0d)", g, chan_next));
      check(int'(req.ch_slot) == g % int'(CH_SLOTS), $sformatf("channel slot of group %0d", g));
      check(g - (dl ? write_done : filter_done) < int'(CH_SLOTS), $sformatf(
            "channel fetch of group %0d with every slot held", g));
      t_chan[g] = now;
      chan_next++;
    end else begin
      check(g == smp_next_g && int'(req.symbol) == smp_next_s, $sformatf(
            "sample fetch group %0d symbol %0d in order (expected %0d, %0d)",
            g,
            req.symbol,
            smp_next_g,
            smp_next_s
            ));
      check(int'(req.smp_base) == smp_ptr, $sformatf(
            "sample fetch group %0d symbol %0d at word %0d (expected %0d)",
            g,
            req.symbol,
            req.smp_base,
            smp_ptr
            ));
      if (req.symbol == 0) group_base[g] = int'(req.smp_base);
      ring_used += fetch_words(g);
      if (ring_used > ring_peak) ring_peak = ring_used;
      check(ring_used <= int'(SMP_WORDS), $sformatf(
            "sample ring holds %0d words after the fetch of group %0d", ring_used, g));
      smp_ptr = (smp_ptr + fetch_words(g)) % int'(SMP_WORDS);
      if (smp_next_s == symbols - 1) begin
        smp_next_s = 0;
        smp_next_g++;
      end else begin
        smp_next_s++;
      end
    end
    t = now + DMA_LAT_MIN + longint'($urandom % (DMA_LAT_MAX - DMA_LAT_MIN));
    if (t <= last_fetch_done[req.kind]) t = last_fetch_done[req.kind] + 1;
    last_fetch_done[req.kind] = t;
    entry.req = req;
    entry.done_at = t;
    if (req.kind == FETCH_CHAN) chan_q.push_back(entry);
    else smp_q.push_back(entry);
  endtask

  task automatic fetch_landed(fetch_req_t req);
    int g;
    g = int'(req.group);
    if (req.kind == FETCH_CHAN) begin
      t_landed[g] = now;
    end else begin
      symbols_landed[g]++;
    end
  endtask

  // array commands: stage order and credits of the issuing group
  function automatic bit elems_landed(int g, int first, int count);
    int last_symbol;
    if (count == 0) return 1'b1;
    last_symbol = (first + count - 1) / (12 * group_prbs(g));
    return symbols_landed[g] > last_symbol;
  endfunction

  task automatic take_window(array_cmd_t c);
    int g;
    int rest;
    int slices;
    int words;
    g = int'(c.group);
    rest = group_elems(g) - int'(c.elem_first);
    slices = (int'(c.elem_count) + int'(Q) - 1) / int'(Q);
    check(
        g == cov_g && int'(c.elem_first) == cov_e, $sformatf(
        "window starts at group %0d element %0d (expected %0d, %0d)", g, c.elem_first, cov_g, cov_e
        ));
    check(c.elem_count != 0 && int'(c.elem_count) <= rest, $sformatf(
          "window of %0d elements in group %0d with %0d left", c.elem_count, g, rest));
    check(int'(c.elem_count) == rest || int'(c.elem_count) == window_elems(), $sformatf(
          "short window of %0d elements inside group %0d", c.elem_count, g));
    check(slices * int'(Q) + int'(c.elem_count_next) <= window_elems(), $sformatf(
          "window of %0d and %0d elements exceeds %0d",
          c.elem_count,
          c.elem_count_next,
          window_elems()
          ));
    check(t_write[g] >= 0 && elems_landed(g, int'(c.elem_first), int'(c.elem_count)), $sformatf(
          "window of group %0d before its write pass or its symbols", g));
    if (dl) begin
      check(
          int'(c.smp_base) == (group_base[g] + int'(c.elem_first) * layer_slots / 16) %
            int'(SMP_WORDS),
          $sformatf("window of group %0d at word %0d", g, c.smp_base));
    end
    words = elem_words(int'(c.elem_count));
    if (t_pre_first[g] < 0) t_pre_first[g] = now;
    if (c.elem_count_next != 0) begin
      check(int'(c.elem_count) == rest && int'(c.group_next) == g + 1 && g + 1 < groups, $sformatf(
            "straddle of group %0d into group %0d", g, c.group_next));
      check(int'(c.elem_count_next) % int'(Q) == 0 || int'(c.elem_count_next) == group_elems(g + 1),
            $sformatf("straddle of %0d elements is not whole quadrants", c.elem_count_next));
      check(t_write[g+1] >= 0 && elems_landed(g + 1, 0, int'(c.elem_count_next)), $sformatf(
            "straddle into group %0d before its write pass or its symbols", g + 1));
      if (dl) begin
        check(int'(c.smp_base_next) == group_base[g+1], $sformatf(
              "straddle into group %0d at word %0d", g + 1, c.smp_base_next));
      end
      if (t_pre_first[g+1] < 0) t_pre_first[g+1] = now;
      words += elem_words(int'(c.elem_count_next));
    end
    window_cmd = c;
  endtask

  task automatic window_issued(array_cmd_t c);
    int g;
    g = int'(c.group);
    if (int'(c.elem_first) + int'(c.elem_count) == group_elems(g)) begin
      t_pre_issued[g] = now;
      groups_issued   = g + 1;
      if (c.elem_count_next != 0 && int'(c.elem_count_next) == group_elems(g + 1)) begin
        t_pre_issued[g+1] = now;
        groups_issued = g + 2;
      end
      if (c.elem_count_next != 0 && int'(c.elem_count_next) != group_elems(g + 1)) begin
        cov_g = g + 1;
        cov_e = int'(c.elem_count_next);
      end else begin
        cov_g = groups_issued;
        cov_e = 0;
      end
    end else begin
      cov_e = int'(c.elem_first) + int'(c.elem_count);
    end
    windows++;
  endtask

  task automatic take_cmd(array_cmd_t c, array_dl_cmd_t cd);
    array_entry_t entry;
    int g;
    g = int'(c.group);
    if (!in_direction(c.phase)) other_dir_seen = 1'b1;
    check(in_direction(c.phase), $sformatf(
          "command phase %s in a %s job", c.phase.name(), dl ? "downlink" : "uplink"));
    check(c.epoch == job.epoch, "command epoch");
    entry.cmd = c;
    entry.dl = cd;
    entry.window_last = 1'b0;
    entry.words = 0;
    if (term) loads_in_term++;
    case (c.phase)
      PH_GRAM, PH_DL_GRAM: begin
        entry.cycles = dl ? ((layers > 8) ? 16 * planes : (planes * layers > 16 ? planes * layers : 16))
            * int'(DL_PASS_SCALE) : planes * layers;
        if (c.retry) begin
          check(
              g == retry_group && int'(c.mat_slot) == mat_of_group[g] &&
                int'(c.ch_slot) == g % int'(CH_SLOTS),
              $sformatf("retry Gram of group %0d in its own slots", g));
        end else begin
          check(g == gram_next, $sformatf("Gram of group %0d in order (expected %0d)", g, gram_next
                ));
          check(t_landed[g] >= 0, $sformatf("Gram of group %0d before its channel landed", g));
          check(!mat_busy[c.mat_slot], $sformatf("Gram of group %0d into a busy matrix slot", g));
          mat_busy[c.mat_slot] = 1'b1;
          mat_of_group[g] = int'(c.mat_slot);
          t_gram[g] = now;
          gram_next++;
        end
      end
      PH_DL_FILTER: begin
        entry.cycles = (planes * layers + 16) * int'(DL_PASS_SCALE);
        if (cd.flt_pass == DLF_NORM) begin
          check(g == norm_next && t_norm_load[g] >= 0, $sformatf(
                "norm pass of group %0d in order after its norm load", g));
          t_norm[g] = now;
          norm_next++;
        end else begin
          check(g == write_next && t_write_load[g] >= 0 && t_norm[g] >= 0, $sformatf(
                "write pass of group %0d in order after its write load", g));
          check(g < 2 || groups_issued >= g - 1, $sformatf(
                "write pass of group %0d before the last precoding command of group %0d", g, g - 2
                ));
          t_write[g] = now;
          write_next++;
        end
      end
      PH_FILTER: begin
        entry.cycles = planes * layers + 8;
        check(g == write_next && t_write_load[g] >= 0, $sformatf(
              "filter of group %0d in order after its coefficients", g));
        check(g < 2 || groups_issued >= g - 1, $sformatf(
              "filter of group %0d before the last pass of group %0d", g, g - 2));
        t_write[g] = now;
        write_next++;
      end
      default: begin
        entry.cycles = dl ? ((layers > 16) ? layers : 16) : 32;
        check(pre_outstanding < int'(dl ? DL_OUT_CREDITS : OUT_CREDITS), $sformatf(
              "pass of group %0d without an output credit", g));
        pre_outstanding++;
        pre_cmds++;
        if (pre_outstanding > out_peak) out_peak = pre_outstanding;
        if (!dl || expect_plane == 0) begin
          take_window(c);
        end else begin
          check(c == window_cmd, $sformatf("plane %0d of a window with other fields", cd.plane));
        end
        if (dl) begin
          check(int'(cd.plane) == expect_plane, $sformatf(
                "precoding plane %0d (expected %0d)", cd.plane, expect_plane));
          expect_plane = (expect_plane == planes - 1) ? 0 : expect_plane + 1;
        end
        entry.window_last = !dl || expect_plane == 0;
        if (entry.window_last) begin
          entry.words = elem_words(int'(window_cmd.elem_count)) +
              elem_words(int'(window_cmd.elem_count_next));
          entry.window = window_cmd;
          window_issued(window_cmd);
        end
      end
    endcase
    array_q.push_back(entry);
  endtask

  task automatic command_done(array_entry_t entry);
    int g;
    g = int'(entry.cmd.group);
    case (entry.cmd.phase)
      PH_GRAM, PH_DL_GRAM: begin
        if (entry.cmd.retry) begin
          foreach (inv_q[n]) begin
            if (inv_q[n].group == g) begin
              inv_q[n].retry_pending = 1'b0;
              inv_q[n].ready_at = now + GJ_LATENCY;
            end
          end
        end else begin
          inv_entry_t inv;
          inv.group = g;
          inv.mat_slot = int'(entry.cmd.mat_slot);
          inv.ready_at = now + GJ_LATENCY;
          if (inv.ready_at < inv_next_ready) inv.ready_at = inv_next_ready;
          inv_next_ready = inv.ready_at + ((layers > 8) ? 1024 : 160);
          inv.retry_pending = g == retry_group;
          inv.stage = 0;
          inv_q.push_back(inv);
          if (g == retry_group) begin
            retry_since = now + RETRY_LATENCY;
          end
        end
      end
      PH_DL_FILTER: begin
        if (entry.dl.flt_pass == DLF_NORM) begin
          t_norm_done[g] = now;
          scale_at[g] = now + POST_LATENCY;
        end else begin
          t_write_done[g] = now;
          write_done++;
        end
      end
      PH_FILTER: begin
        t_write_done[g] = now;
        filter_done++;
      end
      default: begin
        int lat;
        longint at;
        lat = out_lat_min + int'($urandom % (out_lat_max - out_lat_min + 1));
        at  = now + longint'(lat);
        if (out_q.size() != 0 && at <= out_q[$]) at = out_q[$] + 1;
        out_q.push_back(at);
        if (entry.window_last) begin
          ring_used -= entry.words;
          last_pre_done = now;
          if (int'(entry.window.elem_first) + int'(entry.window.elem_count) == group_elems(g)) begin
            t_pre_done[g] = now;
            if (entry.window.elem_count_next != 0 &&
                int'(entry.window.elem_count_next) == group_elems(
                    g + 1
                )) begin
              t_pre_done[g+1] = now;
            end
          end
        end
      end
    endcase
  endtask

  // inversion, conversion and column scale in group order on one read-out port
  task automatic inversion_step();
    inv_entry_t head;
    if (inv_q.size() == 0 || port_free_at > now) return;
    head = inv_q[0];
    if (head.retry_pending || head.ready_at > now) return;
    if (!dl) begin
      event_t ev;
      ev.at = now + longint'(layers * layers);
      ev.group = head.group;
      coef_q.push_back(ev);
      ev.group = head.mat_slot;
      free_q.push_back(ev);
      port_free_at = ev.at + 1;
      void'(inv_q.pop_front());
      return;
    end
    if (head.stage == 0) begin
      event_t ev;
      // the coefficient store holds one group above 8 layers and two otherwise
      if (layers > 8 && head.group >= 1 && t_write_done[head.group-1] < 0) return;
      if (layers <= 8 && head.group >= 2 && t_write_done[head.group-2] < 0) return;
      ev.at = now + longint'(layers * layers);
      ev.group = head.group;
      coef_q.push_back(ev);
      port_free_at   = ev.at + 1;
      inv_q[0].stage = 1;
    end else if (scale_at[head.group] >= 0 && scale_at[head.group] <= now) begin
      event_t ev;
      ev.at = now + longint'(layers * layers);
      ev.group = head.group;
      coef_q.push_back(ev);
      ev.group = head.mat_slot;
      free_q.push_back(ev);
      port_free_at = ev.at + 1;
      void'(inv_q.pop_front());
    end
  endtask

  // one cycle of every neighbour
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_ready <= 1'b0;
      fetch_done_valid <= 1'b0;
      cmd_ready <= 1'b0;
      pass_done <= '0;
      retry_valid <= 1'b0;
      retry <= '0;
      mat_free_valid <= 1'b0;
      coef_done_valid <= 1'b0;
      out_free <= 1'b0;
      clear_job_state();
    end else begin
      now++;

      // handshakes of the cycle that ends here
      if (fetch_valid && fetch_ready) begin
        if (term) fetches_in_term++;
        take_fetch(fetch);
      end
      if (cmd_valid && cmd_ready) take_cmd(cmd, cmd_dl);
      if (retry_valid && retry_ready) begin
        if (!term) begin
          retry_waited = int'(now - retry_since);
          retry_served = 1'b1;
        end
        retry_valid <= 1'b0;
      end
      if (coef_done_valid) begin
        int g;
        g = int'(coef_done_group);
        if (dl && t_norm_load[g] < 0) t_norm_load[g] = now;
        else t_write_load[g] = now;
      end
      if (mat_free_valid) mat_busy[mat_free_slot] = 1'b0;
      if (out_free) pre_outstanding--;
      if (flush_done) flush_pulses++;
      if (array_busy) owner_cycles[array_cur.cmd.phase]++;
      else owner_cycles[PH_IDLE]++;

      // dma
      fetch_ready <= ($urandom % 8) != 0;
      fetch_done_valid <= 1'b0;
      if (chan_q.size() != 0 && chan_q[0].done_at <= now) begin
        fetch_landed(chan_q[0].req);
        fetch_done_valid <= 1'b1;
        fetch_done_kind  <= FETCH_CHAN;
        void'(chan_q.pop_front());
      end else if (smp_q.size() != 0 && smp_q[0].done_at <= now) begin
        fetch_landed(smp_q[0].req);
        fetch_done_valid <= 1'b1;
        fetch_done_kind  <= FETCH_SMP;
        void'(smp_q.pop_front());
      end

      // array, one command at a time with a short queue, completions after the drain
      pass_done <= '0;
      if (array_busy && now >= array_end) begin
        done_entry_t done;
        done.entry   = array_cur;
        done.done_at = now + DRAIN_LATENCY;
        done_q.push_back(done);
        array_busy = 1'b0;
      end
      if (!array_busy && array_q.size() != 0) begin
        array_cur  = array_q.pop_front();
        array_busy = 1'b1;
        array_end  = now + longint'(array_cur.cycles);
      end
      if (done_q.size() != 0 && done_q[0].done_at <= now) begin
        pass_done.valid <= 1'b1;
        pass_done.phase <= done_q[0].entry.cmd.phase;
        pass_done.group <= done_q[0].entry.cmd.group;
        command_done(done_q[0].entry);
        void'(done_q.pop_front());
      end
      pass_done.owner <= array_busy ? array_cur.cmd.phase : PH_IDLE;
      // the array refuses commands around the retry request, so the retry meets a held command
      cmd_ready <= array_q.size() + int'(array_busy) < ARRAY_QUEUE && ($urandom % 4) != 0 &&
          !(array_stall && retry_group >= 0 && t_gram[retry_group] >= 0 && !retry_served &&
            now + 100 >= retry_since && now < retry_since + 150);

      // inversion, conversion and the column scale
      if (term) begin
        inv_q.delete();
        coef_q.delete();
        free_q.delete();
        retry_valid <= 1'b0;
      end else begin
        inversion_step();
      end
      if (!retry_valid && !retry_served && !term) begin
        foreach (inv_q[n]) begin
          if (inv_q[n].retry_pending && retry_since <= now) begin
            retry_valid <= 1'b1;
            retry.group <= GROUP_W'(inv_q[n].group);
            retry.mat_slot <= MAT_SLOT_W'(inv_q[n].mat_slot);
            break;
          end
        end
      end
      coef_done_valid <= 1'b0;
      if (coef_q.size() != 0 && coef_q[0].at <= now) begin
        coef_done_valid <= 1'b1;
        coef_done_group <= GROUP_W'(coef_q[0].group);
        void'(coef_q.pop_front());
      end
      mat_free_valid <= 1'b0;
      if (free_q.size() != 0 && free_q[0].at <= now) begin
        mat_free_valid <= 1'b1;
        mat_free_slot  <= MAT_SLOT_W'(free_q[0].group);
        void'(free_q.pop_front());
      end

      // output path, one credit back per written command
      out_free <= 1'b0;
      if (out_q.size() != 0 && out_q[0] <= now) begin
        out_free <= 1'b1;
        void'(out_q.pop_front());
      end
    end
  end

  assign dma_idle = chan_q.size() == 0 && smp_q.size() == 0;
  assign array_idle = !array_busy && array_q.size() == 0 && done_q.size() == 0;
  assign cvt_idle = coef_q.size() == 0;
  assign gj_idle = inv_q.size() == 0 && free_q.size() == 0;
  assign post_idle = out_q.size() == 0;

  // exactly one phase owns the array, and it belongs to the running job
  owner_of_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_phase == PH_IDLE || (dl ? array_phase inside {PH_DL_GRAM, PH_DL_FILTER, PH_PRECODE} :
      array_phase inside {PH_GRAM, PH_FILTER, PH_DETECT}))
  else $error("array owned by a phase of the other direction");

  owner_is_running_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_phase == (array_busy ? array_cur.cmd.phase : PH_IDLE))
  else $error("reported owner is not the running command");

  // jobs
  task automatic start_job(bit down, int n, int l, int g, int s, int first, int last, int retry_at,
                           int lat_min, int lat_max);
    int lp;
    dl = down;
    set_shape(n, l, g, s, first, last, retry_at);
    lp = 1;
    while (lp < l) lp = lp * 2;
    layer_slots = (lp < 4) ? 4 : lp;
    out_lat_min = lat_min;
    out_lat_max = lat_max;
    @(negedge clk);
    clear_job_state();
    job.layers_pad = (LAYER_W + 1)'(lp);
    launch_job(down ? DIR_DL : DIR_UL, down ? MODE_RZF : MODE_MMSE, first, last);
  endtask

  task automatic check_stages(string name);
    bit order_ok;
    bit covered;
    order_ok = 1'b1;
    covered  = 1'b1;
    for (int g = 0; g < groups; g++) begin
      if (!(t_chan[g] >= 0 && t_chan[g] < t_landed[g] && t_landed[g] < t_gram[g] &&
            t_write_load[g] < t_write[g] && t_write[g] < t_pre_first[g] &&
            t_pre_first[g] <= t_pre_issued[g] && t_pre_issued[g] < t_pre_done[g])) begin
        order_ok = 1'b0;
      end
      if (dl && !(t_gram[g] < t_norm_load[g] && t_norm_load[g] < t_norm[g] &&
                  t_norm[g] < t_norm_done[g] && t_norm_done[g] < t_write_load[g])) begin
        order_ok = 1'b0;
      end
      if (t_pre_done[g] < 0) covered = 1'b0;
      if (!order_ok && failed < 30) begin
        $display("group %0d: chan %0d landed %0d gram %0d norm load %0d norm %0d done %0d", g,
                 t_chan[g], t_landed[g], t_gram[g], t_norm_load[g], t_norm[g], t_norm_done[g]);
        $display("  write load %0d write %0d precode %0d to %0d done %0d", t_write_load[g],
                 t_write[g], t_pre_first[g], t_pre_issued[g], t_pre_done[g]);
        order_ok = 1'b1;
        failed++;
      end
    end
    check(covered && cov_g == groups && cov_e == 0, $sformatf(
          "%s: every element of %0d groups precoded once", name, groups));
    check(ring_used == 0, $sformatf("%s: %0d sample words never returned", name, ring_used));
  endtask

  task automatic run_job(string name, bit down, int n, int l, int g, int s, int first, int last,
                         int retry_at, int lat_min, int lat_max);
    longint start;
    longint ended;
    start_job(down, n, l, g, s, first, last, retry_at, lat_min, lat_max);
    start = now;
    while (!sched_idle && now - start < 400000) @(posedge clk);
    ended = now;
    check(sched_idle, $sformatf("%s: job ended", name));
    check(last_pre_done >= 0 && ended > last_pre_done, $sformatf(
          "%s: job end at %0d after the last precoding completion at %0d",
          name,
          ended - start,
          last_pre_done - start
          ));
    check(array_q.size() == 0 && !array_busy && done_q.size() == 0, $sformatf(
          "%s: no command left in the array at the job end", name));
    check(inv_q.size() == 0 && coef_q.size() == 0, $sformatf(
          "%s: no inverse left at the job end", name));
    check(retry_at < 0 || (retry_served && retry_waited < int'(RETRY_BOUND)), $sformatf(
          "%s: retry served after %0d cycles", name, retry_waited));
    check(!other_dir_seen, $sformatf("%s: commands of one direction only", name));
    check_stages(name);
    $display(
        "job %s: %0d groups, %0d windows, %0d plane commands, %0d cycles, ended %0d cycles after the last completion, retry wait %0d, ring peak %0d, credits peak %0d",
        name, groups, windows, pre_cmds, ended - start, ended - last_pre_done,
        retry_at < 0 ? -1 : retry_waited, ring_peak, out_peak);
    $display("  owner cycles: gram %0d, filter %0d, precode %0d, idle %0d",
             owner_cycles[dl?PH_DL_GRAM : PH_GRAM], owner_cycles[dl?PH_DL_FILTER : PH_FILTER],
             owner_cycles[dl?PH_PRECODE : PH_DETECT], owner_cycles[PH_IDLE]);
    @(negedge clk);
    job_active = 1'b0;
  endtask

  // the next job may start only once every output of the previous one is written
  task automatic wait_outputs(string name);
    longint start;
    start = now;
    while ((out_q.size() != 0 || pre_outstanding != 0) && now - start < 200000) @(posedge clk);
    check(pre_outstanding == 0, $sformatf("%s: every output credit returned", name));
    $display("job %s: outputs drained %0d cycles after the job end", name, now - start);
  endtask

  task automatic abort_job(string name, int n, int l, int g, int s, int first, int last, int after);
    longint start;
    int pulses;
    start_job(1'b1, n, l, g, s, first, last, -1, 20, 60);
    repeat (after) @(posedge clk);
    check(windows > 0, $sformatf("%s: terminated while precoding", name));
    @(negedge clk);
    term = 1'b1;
    loads_in_term = 0;
    fetches_in_term = 0;
    pulses = flush_pulses;
    start = now;
    while (flush_pulses == pulses && now - start < 20000) @(posedge clk);
    check(flush_pulses == pulses + 1, $sformatf("%s: flush done after %0d cycles", name, now - start
          ));
    repeat (100) @(posedge clk);
    check(flush_pulses == pulses + 1, $sformatf("%s: one flush done pulse", name));
    check(loads_in_term <= 1 && fetches_in_term <= 1, $sformatf(
          "%s: only held requests accepted during the flush (%0d commands, %0d fetches)",
          name,
          loads_in_term,
          fetches_in_term
          ));
    check(sched_idle && !fetch_valid && !cmd_valid, $sformatf(
          "%s: idle with nothing issued after the flush", name));
    $display("job %s: %0d windows issued before the termination, flushed in %0d cycles", name,
             windows, now - start - 100);
    @(negedge clk);
    term = 1'b0;
    job_active = 1'b0;
    repeat (2) @(posedge clk);
    check(!fetch_valid && !cmd_valid, $sformatf("%s: nothing issued before the next job", name));
  endtask

  initial begin
    flush_pulses = 0;
    dl = 1'b1;
    array_stall = 1'b0;
    start_bench();

    if (D >= 16) begin
      array_stall = 1'b1;
      run_job("dl 64x16 g1 s2 retry", 1, 64, 16, 1, 2, 0, 11, 3, 20, 60);
      array_stall = 1'b0;
      wait_outputs("dl 64x16 g1 s2 retry");
      run_job("dl 16x4 g2 s3 partial", 1, 16, 4, 2, 3, 5, 40, -1, 20, 60);
      wait_outputs("dl 16x4 g2 s3 partial");
      run_job("dl 8x2 g1 s1", 1, 8, 2, 1, 1, 0, 30, 7, 20, 60);
      wait_outputs("dl 8x2 g1 s1");
      run_job("dl 32x8 g4 s1", 1, 32, 8, 4, 1, 3, 40, -1, 20, 60);
      wait_outputs("dl 32x8 g4 s1");
      run_job("dl 64x1 g1 s3", 1, 64, 1, 1, 3, 0, 9, 2, 20, 60);
      wait_outputs("dl 64x1 g1 s3");
      run_job("dl 16x12 g2 s5", 1, 16, 12, 2, 5, 1, 12, -1, 20, 60);
      wait_outputs("dl 16x12 g2 s5");
      run_job("dl 64x16 g2 s6 ring", 1, 64, 16, 2, 6, 0, 39, 9, 20, 60);
      wait_outputs("dl 64x16 g2 s6 ring");
      abort_job("dl abort 64x16", 64, 16, 1, 4, 0, 20, 6000);
      run_job("dl after abort 32x16", 1, 32, 16, 2, 2, 0, 9, 1, 20, 60);
      wait_outputs("dl after abort 32x16");
      run_job("ul 16x4 backpressure", 0, 16, 4, 1, 4, 0, 15, 2, 400, 900);
      wait_outputs("ul 16x4 backpressure");
      run_job("dl 64x8 backpressure", 1, 64, 8, 1, 2, 0, 15, 4, 400, 900);
      wait_outputs("dl 64x8 backpressure");
    end else begin
      array_stall = 1'b1;
      run_job("dl 64x16 g1 s1 retry", 1, 64, 16, 1, 1, 0, 7, 3, 20, 60);
      array_stall = 1'b0;
      wait_outputs("dl 64x16 g1 s1 retry");
      run_job("dl 16x12 g2 s2", 1, 16, 12, 2, 2, 1, 12, -1, 20, 60);
      wait_outputs("dl 16x12 g2 s2");
      run_job("dl 8x2 g1 s1", 1, 8, 2, 1, 1, 0, 20, 3, 20, 60);
      wait_outputs("dl 8x2 g1 s1");
      run_job("dl 16x4 g2 s3 partial", 1, 16, 4, 2, 3, 5, 20, -1, 20, 60);
      wait_outputs("dl 16x4 g2 s3 partial");
      array_stall = 1'b1;
      run_job("dl 64x4 g1 s2", 1, 64, 4, 1, 2, 0, 9, 2, 20, 60);
      array_stall = 1'b0;
      wait_outputs("dl 64x4 g1 s2");
      run_job("dl 32x3 g4 s1", 1, 32, 3, 4, 1, 3, 30, -1, 20, 60);
      wait_outputs("dl 32x3 g4 s1");
      run_job("dl 32x4 g4 s14 ring", 1, 32, 4, 4, 14, 0, 79, 4, 20, 60);
      wait_outputs("dl 32x4 g4 s14 ring");
      abort_job("dl abort 64x4", 64, 4, 1, 4, 0, 20, 8000);
      run_job("dl after abort 16x2", 1, 16, 2, 1, 2, 0, 9, 1, 20, 60);
      wait_outputs("dl after abort 16x2");
      run_job("ul 16x4 backpressure", 0, 16, 4, 1, 4, 0, 10, 2, 400, 900);
      wait_outputs("ul 16x4 backpressure");
      run_job("dl 64x4 backpressure", 1, 64, 4, 1, 2, 0, 10, 4, 400, 900);
      wait_outputs("dl 64x4 backpressure");
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "downlink scheduler test failed");
    $finish;
  end

endmodule
