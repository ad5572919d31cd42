module sq_jobq_cost_prove
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input job_t i_job,
    input logic [31:0] i_slot_len,
    input logic i_flush,
    input logic i_commit
);

  logic valid;
  logic refuse;
  logic [23:0] array_cycles;
  logic [23:0] inv_cycles;

  sq_jobq_cost u_cost (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_job(i_job),
      .i_slot_len(i_slot_len),
      .i_flush(i_flush),
      .i_commit(i_commit),
      .o_valid(valid),
      .o_refuse(refuse),
      .o_array_cycles(array_cycles),
      .o_inv_cycles(inv_cycles)
  );

  // the proof starts in reset, every other input is free
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

endmodule
