int unsigned tag_next = 32'h1000;

function automatic int unsigned new_tag();
  tag_next++;
  return tag_next;
endfunction

function automatic desc_t valid_job();
  desc_t d;
  d = small_job(new_tag());

  // slots 0 to 2 belong to the random stream, so a directed job never shares a slot with it
  d.slot = 3 + d.tag % 250;
  return d;
endfunction

function automatic desc_t full_dl(input int unsigned group_size, input int unsigned symbols,
                                  input int unsigned last, input int unsigned slot);
  desc_t d;
  d = valid_job();
  d.dir = DIR_DL;
  d.mode = MODE_ZF;
  d.antennas = 64;
  d.layers = 16;
  d.group_size = group_size;
  d.symbols = symbols;
  d.first = 0;
  d.last = last;
  d.slot = slot;
  return d;
endfunction

function automatic logic [31:0] desc_status(input int unsigned index);
  return jobq_mem_read32(entry_addr(index) + 60);
endfunction

task automatic expect_code(input int unsigned index, input status_e code, input string what);
  logic [31:0] word;
  word = desc_status(index);
  check(word[7:0] == code, $sformatf(
        "%s: entry %0d status %h, expected code %0d", what, index, word, code));
endtask

task automatic enable_ring();
  write_reg(REG_CTRL, 32'h1);
endtask

task automatic disable_ring();
  write_reg(REG_CTRL, 32'h0);
endtask

task automatic run_batch(input desc_t jobs[$]);
  foreach (jobs[i]) begin
    put_desc(head, jobs[i]);
    head = (head + 1) % RING_ENTRIES;
  end
  write_reg(REG_RING_HEAD, head);
  enable_ring();
  wait_drained();
endtask

task automatic test_registers();
  logic [31:0] data;
  bit error;
  logic [11:0] unmapped[7] = '{12'h058, 12'h054, 12'h05c, 12'h064, 12'h07c, 12'h100, 12'hffc};

  begin_test("registers");
  expect_reg(REG_ID, ID_VALUE, "ID");
  expect_reg(REG_CTRL, 0, "CTRL");
  expect_reg(REG_STATUS, 32'h1, "STATUS");
  expect_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS");
  expect_reg(REG_IRQ_ENABLE, 0, "IRQ_ENABLE");
  expect_reg(REG_RING_BASE_LO, 0, "RING_BASE_LO");
  expect_reg(REG_RING_BASE_HI, 0, "RING_BASE_HI");
  expect_reg(REG_RING_SIZE, 0, "RING_SIZE");
  expect_reg(REG_RING_HEAD, 0, "RING_HEAD");
  expect_reg(REG_RING_TAIL, 0, "RING_TAIL");
  expect_reg(REG_SLOT_LEN, SLOT_LEN_RESET, "SLOT_LEN");
  expect_reg(REG_PIVOT_THRESH, PIVOT_THRESH_RESET, "PIVOT_THRESH");
  expect_reg(REG_RETRY_LOAD, RETRY_LOAD_RESET, "RETRY_LOAD");
  expect_reg(REG_MMSE_FLOOR, MMSE_FLOOR_RESET, "MMSE_FLOOR");
  expect_reg(REG_REF_FLOOR, REF_FLOOR_RESET, "REF_FLOOR");
  expect_reg(REG_RETRY_MAX, 32'(RETRY_MAX_RESET), "RETRY_MAX");
  expect_reg(REG_LAST_TAG, 0, "LAST_TAG");
  expect_reg(REG_LAST_STATUS, 0, "LAST_STATUS");
  expect_reg(REG_ERR_CODE, 0, "ERR_CODE");
  expect_reg(REG_ERR_ADDR_LO, 0, "ERR_ADDR_LO");
  expect_reg(REG_ERR_ADDR_HI, 0, "ERR_ADDR_HI");
  expect_reg(REG_JOB_CYCLES, 0, "JOB_CYCLES");
  for (int a = 'h080; a < 'h100; a += 4) begin
    read_reg(12'(a), data);
    if (a >= 'h0b0) check(data == 0, $sformatf("reserved counter %h reads %h", a, data));
  end

  // unmapped addresses
  foreach (unmapped[i]) begin
    apb(1'b0, unmapped[i], '0, 4'h0, data, error);
    check(error && data == 0, $sformatf(
          "read of unmapped %h: error %0d data %h", unmapped[i], error, data));
    apb(1'b1, unmapped[i], 32'hffff_ffff, 4'hf, data, error);
    check(error, $sformatf("write of unmapped %h without error", unmapped[i]));
  end

  // strobes, masks and read-only registers
  write_reg(REG_SLOT_LEN, 32'h1234_5678);
  apb(1'b1, REG_SLOT_LEN, 32'haabb_ccdd, 4'b0010, data, error);
  expect_reg(REG_SLOT_LEN, 32'h1234_cc78, "SLOT_LEN after strobed write");
  write_reg(REG_SLOT_LEN, SLOT_LEN_RESET);
  write_reg(REG_RING_BASE_LO, 32'hffff_ffff);
  expect_reg(REG_RING_BASE_LO, 32'hffff_ffc0, "RING_BASE_LO low bits");
  write_reg(REG_RING_BASE_LO, 0);
  write_reg(REG_RING_SIZE, 31);
  expect_reg(REG_RING_SIZE, 15, "RING_SIZE clamp");
  write_reg(REG_RING_SIZE, 0);
  write_reg(REG_ID, 0);
  expect_reg(REG_ID, ID_VALUE, "ID after write");
  write_reg(REG_RING_TAIL, 5);
  expect_reg(REG_RING_TAIL, 0, "RING_TAIL after write");
  write_reg(REG_IRQ_ENABLE, 32'hffff_ffff);
  expect_reg(REG_IRQ_ENABLE, 32'h7, "IRQ_ENABLE mask");
  write_reg(REG_IRQ_ENABLE, 0);
  apb(1'b1, REG_CTRL, 32'h1, 4'b1110, data, error);
  expect_reg(REG_CTRL, 0, "CTRL without its byte strobe");
  write_reg(REG_RETRY_MAX, 32'hffff_ffff);
  expect_reg(REG_RETRY_MAX, 32'h1ff, "RETRY_MAX field");
  apb(1'b1, REG_RETRY_MAX, 32'h0000_0005, 4'b0001, data, error);
  expect_reg(REG_RETRY_MAX, 32'h105, "RETRY_MAX after a low-byte write");
  apb(1'b1, REG_RETRY_MAX, 32'h0000_0000, 4'b0010, data, error);
  expect_reg(REG_RETRY_MAX, 32'h005, "RETRY_MAX after a second-byte write");

  // the tests that compare admission with the reference model run without retries
  set_retry_max(0);
  end_test();
endtask

task automatic test_ring_basic();
  desc_t jobs[$];
  logic [31:0] irq_status;
  int unsigned last_tag;

  begin_test("ring_basic");
  setup_ring();
  for (int round = 0; round < 3; round++) begin
    jobs.delete();
    for (int j = 0; j < 5; j++) jobs.push_back(valid_job());
    last_tag = jobs[4].tag;
    run_batch(jobs);
    check(stat.ring_tail == head, "tail did not reach head");
    expect_reg(REG_LAST_TAG, last_tag, "LAST_TAG");
    expect_reg(REG_LAST_STATUS, last_word, "LAST_STATUS");
    read_reg(REG_IRQ_STATUS, irq_status);
    check(irq_status[IRQ_DONE_BIT] && irq && !irq_status[IRQ_HALT_BIT], "DONE interrupt");
    write_reg(REG_IRQ_STATUS, irq_status);
    wait_cycles(2);
    check(!irq, "interrupt level after clearing");
  end
  check(consumed_invalid == 0 && consumed_refused == 0, "valid jobs not run");
  end_test();
endtask

task automatic test_invalid();
  desc_t jobs[$];
  desc_t d;
  logic [31:0] irq_status;
  int unsigned invalid_before;

  begin_test("invalid_fields");
  invalid_before = consumed_invalid;
  clear_irq(irq_status);

  d = valid_job();
  d.antennas = 12;
  jobs.push_back(d);
  d = valid_job();
  d.layers = 0;
  jobs.push_back(d);
  d = valid_job();
  d.dir = DIR_UL;
  d.mode = MODE_MMSE;
  d.antennas = 16;
  d.layers = 9;
  jobs.push_back(d);
  d = valid_job();
  d.dir = DIR_DL;
  d.mode = MODE_ZF;
  d.antennas = 8;
  d.layers = 10;
  jobs.push_back(d);
  d = valid_job();
  d.first = 20;
  d.last = 19;
  jobs.push_back(d);
  d = valid_job();
  d.first = 200;
  d.last = 273;
  jobs.push_back(d);
  d = valid_job();
  d.group_size = 3;
  jobs.push_back(d);
  run_batch(jobs);

  jobs.delete();
  d = valid_job();
  d.group_size = 0;
  jobs.push_back(d);
  d = valid_job();
  d.symbols = 0;
  jobs.push_back(d);
  d = valid_job();
  d.symbols = 15;
  jobs.push_back(d);
  d   = valid_job();
  d.h = d.h + 4;
  jobs.push_back(d);
  d = valid_job();
  d.ctrl_extra = 32'h8;
  jobs.push_back(d);
  d = valid_job();
  d.ctrl_extra = 32'h8_0000;
  jobs.push_back(d);
  d = valid_job();
  d.range_extra = 32'h0000_1000;
  jobs.push_back(d);
  run_batch(jobs);

  jobs.delete();
  d = valid_job();
  d.noise = 32'h7f80_0000;
  jobs.push_back(d);
  d = valid_job();
  d.noise = 32'h7fc0_0001;
  jobs.push_back(d);
  d = valid_job();
  d.noise = 32'hbf80_0000;
  jobs.push_back(d);
  d = valid_job();
  d.noise = 32'h8000_0000;
  jobs.push_back(d);
  d = valid_job();
  d.noise = 32'h8000_0001;
  jobs.push_back(d);
  d = valid_job();
  d.dir = DIR_UL;
  d.mode = MODE_RZF;
  jobs.push_back(d);
  d = valid_job();
  d.dir = DIR_DL;
  d.mode = MODE_MMSE;
  jobs.push_back(d);
  run_batch(jobs);

  jobs.delete();
  d = valid_job();
  d.mode = 3;
  jobs.push_back(d);
  d = valid_job();
  d.antennas = 0;
  d.symbols = 0;
  d.group_size = 7;
  d.noise = 32'hff80_0000;
  d.range_extra = 32'h8000_0000;
  d.last = 400;
  jobs.push_back(d);
  d = valid_job();
  d.range_extra = 32'h0000_0200;
  jobs.push_back(d);
  run_batch(jobs);

  check(consumed_invalid - invalid_before == 22, $sformatf(
        "%0d descriptors rejected, expected 22", consumed_invalid - invalid_before));
  read_reg(REG_IRQ_STATUS, irq_status);
  check(irq_status[IRQ_FAIL_BIT] && irq_status[IRQ_DONE_BIT], "FAIL and DONE interrupts");
  expect_reg(REG_ERR_CODE, 0, "ERR_CODE after an invalid job");
  clear_irq(irq_status);
  end_test();
endtask

task automatic test_admission();
  desc_t jobs[$];
  desc_t d;
  longint unsigned array_cycles;
  longint unsigned inv_cycles;
  longint unsigned needed;
  int unsigned first_index;

  begin_test("admission");

  // inversion bound at G = 1 and array bound at G = 2 and 4
  first_index = head;
  jobs.push_back(full_dl(1, 9, 272, 1));
  jobs.push_back(full_dl(1, 9, 137, 2));
  jobs.push_back(full_dl(1, 9, 138, 3));
  jobs.push_back(full_dl(2, 11, 272, 4));
  jobs.push_back(full_dl(2, 10, 272, 5));
  jobs.push_back(full_dl(4, 11, 272, 6));
  jobs.push_back(full_dl(4, 12, 272, 7));
  run_batch(jobs);
  expect_code((first_index + 0) % RING_ENTRIES, ST_REFUSED, "273 groups of 16 x 16");
  expect_code((first_index + 1) % RING_ENTRIES, ST_DONE, "138 groups of 16 x 16");
  expect_code((first_index + 2) % RING_ENTRIES, ST_REFUSED, "139 groups of 16 x 16");
  expect_code((first_index + 3) % RING_ENTRIES, ST_REFUSED, "G 2 S 11");
  expect_code((first_index + 4) % RING_ENTRIES, ST_DONE, "G 2 S 10");
  expect_code((first_index + 5) % RING_ENTRIES, ST_DONE, "G 4 S 11");
  expect_code((first_index + 6) % RING_ENTRIES, ST_REFUSED, "G 4 S 12");

  // exactly nine tenths of the slot, with a cost that is a multiple of 9
  disable_ring();
  d = full_dl(4, 7, 150, 20);
  do begin
    d.last++;
    jobq_model_cost(d.dir, d.antennas, d.layers, d.first, d.last, d.group_size, d.symbols,
                    array_cycles, inv_cycles);
  end while ((array_cycles % 9 != 0 || array_cycles <= inv_cycles) && d.last < 272);
  check(array_cycles % 9 == 0 && array_cycles > inv_cycles, "no job with a cost divisible by 9");
  needed = (array_cycles > inv_cycles) ? array_cycles : inv_cycles;
  needed = (10 * needed + 8) / 9;
  set_slot_len(32'(needed));
  jobs.delete();
  jobs.push_back(d);
  first_index = head;
  run_batch(jobs);
  expect_code(first_index, ST_DONE, "job at the limit");
  disable_ring();
  set_slot_len(32'(needed - 1));
  d.slot = 21;
  jobs.delete();
  jobs.push_back(d);
  first_index = head;
  run_batch(jobs);
  expect_code(first_index, ST_REFUSED, "job one cycle over the limit");

  // slot sums: 40 + 40 accepted, +40 refused, new slot, back to the first slot number
  disable_ring();
  d = full_dl(4, 7, 150, 30);
  jobq_model_cost(d.dir, d.antennas, d.layers, d.first, d.last, d.group_size, d.symbols,
                  array_cycles, inv_cycles);
  set_slot_len(32'(array_cycles * 5 / 2));
  jobs.delete();
  for (int j = 0; j < 3; j++) jobs.push_back(d);
  d.slot = 31;
  jobs.push_back(d);
  d.slot = 30;
  jobs.push_back(d);
  jobs.push_back(d);
  jobs.push_back(d);
  first_index = head;
  run_batch(jobs);
  expect_code((first_index + 0) % RING_ENTRIES, ST_DONE, "first job of a slot");
  expect_code((first_index + 1) % RING_ENTRIES, ST_DONE, "second job of a slot");
  expect_code((first_index + 2) % RING_ENTRIES, ST_REFUSED, "third job of a slot");
  expect_code((first_index + 3) % RING_ENTRIES, ST_DONE, "new slot number");
  expect_code((first_index + 4) % RING_ENTRIES, ST_DONE, "slot number seen before");
  expect_code((first_index + 5) % RING_ENTRIES, ST_DONE, "second job again");
  expect_code((first_index + 6) % RING_ENTRIES, ST_REFUSED, "third job again");

  // a refused job adds nothing
  disable_ring();
  jobs.delete();
  d = full_dl(4, 7, 150, 40);
  jobs.push_back(d);
  d.last = 272;
  jobs.push_back(d);
  d.last = 150;
  jobs.push_back(d);
  first_index = head;
  run_batch(jobs);
  expect_code((first_index + 0) % RING_ENTRIES, ST_DONE, "job before a refusal");
  expect_code((first_index + 1) % RING_ENTRIES, ST_REFUSED, "refused job");
  expect_code((first_index + 2) % RING_ENTRIES, ST_DONE, "job after a refusal");

  disable_ring();
  set_slot_len(SLOT_LEN_RESET);
  end_test();
endtask

// one job through the ring and its status code
task automatic run_one(input desc_t d, input status_e code, input string what);
  desc_t jobs[$];
  int unsigned index;
  disable_ring();
  jobs.push_back(d);
  index = head;
  run_batch(jobs);
  expect_code(index, code, what);
endtask

task automatic test_retry_allowance();
  desc_t d;
  desc_t jobs[$];
  int unsigned allowances[6] = '{0, 1, 8, 137, 273, 511};
  int unsigned slot;
  int unsigned cost_8;
  int unsigned limit;
  int unsigned checked_before;
  int unsigned first_index;

  begin_test("retry_allowance");
  own_admission = 1;
  slot = 100;
  checked_before = costs_checked;

  // the retry charge for allowances below, at and above the group count
  set_slot_len(32'hffff_ffff);
  foreach (allowances[i]) begin
    set_retry_max(allowances[i]);
    d = full_dl(2, 10, 272, slot++);
    run_one(d, ST_DONE, $sformatf("DL job at RETRY_MAX %0d", allowances[i]));
    d = valid_job();
    d.dir = DIR_UL;
    d.mode = MODE_MMSE;
    d.antennas = 64;
    d.layers = 8;
    d.group_size = 1;
    d.symbols = 12;
    d.first = 0;
    d.last = 272;
    d.slot = slot++;
    run_one(d, ST_DONE, $sformatf("UL job at RETRY_MAX %0d", allowances[i]));
    d.antennas = 8;
    d.layers = 3;
    d.first = 10;
    d.last = 12;
    d.slot = slot++;
    run_one(d, ST_DONE, $sformatf("three-group job at RETRY_MAX %0d", allowances[i]));
  end
  check(costs_checked >= checked_before + 18, $sformatf(
        "%0d costs checked", costs_checked - checked_before));

  // at the default allowance a 273-block G = 2 downlink job no longer fits, G = 4 S = 11 still does
  set_slot_len(SLOT_LEN_RESET);
  set_retry_max(RETRY_MAX_RESET);
  run_one(full_dl(2, 10, 272, slot++), ST_REFUSED, "G 2 S 10 with a retry per group");
  run_one(full_dl(4, 11, 272, slot++), ST_DONE, "G 4 S 11 with a retry per group");
  run_one(full_dl(1, 9, 68, slot++), ST_DONE, "69 groups of 16 x 16 with a retry per group");
  run_one(full_dl(1, 9, 69, slot++), ST_REFUSED, "70 groups of 16 x 16 with a retry per group");
  set_retry_max(8);
  run_one(full_dl(1, 9, 129, slot++), ST_DONE, "130 groups of 16 x 16 with eight retries");
  run_one(full_dl(1, 9, 130, slot++), ST_REFUSED, "131 groups of 16 x 16 with eight retries");

  // one cycle either side of the limit, where the retry charge decides
  set_slot_len(32'hffff_ffff);
  d = full_dl(4, 6, 272, slot++);
  run_one(d, ST_DONE, "costing run");
  cost_8 = 32'((last_cost_array > last_cost_inv) ? last_cost_array : last_cost_inv);
  limit = (10 * cost_8 + 8) / 9;
  set_slot_len(limit);
  d.slot = slot++;
  run_one(d, ST_DONE, "job at the limit with eight retries");
  d.slot = slot++;
  set_retry_max(9);
  run_one(d, ST_REFUSED, "the same job with nine retries");
  set_retry_max(8);
  set_slot_len(limit - 1);
  d.slot = slot++;
  run_one(d, ST_REFUSED, "job one cycle over the limit");
  set_slot_len(SLOT_LEN_RESET);

  // a descriptor costed while a job runs keeps the allowance it was costed with
  disable_ring();
  set_retry_max(2);
  run_min = 3000;
  run_max = 3000;
  jobs.delete();
  d = valid_job();
  d.slot = slot++;
  jobs.push_back(d);
  d = valid_job();
  d.slot = slot++;
  jobs.push_back(d);
  first_index = head;
  foreach (jobs[i]) begin
    put_desc(head, jobs[i]);
    head = (head + 1) % RING_ENTRIES;
  end
  write_reg(REG_RING_HEAD, head);
  enable_ring();
  wait_start();
  while (!(u_jobq.fetch_state_r == 2'd3 && u_jobq.cost_valid)) @(posedge clk);
  check(job_active, "second descriptor costed while the first job runs");
  write_reg(REG_RETRY_MAX, 6);
  run_min = 5;
  run_max = 60;
  wait_start();
  @(posedge clk);
  check(job.retry_max == 2, $sformatf("job costed at RETRY_MAX 2 runs with %0d", job.retry_max));
  wait_drained();
  job_retry_max_expect = 6;
  run_one(valid_job(), ST_DONE, "job after the write");
  expect_code(first_index, ST_DONE, "first job");
  expect_code((first_index + 1) % RING_ENTRIES, ST_DONE, "second job");

  // a small job on a fresh slot brings the model's slot sums back in line
  set_retry_max(0);
  own_admission = 0;
  d = valid_job();
  d.slot = slot++;
  run_one(d, ST_DONE, "job after the test");
  end_test();
endtask

task automatic test_abort_running();
  desc_t jobs[$];
  desc_t replacement;
  logic [31:0] data;
  int unsigned first_index;
  int unsigned waited;
  longint unsigned reads_before;

  begin_test("abort_running");
  run_min = 300;
  run_max = 400;
  first_index = head;
  for (int j = 0; j < 3; j++) jobs.push_back(valid_job());
  foreach (jobs[i]) begin
    put_desc(head, jobs[i]);
    head = (head + 1) % RING_ENTRIES;
  end
  write_reg(REG_RING_HEAD, head);
  enable_ring();
  wait_start();
  waited = 0;
  while (u_jobq.fetch_state_r != 2'd3 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  check(u_jobq.fetch_state_r == 2'd3, "next descriptor not prefetched");
  reads_before = reads_of_entry[(first_index+1)%RING_ENTRIES];
  write_reg(REG_CTRL, 32'h2);
  expect_reg(REG_CTRL, 0, "CTRL after abort");
  wait_idle();
  expect_code(first_index, ST_ABORTED, "aborted job");
  check(stat.ring_tail == (first_index + 1) % RING_ENTRIES, "tail after abort");
  check(u_jobq.fetch_state_r == 2'd0, "prefetched descriptor kept after abort");

  // the next entry is rewritten while disabled and must be fetched again
  replacement = valid_job();
  put_desc((first_index + 1) % RING_ENTRIES, replacement);
  run_min = 5;
  run_max = 60;
  enable_ring();
  wait_start();
  check(job.tag == replacement.tag, $sformatf(
        "job after re-enable has tag %h, expected the rewritten %h", job.tag, replacement.tag));
  check(reads_of_entry[(first_index+1)%RING_ENTRIES] == reads_before + 1,
        "entry not fetched again after enable");
  wait_drained();
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_FAIL_BIT], "FAIL interrupt after abort");
  clear_irq(data);
  end_test();
endtask

task automatic test_abort_sweep();
  desc_t jobs[$];
  int unsigned index;

  begin_test("abort_sweep");
  run_min = 40;
  run_max = 40;
  for (int offset = 30; offset < 52; offset++) begin
    index = head;
    jobs.delete();
    jobs.push_back(valid_job());
    put_desc(head, jobs[0]);
    head = (head + 1) % RING_ENTRIES;
    write_reg(REG_RING_HEAD, head);
    enable_ring();
    wait_start();
    wait_cycles(offset);
    write_reg(REG_CTRL, 32'h2);
    wait_idle();
    check(stat.ring_tail == head, "tail after a late abort");
    check(desc_status(index) [7:0] inside {ST_DONE, ST_ABORTED}, "late abort status");
  end
  run_min = 5;
  run_max = 60;
  end_test();
endtask

task automatic test_abort_meets_error();
  desc_t d;
  int unsigned index;
  int unsigned aborted;
  int unsigned bus_errors;

  begin_test("abort_meets_bus_error");
  run_min = 60;
  run_max = 60;
  plan_error_chan = CH_SMP_READ;
  plan_error_resp = AXI_RESP_SLVERR;
  plan_error_at = 20;
  aborted = 0;
  bus_errors = 0;
  for (int offset = 12; offset < 26; offset++) begin
    index = head;
    d = valid_job();
    put_desc(head, d);
    head = (head + 1) % RING_ENTRIES;
    write_reg(REG_RING_HEAD, head);
    enable_ring();
    wait_start();
    wait_cycles(offset);
    write_reg(REG_CTRL, 32'h2);
    wait_idle();
    if (desc_status(index) [7:0] == ST_ABORTED) aborted++;
    if (desc_status(index) [7:0] == ST_BUS_ERROR) bus_errors++;
  end
  check(aborted > 0 && bus_errors > 0 && abort_with_error_hits > 0,
        "sweep did not cross the bus error");
  plan_error_chan = 0;
  run_min = 5;
  run_max = 60;
  end_test();
endtask

task automatic test_irq_race();
  desc_t d;
  int unsigned hits_before;
  int unsigned halt_hits_before;
  int unsigned index;

  begin_test("irq_and_enable_races");
  hits_before = irq_set_clear_hits;
  run_min = 40;
  run_max = 40;
  ready_percent = 100;
  read_latency_max = 0;
  write_latency_max = 0;
  for (int offset = 36; offset < 60; offset++) begin
    d = valid_job();
    put_desc(head, d);
    head = (head + 1) % RING_ENTRIES;
    write_reg(REG_RING_HEAD, head);
    enable_ring();
    wait_start();
    wait_cycles(offset);
    write_reg(REG_IRQ_STATUS, 32'h7);
    wait_idle();
  end
  check(irq_set_clear_hits > hits_before, "no clear met a set");

  // set ENABLE in the cycles around a halt on a descriptor read error
  halt_hits_before = enable_halt_hits;
  for (int offset = 0; offset < 16; offset++) begin
    index = head;
    read_error[entry_addr(index)] = AXI_RESP_SLVERR;
    put_desc(head, valid_job());
    head = (head + 1) % RING_ENTRIES;
    write_reg(REG_RING_HEAD, head);
    enable_ring();
    wait_cycles(offset);
    enable_ring();
    wait_idle();
    wait_cycles(10);
    read_error.delete();
    if (stat.halted) begin
      enable_ring();
    end
    wait_drained();
  end
  check(enable_halt_hits > halt_hits_before, "no enable write met a halt");
  ready_percent = 70;
  read_latency_max = 20;
  write_latency_max = 20;
  run_min = 5;
  run_max = 60;
  end_test();
endtask

task automatic test_abort_idle();
  logic [31:0] irq_before;
  int unsigned writes_before;

  begin_test("abort_idle");
  read_reg(REG_IRQ_STATUS, irq_before);
  writes_before = status_writes;
  enable_ring();
  wait_cycles(10);
  write_reg(REG_CTRL, 32'h3);
  expect_reg(REG_CTRL, 0, "CTRL after abort while idle");
  wait_cycles(20);
  expect_reg(REG_IRQ_STATUS, irq_before, "IRQ_STATUS after abort while idle");
  expect_reg(REG_STATUS, 32'h1, "STATUS after abort while idle");
  check(status_writes == writes_before && !job_active, "abort while idle did something");
  end_test();
endtask

task automatic test_bus_errors();
  desc_t jobs[$];
  int unsigned index;
  logic [31:0] data;

  begin_test("bus_errors");
  run_min = 30;
  run_max = 50;
  for (int kind = 0; kind < 4; kind++) begin
    plan_error_chan = (kind == 0) ? CH_SMP_READ : (kind == 1) ? CH_REC_WRITE :
        (kind == 2) ? CH_CHAN_READ : CH_SMP_WRITE;
    plan_error_resp = (kind % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    plan_error_at = 3 + kind;
    index = head;
    jobs.delete();
    jobs.push_back(valid_job());
    run_batch(jobs);
    expect_code(index, ST_BUS_ERROR, "job with a bus error");
    read_reg(REG_ERR_CODE, data);
    check(data == 32'({plan_error_resp, 4'(plan_error_chan)}), $sformatf("ERR_CODE %h", data));
    read_reg(REG_ERR_ADDR_LO, data);
    check(data == 32'(64'h0000_00ab_cdef_0040 + 64'(plan_error_at) * 64), "ERR_ADDR_LO");
    expect_reg(REG_ERR_ADDR_HI, 32'h0000_00ab, "ERR_ADDR_HI");
  end
  plan_error_chan = 0;

  // record error reported in the cycle of the end of the job
  plan_end_error = 1;
  index = head;
  jobs.delete();
  jobs.push_back(valid_job());
  run_batch(jobs);
  expect_code(index, ST_BUS_ERROR, "job with a record error at its end");
  expect_reg(REG_ERR_CODE, 32'h34, "ERR_CODE after a record error at the end");
  expect_reg(REG_ERR_ADDR_LO, 32'hcdef_f000, "ERR_ADDR_LO after a record error at the end");
  plan_end_error = 0;
  run_min = 5;
  run_max = 60;
  clear_irq(data);
  end_test();
endtask

task automatic test_desc_read_error();
  desc_t jobs[$];
  logic [31:0] data;
  int unsigned index;
  int unsigned writes_before;

  begin_test("descriptor_read_error");
  index = head;
  read_error[entry_addr(index)] = AXI_RESP_DECERR;
  writes_before = status_writes;
  put_desc(head, valid_job());
  head = (head + 1) % RING_ENTRIES;
  write_reg(REG_RING_HEAD, head);
  enable_ring();
  wait_cycles(100);
  read_reg(REG_STATUS, data);
  check(data[STATUS_HALTED_BIT], "not halted after a descriptor read error");
  expect_reg(REG_CTRL, 0, "CTRL after halt");
  read_reg(REG_IRQ_STATUS, data);
  check(data[IRQ_HALT_BIT] && !data[IRQ_DONE_BIT] && !data[IRQ_FAIL_BIT], "HALT interrupt");
  expect_reg(REG_ERR_CODE, 32'h35, "ERR_CODE after descriptor read error");
  expect_reg(REG_ERR_ADDR_LO, 32'(entry_addr(index)), "ERR_ADDR_LO");
  expect_reg(REG_ERR_ADDR_HI, 32'(entry_addr(index) >> 32), "ERR_ADDR_HI");
  check(stat.ring_tail == index && status_writes == writes_before, "ring moved on a halt");
  clear_irq(data);

  read_error.delete();
  enable_ring();
  read_reg(REG_STATUS, data);
  check(!data[STATUS_HALTED_BIT], "HALTED not cleared by enable");
  wait_drained();
  expect_code(index, ST_DONE, "job after the halt");
  clear_irq(data);
  end_test();
endtask

task automatic test_status_write_error();
  logic [31:0] data;
  logic [31:0] tag_before;
  int unsigned index;
  int unsigned starts_before;
  desc_t d;

  begin_test("status_write_error");
  index = head;
  write_error[entry_addr(index)+32] = AXI_RESP_SLVERR;
  read_reg(REG_LAST_TAG, tag_before);
  starts_before = starts;
  d = valid_job();
  put_desc(head, d);
  head = (head + 1) % RING_ENTRIES;
  write_reg(REG_RING_HEAD, head);
  enable_ring();
  wait_idle();
  read_reg(REG_STATUS, data);
  check(data[STATUS_HALTED_BIT], "not halted after a status write error");
  expect_reg(REG_ERR_CODE, 32'h26, "ERR_CODE after status write error");
  expect_reg(REG_ERR_ADDR_LO, 32'(entry_addr(index) + 32), "ERR_ADDR_LO");
  expect_reg(REG_LAST_TAG, tag_before, "LAST_TAG after a halt");
  expect_reg(REG_CTRL, 0, "CTRL after halt");
  check(stat.ring_tail == index, "tail moved on a status write error");
  clear_irq(data);

  write_error.delete();
  enable_ring();
  wait_drained();
  check(starts == starts_before + 2, "job not run again after the halt");
  expect_reg(REG_LAST_TAG, d.tag, "LAST_TAG after the rerun");
  expect_code(index, ST_DONE, "rerun job");
  clear_irq(data);
  end_test();
endtask

task automatic test_disable_running();
  int unsigned starts_before;
  int unsigned index;

  begin_test("disable_running");
  run_min = 200;
  run_max = 250;
  index = head;
  starts_before = starts;
  for (int j = 0; j < 3; j++) begin
    put_desc(head, valid_job());
    head = (head + 1) % RING_ENTRIES;
  end
  write_reg(REG_RING_HEAD, head);
  enable_ring();
  wait_start();
  disable_ring();
  wait_idle();
  wait_cycles(50);
  check(starts == starts_before + 1, "a job started while disabled");
  expect_code(index, ST_DONE, "job running when the ring was disabled");
  check(stat.ring_tail == (index + 1) % RING_ENTRIES, "tail after disable");
  run_min = 5;
  run_max = 60;
  enable_ring();
  wait_drained();
  check(starts == starts_before + 3, "remaining jobs after enable");
  end_test();
endtask

task automatic test_reset_mid_job();
  logic [31:0] data;
  bit error;
  desc_t jobs[$];

  begin_test("reset_mid_job");
  run_min = 200;
  run_max = 300;
  put_desc(head, valid_job());
  head = (head + 1) % RING_ENTRIES;
  write_reg(REG_RING_HEAD, head);
  enable_ring();
  wait_start();
  wait_cycles(7);
  do_reset();
  apb(1'b0, REG_ID, '0, 4'h0, data, error);
  check(!error && data == ID_VALUE, "APB read in the first cycle after reset");
  enable_ring();
  expect_reg(REG_RING_TAIL, 0, "RING_TAIL after reset");
  expect_reg(REG_CTRL, 1, "CTRL enabled after reset");
  expect_reg(REG_RETRY_MAX, 32'(RETRY_MAX_RESET), "RETRY_MAX after reset");
  setup_ring();
  run_min = 5;
  run_max = 60;
  jobs.push_back(valid_job());
  jobs.push_back(valid_job());
  run_batch(jobs);
  expect_code(0, ST_DONE, "first job after reset");
  expect_code(1, ST_DONE, "second job after reset");
  end_test();
endtask

task automatic test_counters();
  logic [31:0] start_count[12];
  logic [31:0] end_count[12];
  int unsigned expected[12];

  begin_test("counters");
  for (int c = 0; c < 12; c++) read_reg(12'(REG_CNT_BASE + 4 * c), start_count[c]);
  @(posedge clk);
  for (int i = 0; i < 60; i++) begin
    array_phase <= phase_e'(1 + i % 6);
    lanes_busy <= 3'(i % 5);
    retry_event <= (i % 7) == 0;
    read_starved <= (i % 3) == 0;
    out_backpressure <= (i % 4) == 0;
    @(posedge clk);
  end
  array_phase <= PH_IDLE;
  lanes_busy <= '0;
  retry_event <= 1'b0;
  read_starved <= 1'b0;
  out_backpressure <= 1'b0;
  wait_cycles(4);
  for (int c = 0; c < 12; c++) read_reg(12'(REG_CNT_BASE + 4 * c), end_count[c]);
  expected = '{0, 10, 10, 10, 10, 10, 10, 0, 120, 9, 20, 15};
  for (int c = 0; c < 12; c++) begin
    check(end_count[c] - start_count[c] == expected[c], $sformatf(
          "counter %0d moved by %0d, expected %0d", c, end_count[c] - start_count[c], expected[c]));
  end

  // job cycles and idle array cycles during a job
  for (int c = 0; c < 12; c++) read_reg(12'(REG_CNT_BASE + 4 * c), start_count[c]);
  run_min = 100;
  run_max = 100;
  put_desc(head, valid_job());
  head = (head + 1) % RING_ENTRIES;
  write_reg(REG_RING_HEAD, head);
  enable_ring();
  wait_drained();
  for (int c = 0; c < 12; c++) read_reg(12'(REG_CNT_BASE + 4 * c), end_count[c]);
  read_reg(REG_JOB_CYCLES, expected[0]);
  check(
      end_count[0] - start_count[0] >= expected[0] && end_count[0] - start_count[0] < expected[0] + 200,
      $sformatf(
      "job counter %0d for a job of %0d cycles", end_count[0] - start_count[0], expected[0]));
  check(end_count[7] - start_count[7] == end_count[0] - start_count[0],
        "array idle cycles during the job");
  run_min = 5;
  run_max = 60;
  end_test();
endtask

function automatic desc_t random_job();
  desc_t d;
  int unsigned pick;
  int unsigned field;
  pick = $urandom % 100;
  field = $urandom % 6;
  d = valid_job();
  d.slot = $urandom % 3;
  if (pick < 15) begin
    unique case (field)
      0: d.antennas = 24;
      1: d.layers = 17;
      2: d.symbols = 0;
      3: d.noise = 32'hc000_0000;
      4: d.range_extra = 32'h0400_0000;
      default: d.mode = 3;
    endcase
  end else if (pick < 35) begin
    d = full_dl(1 << ($urandom % 3), 1 + $urandom % 14, 100 + $urandom % 173, $urandom % 3);
  end
  return d;
endfunction

task automatic test_random_stream(input int unsigned batches);
  logic [31:0] data;
  int unsigned count;
  int unsigned waited;
  int unsigned event_pick;

  begin_test("random_stream");
  for (int b = 0; b < batches; b++) begin
    disable_ring();
    wait_idle();
    ready_percent = 30 + $urandom % 71;
    read_latency_max = $urandom % 60;
    write_latency_max = $urandom % 60;
    run_min = 1 + $urandom % 20;
    run_max = run_min + $urandom % 200;
    drain_max = 1 + $urandom % 20;
    plan_error_chan = ($urandom % 4 == 0) ? 1 + $urandom % 4 : 0;
    plan_error_at = $urandom % 30;
    plan_error_resp = 2'(2 + $urandom % 2);
    plan_end_error = $urandom % 5 == 0;
    set_slot_len(100000 + $urandom % 300000);
    count = 1 + $urandom % (RING_ENTRIES - 1);
    for (int j = 0; j < count; j++) begin
      if ($urandom % 20 == 0) read_error[entry_addr(head)] = AXI_RESP_SLVERR;
      if ($urandom % 30 == 0) write_error[entry_addr(head)+32] = AXI_RESP_DECERR;
      put_desc(head, random_job());
      head = (head + 1) % RING_ENTRIES;
    end
    write_reg(REG_RING_HEAD, head);
    enable_ring();
    waited = 0;
    while (!(stat.ring_tail == head && stat.idle) && waited < TIMEOUT) begin
      wait_cycles(1 + $urandom % 80);
      waited += 80;
      event_pick = $urandom % 100;
      if (event_pick < 6) begin
        write_reg(REG_CTRL, 32'h2);
        wait_cycles($urandom % 40);
        enable_ring();
      end else if (event_pick < 10) begin
        disable_ring();
        wait_cycles($urandom % 100);
        enable_ring();
      end
      if (stat.halted) begin
        read_error.delete();
        write_error.delete();
        clear_irq(data);
        enable_ring();
      end
    end
    check(waited < TIMEOUT, $sformatf("batch %0d did not drain", b));
    read_error.delete();
    write_error.delete();
    clear_irq(data);
  end
  plan_error_chan = 0;
  plan_end_error = 0;
  ready_percent = 70;
  read_latency_max = 20;
  write_latency_max = 20;
  run_min = 5;
  run_max = 60;
  set_slot_len(SLOT_LEN_RESET);
  $display("random stream: %0d completions, %0d halts, %0d invalid, %0d refused, %0d started",
           completions, halts, consumed_invalid, consumed_refused, starts);
  end_test();
endtask

task automatic test_enable_meets_status_halt();
  logic [31:0] ctrl;
  logic [31:0] status;
  logic [31:0] irq;
  int unsigned index;
  int unsigned starts_before;

  begin_test("enable_meets_status_halt");
  write_latency_max = 0;
  // a rerun after a late write must not reach its status write before the error is disarmed
  run_min = 60;
  run_max = 60;
  for (int offset = 0; offset < 6; offset++) begin
    index = head;
    starts_before = starts;
    write_error[entry_addr(index)+32] = AXI_RESP_SLVERR;
    put_desc(head, valid_job());
    head = (head + 1) % RING_ENTRIES;
    write_reg(REG_RING_HEAD, head);
    enable_ring();
    wait_start();
    disable_ring();

    // the CTRL write lands from a few cycles before the status write's response to after it
    while (!u_jobq.wr_start_r) @(posedge clk);
    wait_cycles(offset);
    write_reg(REG_CTRL, 32'(1 << CTRL_ENABLE_BIT));
    wait_cycles(8);

    read_reg(REG_CTRL, ctrl);
    read_reg(REG_STATUS, status);
    read_reg(REG_IRQ_STATUS, irq);
    check(irq[IRQ_HALT_BIT], $sformatf("offset %0d: no halt interrupt", offset));
    check(stat.ring_tail == index, $sformatf("offset %0d: tail moved", offset));
    check(status[STATUS_HALTED_BIT] != ctrl[CTRL_ENABLE_BIT],
          $sformatf("offset %0d: CTRL %h with STATUS %h", offset, ctrl, status));

    // a write after the halt has already restarted the ring
    write_error.delete();
    clear_irq(irq);
    if (!ctrl[CTRL_ENABLE_BIT]) enable_ring();
    wait_drained();
    check(starts == starts_before + 2, $sformatf("offset %0d: job not run again", offset));
    clear_irq(irq);
  end
  write_latency_max = 20;
  run_min = 5;
  run_max = 60;
  end_test();
endtask

task automatic run_tests();
  int unsigned batches;
  if (!$value$plusargs("batches=%d", batches)) batches = 60;
  do_reset();
  test_registers();
  test_ring_basic();
  test_invalid();
  test_admission();
  test_retry_allowance();
  test_abort_running();
  test_abort_sweep();
  test_abort_meets_error();
  test_irq_race();
  test_abort_idle();
  test_bus_errors();
  test_desc_read_error();
  test_status_write_error();
  test_enable_meets_status_halt();
  test_disable_running();
  test_counters();
  test_random_stream(batches);
  test_reset_mid_job();
endtask
