module sq_formal_term #(
    parameter int unsigned W = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_end,
    output logic o_started,
    output logic o_term,
    output logic [W-1:0] o_clock
);

  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign o_started = started_r;

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

  // termination clock, from the cycle after the termination is raised
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_term <= 1'b0;
    end else begin
      o_term <= i_term && !i_end;
    end
    if (!(i_term && o_term)) begin
      o_clock <= '0;
    end else if (o_clock != '1) begin
      o_clock <= o_clock + 1'b1;
    end
  end

  term_held :
  assume property (@(posedge i_clk) !(i_rst_n && o_term) || i_term);

endmodule
