module sq_array_stage_sample
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned D = 16,
    parameter bit PORT = 1'b0
) (
    input logic i_clk,

    // verilator lint_off UNUSEDSIGNAL
    input logic i_rst_n,
    input arr_det_rd_t i_det_land,
    input logic [1:0][SMP_DATA_W-1:0] i_smp_data,
    input arr_op_t i_op,
    // verilator lint_on UNUSEDSIGNAL

    // lane of element 2 * i + PORT in entry i
    output logic [D-1:0][CPLX16_W-1:0] o_lane
);

  localparam int unsigned Q = D / 2;
  localparam int unsigned LANES = PLANE_ANT;
  localparam int unsigned HALF_LANES = PLANE_ANT / 2;

  // at D = 16 a pair lands exactly as fast as the operand tap frees one lane of every element
  localparam bit SMP_IN_PLACE = D == LANES;
  localparam int unsigned SMP_BANKS = SMP_IN_PLACE ? 1 : 2;

  arr_lanes_t smp_r[SMP_BANKS][D];
  arr_lanes_t smp_word;
  logic smp_en;

  function automatic arr_lanes_t low_lanes(input logic [SMP_DATA_W-1:0] word);
    return word[LANES*CPLX16_W-1:0];
  endfunction

  // the symbols of one element moved down to lane 0
  function automatic arr_lanes_t element_lanes(input logic [SMP_DATA_W-1:0] word,
                                               input logic [LANE_W-1:0] lane);
    return word[LANES*CPLX16_W-1:0] >> (int'(lane) * CPLX16_W);
  endfunction

  function automatic arr_lanes_t high_lanes(input logic [SMP_DATA_W-1:0] word);
    arr_lanes_t out;
    out = '0;
    for (int i = 0; i < HALF_LANES && i < int'(LANES); i++) begin
      out[i] = word[(HALF_LANES+i)*CPLX16_W+:CPLX16_W];
    end
    return out;
  endfunction

  // element word of a landing pair, the even element on port 0 and the odd one from the high
  // lanes of port 0 when port 1 brings nothing
  always_comb begin
    smp_word = i_det_land.pre ? element_lanes(i_smp_data[PORT], i_det_land.lane[PORT]) :
        low_lanes(i_smp_data[PORT]);
    smp_en = i_det_land.smp_en[PORT];
    if (PORT && !i_det_land.pre && !i_det_land.smp_en[1]) begin
      smp_word = high_lanes(i_smp_data[0]);
      smp_en   = i_det_land.n8 && i_det_land.smp_en[0];
    end
    if (int'(i_det_land.index) >= int'(D)) begin
      smp_en = 1'b0;
    end
  end

  if (SMP_IN_PLACE) begin : g_in_place
    // Bank 0 puts element 2k + s in row k with its lanes across, bank 1 puts it in column k
    // with its lanes down the rows. Pair k of one bank then overwrites exactly lane k of every
    // element of the other, which the operand tap has read in the same cycle or earlier.
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < int'(LANES); i++) begin
        for (int lane = 0; lane < int'(LANES); lane++) begin
          if (smp_en && !i_det_land.bank && int'(i_det_land.index) == i) begin
            smp_r[0][i][lane] <= smp_word[lane];
          end
          if (smp_en && i_det_land.bank && int'(i_det_land.index) == lane) begin
            smp_r[0][i][lane] <= smp_word[i];
          end
        end
      end
    end

    always_comb begin
      for (int i = 0; i < int'(D); i++) begin
        o_lane[i] = i_op.bank ? smp_r[0][i_op.index][i] : smp_r[0][i][i_op.index];
      end
    end
  end else begin : g_banks
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < int'(D); i++) begin
        if (smp_en && int'(i_det_land.index) == i) begin
          smp_r[i_det_land.bank][i] <= smp_word;
        end
      end
    end

    always_comb begin
      for (int i = 0; i < int'(D); i++) begin
        o_lane[i] = i_op.bank ? smp_r[1][i][i_op.index] : smp_r[0][i][i_op.index];
      end
    end
  end

`ifndef SYNTHESIS
  if (SMP_IN_PLACE) begin : g_check
    // the sample transpose kept as two banks, to check the in-place one
    arr_lanes_t bank_r[2][D];
    logic match;

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < int'(D); i++) begin
        if (smp_en && int'(i_det_land.index) == i) begin
          bank_r[i_det_land.bank][i] <= smp_word;
        end
      end
    end

    always_comb begin
      match = 1'b1;
      for (int i = 0; i < int'(D); i++) begin
        if (i_op.elem_valid[2*i+int'(PORT)] &&
            (i_op.phase == PH_DETECT || i_op.n8 || 2 * i + int'(PORT) < 2 * int'(Q)) &&
            o_lane[i] != bank_r[i_op.bank][i][i_op.index]) begin
          match = 1'b0;
        end
      end
    end

    sample_lane_in_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_op.valid && i_op.acc && (i_op.phase == PH_DETECT ||
        i_op.phase == PH_PRECODE && 32'(i_op.index) < 32'(i_op.layers)) |-> match)
    else $error("sample lane overwritten before the operand tap read it");
  end
`endif

endmodule
