module sq_array_stage_build
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned D = 16
) (
    // verilator lint_off UNUSEDSIGNAL
    input arr_op_t i_op,
    input logic [1:0][SMP_DATA_W-1:0] i_flt_data,
    input logic [SMP_DATA_W-1:0] i_delay,
    input arr_lanes_t i_ring,
    // verilator lint_on UNUSEDSIGNAL
    input logic [D/2-1:0][CPLX16_W-1:0] i_coef_col,
    input logic [D/2-1:0][CPLX16_W-1:0] i_coef_col_high,

    // staged lanes at the operand lane
    input arr_lanes_t [MAX_ROWS-1:0] i_gram_word,
    input logic [MAX_ROWS-1:0][CPLX16_W-1:0] i_gram_lane,
    input logic [1:0][MAX_ROWS-1:0][CPLX16_W-1:0] i_filter_lane,
    input logic [2*D-1:0][CPLX16_W-1:0] i_sample_lane,

    output logic [3:0][D/2-1:0][CPLX16_W-1:0] o_row,
    output logic [3:0][D/2-1:0][CPLX16_W-1:0] o_col
);

  localparam int unsigned Q = D / 2;
  localparam int unsigned LANES = PLANE_ANT;
  localparam int unsigned HALF_LANES = PLANE_ANT / 2;

  // operand lane of a downlink gram layer, layers 8 to 15 in the port 0 half of the filter
  // transpose
  function automatic logic [CPLX16_W-1:0] dl_gram_lane(input int layer);
    return (layer < int'(MAX_ROWS)) ? i_gram_lane[layer] : i_filter_lane[0][layer-int'(MAX_ROWS)];
  endfunction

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
                o_row[q][k] = i_gram_lane[row_base+k];
              end
              if (q * int'(Q) + k < layers && q * int'(Q) + k < int'(MAX_ROWS)) begin
                o_col[q][k] = i_gram_lane[q*Q+k];
              end
            end
          end else begin
            gram_ant = i_op.n8 ? 2 * q + index : 4 * q + index;
            for (int k = 0; k < int'(Q); k++) begin
              if (k < layers && gram_ant < int'(LANES)) begin
                o_row[q][k] = i_gram_word[k][gram_ant];
                o_col[q][k] = i_gram_word[k][gram_ant];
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
              o_col[q][k] = i_delay[flt_lane*CPLX16_W+:CPLX16_W];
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
              o_row[q][k] = i_filter_lane[det_port][tile*Q+k];
            end
            if (quad_elem < 4 && i_op.elem_valid[quad_elem*Q+k] && index < int'(LANES)) begin
              o_col[q][k] = i_sample_lane[quad_elem*Q+k];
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
                o_col[q][k] = i_ring[dl_col];
              end else if (dl_col < ants) begin
                o_col[q][k] = i_delay[flt_lane*CPLX16_W+:CPLX16_W];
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
                o_col[q][k] = i_ring[dl_col];
              end else if (dl_col < ants) begin
                o_col[q][k] = i_delay[flt_lane*CPLX16_W+:CPLX16_W];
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
                o_col[q][k] = i_sample_lane[quad_elem*Q+k];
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
                o_col[q][k] = i_sample_lane[quad_elem*Q+k];
              end
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
