// one bit of a wide multiplexer feeds its own select
module wide_mux_loop (
    input  logic [2047:0] i_a,
    input  logic [2047:0] i_b,
    output logic [2047:0] o_y
);
  assign o_y = o_y[100] ? i_a : i_b;
endmodule
