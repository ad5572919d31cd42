module sq_array_coef_bank
  import sq_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,

    input logic i_write,
    input logic [$clog2(sq_array_pkg::MAX_ROWS)-1:0] i_row,
    input logic [$clog2(sq_array_pkg::MAX_ROWS)-1:0] i_col,
    input logic [CPLX16_W-1:0] i_value,

    // rows i_rd_row on of column i_rd_col, wrapping at the last row
    input logic [$clog2(sq_array_pkg::MAX_ROWS)-1:0] i_rd_row,
    input logic [$clog2(sq_array_pkg::MAX_ROWS)-1:0] i_rd_col,
    output logic [D/2-1:0][CPLX16_W-1:0] o_col
);

  localparam int unsigned ROWS = sq_array_pkg::MAX_ROWS;
  localparam int unsigned IDX_W = $clog2(ROWS);

  logic [CPLX16_W-1:0] value_r[ROWS][ROWS];

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      value_r[i_row][i_col] <= i_value;
    end
  end

  always_comb begin
    for (int k = 0; k < D / 2; k++) begin
      o_col[k] = value_r[i_rd_row+IDX_W'(k)][i_rd_col];
    end
  end

endmodule
