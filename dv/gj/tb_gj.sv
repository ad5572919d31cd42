module tb_gj #(
    parameter int unsigned LANES = 4
);

  import sq_pkg::*;
  import sq_gj_pkg::*;

  localparam int unsigned MAX_MATS = 1040;
  localparam int unsigned MAX_WORDS = 2 * 16 * 16;

  localparam int unsigned IDLE_LIMIT = 40000;
  localparam int unsigned BATCH_EVERY_N = 64;

  import "DPI-C" function int sq_model_gj(
    input int n,
    input int unsigned a[MAX_WORDS],
    input int unsigned thresh,
    output int unsigned b[MAX_WORDS]
  );

  // clock and dut ports
  logic clk = 1'b0;
  logic rst_n;
  logic term;
  job_t job;
  logic job_start;
  logic mat_valid;
  gj_mat_t mat;
  logic mat_ready;
  logic elem_valid;
  gj_elem_t elem;
  logic elem_ready;
  logic rd_post_valid;
  logic rd_cvt_valid;
  gj_rd_t rd;
  logic rd_post_ready;
  logic rd_cvt_ready;
  logic retry_valid;
  gj_retry_t retry;
  logic retry_ready;
  logic mat_free_valid;
  logic [MAT_SLOT_W-1:0] mat_free_slot;
  logic [2:0] lanes_busy;
  logic retry_event;
  logic idle;

  always #1 clk = ~clk;

  sq_gj #(
      .LANES(LANES)
  ) dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_term(term),
      .i_job(job),
      .i_job_start(job_start),
      .i_mat_valid(mat_valid),
      .i_mat(mat),
      .o_mat_ready(mat_ready),
      .i_elem_valid(elem_valid),
      .i_elem(elem),
      .o_elem_ready(elem_ready),
      .o_rd_post_valid(rd_post_valid),
      .o_rd_cvt_valid(rd_cvt_valid),
      .o_rd(rd),
      .i_rd_post_ready(rd_post_ready),
      .i_rd_cvt_ready(rd_cvt_ready),
      .o_retry_valid(retry_valid),
      .o_retry(retry),
      .i_retry_ready(retry_ready),
      .o_mat_free_valid(mat_free_valid),
      .o_mat_free_slot(mat_free_slot),
      .o_lanes_busy(lanes_busy),
      .o_retry_event(retry_event),
      .o_idle(idle)
  );

  // matrix set
  int count;
  int dim[MAX_MATS];
  int unsigned thresh[MAX_MATS];
  int unsigned lambda[MAX_MATS];
  int hdr_singular[MAX_MATS];
  int has_retry[MAX_MATS];
  int unsigned retry_thresh[MAX_MATS];
  int unsigned retry_lambda[MAX_MATS];
  int unsigned data[MAX_MATS][MAX_WORDS];
  int unsigned retry_data[MAX_MATS][MAX_WORDS];

  // expected results
  int unsigned expect_value[MAX_MATS][MAX_WORDS];
  int expect_retry[MAX_MATS];
  int expect_singular[MAX_MATS];
  int first_fail[MAX_MATS];
  int model_missing;

  // retry allowance of the running job, by position in the job
  int retry_max;
  int denied[MAX_MATS];
  int fail_tags[$];
  logic [7:0] fail_seen;

  // run state
  string test_name;
  int post_stall_pct;
  int cvt_stall_pct;
  int elem_gap_pct;
  int retry_delay_max;
  int repeat_count;
  int reverse_rows;
  logic abort;
  logic hold_cvt;
  logic release_cvt;
  logic cvt_ready_random;
  int job_first;
  int job_last;
  int free_slots[$];
  int slot_mat[8];
  int retry_queue[$];
  int order[$];
  int post_order_pos;
  int post_elem;
  int cvt_order_pos;
  int cvt_elem;
  int retired;
  int retries_seen;
  int free_at_retry;
  int mat_errors[MAX_MATS];
  int mat_done[MAX_MATS];
  longint cycle;
  longint last_progress;
  longint free_cycle[MAX_MATS];
  longint lane_sum;
  longint free_lane_sum[MAX_MATS];
  int passed;
  int failed;
  int out_fd;
  int printed;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: %s", test_name, what);
    end
  endtask

  // case file
  task automatic load_cases(input string path);
    int fd;
    int code;
    int unsigned re;
    int unsigned im;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    code = $fscanf(fd, "%d", count);
    if (count > int'(MAX_MATS)) begin
      $display("FAIL %s holds %0d matrices, more than %0d", path, count, MAX_MATS);
      $finish;
    end
    for (int m = 0; m < count; m++) begin
      code = $fscanf(
          fd,
          "%d %h %h %d %d %h %h",
          dim[m],
          thresh[m],
          lambda[m],
          hdr_singular[m],
          has_retry[m],
          retry_thresh[m],
          retry_lambda[m]
      );
      for (int e = 0; e < dim[m] * dim[m]; e++) begin
        code = $fscanf(fd, "%h %h", re, im);
        data[m][2*e] = re;
        data[m][2*e+1] = im;
      end
      if (has_retry[m] != 0) begin
        for (int e = 0; e < dim[m] * dim[m]; e++) begin
          code = $fscanf(fd, "%h %h", re, im);
          retry_data[m][2*e] = re;
          retry_data[m][2*e+1] = im;
        end
      end
    end
    $fclose(fd);
  endtask

  // expected inverses from the reference model
  task automatic compute_expected();
    int unsigned a[MAX_WORDS];
    int unsigned b[MAX_WORDS];
    int rc;
    for (int m = 0; m < count; m++) begin
      expect_retry[m] = 0;
      expect_singular[m] = 0;
      first_fail[m] = 0;
      for (int w = 0; w < int'(MAX_WORDS); w++) begin
        expect_value[m][w] = 0;
      end
      if (hdr_singular[m] != 0) begin
        expect_singular[m] = 1;
        continue;
      end
      a  = data[m];
      rc = sq_model_gj(dim[m], a, thresh[m], b);
      if (rc == 0) begin
        expect_value[m] = b;
        continue;
      end
      expect_retry[m] = 1;
      first_fail[m] = 1;
      if (has_retry[m] == 0) begin
        $display("FAIL case %0d fails its pivot test and has no retry matrix", m);
        failed++;
        continue;
      end
      a  = retry_data[m];
      rc = sq_model_gj(dim[m], a, retry_thresh[m], b);
      if (rc == 0) begin
        expect_value[m] = b;
      end else begin
        expect_singular[m] = 1;
      end
    end
  endtask

  // a job may cycle through the set several times, or through the cases of one size only
  int span_first;
  int span_count;

  function automatic int case_of(input int m);
    return (span_count != 0) ? span_first + m % span_count : m % count;
  endfunction

  // inversion cycles that admission charges a group of L layers
  function automatic int admitted_inv_cycles(input int layers);
    return (layers <= 8) ? 20 * layers : (75 * layers * layers * ((layers + 3) / 4) + 63) / 64;
  endfunction

  function automatic int chance(input int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  // Start of a job, with the grants the allowance gives: the first retry_max matrices of the job
  // whose first inversion fails are retried, in job order, the later ones are denied.
  task automatic start_job(input int first, input int last);
    int fails;
    fails = 0;
    for (int m = first; m <= last; m++) begin
      denied[m] = 0;
      if (first_fail[case_of(m)] != 0) begin
        denied[m] = fails >= retry_max;
        fails++;
      end
    end
    job = '0;
    job.dir = DIR_UL;
    job.retry_max = RETRY_MAX_W'(retry_max);
    fail_tags.delete();
    job_start <= 1'b1;
    fork
      begin
        @(posedge clk);
        job_start <= 1'b0;
      end
    join_none
  endtask

  // loading, in the role of the conversion unit
  task automatic send_matrix(input int m, input int slot, input bit is_retry);
    gj_mat_t header;
    int n;
    int c;
    c = case_of(m);
    n = dim[c];
    header = '0;
    header.epoch = EPOCH_W'(m);
    header.tag = GTAG_W'(m - job_first);
    header.group = GROUP_W'(m - job_first);
    header.mat_slot = MAT_SLOT_W'(slot);
    header.dim = MAT_DIM_W'(n);
    header.retry = is_retry;
    header.singular = hdr_singular[c] != 0;
    header.ref_floor = hdr_singular[c] != 0;
    header.thresh = is_retry ? retry_thresh[c] : thresh[c];
    header.lambda = is_retry ? retry_lambda[c] : lambda[c];
    slot_mat[slot] = m;
    mat <= header;
    mat_valid <= 1'b1;
    do @(posedge clk); while (!mat_ready && !abort);
    mat_valid <= 1'b0;
    for (int e = 0; e < n * n && !abort; e++) begin
      gj_elem_t element;
      int word;
      while (chance(
          elem_gap_pct
      ) && !abort) begin
        elem_valid <= 1'b0;
        @(posedge clk);
      end
      element.mat_slot = MAT_SLOT_W'(slot);
      // rows may be sent bottom up, which makes ties reach the pivot search highest row first
      word = reverse_rows ? (n - 1 - e / n) * n + e % n : e;
      element.row = MAT_IDX_W'(word / n);
      element.col = MAT_IDX_W'(word % n);
      element.value = is_retry ? {retry_data[c][2*word+1], retry_data[c][2*word]} :
          {data[c][2*word+1], data[c][2*word]};
      element.last = (e == n * n - 1);
      elem <= element;
      elem_valid <= 1'b1;
      do @(posedge clk); while (!elem_ready && !abort);
    end
    elem_valid <= 1'b0;
  endtask

  task automatic drive_job();
    int next;
    next = job_first;
    while (!abort && (next <= job_last || retry_queue.size() != 0 || retired < job_last - job_first + 1)) begin
      if (retry_queue.size() != 0) begin
        int slot;
        slot = retry_queue.pop_front();
        send_matrix(slot_mat[slot], slot, 1'b1);
      end else if (next <= job_last && free_slots.size() != 0) begin
        int slot;
        slot = free_slots.pop_front();
        order.push_back(next);
        send_matrix(next, slot, 1'b0);
        next++;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // read-out checks
  task automatic check_element(input int pass, input gj_rd_t got, inout int pos,
                               inout int elem_index);
    int m;
    int c;
    int n;
    int row;
    int col;
    logic [CPLX_FP_W-1:0] want;
    bit want_retried;
    bit want_singular;
    int unsigned want_lambda;
    if (pos >= order.size()) begin
      check(1'b0, $sformatf("pass %0d element with no matrix due", pass));
      return;
    end
    m = order[pos];
    c = case_of(m);
    n = dim[c];
    row = elem_index / n;
    col = elem_index % n;
    want = {expect_value[c][2*elem_index+1], expect_value[c][2*elem_index]};
    want_retried = expect_retry[c] != 0;
    want_singular = expect_singular[c] != 0;
    want_lambda = want_retried ? retry_lambda[c] : lambda[c];
    if (denied[m] != 0) begin
      want = '0;
      want_retried = 1'b0;
      want_singular = 1'b1;
      want_lambda = lambda[c];
    end
    if (got.tag != GTAG_W'(m - job_first) || got.group != GROUP_W'(m - job_first) ||
        got.dim != MAT_DIM_W'(n) || got.epoch != EPOCH_W'(m) || int'(got.row) != row ||
        int'(got.col) != col || got.row_last != (col == n - 1) ||
        got.last != (elem_index == n * n - 1) || got.retried != want_retried ||
        got.singular != want_singular || got.ref_floor != (hdr_singular[c] != 0) ||
        got.lambda != want_lambda) begin
      mat_errors[m]++;
      if (printed < 10) begin
        printed++;
        $display(
            "  pass %0d matrix %0d element %0d: tag %0d row %0d col %0d flags %b%b%b last %b%b",
            pass, m, elem_index, got.tag, got.row, got.col, got.retried, got.singular,
            got.ref_floor, got.row_last, got.last);
      end
    end else if (got.value != want) begin
      mat_errors[m]++;
      if (printed < 10) begin
        printed++;
        $display("  pass %0d matrix %0d [%0d][%0d]: got %h want %h", pass, m, row, col, got.value,
                 want);
      end
    end
    if (pass == 1 && out_fd != 0) begin
      $fdisplay(out_fd, "%0d %0d %0d %h %h", c, row, col, got.value[31:0], got.value[63:32]);
    end
    elem_index++;
    if (elem_index == n * n) begin
      elem_index = 0;
      pos++;
      if (pass == 1) begin
        mat_done[m] = 1;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle - last_progress > 4 * longint'(IDLE_LIMIT)) begin
      $display("FAIL %s: testbench stuck at cycle %0d", test_name, cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "%s stuck", test_name);
    end
    if (rst_n && retry_event != (retry_valid && retry_ready && !term)) begin
      check(1'b0, $sformatf("retry event %0d with a retry taken %0d under termination %0d", retry_event,
                            retry_valid && retry_ready, term));
    end
    if (rst_n && !term) begin
      lane_sum <= lane_sum + longint'(lanes_busy);
      if (rd_post_valid && rd_post_ready) begin
        check_element(0, rd, post_order_pos, post_elem);
        last_progress <= cycle;
      end
      if (rd_cvt_valid && rd_cvt_ready) begin
        check_element(1, rd, cvt_order_pos, cvt_elem);
        last_progress <= cycle;
      end
      if (retry_valid && retry_ready) begin
        retries_seen++;
        if (free_slots.size() < free_at_retry) free_at_retry = free_slots.size();
        if (retry.group != GROUP_W'(slot_mat[retry.mat_slot] - job_first)) begin
          check(1'b0, $sformatf("retry for slot %0d names group %0d", retry.mat_slot, retry.group));
        end
        if (denied[slot_mat[retry.mat_slot]] != 0) begin
          check(1'b0, $sformatf("retry requested for group %0d beyond the allowance", retry.group));
        end
        retry_queue.push_back(int'(retry.mat_slot));
      end
      if (mat_free_valid) begin
        int m;
        m = slot_mat[mat_free_slot];
        if (mat_done[m] == 0) begin
          check(1'b0, $sformatf("slot %0d freed before its matrix %0d was read", mat_free_slot, m));
        end
        if (retired < int'(MAX_MATS)) begin
          free_cycle[retired] = cycle;
          free_lane_sum[retired] = lane_sum;
        end
        retired++;
        free_slots.push_back(int'(mat_free_slot));
      end
    end
  end

  // a held consumer stops at the last element of a matrix
  assign rd_cvt_ready = (hold_cvt && rd_cvt_valid && rd.last) ? release_cvt : cvt_ready_random;

  // consumers and the retry answer
  always @(posedge clk) begin
    rd_post_ready <= !chance(post_stall_pct);
    cvt_ready_random <= !chance(cvt_stall_pct);
    retry_ready <= (retry_delay_max == 0) ? 1'b1 : chance(100 / (retry_delay_max + 1));
  end

  // tags in the order their first inversions fail, read from the slots
  always @(posedge clk) begin
    for (int slot = 0; slot < 8; slot++) begin
      if (rst_n && !term && dut.slot_state[slot] == SLOT_FAIL && !fail_seen[slot]) begin
        fail_tags.push_back(int'(dut.slot_hdr[slot].tag));
      end
      fail_seen[slot] <= rst_n && dut.slot_state[slot] == SLOT_FAIL;
    end
  end

  task automatic reset_run_state();
    free_slots.delete();
    for (int slot = 0; slot < 8; slot++) begin
      free_slots.push_back(slot);
    end
    retry_queue.delete();
    order.delete();
    post_order_pos = 0;
    post_elem = 0;
    cvt_order_pos = 0;
    cvt_elem = 0;
    retired = 0;
    retries_seen = 0;
    free_at_retry = 8;
    for (int m = 0; m < int'(MAX_MATS); m++) begin
      mat_errors[m] = 0;
      mat_done[m]   = 0;
    end
  endtask

  task automatic run_job(input int first, input int last);
    job_first = first;
    job_last  = last;
    reset_run_state();
    start_job(first, last);
    last_progress = cycle;
    fork
      drive_job();
    join_none
    while (!abort && retired < last - first + 1) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(IDLE_LIMIT)) begin
        check(1'b0, $sformatf(
              "no read-out progress for %0d cycles, %0d of %0d retired",
              IDLE_LIMIT,
              retired,
              last - first + 1
              ));
        abort = 1'b1;
      end
    end
    wait fork;
  endtask

  task automatic score_job(input int first, input int last);
    int bad;
    int expected_retries;
    bad = 0;
    expected_retries = 0;
    for (int m = first; m <= last; m++) begin
      if (mat_done[m] == 0 || mat_errors[m] != 0) begin
        bad++;
        if (bad <= 5) begin
          $display("  matrix %0d (n=%0d): %0d mismatching elements, read %0d", m, dim[case_of(m)],
                   mat_errors[m], mat_done[m]);
        end
      end
      if (denied[m] == 0) expected_retries += expect_retry[case_of(m)];
      check(mat_done[m] != 0 && mat_errors[m] == 0, $sformatf("matrix %0d bit-exact", m));
    end
    check(retries_seen == expected_retries, $sformatf(
          "retry requests %0d, expected %0d", retries_seen, expected_retries));
    check(order.size() == last - first + 1, "every matrix loaded once");
    $display("%s: %0d of %0d inverses bit-exact with the model, %0d retries", test_name,
             last - first + 1 - bad, last - first + 1, retries_seen);
  endtask

  task automatic report_interval(input int target);
    int  first;
    int  last;
    real interval;
    real busy;
    // whole rounds of eight retirements, because the slots tend to finish in bunches
    first = 24;
    last  = first + 8 * ((retired - 9 - first) / 8);
    if (last <= first) begin
      check(1'b0, "too few inverses to measure the interval");
      return;
    end
    interval = real'(free_cycle[last] - free_cycle[first]) / real'(last - first);
    busy = real'(free_lane_sum[last] - free_lane_sum[first]) /
        (real'(LANES) * real'(free_cycle[last] - free_cycle[first]));
    $display("%s: n=%0d interval %0.1f cycles per inverse (target %0d), lane busy %0.1f%%, %0s",
             test_name, dim[case_of(first)], interval, target, 100.0 * busy,
             (interval <= real'(target)) ? "met" : "MISSED");
    $display("%s: %0.1f lane operations per inverse over the run", test_name,
             real'(lane_sum) / real'(retired));
    check(interval <= real'(target), $sformatf("interval %0.1f over %0d", interval, target));
  endtask

  task automatic wait_idle(input int limit, input string what);
    int waited;
    waited = 0;
    while (!idle && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(idle, what);
  endtask

  // flush in the middle of a batch, then a fresh job
  // at_free puts the flush in the cycle of a last pass-1 handshake
  task automatic run_interrupted(input bit use_reset, input bit at_free);
    int stop_after;
    int retired_before;
    stop_after = 5;
    job_first  = 0;
    job_last   = count - 1;
    reset_run_state();
    start_job(job_first, job_last);
    fork
      drive_job();
    join_none
    while (retired < stop_after) begin
      @(posedge clk);
    end
    if (at_free) begin
      hold_cvt <= 1'b1;
      do @(posedge clk); while (!(rd_cvt_valid && rd.last && hold_cvt));
      release_cvt <= 1'b1;
    end else begin
      repeat (7) @(posedge clk);
    end
    retired_before = retired;
    if (use_reset) begin
      rst_n <= 1'b0;
    end else begin
      term <= 1'b1;
    end
    abort = 1'b1;
    @(posedge clk);
    if (at_free) begin
      check(rd_cvt_valid && rd_cvt_ready && rd.last && term, "flush meets the last pass-1 element");
      check(!mat_free_valid, "no free pulse in the cycle of the flush");
      hold_cvt <= 1'b0;
      release_cvt <= 1'b0;
    end
    mat_valid  <= 1'b0;
    elem_valid <= 1'b0;
    wait fork;
    if (use_reset) begin
      repeat (3) @(posedge clk);
    end
    term <= 1'b0;
    abort = 1'b0;

    // the next job starts in the first cycle after the flush or reset
    job_first = count - 12;
    job_last = count - 1;
    reset_run_state();
    rst_n <= 1'b1;
    start_job(job_first, job_last);
    fork
      drive_job();
    join_none
    @(posedge clk);
    check(mat_valid && mat_ready, "header accepted in the first cycle after the flush");
    check(!rd_post_valid && !rd_cvt_valid && !retry_valid && !mat_free_valid,
          "no read-out, retry or free right after the flush");
    while (!abort && retired < job_last - job_first + 1) begin
      @(posedge clk);
      if (cycle - last_progress > longint'(IDLE_LIMIT)) begin
        check(1'b0, "no progress after the flush");
        abort = 1'b1;
      end
    end
    wait fork;
    score_job(job_first, job_last);
    $display("%s: %0d retired before the %s, %0d after", test_name, retired_before,
             use_reset ? "reset" : "flush", retired);
    check(retired_before >= stop_after, "flush came after the first retirements");
  endtask

  // a header is taken only by a free slot (first attempt) or by a slot whose retry was accepted
  int header_mismatches;

  always @(negedge clk) begin
    if (rst_n && !term && mat_valid && mat_ready && (mat.retry ?
        dut.slot_state[mat.mat_slot] != SLOT_RELOAD : dut.slot_state[mat.mat_slot] != SLOT_FREE)) begin
      header_mismatches++;
    end
  end

  // a retry header for free slot 3, offered from the first cycle after reset, must be held off
  // (its assertion is off meanwhile); a job then runs as usual
  localparam int unsigned MISMATCH_SLOT = 3;
  localparam int unsigned MISMATCH_CYCLES = 24;

  task automatic offer_mismatched_header();
    gj_mat_t header;
    header = '0;
    header.mat_slot = MAT_SLOT_W'(MISMATCH_SLOT);
    header.dim = MAT_DIM_W'(dim[0]);
    header.retry = 1'b1;
    header.thresh = thresh[0];
    header.lambda = lambda[0];
    $assertoff(0, dut);
    mat <= header;
    mat_valid <= 1'b1;
  endtask

  task automatic run_mismatched_header();
    bit held;
    held = 1'b1;
    for (int c = 0; c < int'(MISMATCH_CYCLES); c++) begin
      @(negedge clk);
      held &= !mat_ready && dut.slot_state[MISMATCH_SLOT] == SLOT_FREE;
    end
    mat_valid <= 1'b0;
    @(posedge clk);
    $asserton(0, dut);
    check(held, "retry header for a free slot held off");
    check(header_mismatches == 0, "no header taken against the state of its slot");
    run_job(0, count - 1);
    score_job(0, count - 1);
    check(header_mismatches == 0, "no header taken against the state of its slot in the job");
  endtask

  // one job per allowance, with failures that finish out of tag order
  task automatic run_allowance();
    int allowances[5] = '{0, 1, 3, 8, 511};
    int failures;
    bit unordered;
    failures = 0;
    for (int m = 0; m < count; m++) failures += first_fail[m];
    foreach (allowances[i]) begin
      int granted;
      retry_max = allowances[i];
      run_job(0, count - 1);
      score_job(0, count - 1);
      granted = 0;
      for (int m = 0; m < count; m++) begin
        if (first_fail[m] != 0 && denied[m] == 0) granted++;
      end
      check(retries_seen == granted && granted == ((failures < retry_max) ? failures : retry_max),
            $sformatf("allowance %0d: %0d retries, %0d failures", retry_max, retries_seen, failures));
      unordered = 1'b0;
      for (int a = 0; a < fail_tags.size(); a++) begin
        for (int b = a + 1; b < fail_tags.size(); b++) begin
          if (fail_tags[a] > fail_tags[b]) unordered = 1'b1;
        end
      end
      check(fail_tags.size() == failures, $sformatf(
            "allowance %0d: %0d first failures seen, %0d expected", retry_max, fail_tags.size(),
            failures));
      check(unordered, $sformatf("allowance %0d: first failures came in tag order %p", retry_max,
                                 fail_tags));
      $display("%s: allowance %0d, %0d of %0d failing groups retried, failures in the order %p",
               test_name, retry_max, granted, failures, fail_tags);
    end
  endtask

  initial begin
    string cases;
    string out_path;
    int seed;
    rst_n = 1'b0;
    term = 1'b0;
    job = '0;
    job_start = 1'b0;
    fail_seen = '0;
    mat_valid = 1'b0;
    elem_valid = 1'b0;
    mat = '0;
    elem = '0;
    abort = 1'b0;
    hold_cvt = 1'b0;
    release_cvt = 1'b0;
    cycle = 0;
    last_progress = 0;
    lane_sum = 0;
    passed = 0;
    failed = 0;
    printed = 0;
    out_fd = 0;
    post_stall_pct = 0;
    cvt_stall_pct = 0;
    elem_gap_pct = 0;
    retry_delay_max = 0;
    seed = 1;
    span_first = 0;
    span_count = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "accuracy";
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases/gj/accuracy.txt";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("post_stall=%d", post_stall_pct));
    void'($value$plusargs("cvt_stall=%d", cvt_stall_pct));
    void'($value$plusargs("elem_gap=%d", elem_gap_pct));
    void'($value$plusargs("retry_delay=%d", retry_delay_max));
    retry_max = 8;
    void'($value$plusargs("retry_max=%d", retry_max));
    repeat_count = 1;
    reverse_rows = 0;
    void'($value$plusargs("reverse_rows=%d", reverse_rows));
    void'($value$plusargs("repeat=%d", repeat_count));
    if ($value$plusargs("out=%s", out_path)) begin
      out_fd = $fopen(out_path, "w");
    end
    void'($urandom(seed));
    load_cases(cases);
    compute_expected();

    header_mismatches = 0;
    repeat (4) @(posedge clk);
    if (test_name == "mismatched_header") offer_mismatched_header();
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "term": run_interrupted(1'b0, 1'b0);
      "term_at_free": run_interrupted(1'b0, 1'b1);
      "reset": run_interrupted(1'b1, 1'b0);
      "allowance": run_allowance();
      "mismatched_header": run_mismatched_header();
      // one batch per size, each against the admission's inversion cycles for that size
      "batch_every_n": begin
        for (int n = 1; n <= 16; n++) begin
          span_first = 0;
          span_count = 0;
          for (int c = count - 1; c >= 0; c--) begin
            if (dim[c] == n) begin
              span_first = c;
              span_count++;
            end
          end
          if (span_count == 0) begin
            check(1'b0, $sformatf("no case of size %0d", n));
            continue;
          end
          run_job(0, BATCH_EVERY_N - 1);
          score_job(0, BATCH_EVERY_N - 1);
          report_interval(admitted_inv_cycles(n));
        end
      end
      default: begin
        run_job(0, count * repeat_count - 1);
        score_job(0, count * repeat_count - 1);
        if (test_name == "batch8") report_interval(160);
        if (test_name == "singular_batch") begin
          $display("%s: %0d slots free when the retry was accepted", test_name, free_at_retry);
          check(free_at_retry == 0, "retry served while every slot is taken");
        end
        if (test_name == "batch16") report_interval(1200);
      end
    endcase
    wait_idle(100, "engine idle at the end");

    if (out_fd != 0) $fclose(out_fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "%s failed", test_name);
    end
    $finish;
  end

endmodule
