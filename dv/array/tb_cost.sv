module tb_cost;

  import sq_pkg::*;

  parameter int unsigned D = 16;

  import "DPI-C" function void sq_model_set_array_dim(input int dim);
  import "DPI-C" function void sq_model_set_retry_max(input int unsigned value);
  import "DPI-C" function void sq_model_cost(
    input int dir,
    input int antennas,
    input int layers,
    input int first,
    input int last,
    input int group_size,
    input int symbols,
    output longint unsigned array_cycles,
    output longint unsigned inv_cycles
  );

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic start;
  job_t job;
  logic valid;
  logic refuse;
  logic [23:0] array_cycles;
  logic [23:0] inv_cycles;
  int passed;
  int failed;

  sq_jobq_cost #(
      .D(D)
  ) u_cost (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_job(job),
      .i_slot_len(32'hffff_ffff),
      .i_flush(1'b0),
      .i_commit(valid && !refuse),
      .o_valid(valid),
      .o_refuse(refuse),
      .o_array_cycles(array_cycles),
      .o_inv_cycles(inv_cycles)
  );

  // one descriptor through the cost pipeline against the reference model
  task automatic cost_one(int dir, int n, int l, int first, int last, int g, int s);
    static int unsigned retry_choice[4] = '{0, 1, 8, 511};
    longint unsigned model_array;
    longint unsigned model_inv;
    int unsigned retry_max;
    int prbs;
    prbs = last - first + 1;
    retry_max = retry_choice[$urandom%4];
    @(negedge clk);
    job = '0;
    job.dir = dir[0];
    job.antennas = ANT_W'(n);
    job.planes = (PLANE_W + 1)'((n >= 16) ? n / 16 : 1);
    job.layers = LAYER_W'(l);
    job.prb_first = PRB_W'(first);
    job.prb_last = PRB_W'(last);
    job.group_prb = GSIZE_W'(g);
    job.groups = GROUP_W'((prbs + g - 1) / g);
    job.symbols = SYM_W'(s);
    job.retry_max = RETRY_MAX_W'(retry_max);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    while (!valid) @(negedge clk);
    sq_model_set_retry_max(retry_max);
    sq_model_cost(dir, n, l, first, last, g, s, model_array, model_inv);
    if (longint'(array_cycles) == model_array && longint'(inv_cycles) == model_inv) begin
      passed++;
    end else begin
      failed++;
      if (failed < 10) begin
        $display("FAIL dir %0d %0dx%0d prb %0d-%0d g%0d s%0d retry_max %0d: rtl %0d/%0d, model %0d/%0d",
                 dir, n, l, first, last, g, s, retry_max, array_cycles, inv_cycles, model_array,
                 model_inv);
      end
    end
    @(negedge clk);
  endtask

  initial begin
    static int ant_choice [4] = '{8, 16, 32, 64};
    static int size_choice[3] = '{1, 2, 4};
    passed = 0;
    failed = 0;
    start = 1'b0;
    job = '0;
    sq_model_set_array_dim(int'(D));
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // every shape with a partial last group, then random ranges
    for (int dir = 0; dir < 2; dir++) begin
      for (int a = 0; a < 4; a++) begin
        for (int l = 1; l <= ((dir == 0) ? 8 : 16); l++) begin
          for (int g = 0; g < 3; g++) begin
            if (l <= ant_choice[a]) begin
              cost_one(dir, ant_choice[a], l, 3, 272, size_choice[g], 1 + (l * 5 + a) % 14);
            end
          end
        end
      end
    end
    for (int i = 0; i < 300; i++) begin
      int n;
      int l;
      int first;
      n = ant_choice[$urandom%4];
      l = 1 + $urandom % 8;
      first = $urandom % 273;
      cost_one(0, n, l, first, first + $urandom % (273 - first), size_choice[$urandom%3],
               1 + $urandom % 14);
    end

    $display("cost D=%0d: %0d descriptors equal to the model", D, passed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "cost test failed");
    $finish;
  end

endmodule
