module sq_fpu_tb;
  import sq_pkg::*;

  localparam int unsigned UNITS = 7;
  localparam longint unsigned TIMEOUT = 2_000_000;
  localparam longint unsigned SWEEP_TIMEOUT = 20_000_000;
  localparam int unsigned MID_RESET_AT = 5000;

  logic clk;
  logic rst_n;
  logic [UNITS-1:0] done;
  int unsigned checked[UNITS];
  int unsigned errors[UNITS];
  string unit_names[UNITS] = '{
      "add",
      "mul",
      "cmsub",
      "recip",
      "rsqrt",
      "fpu client 0",
      "fpu client 1"
  };

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // adder
  logic add_in_valid;
  logic [2*FP_W:0] add_in;
  logic add_out_valid;
  logic [FP_W-1:0] add_out;

  sq_fp_stream_check #(
      .NAME("add"),
      .VECTORS({`VECTOR_DIR, "/add.txt"}),
      .IN_W(2 * FP_W + 1),
      .OUT_W(FP_W),
      .LATENCY(FP_ADD_LAT),
      .SEED(11)
  ) u_add_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_valid(add_in_valid),
      .o_operands(add_in),
      .i_valid(add_out_valid),
      .i_result(add_out),
      .o_done(done[0]),
      .o_checked(checked[0]),
      .o_errors(errors[0])
  );

  sq_fp_add u_add (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(add_in_valid),
      .i_a(add_in[2*FP_W-1:FP_W]),
      .i_b(add_in[FP_W-1:0]),
      .i_sub(add_in[2*FP_W]),
      .o_valid(add_out_valid),
      .o_y(add_out)
  );

  // multiplier
  logic mul_in_valid;
  logic [2*FP_W-1:0] mul_in;
  logic mul_out_valid;
  logic [FP_W-1:0] mul_out;

  sq_fp_stream_check #(
      .NAME("mul"),
      .VECTORS({`VECTOR_DIR, "/mul.txt"}),
      .IN_W(2 * FP_W),
      .OUT_W(FP_W),
      .LATENCY(FP_MUL_LAT),
      .SEED(12)
  ) u_mul_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_valid(mul_in_valid),
      .o_operands(mul_in),
      .i_valid(mul_out_valid),
      .i_result(mul_out),
      .o_done(done[1]),
      .o_checked(checked[1]),
      .o_errors(errors[1])
  );

  sq_fp_mul u_mul (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(mul_in_valid),
      .i_a(mul_in[2*FP_W-1:FP_W]),
      .i_b(mul_in[FP_W-1:0]),
      .o_valid(mul_out_valid),
      .o_y(mul_out)
  );

  // complex multiply-subtract
  logic cmsub_in_valid;
  logic [3*CPLX_FP_W-1:0] cmsub_in;
  logic cmsub_out_valid;
  logic [CPLX_FP_W-1:0] cmsub_out;

  sq_fp_stream_check #(
      .NAME("cmsub"),
      .VECTORS({`VECTOR_DIR, "/cmsub.txt"}),
      .IN_W(3 * CPLX_FP_W),
      .OUT_W(CPLX_FP_W),
      .LATENCY(FP_CMSUB_LAT),
      .SEED(13)
  ) u_cmsub_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_valid(cmsub_in_valid),
      .o_operands(cmsub_in),
      .i_valid(cmsub_out_valid),
      .i_result(cmsub_out),
      .o_done(done[2]),
      .o_checked(checked[2]),
      .o_errors(errors[2])
  );

  sq_fp_cmsub u_cmsub (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(cmsub_in_valid),
      .i_c(cmsub_in[3*CPLX_FP_W-1:2*CPLX_FP_W]),
      .i_a(cmsub_in[2*CPLX_FP_W-1:CPLX_FP_W]),
      .i_b(cmsub_in[CPLX_FP_W-1:0]),
      .o_valid(cmsub_out_valid),
      .o_y(cmsub_out)
  );

  // reciprocal
  logic recip_in_valid;
  logic [FP_W-1:0] recip_in;
  logic recip_out_valid;
  logic [FP_W-1:0] recip_out;

  sq_fp_stream_check #(
      .NAME("recip"),
      .VECTORS({`VECTOR_DIR, "/recip.txt"}),
      .DUMP({`VECTOR_DIR, "/recip_rtl.txt"}),
      .IN_W(FP_W),
      .OUT_W(FP_W),
      .LATENCY(FP_RECIP_LAT),
      .SEED(14)
  ) u_recip_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_valid(recip_in_valid),
      .o_operands(recip_in),
      .i_valid(recip_out_valid),
      .i_result(recip_out),
      .o_done(done[3]),
      .o_checked(checked[3]),
      .o_errors(errors[3])
  );

  sq_fp_recip u_recip (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(recip_in_valid),
      .i_x(recip_in),
      .o_valid(recip_out_valid),
      .o_y(recip_out)
  );

  // reciprocal square root
  logic rsqrt_in_valid;
  logic [FP_W-1:0] rsqrt_in;
  logic rsqrt_out_valid;
  logic [FP_W-1:0] rsqrt_out;

  sq_fp_stream_check #(
      .NAME("rsqrt"),
      .VECTORS({`VECTOR_DIR, "/rsqrt.txt"}),
      .DUMP({`VECTOR_DIR, "/rsqrt_rtl.txt"}),
      .IN_W(FP_W),
      .OUT_W(FP_W),
      .LATENCY(FP_RSQRT_LAT),
      .SEED(15)
  ) u_rsqrt_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_valid(rsqrt_in_valid),
      .o_operands(rsqrt_in),
      .i_valid(rsqrt_out_valid),
      .i_result(rsqrt_out),
      .o_done(done[4]),
      .o_checked(checked[4]),
      .o_errors(errors[4])
  );

  sq_fp_rsqrt u_rsqrt (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(rsqrt_in_valid),
      .i_x(rsqrt_in),
      .o_valid(rsqrt_out_valid),
      .o_y(rsqrt_out)
  );

  // shared operator unit
  logic [FPU_CLIENTS-1:0] fpu_req_valid;
  fpu_req_t [FPU_CLIENTS-1:0] fpu_req;
  logic [FPU_CLIENTS-1:0] fpu_req_ready;
  fpu_rsp_t [FPU_CLIENTS-1:0] fpu_rsp;

  sq_fpu_client_check #(
      .NAME("fpu client 0"),
      .VECTORS({`VECTOR_DIR, "/fpu_client0.txt"}),
      .SEED(21),
      .IDLE_PERCENT(20)
  ) u_client0_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_req_valid(fpu_req_valid[0]),
      .o_req(fpu_req[0]),
      .i_req_ready(fpu_req_ready[0]),
      .i_rsp(fpu_rsp[0]),
      .o_done(done[5]),
      .o_checked(checked[5]),
      .o_errors(errors[5])
  );

  sq_fpu_client_check #(
      .NAME("fpu client 1"),
      .VECTORS({`VECTOR_DIR, "/fpu_client1.txt"}),
      .SEED(22),
      .IDLE_PERCENT(45)
  ) u_client1_check (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_req_valid(fpu_req_valid[1]),
      .o_req(fpu_req[1]),
      .i_req_ready(fpu_req_ready[1]),
      .i_rsp(fpu_rsp[1]),
      .o_done(done[6]),
      .o_checked(checked[6]),
      .o_errors(errors[6])
  );

  sq_fpu u_fpu (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_req_valid(fpu_req_valid),
      .i_req(fpu_req),
      .o_req_ready(fpu_req_ready),
      .o_rsp(fpu_rsp)
  );

  // exhaustive error sweeps over one binade of the reciprocal and two of the square root
  logic sweep;
  logic [1:0] sweep_done;
  logic recip_sweep_in_valid;
  logic [FP_W-1:0] recip_sweep_in;
  logic recip_sweep_out_valid;
  logic [FP_W-1:0] recip_sweep_out;
  real recip_worst_ulp;
  logic [FP_W-1:0] recip_worst_x;
  int unsigned recip_worst_steps;
  logic rsqrt_sweep_in_valid;
  logic [FP_W-1:0] rsqrt_sweep_in;
  logic rsqrt_sweep_out_valid;
  logic [FP_W-1:0] rsqrt_sweep_out;
  real rsqrt_worst_ulp;
  logic [FP_W-1:0] rsqrt_worst_x;
  int unsigned rsqrt_worst_steps;

  sq_fp_sweep_check #(
      .SQUARE_ROOT(1'b0),
      .FIRST(FP_ONE),
      .COUNT(1 << FP_FRAC_W)
  ) u_recip_sweep (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(sweep),
      .o_valid(recip_sweep_in_valid),
      .o_x(recip_sweep_in),
      .i_valid(recip_sweep_out_valid),
      .i_y(recip_sweep_out),
      .o_done(sweep_done[0]),
      .o_worst_ulp(recip_worst_ulp),
      .o_worst_x(recip_worst_x),
      .o_worst_steps(recip_worst_steps)
  );

  sq_fp_recip u_recip_swept (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(recip_sweep_in_valid),
      .i_x(recip_sweep_in),
      .o_valid(recip_sweep_out_valid),
      .o_y(recip_sweep_out)
  );

  sq_fp_sweep_check #(
      .SQUARE_ROOT(1'b1),
      .FIRST(FP_ONE),
      .COUNT(2 << FP_FRAC_W)
  ) u_rsqrt_sweep (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_start(sweep),
      .o_valid(rsqrt_sweep_in_valid),
      .o_x(rsqrt_sweep_in),
      .i_valid(rsqrt_sweep_out_valid),
      .i_y(rsqrt_sweep_out),
      .o_done(sweep_done[1]),
      .o_worst_ulp(rsqrt_worst_ulp),
      .o_worst_x(rsqrt_worst_x),
      .o_worst_steps(rsqrt_worst_steps)
  );

  sq_fp_rsqrt u_rsqrt_swept (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_valid(rsqrt_sweep_in_valid),
      .i_x(rsqrt_sweep_in),
      .o_valid(rsqrt_sweep_out_valid),
      .o_y(rsqrt_sweep_out)
  );

  // Slot conflicts and lost arbitration are counted from the unit's own busy vector, so the
  // run can show that both hold-off causes occurred.
  int unsigned slot_waits[FPU_CLIENTS];
  int unsigned arbitration_waits[FPU_CLIENTS];

  function automatic int unsigned fpu_latency(fop_e op);
    case (op)
      FOP_MUL:   return FPU_MUL_LAT;
      FOP_RECIP: return FPU_RECIP_LAT;
      FOP_RSQRT: return FPU_RSQRT_LAT;
      FOP_MAG2:  return FPU_MAG2_LAT;
      default:   return FPU_ADD_LAT;
    endcase
  endfunction

  initial begin
    for (int c = 0; c < FPU_CLIENTS; c++) begin
      slot_waits[c] = 0;
      arbitration_waits[c] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < FPU_CLIENTS; c++) begin
        if (fpu_req_valid[c] && !fpu_req_ready[c]) begin
          if (u_fpu.busy_r[c][fpu_latency(fpu_req[c].op)]) begin
            slot_waits[c] <= slot_waits[c] + 1;
          end else begin
            arbitration_waits[c] <= arbitration_waits[c] + 1;
          end
        end
      end
    end
  end

  // run
  initial begin
    longint unsigned cycles;
    longint unsigned limit;
    int unsigned passed;
    int unsigned failed;
    sweep = $test$plusargs("sweep");
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // reset again in mid-traffic
    repeat (MID_RESET_AT) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    cycles = 0;
    limit  = sweep ? SWEEP_TIMEOUT : TIMEOUT;
    while ((done != '1 || (sweep && sweep_done != '1)) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    passed = 0;
    failed = 0;
    for (int i = 0; i < UNITS; i++) begin
      if (done[i] && errors[i] == 0) begin
        $display("PASS %s: %0d results checked", unit_names[i], checked[i]);
        passed++;
      end else begin
        $display("FAIL %s: %0d results checked, %0d wrong, stream %0s", unit_names[i], checked[i],
                 errors[i], done[i] ? "finished" : "not finished");
        failed++;
      end
    end
    for (int c = 0; c < FPU_CLIENTS; c++) begin
      if (slot_waits[c] > 0 && arbitration_waits[c] > 0) begin
        $display("PASS fpu client %0d hold-off: %0d cycles on a taken slot, %0d on arbitration", c,
                 slot_waits[c], arbitration_waits[c]);
        passed++;
      end else begin
        $display("FAIL fpu client %0d hold-off: %0d cycles on a taken slot, %0d on arbitration", c,
                 slot_waits[c], arbitration_waits[c]);
        failed++;
      end
    end
    if (sweep) begin
      if (sweep_done == '1) begin
        $display("SWEEP recip: %0d inputs from %h, max %.4f ulp at x = %h, %0d from rounded",
                 1 << FP_FRAC_W, FP_ONE, recip_worst_ulp, recip_worst_x, recip_worst_steps);
        $display("SWEEP rsqrt: %0d inputs from %h, max %.4f ulp at x = %h, %0d from rounded",
                 2 << FP_FRAC_W, FP_ONE, rsqrt_worst_ulp, rsqrt_worst_x, rsqrt_worst_steps);
      end else begin
        $display("FAIL sweep: not finished");
        failed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
