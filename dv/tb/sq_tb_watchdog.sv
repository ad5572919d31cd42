module sq_tb_watchdog (
    input logic i_clk,
    input longint unsigned i_cycle,
    input longint unsigned i_limit
);

  // a hang is a failure, so the verdict is printed before stopping
  always @(posedge i_clk) begin
    if (i_cycle > i_limit) begin
      void'(sq_tb_pkg::finish_test("watchdog: no completion within the cycle limit"));
      $fatal(1, "watchdog expired at cycle %0d", i_cycle);
    end
  end

endmodule
