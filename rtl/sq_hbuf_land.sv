module sq_hbuf_land
  import sq_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input hbuf_wr_t i_entry,
    output logic o_ready,
    input logic i_pop,
    output logic [DEPTH-1:0] o_valid,
    output hbuf_wr_t [DEPTH-1:0] o_entry
);

  // entry 0 is the head, entries shift down on a pop
  logic [DEPTH-1:0] valid_r;
  hbuf_wr_t [DEPTH-1:0] entry_r;
  logic [$clog2(DEPTH+1)-1:0] count_r;
  logic [$clog2(DEPTH+1)-1:0] count_after_pop;

  assign o_ready = !valid_r[DEPTH-1];
  assign count_after_pop = count_r - $bits(count_r)'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      count_r <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        valid_r[i] <= (i_push && o_ready) ?
            ($bits(count_r)'(i) <= count_after_pop) : ($bits(count_r)'(i) < count_after_pop);
      end
      count_r <= count_after_pop + $bits(count_r)'(i_push && o_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (i_push && o_ready && $bits(count_r)'(i) == count_after_pop) begin
        entry_r[i] <= i_entry;
      end else if (i_pop && i < DEPTH - 1) begin
        entry_r[i] <= entry_r[(i+1)%DEPTH];
      end
    end
  end

  assign o_valid = valid_r;
  assign o_entry = entry_r;

  // assertions
`ifndef SYNTHESIS
  pop_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> valid_r[0])
  else $error("landing queue popped while empty");

  valid_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) <= DEPTH && valid_r == DEPTH'((1 << count_r) - 1))
  else $error("landing queue valid bits out of step");
`endif

endmodule
