module sq_fp_stream_check #(
    parameter string NAME = "",
    parameter string VECTORS = "",
    parameter string DUMP = "",
    parameter int unsigned IN_W = 64,
    parameter int unsigned OUT_W = 32,
    parameter int unsigned LATENCY = 3,
    parameter int unsigned SEED = 1,
    parameter int unsigned IDLE_PERCENT = 25
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_valid,
    output logic [IN_W-1:0] o_operands,
    input logic i_valid,
    input logic [OUT_W-1:0] i_result,
    output logic o_done,
    output int unsigned o_checked,
    output int unsigned o_errors
);

  logic [IN_W-1:0] operands_q[$];
  logic [OUT_W-1:0] expected_q[$];
  logic [IN_W-1:0] flight_operands_q[$];
  logic [OUT_W-1:0] flight_expected_q[$];
  longint unsigned flight_cycle_q[$];
  longint unsigned cycle;
  // the counts start at zero and are kept across the mid-traffic reset
  /* verilator lint_off PROCASSINIT */
  int unsigned checked = 0;
  int unsigned errors = 0;
  /* verilator lint_on PROCASSINIT */
  int unsigned next;
  int dump_fd;

  // vectors
  initial begin
    int fd;
    logic [IN_W-1:0] operands;
    logic [OUT_W-1:0] expected;
    fd = $fopen(VECTORS, "r");
    if (fd == 0) begin
      $fatal(1, "%s: cannot open %s", NAME, VECTORS);
    end
    while ($fscanf(
        fd, "%h %h\n", operands, expected
    ) == 2) begin
      operands_q.push_back(operands);
      expected_q.push_back(expected);
    end
    $fclose(fd);
    if (operands_q.size() == 0) begin
      $fatal(1, "%s: no vectors in %s", NAME, VECTORS);
    end
    dump_fd = 0;
    if (DUMP != "") begin
      dump_fd = $fopen(DUMP, "w");
      if (dump_fd == 0) begin
        $fatal(1, "%s: cannot write %s", NAME, DUMP);
      end
    end
    void'($urandom(SEED));
  end

  // A reset restarts the stream and drops whatever is in flight. The first operands are already
  // presented during reset, so they enter in the first cycle after it.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b1;
      o_operands <= operands_q[0];
      cycle <= 0;
      next <= 1;
      flight_operands_q.delete();
      flight_expected_q.delete();
      flight_cycle_q.delete();
    end else begin
      cycle <= cycle + 1;

      if (o_valid) begin
        flight_operands_q.push_back(o_operands);
        flight_expected_q.push_back(expected_q[next-1]);
        flight_cycle_q.push_back(cycle);
      end

      if (i_valid) begin
        if (flight_expected_q.size() == 0) begin
          $error("%s: result %h without operands", NAME, i_result);
          errors <= errors + 1;
        end else begin
          logic [IN_W-1:0] operands;
          logic [OUT_W-1:0] expected;
          longint unsigned issued;
          operands = flight_operands_q.pop_front();
          expected = flight_expected_q.pop_front();
          issued   = flight_cycle_q.pop_front();
          checked <= checked + 1;
          if (i_result !== expected || cycle - issued != longint'(LATENCY)) begin
            if (errors < 10) begin
              $display("%s: operands %h gave %h after %0d cycles, expected %h after %0d", NAME,
                       operands, i_result, cycle - issued, expected, LATENCY);
            end
            errors <= errors + 1;
          end
          if (dump_fd != 0) begin
            $fdisplay(dump_fd, "%h %h", operands, i_result);
          end
        end
      end

      if (next < operands_q.size() && $urandom_range(99) >= IDLE_PERCENT) begin
        o_valid <= 1'b1;
        o_operands <= operands_q[next];
        next <= next + 1;
      end else begin
        o_valid <= 1'b0;
        o_operands <= '0;
      end
    end
  end

  assign o_done = i_rst_n && next == operands_q.size() && !o_valid && flight_expected_q.size() == 0;

  final begin
    if (dump_fd != 0) begin
      $fclose(dump_fd);
    end
  end

  assign o_checked = checked;
  assign o_errors  = errors;

endmodule
