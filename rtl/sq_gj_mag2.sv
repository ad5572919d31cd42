module sq_gj_mag2
  import sq_pkg::*;
#(
    parameter int unsigned SIDE_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_valid,
    input logic [CPLX_FP_W-1:0] i_value,
    input logic [SIDE_W-1:0] i_side,
    output logic o_valid,
    output logic [FP_W-1:0] o_mag,
    output logic [CPLX_FP_W-1:0] o_value,
    output logic [SIDE_W-1:0] o_side
);

  localparam int unsigned LAT = FP_MUL_LAT + FP_ADD_LAT;

  logic in_valid_r;
  logic [CPLX_FP_W-1:0] in_value_r;
  logic [SIDE_W-1:0] in_side_r;
  logic re_sq_valid;
  logic im_sq_valid;
  logic [FP_W-1:0] re_sq;
  logic [FP_W-1:0] im_sq;
  logic sum_valid;

  // input register, the sources reach it through wide muxes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_value_r <= i_value;
    in_side_r  <= i_side;
  end

  // squares
  sq_fp_mul u_re_sq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_a(in_value_r[FP_W-1:0]),
      .i_b(in_value_r[FP_W-1:0]),
      .o_valid(re_sq_valid),
      .o_y(re_sq)
  );

  sq_fp_mul u_im_sq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid_r),
      .i_a(in_value_r[CPLX_FP_W-1:FP_W]),
      .i_b(in_value_r[CPLX_FP_W-1:FP_W]),
      .o_valid(im_sq_valid),
      .o_y(im_sq)
  );

  // sum
  sq_fp_add u_sum (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(re_sq_valid),
      .i_a(re_sq),
      .i_b(im_sq),
      .i_sub(1'b0),
      .o_valid(sum_valid),
      .o_y(o_mag)
  );

  // side data, flushed independently of the operators
  sq_gj_pipe #(
      .WIDTH(CPLX_FP_W + SIDE_W),
      .DEPTH(LAT)
  ) u_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(in_valid_r),
      .i_data ({in_value_r, in_side_r}),
      .o_valid(o_valid),
      .o_data ({o_value, o_side})
  );

`ifndef SYNTHESIS
  squares_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) im_sq_valid == re_sq_valid)
  else $error("sq_gj_mag2 squares out of step");
  operators_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> sum_valid && $past(
      re_sq_valid && im_sq_valid, FP_ADD_LAT
  ))
  else $error("sq_gj_mag2 operator latency differs from FP_MUL_LAT + FP_ADD_LAT");
`endif

endmodule
