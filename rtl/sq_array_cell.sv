module sq_array_cell
  import sq_pkg::*;
(
    input logic i_clk,
    input logic signed [SAMPLE_W-1:0] i_row_re,
    input logic signed [SAMPLE_W-1:0] i_row_im,
    input logic signed [SAMPLE_W:0] i_row_sum,
    input logic signed [SAMPLE_W-1:0] i_col_re,
    input logic signed [SAMPLE_W:0] i_col_dif,
    input logic signed [SAMPLE_W:0] i_col_sum,
    input logic i_acc,
    input logic i_first,
    input logic i_last,
    input logic i_conj_row,
    input logic i_conj_out,
    output logic [CPLX_ACC_W-1:0] o_shadow
);

  localparam int unsigned PROD_W = 2 * SAMPLE_W + 1;

  logic signed [PROD_W-1:0] k1_r;
  logic signed [PROD_W-1:0] k2_r;
  logic signed [PROD_W-1:0] k3_r;
  logic signed [ ACC_W-1:0] acc_re_r;
  logic signed [ ACC_W-1:0] acc_im_r;
  logic signed [ ACC_W-1:0] shadow_re_r;
  logic signed [ ACC_W-1:0] shadow_im_r;
  logic signed [ ACC_W-1:0] prod_re;
  logic signed [ ACC_W-1:0] prod_im;
  logic signed [ ACC_W-1:0] sum_re;
  logic signed [ ACC_W-1:0] sum_im;

  // three real products, the pre-adds already carry the conjugates
  always_ff @(posedge i_clk) begin
    k1_r <= i_col_re * i_row_sum;
    k2_r <= i_row_re * i_col_dif;
    k3_r <= i_row_im * i_col_sum;
  end

  // combine and accumulate in one stage of two adders, the output conjugate as a subtract
  always_comb begin
    logic signed [ACC_W-1:0] base;
    base = i_first ? '0 : acc_re_r;
    prod_re = i_conj_row ? ACC_W'(k1_r) + ACC_W'(k3_r) : ACC_W'(k1_r) - ACC_W'(k3_r);
    sum_re = base + prod_re;
    base = i_first ? '0 : acc_im_r;
    prod_im = ACC_W'(k1_r) + ACC_W'(k2_r);
    sum_im = i_conj_out ? base - prod_im : base + prod_im;
  end

  always_ff @(posedge i_clk) begin
    if (i_acc) begin
      if (i_last) begin
        shadow_re_r <= sum_re;
        shadow_im_r <= sum_im;
      end else begin
        acc_re_r <= sum_re;
        acc_im_r <= sum_im;
      end
    end
  end

  assign o_shadow = {shadow_im_r, shadow_re_r};

endmodule
