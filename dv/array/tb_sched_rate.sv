module tb_sched_rate;

  import sq_pkg::*;

  parameter int unsigned D = 16;

  localparam int unsigned BURST = 4;
  localparam int unsigned ANTENNAS = (D >= 16) ? 16 : 8;
  localparam int unsigned LAYERS = (D >= 16) ? 4 : 2;
  localparam int unsigned GROUPS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  job_t job;
  logic job_start;
  logic flush_done;
  logic fetch_valid;
  fetch_req_t fetch;
  logic fetch_done_valid;
  fetch_kind_e fetch_done_kind;
  logic cmd_valid;
  array_cmd_t cmd;
  logic cmd_ready;
  logic retry_ready;
  phase_e array_phase;
  logic sched_idle;

  sq_sched #(
      .D(D)
  ) u_sched (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job(job),
      .i_job_start(job_start),
      .i_job_active(1'b1),
      .i_term(1'b0),
      .o_flush_done(flush_done),
      .o_fetch_valid(fetch_valid),
      .o_fetch(fetch),
      .i_fetch_ready(1'b1),
      .i_fetch_done_valid(fetch_done_valid),
      .i_fetch_done_kind(fetch_done_kind),
      .o_cmd_valid(cmd_valid),
      .o_cmd(cmd),
      .i_cmd_ready(cmd_ready),
      .i_pass_done('0),
      .i_retry_valid(1'b0),
      .i_retry('0),
      .o_retry_ready(retry_ready),
      .i_mat_free_valid(1'b0),
      .i_mat_free_slot('0),
      .i_coef_done_valid(1'b0),
      .i_coef_done_group('0),
      .i_out_free(1'b0),
      .i_dma_idle(1'b1),
      .i_array_idle(1'b1),
      .i_cvt_idle(1'b1),
      .i_gj_idle(1'b1),
      .i_post_idle(1'b1),
      .o_array_phase(array_phase),
      .o_idle(sched_idle)
  );

  // channel blocks land one per cycle in request order, samples never land
  int chan_requested;
  int chan_landed;

  always @(posedge clk) begin
    if (rst_n && fetch_valid && fetch.kind == FETCH_CHAN) begin
      chan_requested++;
    end
  end

  always @(negedge clk) begin
    fetch_done_valid = 1'b0;
    fetch_done_kind  = FETCH_CHAN;
    if (rst_n && chan_landed < chan_requested) begin
      fetch_done_valid = 1'b1;
      chan_landed++;
    end
  end

  // accepted commands and their cycles
  longint now;
  longint accepted_at[$];
  array_cmd_t accepted[$];

  always @(posedge clk) begin
    now++;
    if (rst_n && cmd_valid && cmd_ready) begin
      accepted_at.push_back(now);
      accepted.push_back(cmd);
    end
  end

  int passed;
  int failed;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  initial begin
    longint ready_at;
    now = 0;
    passed = 0;
    failed = 0;
    chan_requested = 0;
    chan_landed = 0;
    cmd_ready = 1'b0;
    job_start = 1'b0;
    job = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    @(negedge clk);
    job.epoch = 1;
    job.dir = DIR_UL;
    job.mode = MODE_MMSE;
    job.antennas = ANT_W'(ANTENNAS);
    job.planes = 1;
    job.layers = LAYER_W'(LAYERS);
    job.prb_first = 0;
    job.prb_last = PRB_W'(GROUPS - 1);
    job.group_prb = 1;
    job.groups = GROUP_W'(GROUPS);
    job.symbols = 1;
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;

    // the array holds a long pass while the channel blocks land
    while (chan_landed < BURST) @(negedge clk);
    repeat (8) @(negedge clk);
    check(accepted.size() == 0, "nothing accepted while the array is not ready");
    cmd_ready = 1'b1;
    ready_at  = now + 1;
    repeat (4 * BURST) @(negedge clk);

    // the scheduler refills its command register in the cycle its command is accepted, so a
    // ready array takes one gram pass per cycle from its first ready cycle on
    check(accepted.size() >= BURST, $sformatf("%0d commands accepted", accepted.size()));
    for (int i = 0; i < int'(BURST) && i < accepted.size(); i++) begin
      check(accepted[i].phase == PH_GRAM && int'(accepted[i].group) == i, $sformatf(
            "command %0d is the Gram pass of group %0d", i, i));
      check(accepted_at[i] == ready_at + i, $sformatf(
            "command %0d accepted %0d cycles after the first ready cycle",
            i,
            accepted_at[i] - ready_at
            ));
    end
    if (accepted.size() >= BURST) begin
      $display("rate: %0d Gram passes accepted in %0d cycles from the first ready cycle", BURST,
               accepted_at[BURST-1] - ready_at + 1);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "command rate test failed");
    $finish;
  end

endmodule
