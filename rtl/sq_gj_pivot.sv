module sq_gj_pivot
  import sq_pkg::*;
  import sq_gj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,

    input logic [GJ_SLOTS-1:0] i_req,
    input logic [GJ_SLOTS-1:0][FP_W-1:0] i_mag,
    input logic [GJ_SLOTS-1:0][FP_W-1:0] i_thresh,
    input logic [GJ_SLOTS-1:0][CPLX_FP_W-1:0] i_value,
    output logic [GJ_SLOTS-1:0] o_grant,

    output logic o_fail_valid,
    output logic [MAT_SLOT_W-1:0] o_fail_slot,

    output logic o_inv_valid,
    output logic [MAT_SLOT_W-1:0] o_inv_slot,
    output logic [CPLX_FP_W-1:0] o_inv
);

  logic [MAT_SLOT_W-1:0] grant_index;
  logic test_valid_r;
  logic [MAT_SLOT_W-1:0] test_slot_r;
  logic [FP_W-1:0] test_mag_r;
  logic [FP_W-1:0] test_thresh_r;
  logic test_fail;
  logic recip_go;
  logic recip_valid;
  logic [FP_W-1:0] recip_y;
  logic recip_done;
  logic [MAT_SLOT_W-1:0] recip_slot;
  logic scale_valid_r;
  logic [MAT_SLOT_W-1:0] scale_slot_r;
  logic [FP_W-1:0] scale_r;
  logic [CPLX_FP_W-1:0] pivot_value_r;
  logic re_done;
  logic im_done;
  logic inv_valid;

  // one pivot per cycle over the waiting slots
  sq_gj_rr #(
      .N(GJ_SLOTS)
  ) u_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(i_req),
      .i_advance(1'b1),
      .o_grant(o_grant),
      .o_index(grant_index)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      test_valid_r <= 1'b0;
    end else begin
      test_valid_r <= i_req != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    test_slot_r <= grant_index;
    test_mag_r <= i_mag[grant_index];
    test_thresh_r <= i_thresh[grant_index];
  end

  // threshold test
  assign test_fail = fp_le(test_mag_r, test_thresh_r);
  assign o_fail_valid = test_valid_r && test_fail;
  assign o_fail_slot = test_slot_r;
  assign recip_go = test_valid_r && !test_fail;

  // reciprocal of the magnitude squared
  sq_fp_recip u_recip (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(recip_go),
      .i_x(test_mag_r),
      .o_valid(recip_done),
      .o_y(recip_y)
  );

  sq_gj_pipe #(
      .WIDTH(MAT_SLOT_W),
      .DEPTH(FP_RECIP_LAT)
  ) u_recip_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_valid(recip_go),
      .i_data (test_slot_r),
      .o_valid(recip_valid),
      .o_data (recip_slot)
  );

  // conj(p) / |p|^2, the pivot value stays in its slot until normalization ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      scale_valid_r <= 1'b0;
    end else begin
      scale_valid_r <= recip_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    scale_slot_r <= recip_slot;
    scale_r <= recip_y;
    pivot_value_r <= i_value[recip_slot];
  end

  sq_fp_mul u_re (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(scale_valid_r),
      .i_a(pivot_value_r[FP_W-1:0]),
      .i_b(scale_r),
      .o_valid(re_done),
      .o_y(o_inv[FP_W-1:0])
  );

  sq_fp_mul u_im (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(scale_valid_r),
      .i_a({~pivot_value_r[CPLX_FP_W-1], pivot_value_r[CPLX_FP_W-2:FP_W]}),
      .i_b(scale_r),
      .o_valid(im_done),
      .o_y(o_inv[CPLX_FP_W-1:FP_W])
  );

  sq_gj_pipe #(
      .WIDTH(MAT_SLOT_W),
      .DEPTH(FP_MUL_LAT)
  ) u_scale_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_valid(scale_valid_r),
      .i_data (scale_slot_r),
      .o_valid(inv_valid),
      .o_data (o_inv_slot)
  );

  assign o_inv_valid = inv_valid;


`ifndef SYNTHESIS
  recip_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid |-> recip_done)
  else $error("sq_gj_pivot reciprocal latency differs from FP_RECIP_LAT");
  scale_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inv_valid |-> re_done && im_done)
  else $error("sq_gj_pivot multiplier latency differs from FP_MUL_LAT");
`endif

endmodule
