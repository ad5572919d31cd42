  typedef struct {
    fetch_req_t req;
    longint done_at;
  } fetch_entry_t;

  longint now;

  // scheduler ports
  logic job_start;
  logic job_active;
  logic flush_done;
  logic fetch_valid;
  fetch_req_t fetch;
  logic fetch_ready;
  logic fetch_done_valid;
  fetch_kind_e fetch_done_kind;
  logic retry_valid;
  gj_retry_t retry;
  logic retry_ready;
  logic mat_free_valid;
  logic [MAT_SLOT_W-1:0] mat_free_slot;
  logic coef_done_valid;
  logic [GROUP_W-1:0] coef_done_group;
  logic out_free;
  logic dma_idle;
  logic cvt_idle;
  logic gj_idle;
  logic post_idle;
  phase_e array_phase;
  logic sched_idle;

  sq_sched #(
      .D(D)
  ) u_sched (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job(job),
      .i_job_start(job_start),
      .i_job_active(job_active),
      .i_term(term),
      .o_flush_done(flush_done),
      .o_fetch_valid(fetch_valid),
      .o_fetch(fetch),
      .i_fetch_ready(fetch_ready),
      .i_fetch_done_valid(fetch_done_valid),
      .i_fetch_done_kind(fetch_done_kind),
      .o_cmd_valid(cmd_valid),
      .o_cmd(cmd),
      .o_cmd_dl(cmd_dl),
      .i_cmd_ready(cmd_ready),
      .i_pass_done(pass_done),
      .i_retry_valid(retry_valid),
      .i_retry(retry),
      .o_retry_ready(retry_ready),
      .i_mat_free_valid(mat_free_valid),
      .i_mat_free_slot(mat_free_slot),
      .i_coef_done_valid(coef_done_valid),
      .i_coef_done_group(coef_done_group),
      .i_out_free(out_free),
      .i_dma_idle(dma_idle),
      .i_array_idle(array_idle),
      .i_cvt_idle(cvt_idle),
      .i_gj_idle(gj_idle),
      .i_post_idle(post_idle),
      .o_array_phase(array_phase),
      .o_idle(sched_idle)
  );

  // job shape
  int ants;
  int layers;
  int planes;
  int gsize;
  int symbols;
  int groups;
  int prbs;
  int retry_group;
  int passed;
  int failed;

  function automatic int group_prbs(int g);
    return (g == groups - 1) ? prbs - (groups - 1) * gsize : gsize;
  endfunction

  function automatic int group_elems(int g);
    return 12 * group_prbs(g) * symbols;
  endfunction

  function automatic void set_shape(int n, int l, int g, int s, int first, int last, int retry_at);
    ants = n;
    layers = l;
    planes = (n > 16) ? n / 16 : 1;
    gsize = g;
    symbols = s;
    prbs = last - first + 1;
    groups = (prbs + g - 1) / g;
    retry_group = retry_at;
  endfunction

  // the shape's fields on top of those already in job, the next epoch and a start pulse
  task automatic launch_job(dir_e dir, mode_e mode, int first, int last);
    job.epoch = job.epoch + 1;
    job.dir = dir;
    job.mode = mode;
    job.antennas = ANT_W'(ants);
    job.planes = (PLANE_W + 1)'(planes);
    job.layers = LAYER_W'(layers);
    job.prb_first = PRB_W'(first);
    job.prb_last = PRB_W'(last);
    job.group_prb = GSIZE_W'(gsize);
    job.groups = GROUP_W'(groups);
    job.symbols = SYM_W'(symbols);
    job_start = 1'b1;
    job_active = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  task automatic start_bench();
    void'($urandom(SEED));
    now = 0;
    passed = 0;
    failed = 0;
    job = '0;
    job_start = 1'b0;
    job_active = 1'b0;
    term = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
  endtask
