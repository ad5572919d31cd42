module sq_array_stage
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // landing and operand words carry fields for other taps of the same line
    input arr_det_rd_t i_det_land,
    input logic [1:0][SMP_DATA_W-1:0] i_smp_data,
    input logic [1:0][SMP_DATA_W-1:0] i_flt_data,

    // channel words landing from the channel slot
    input arr_ch_rd_t i_ch_land,
    input arr_ch_rd_t i_ch_land_early,
    input logic [SMP_DATA_W-1:0] i_ch_data,

    // operand build
    input arr_op_t i_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic [D/2-1:0][CPLX16_W-1:0] i_coef_col,
    input logic [D/2-1:0][CPLX16_W-1:0] i_coef_col_high,
    output logic [3:0][D/2-1:0][CPLX16_W-1:0] o_row,
    output logic [3:0][D/2-1:0][CPLX16_W-1:0] o_col,
    output logic o_acc,
    output logic o_first,
    output logic o_last,
    output logic o_conj_row,
    output logic o_conj_out
);

  localparam int unsigned RING_STAGES = 2 * MAX_ROWS;

  logic [1:0][D-1:0][CPLX16_W-1:0] port_lane;
  logic [2*D-1:0][CPLX16_W-1:0] sample_lane;
  logic [1:0][1:0][MAX_ROWS-1:0][CPLX16_W-1:0] bank_lane;
  logic [1:0][MAX_ROWS-1:0][CPLX16_W-1:0] filter_lane;
  arr_lanes_t [1:0][1:0] ring;
  arr_lanes_t [MAX_ROWS-1:0] gram_word;
  logic [MAX_ROWS-1:0][CPLX16_W-1:0] gram_lane;
  logic [FLT_DELAY-1:0][SMP_DATA_W-1:0] flt_delay;
  logic ring_land;
  logic ring_shift;
  logic [RING_W-1:0] ring_shift_r;

  // sample transpose, even elements from port 0 and odd ones from port 1
  for (genvar port = 0; port < 2; port++) begin : g_sample
    sq_array_stage_sample #(
        .D(D),
        .PORT(1'(port))
    ) u_sample (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_det_land(i_det_land),
        .i_smp_data(i_smp_data),
        .i_op(i_op),
        .o_lane(port_lane[port])
    );
  end

  always_comb begin
    for (int e = 0; e < 2 * int'(D); e++) begin
      sample_lane[e] = port_lane[e%2][e/2];
    end
  end

  // filter transpose by port and bank, the port 1 instances chained into the channel ring
  for (genvar port = 0; port < 2; port++) begin : g_filter_port
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      sq_array_stage_filter #(
          .PORT(1'(port)),
          .BANK(1'(bank))
      ) u_filter (
          .i_clk(i_clk),
          .i_det_land(i_det_land),
          .i_flt_data(i_flt_data[port]),
          .i_ch_land_early(i_ch_land_early),
          .i_ch_data(i_ch_data),
          .i_shift(port == 1 && ring_shift),
          .i_ring(bank == 0 ? i_ch_data[PLANE_ANT*CPLX16_W-1:0] : ring[port][0]),
          .o_ring(ring[port][bank]),
          .i_rd_lane(i_op.index),
          .o_lane(bank_lane[port][bank])
      );
    end
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      filter_lane[port] = i_op.bank ? bank_lane[port][1] : bank_lane[port][0];
    end
  end

  // A wide filter word is used exactly RING_STAGES cycles after it lands, so the line shifts in
  // every cycle until the last word landed has reached the end.
  assign ring_land  = i_ch_land_early.en && i_ch_land_early.early && !i_ch_land_early.gram;
  assign ring_shift = ring_land || ring_shift_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_shift_r <= '0;
    end else if (ring_land) begin
      ring_shift_r <= RING_W'(RING_STAGES - 1);
    end else if (ring_shift_r != '0) begin
      ring_shift_r <= ring_shift_r - 1;
    end
  end

  // gram transpose, rows 0 to 3 and 4 to 7
  for (genvar half = 0; half < 2; half++) begin : g_gram
    sq_array_stage_gram #(
        .FIRST_ROW(half * MAX_ROWS / 2)
    ) u_gram (
        .i_clk(i_clk),
        .i_ch_land(i_ch_land),
        .i_ch_land_early(i_ch_land_early),
        .i_ch_data(i_ch_data),
        .i_rd_bank(i_op.bank),
        .i_rd_lane(i_op.index),
        .o_word(gram_word[half*MAX_ROWS/2+:MAX_ROWS/2]),
        .o_lane(gram_lane[half*MAX_ROWS/2+:MAX_ROWS/2])
    );
  end

  // filter channel words wait out the gram lead
  sq_array_delay #(
      .WIDTH(SMP_DATA_W),
      .DEPTH(FLT_DELAY),
      .RESET(1'b0)
  ) u_flt_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_ch_data),
      .o_taps (flt_delay)
  );

  sq_array_stage_build #(
      .D(D)
  ) u_build (
      .i_op(i_op),
      .i_flt_data(i_flt_data),
      .i_delay(flt_delay[FLT_DELAY-1]),
      .i_ring(ring[1][1]),
      .i_coef_col(i_coef_col),
      .i_coef_col_high(i_coef_col_high),
      .i_gram_word(gram_word),
      .i_gram_lane(gram_lane),
      .i_filter_lane(filter_lane),
      .i_sample_lane(sample_lane),
      .o_row(o_row),
      .o_col(o_col)
  );

  assign o_acc = i_op.valid && i_op.acc;
  assign o_first = i_op.first;
  assign o_last = i_op.last;
  // the filter takes B'q times conj(h) as the conjugate of conj(B'q) times h
  assign o_conj_row = i_op.phase != PH_DETECT && i_op.phase != PH_PRECODE;
  assign o_conj_out = i_op.phase == PH_FILTER;

`ifndef SYNTHESIS
  sample_landing_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|i_det_land.smp_en) |-> 32'(i_det_land.index) < D)
  else $error("sample word landing outside the transpose");

  filter_landing_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|i_det_land.flt_en) |-> 32'(i_det_land.index) < MAX_ROWS)
  else $error("filter word landing outside the transpose");

  operand_lane_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_op.valid && i_op.acc && i_op.phase == PH_DETECT |-> 32'(i_op.index) < PLANE_ANT)
  else $error("detection operand lane outside the staging");

  ring_apart_from_filter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ring_shift && i_det_land.flt_en[1]))
  else $error("filter word landing in the shifting channel delay line");
`endif

endmodule
