// a second driver on one bit of a wide multiplexer's output
module wide_mux_multi_leaf (
    input  logic i_bit,
    output logic o_bit
);
  assign o_bit = i_bit;
endmodule

module wide_mux_multi (
    input logic i_sel,
    input logic i_bit,
    input logic [2047:0] i_a,
    input logic [2047:0] i_b,
    output logic [2047:0] o_y
);
  wire [2047:0] y;

  assign y = i_sel ? i_a : i_b;

  wide_mux_multi_leaf u_leaf (
      .i_bit(i_bit),
      .o_bit(y[1500])
  );

  assign o_y = y;
endmodule
