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

  localparam int unsigned Q = D / 2;
  localparam int unsigned ELEMS = 2 * D;
  localparam int unsigned LANES = PLANE_ANT;
  localparam int unsigned HALF_LANES = PLANE_ANT / 2;
  localparam int unsigned RING_STAGES = 2 * MAX_ROWS;

  // at D = 16 a pair lands exactly as fast as the operand tap frees one lane of every element
  localparam bit SMP_IN_PLACE = ELEMS == 2 * LANES;
  localparam int unsigned SMP_BANKS = SMP_IN_PLACE ? 1 : 2;

  typedef logic [LANES-1:0][CPLX16_W-1:0] lanes_t;

  lanes_t smp_r[SMP_BANKS][ELEMS];
  lanes_t smp_word[2];
  logic [1:0] smp_en;
  lanes_t flt_r[2][2][MAX_ROWS];
  lanes_t gram_r[2][MAX_ROWS];
  logic [FLT_DELAY-1:0][SMP_DATA_W-1:0] flt_delay_r;

  lanes_t gram_word[MAX_ROWS];
  logic [CPLX16_W-1:0] gram_lane[MAX_ROWS];
  logic [CPLX16_W-1:0] filter_lane[2][MAX_ROWS];
  logic [CPLX16_W-1:0] sample_lane[ELEMS];
  logic ring_land;
  logic [RING_W-1:0] ring_shift_r;

  // operand lane of a downlink gram layer, layers 8 to 15 in the port 0 half of the filter
  // transpose
  function automatic logic [CPLX16_W-1:0] dl_gram_lane(input int layer);
    return (layer < int'(MAX_ROWS)) ? gram_lane[layer] : filter_lane[0][layer-int'(MAX_ROWS)];
  endfunction

  function automatic lanes_t low_lanes(input logic [SMP_DATA_W-1:0] word);
    return word[LANES*CPLX16_W-1:0];
  endfunction

  // the symbols of one element moved down to lane 0
  function automatic lanes_t element_lanes(input logic [SMP_DATA_W-1:0] word,
                                           input logic [LANE_W-1:0] lane);
    return word[LANES*CPLX16_W-1:0] >> (int'(lane) * CPLX16_W);
  endfunction

  function automatic lanes_t high_lanes(input logic [SMP_DATA_W-1:0] word);
    lanes_t out;
    out = '0;
    for (int i = 0; i < HALF_LANES && i < int'(LANES); i++) begin
      out[i] = word[(HALF_LANES+i)*CPLX16_W+:CPLX16_W];
    end
    return out;
  endfunction

  // element words of a landing pair, the even element on port 0
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      smp_word[port] = i_det_land.pre ? element_lanes(i_smp_data[port], i_det_land.lane[port]) :
          low_lanes(i_smp_data[port]);
      smp_en[port] = i_det_land.smp_en[port];
    end
    if (!i_det_land.pre && !i_det_land.smp_en[1]) begin
      smp_word[1] = high_lanes(i_smp_data[0]);
      smp_en[1]   = i_det_land.n8 && i_det_land.smp_en[0];
    end
    if (2 * int'(i_det_land.index) + 1 >= int'(ELEMS)) begin
      smp_en = '0;
    end
  end

  // sample transpose
  if (SMP_IN_PLACE) begin : g_smp_in_place
    // Bank 0 puts element 2k + s in row 16s + k with its lanes across, bank 1 puts it in column
    // k with its lanes down rows 16s on. Pair k of one bank then overwrites exactly lane k of
    // every element of the other, which the operand tap has read in the same cycle or earlier.
    always_ff @(posedge i_clk) begin
      for (int port = 0; port < 2; port++) begin
        for (int i = 0; i < int'(LANES); i++) begin
          for (int lane = 0; lane < int'(LANES); lane++) begin
            if (smp_en[port] && !i_det_land.bank && int'(i_det_land.index) == i) begin
              smp_r[0][LANES*port+i][lane] <= smp_word[port][lane];
            end
            if (smp_en[port] && i_det_land.bank && int'(i_det_land.index) == lane) begin
              smp_r[0][LANES*port+i][lane] <= smp_word[port][i];
            end
          end
        end
      end
    end

    always_comb begin
      for (int e = 0; e < int'(ELEMS); e++) begin
        sample_lane[e] = i_op.bank ? smp_r[0][LANES*(e%2)+int'(i_op.index)][e/2] :
            smp_r[0][LANES*(e%2)+e/2][i_op.index];
      end
    end
  end else begin : g_smp_banks
    always_ff @(posedge i_clk) begin
      for (int e = 0; e < int'(ELEMS); e++) begin
        if (smp_en[e%2] && int'(i_det_land.index) == e / 2) begin
          smp_r[i_det_land.bank][e] <= smp_word[e%2];
        end
      end
    end

    always_comb begin
      for (int e = 0; e < int'(ELEMS); e++) begin
        sample_lane[e] = i_op.bank ? smp_r[1][e][i_op.index] : smp_r[0][e][i_op.index];
      end
    end
  end

  // filter landing
  // The downlink keeps gram layers 8 to 15 in the port 0 half of the filter transpose and the
  // channel words of a wide filter pass in a delay line in the port 1 half, neither used there.
  always_ff @(posedge i_clk) begin
    int pair;
    int layer;
    pair  = int'(i_det_land.index);
    layer = int'(i_ch_land_early.index);
    for (int port = 0; port < 2; port++) begin
      if (i_det_land.flt_en[port] && pair < int'(MAX_ROWS)) begin
        flt_r[port][i_det_land.bank][pair] <= low_lanes(i_flt_data[port]);
      end
    end
    if (i_ch_land_early.en && i_ch_land_early.early && i_ch_land_early.gram &&
        layer >= int'(MAX_ROWS)) begin
      flt_r[0][i_ch_land_early.bank][layer-int'(MAX_ROWS)] <= low_lanes(i_ch_data);
    end
    if (ring_land || ring_shift_r != '0) begin
      flt_r[1][0][0] <= low_lanes(i_ch_data);
      for (int stage = 1; stage < RING_STAGES; stage++) begin
        flt_r[1][stage/MAX_ROWS][stage%MAX_ROWS] <=
            flt_r[1][(stage-1)/MAX_ROWS][(stage-1)%MAX_ROWS];
      end
    end
  end

  // A wide filter word is used exactly RING_STAGES cycles after it lands, so the line shifts in
  // every cycle until the last word landed has reached the end.
  assign ring_land = i_ch_land_early.en && i_ch_land_early.early && !i_ch_land_early.gram;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_shift_r <= '0;
    end else if (ring_land) begin
      ring_shift_r <= RING_W'(RING_STAGES - 1);
    end else if (ring_shift_r != '0) begin
      ring_shift_r <= ring_shift_r - 1;
    end
  end

  // channel landing for the gram transpose
  always_ff @(posedge i_clk) begin
    int layer;
    layer = int'(i_ch_land.index);
    if (i_ch_land_early.en && i_ch_land_early.early && i_ch_land_early.gram &&
        int'(i_ch_land_early.index) < int'(MAX_ROWS)) begin
      gram_r[i_ch_land_early.bank][i_ch_land_early.index[2:0]] <= low_lanes(i_ch_data);
    end
    if (i_ch_land.en && i_ch_land.gram && !i_ch_land.early) begin
      if (i_ch_land.n8) begin
        if (2 * layer < int'(MAX_ROWS)) begin
          gram_r[i_ch_land.bank][2*layer] <= low_lanes(i_ch_data);
        end
        if (2 * layer + 1 < int'(MAX_ROWS)) begin
          gram_r[i_ch_land.bank][2*layer+1] <= high_lanes(i_ch_data);
        end
      end else if (layer < int'(MAX_ROWS)) begin
        gram_r[i_ch_land.bank][layer] <= low_lanes(i_ch_data);
      end
    end
  end

  // filter channel words wait out the gram lead
  always_ff @(posedge i_clk) begin
    flt_delay_r[0] <= i_ch_data;
    for (int i = 1; i < int'(FLT_DELAY); i++) begin
      flt_delay_r[i] <= flt_delay_r[i-1];
    end
  end

  // The bank and the operand lane are selected here once per row. Selecting a whole bank at
  // every use in the operand build elaborates into hundreds of bank-wide multiplexers.
  always_comb begin
    for (int row = 0; row < int'(MAX_ROWS); row++) begin
      gram_word[row] = i_op.bank ? gram_r[1][row] : gram_r[0][row];
      gram_lane[row] = gram_word[row][i_op.index];
      for (int port = 0; port < 2; port++) begin
        filter_lane[port][row] = i_op.bank ? flt_r[port][1][row][i_op.index] :
            flt_r[port][0][row][i_op.index];
      end
    end
  end

  // operand build
  always_comb begin
    int   index;
    int   layers;
    int   ants;
    int   row_base;
    int   gram_ant;
    int   flt_ant;
    int   flt_lane;
    int   tiles;
    int   tile;
    int   quad_elem;
    int   dl_row;
    int   dl_col;
    int   half_base;
    logic det_port;
    half_base = int'(i_op.half) * 4 * int'(Q);
    dl_row = 0;
    dl_col = 0;
    gram_ant = 0;
    flt_ant = 0;
    flt_lane = 0;
    tile = 0;
    quad_elem = 0;
    det_port = 1'b0;
    index = int'(i_op.index);
    layers = int'(i_op.layers);
    row_base = int'(i_op.row_base);
    tiles = 1 << i_op.tile_shift;
    ants = i_op.n8 ? HALF_LANES : PLANE_ANT;
    o_row = '0;
    o_col = '0;
    for (int q = 0; q < 4; q++) begin
      unique case (i_op.phase)
        PH_GRAM: begin
          if (Q < MAX_ROWS && i_op.tiled) begin
            // quadrant q holds columns q * Q on, the fold holds rows row_base on
            for (int k = 0; k < int'(Q); k++) begin
              if (row_base + k < layers && row_base + k < int'(MAX_ROWS)) begin
                o_row[q][k] = gram_lane[row_base+k];
              end
              if (q * int'(Q) + k < layers && q * int'(Q) + k < int'(MAX_ROWS)) begin
                o_col[q][k] = gram_lane[q*Q+k];
              end
            end
          end else begin
            gram_ant = i_op.n8 ? 2 * q + index : 4 * q + index;
            for (int k = 0; k < int'(Q); k++) begin
              if (k < layers && gram_ant < int'(LANES)) begin
                o_row[q][k] = gram_word[k][gram_ant];
                o_col[q][k] = gram_word[k][gram_ant];
              end
            end
          end
        end
        PH_FILTER: begin
          for (int k = 0; k < int'(Q); k++) begin
            if (row_base + k < layers) begin
              o_row[q][k] = i_coef_col[k];
            end
            flt_ant  = int'(i_op.col_fold) * 4 * int'(Q) + q * int'(Q) + k;
            flt_lane = (i_op.n8 && i_op.index[0]) ? flt_ant + HALF_LANES : flt_ant;
            if (flt_ant < ants) begin
              o_col[q][k] = flt_delay_r[FLT_DELAY-1][flt_lane*CPLX16_W+:CPLX16_W];
            end
          end
        end
        PH_DETECT: begin
          // quadrant q takes layer tile q mod tiles of the elements of quadrant slot quad_elem
          tile = q & (tiles - 1);
          quad_elem = (int'(i_op.fold) << (2 - int'(i_op.tile_shift))) + (q >> i_op.tile_shift);
          det_port = quad_elem >= int'(i_op.quad_next);
          for (int k = 0; k < int'(Q); k++) begin
            if (tile * int'(Q) + k < layers && tile * int'(Q) + k < int'(MAX_ROWS) &&
                index < int'(LANES)) begin
              o_row[q][k] = filter_lane[det_port][tile*Q+k];
            end
            if (quad_elem < 4 && i_op.elem_valid[quad_elem*Q+k] && index < int'(LANES)) begin
              o_col[q][k] = sample_lane[quad_elem*Q+k];
            end
          end
        end
        PH_DL_GRAM: begin
          // quadrant q holds layers (q / 2) * Q on in its rows and (q mod 2) * Q on in its columns
          if (D == 16) begin
            for (int k = 0; k < int'(Q); k++) begin
              dl_row = (q >> 1) * int'(Q) + k;
              dl_col = (q & 1) * int'(Q) + k;
              if (dl_row < layers) begin
                o_row[q][k] = dl_gram_lane(dl_row);
              end
              if (dl_col < layers) begin
                o_col[q][k] = dl_gram_lane(dl_col);
              end
            end
          end else begin
            // rows from row_base on, columns of half c in quadrant order
            for (int k = 0; k < int'(Q); k++) begin
              dl_row = row_base + k;
              dl_col = half_base + q * int'(Q) + k;
              if (dl_row < layers && index < int'(LANES)) begin
                o_row[q][k] = dl_gram_lane(dl_row);
              end
              if (dl_col < layers && index < int'(LANES)) begin
                o_col[q][k] = dl_gram_lane(dl_col);
              end
            end
          end
        end
        PH_DL_FILTER: begin
          // rows are layers (q / 2) * Q on, columns antennas (q mod 2) * Q on
          if (D == 16) begin
            for (int k = 0; k < int'(Q); k++) begin
              dl_row = (q >> 1) * int'(Q) + k;
              dl_col = (q & 1) * int'(Q) + k;
              if (dl_row < layers) begin
                o_row[q][k] = (q < 2) ? i_coef_col[k] : i_coef_col_high[k];
              end
              flt_lane = (i_op.n8 && i_op.index[0]) ? dl_col + HALF_LANES : dl_col;
              if (i_op.wide) begin
                o_col[q][k] = flt_r[1][1][MAX_ROWS-1][dl_col];
              end else if (dl_col < ants) begin
                o_col[q][k] = flt_delay_r[FLT_DELAY-1][flt_lane*CPLX16_W+:CPLX16_W];
              end
            end
          end else begin
            // every quadrant takes rows row_base on, columns are antennas of half c
            for (int k = 0; k < int'(Q); k++) begin
              if (row_base + k < layers) begin
                o_row[q][k] = i_coef_col[k];
              end
              dl_col   = half_base + q * int'(Q) + k;
              flt_lane = (i_op.n8 && i_op.index[0]) ? dl_col + HALF_LANES : dl_col;
              if (i_op.wide && dl_col < int'(LANES)) begin
                o_col[q][k] = flt_r[1][1][MAX_ROWS-1][dl_col];
              end else if (dl_col < ants) begin
                o_col[q][k] = flt_delay_r[FLT_DELAY-1][flt_lane*CPLX16_W+:CPLX16_W];
              end
            end
          end
        end
        PH_PRECODE: begin
          // rows are antennas, columns the window elements of one element slot per quadrant
          if (D == 16) begin
            quad_elem = i_op.n8 ? q : (q & 1);
            det_port  = quad_elem >= int'(i_op.quad_next);
            for (int k = 0; k < int'(Q); k++) begin
              dl_row = i_op.n8 ? k : (q >> 1) * int'(Q) + k;
              if (index < layers) begin
                o_row[q][k] = i_flt_data[det_port][dl_row*CPLX16_W+:CPLX16_W];
              end
              if (i_op.elem_valid[quad_elem*Q+k] && index < layers) begin
                o_col[q][k] = sample_lane[quad_elem*Q+k];
              end
            end
          end else begin
            // antennas of half c on the rows, the two elements of slot s on the columns
            quad_elem = i_op.n8 ? int'(i_op.fold) : int'(i_op.fold) >> 1;
            det_port  = quad_elem >= int'(i_op.quad_next);
            for (int k = 0; k < int'(Q); k++) begin
              dl_row = half_base + q * int'(Q) + k;
              if (index < layers && dl_row < int'(LANES)) begin
                o_row[q][k] = i_flt_data[det_port][dl_row*CPLX16_W+:CPLX16_W];
              end
              if (quad_elem < 4 && i_op.elem_valid[quad_elem*Q+k] && index < layers &&
                  index < int'(LANES)) begin
                o_col[q][k] = sample_lane[quad_elem*Q+k];
              end
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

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
      i_op.valid && i_op.acc && i_op.phase == PH_DETECT |-> 32'(i_op.index) < LANES)
  else $error("detection operand lane outside the staging");

  ring_apart_from_filter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((ring_land || ring_shift_r != '0) && i_det_land.flt_en[1]))
  else $error("filter word landing in the shifting channel delay line");

  if (SMP_IN_PLACE) begin : g_smp_check
    // the sample transpose kept as two banks, to check the in-place one
    lanes_t bank_r[2][ELEMS];
    logic   match;

    always_ff @(posedge i_clk) begin
      for (int e = 0; e < int'(ELEMS); e++) begin
        if (smp_en[e%2] && int'(i_det_land.index) == e / 2) begin
          bank_r[i_det_land.bank][e] <= smp_word[e%2];
        end
      end
    end

    always_comb begin
      match = 1'b1;
      for (int e = 0; e < int'(ELEMS); e++) begin
        if (i_op.elem_valid[e] && (i_op.phase == PH_DETECT || i_op.n8 || e < 2 * int'(Q)) &&
            sample_lane[e] != bank_r[i_op.bank][e][i_op.index]) begin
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
