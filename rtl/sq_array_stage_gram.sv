module sq_array_stage_gram
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned FIRST_ROW = 0
) (
    input logic i_clk,

    // verilator lint_off UNUSEDSIGNAL
    input arr_ch_rd_t i_ch_land,
    input arr_ch_rd_t i_ch_land_early,
    input logic [SMP_DATA_W-1:0] i_ch_data,
    // verilator lint_on UNUSEDSIGNAL

    input logic i_rd_bank,
    input logic [INDEX_W-1:0] i_rd_lane,
    output arr_lanes_t [MAX_ROWS/2-1:0] o_word,
    output logic [MAX_ROWS/2-1:0][CPLX16_W-1:0] o_lane
);

  localparam int unsigned ROWS = MAX_ROWS / 2;

  arr_lanes_t gram_r[2][ROWS];
  arr_lanes_t low_lanes;
  arr_lanes_t high_lanes;

  always_comb begin
    low_lanes  = i_ch_data[PLANE_ANT*CPLX16_W-1:0];
    high_lanes = '0;
    for (int i = 0; i < PLANE_ANT / 2; i++) begin
      high_lanes[i] = i_ch_data[(PLANE_ANT/2+i)*CPLX16_W+:CPLX16_W];
    end
  end

  // a narrow plane lands two layers per word
  always_ff @(posedge i_clk) begin
    int layer;
    int row;
    layer = int'(i_ch_land.index);
    for (int r = 0; r < int'(ROWS); r++) begin
      row = int'(FIRST_ROW) + r;
      if (i_ch_land_early.en && i_ch_land_early.early && i_ch_land_early.gram &&
          int'(i_ch_land_early.index) == row) begin
        gram_r[i_ch_land_early.bank][r] <= low_lanes;
      end
      if (i_ch_land.en && i_ch_land.gram && !i_ch_land.early) begin
        if (i_ch_land.n8) begin
          if (2 * layer == row) begin
            gram_r[i_ch_land.bank][r] <= low_lanes;
          end
          if (2 * layer + 1 == row) begin
            gram_r[i_ch_land.bank][r] <= high_lanes;
          end
        end else if (layer == row) begin
          gram_r[i_ch_land.bank][r] <= low_lanes;
        end
      end
    end
  end

  // The bank and the operand lane are selected here once per row. Selecting a whole bank at
  // every use in the operand build elaborates into hundreds of bank-wide multiplexers.
  always_comb begin
    for (int r = 0; r < int'(ROWS); r++) begin
      o_word[r] = i_rd_bank ? gram_r[1][r] : gram_r[0][r];
      o_lane[r] = o_word[r][i_rd_lane];
    end
  end

endmodule
