module sq_fp_sweep_check #(
    parameter bit SQUARE_ROOT = 1'b0,
    parameter logic [31:0] FIRST = 32'h3f80_0000,
    parameter int unsigned COUNT = 1 << 23
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    output logic o_valid,
    output logic [31:0] o_x,
    input logic i_valid,
    input logic [31:0] i_y,
    output logic o_done,
    output real o_worst_ulp,
    output logic [31:0] o_worst_x,
    output int unsigned o_worst_steps
);

  int unsigned issued;
  int unsigned received;
  logic [31:0] flight_q[$];

  function automatic real to_real(logic [31:0] bits);
    real magnitude;
    magnitude = real'({1'b1, bits[22:0]}) * 2.0 ** (real'(bits[30:23]) - 150.0);
    return bits[31] ? -magnitude : magnitude;
  endfunction

  // The exact result is taken in double precision, which is far finer than one binary32 ulp.
  // Every exact result of the sweeps is positive and normal.
  function automatic real exact_result(logic [31:0] x);
    return SQUARE_ROOT ? 1.0 / $sqrt(to_real(x)) : 1.0 / to_real(x);
  endfunction

  function automatic real error_ulp(real exact, logic [31:0] y);
    logic [10:0] exact_exp;
    real ulp;
    real result;
    exact_exp = 11'($realtobits(exact) >> 52);
    ulp = 2.0 ** (real'(exact_exp) - 1023.0 - 23.0);
    result = y[30:23] == 8'h00 ? 0.0 : to_real(y);
    return (result > exact ? result - exact : exact - result) / ulp;
  endfunction

  // round the double to binary32, nearest even
  function automatic logic [31:0] rounded(real exact);
    logic [62:0] bits;
    logic [28:0] rest;
    logic [31:0] pattern;
    bits = 63'($realtobits(exact));
    rest = bits[28:0];
    pattern = {1'b0, 8'(bits[62:52] - 11'd896), bits[51:29]};
    if (rest > 29'h1000_0000 || (rest == 29'h1000_0000 && pattern[0])) begin
      pattern = pattern + 1;
    end
    return pattern;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_x <= '0;
      issued <= 0;
      received <= 0;
      o_worst_ulp <= 0.0;
      o_worst_x <= '0;
      o_worst_steps <= 0;
      flight_q.delete();
    end else begin
      if (o_valid) begin
        flight_q.push_back(o_x);
      end

      if (i_valid) begin
        logic [31:0] x;
        logic [31:0] nearest;
        real exact;
        real error;
        int unsigned steps;
        x = flight_q.pop_front();
        exact = exact_result(x);
        error = error_ulp(exact, i_y);
        nearest = rounded(exact);
        steps = i_y > nearest ? i_y - nearest : nearest - i_y;
        received <= received + 1;
        if (error > o_worst_ulp) begin
          o_worst_ulp <= error;
          o_worst_x   <= x;
        end
        if (steps > o_worst_steps) begin
          o_worst_steps <= steps;
        end
      end

      o_valid <= i_start && issued < COUNT;
      if (i_start && issued < COUNT) begin
        o_x <= FIRST + issued;
        issued <= issued + 1;
      end
    end
  end

  assign o_done = received == COUNT;

endmodule
