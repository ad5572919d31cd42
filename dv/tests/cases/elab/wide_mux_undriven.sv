// an open input port reaches one bit of a wide multiplexer
module wide_mux_undriven_leaf (
    input  logic i_bit,
    output logic o_bit
);
  assign o_bit = i_bit;
endmodule

module wide_mux_undriven (
    input logic i_clk,
    input logic i_sel,
    input logic [2047:0] i_a,
    input logic [2047:0] i_b,
    output logic [2047:0] o_y
);
  logic [2047:0] b;
  logic [2047:0] y_r;

  wide_mux_undriven_leaf u_leaf (
      .i_bit(),
      .o_bit(b[700])
  );

  assign b[699:0] = i_b[699:0];
  assign b[2047:701] = i_b[2047:701];

  always_ff @(posedge i_clk) y_r <= i_sel ? i_a : b;
  assign o_y = y_r;
endmodule
