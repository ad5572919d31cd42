  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // job and array command port
  job_t job;
  logic term;
  logic cmd_valid;
  array_cmd_t cmd;
  array_dl_cmd_t cmd_dl;
  logic cmd_ready;
  pass_done_t pass_done;
  logic array_idle;
