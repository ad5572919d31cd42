module sq_array_stage_filter
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter bit PORT = 1'b0,
    parameter bit BANK = 1'b0
) (
    input logic i_clk,

    // verilator lint_off UNUSEDSIGNAL
    input arr_det_rd_t i_det_land,
    input logic [SMP_DATA_W-1:0] i_flt_data,
    input arr_ch_rd_t i_ch_land_early,
    input logic [SMP_DATA_W-1:0] i_ch_data,

    // channel delay line through the port 1 half
    input logic i_shift,
    input arr_lanes_t i_ring,
    // verilator lint_on UNUSEDSIGNAL
    output arr_lanes_t o_ring,

    input logic [INDEX_W-1:0] i_rd_lane,
    output logic [MAX_ROWS-1:0][CPLX16_W-1:0] o_lane
);

  arr_lanes_t flt_r[MAX_ROWS];

  // The downlink keeps gram layers 8 to 15 in the port 0 half and the channel words of a wide
  // filter pass in a delay line in the port 1 half, neither used there.
  always_ff @(posedge i_clk) begin
    int pair;
    int layer;
    pair  = int'(i_det_land.index);
    layer = int'(i_ch_land_early.index);
    if (i_det_land.flt_en[PORT] && i_det_land.bank == BANK && pair < int'(MAX_ROWS)) begin
      flt_r[pair] <= i_flt_data[PLANE_ANT*CPLX16_W-1:0];
    end
    if (!PORT && i_ch_land_early.en && i_ch_land_early.early && i_ch_land_early.gram &&
        i_ch_land_early.bank == BANK && layer >= int'(MAX_ROWS)) begin
      flt_r[layer-int'(MAX_ROWS)] <= i_ch_data[PLANE_ANT*CPLX16_W-1:0];
    end
    if (PORT && i_shift) begin
      flt_r[0] <= i_ring;
      for (int row = 1; row < int'(MAX_ROWS); row++) begin
        flt_r[row] <= flt_r[row-1];
      end
    end
  end

  assign o_ring = flt_r[MAX_ROWS-1];

  always_comb begin
    for (int row = 0; row < int'(MAX_ROWS); row++) begin
      o_lane[row] = flt_r[row][i_rd_lane];
    end
  end

endmodule
