module sq_array_delay #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 1,
    parameter bit RESET = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [WIDTH-1:0] i_data,
    output logic [DEPTH-1:0][WIDTH-1:0] o_taps
);

  logic [DEPTH-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (RESET && !i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r[0] <= i_data;
      for (int i = 1; i < DEPTH; i++) begin
        stage_r[i] <= stage_r[i-1];
      end
    end
  end

  assign o_taps = stage_r;

endmodule
