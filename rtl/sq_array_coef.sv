module sq_array_coef
  import sq_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_wide,

    input  logic  i_coef_valid,
    input  coef_t i_coef,
    output logic  o_coef_ready,

    // column of B'q for the filter operands, rows from i_rd_row on
    input logic i_rd_slot,
    input logic [LAYER_W-1:0] i_rd_row,
    input logic [MAT_IDX_W-1:0] i_rd_col,
    output logic [D/2-1:0][CPLX16_W-1:0] o_col,
    output logic [D/2-1:0][CPLX16_W-1:0] o_col_high,

    // row shifts for the filter drain
    input logic i_shift_slot,
    output logic signed [MAX_LAYERS-1:0][SHIFT_W-1:0] o_shift,

    // end of a filter command
    input logic i_release,
    input logic i_release_slot
);

  localparam int unsigned Q = D / 2;
  localparam int unsigned ROWS = sq_array_pkg::MAX_ROWS;
  localparam int unsigned IDX_W = $clog2(ROWS);
  // four banks of 8 x 8 hold one group of up to 16 layers, or two groups of up to 8
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = $clog2(BANKS);

  logic signed [SHIFT_W-1:0] shift_r[FLT_SLOTS][ROWS];
  logic [FLT_SLOTS-1:0] full_r;
  logic [FLT_SLOTS-1:0] full_nxt;
  logic slot;
  logic write;
  logic [BANK_W-1:0] bank;
  logic [BANK_W-1:0] rd_bank;
  logic stored;
  logic [BANKS-1:0][Q-1:0][CPLX16_W-1:0] bank_col;

  logic [IDX_W-1:0] row;
  logic [IDX_W-1:0] col;
  logic [IDX_W-1:0] rd_col;

  assign slot = i_coef.group[0] && !i_wide;
  assign row = IDX_W'(i_coef.row);
  assign col = IDX_W'(i_coef.col);
  assign bank = i_wide ? BANK_W'({i_coef.row[IDX_W], i_coef.col[IDX_W]}) : BANK_W'(slot);
  assign rd_col = IDX_W'(i_rd_col);
  assign o_coef_ready = !full_r[slot] || i_term;
  assign write = i_coef_valid && o_coef_ready && !i_term;

  // coefficient slots
  assign stored = write && (i_wide || 32'(i_coef.row) < ROWS && 32'(i_coef.col) < ROWS);

  always_ff @(posedge i_clk) begin
    if (stored) begin
      shift_r[i_wide?i_coef.row[IDX_W] : slot][row] <= i_coef.row_shift;
    end
  end

  // At D = 16 banks 2 and 3 feed the high half of a wide column from row 0, at D = 4 they take
  // the rows of a folded column like banks 0 and 1.
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    sq_array_coef_bank #(
        .D(D)
    ) u_bank (
        .i_clk(i_clk),
        .i_write(stored && bank == BANK_W'(b)),
        .i_row(row),
        .i_col(col),
        .i_value(i_coef.value),
        .i_rd_row((D >= 2 * ROWS && b >= 2) ? '0 : IDX_W'(i_rd_row)),
        .i_rd_col(rd_col),
        .o_col(bank_col[b])
    );
  end

  always_comb begin
    full_nxt = full_r;
    if (i_release) begin
      full_nxt[i_release_slot] = 1'b0;
    end
    if (write && i_coef.last) begin
      full_nxt[slot] = 1'b1;
    end
    if (i_term) begin
      full_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else begin
      full_r <= full_nxt;
    end
  end

  // read ports
  assign rd_bank = i_wide ? BANK_W'(i_rd_col[IDX_W]) : BANK_W'(i_rd_slot);

  always_comb begin
    logic [LAYER_W-1:0] wide_row;
    wide_row = '0;
    for (int k = 0; k < int'(Q); k++) begin
      o_col[k] = '0;
      o_col_high[k] = '0;
      if ((i_wide || 32'(i_rd_col) < ROWS) && 32'(i_rd_row) + 32'(k) < ROWS) begin
        o_col[k] = bank_col[rd_bank][k];
      end
      if (D >= 2 * ROWS && i_wide && k < int'(ROWS)) begin
        o_col_high[k] = bank_col[BANK_W'(2+int'(i_rd_col[IDX_W]))][k];
      end
      // a folded array reads two rows of the single slot at a time, from any of its banks
      if (D < 2 * ROWS && i_wide) begin
        wide_row = LAYER_W'(i_rd_row + LAYER_W'(k));
        o_col[k] = '0;
        if (32'(wide_row) < 2 * ROWS) begin
          o_col[k] = bank_col[{wide_row[IDX_W], i_rd_col[IDX_W]}][k];
        end
      end
    end
    o_shift = '0;
    for (int k = 0; k < int'(ROWS); k++) begin
      o_shift[k] = shift_r[i_wide?1'b0 : i_shift_slot][k];
      if (i_wide) begin
        o_shift[ROWS+k] = shift_r[1][k];
      end
    end
  end

`ifndef SYNTHESIS
  // complete loads less releases of each slot, counted at the ports
  int held_r[FLT_SLOTS];
  logic beat_slot;

  assign beat_slot = i_coef.group[0] && !i_wide;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < int'(FLT_SLOTS); s++) begin
      if (!i_rst_n || i_term) begin
        held_r[s] <= 0;
      end else begin
        held_r[s] <= held_r[s] + int'(i_coef_valid && o_coef_ready && i_coef.last &&
            beat_slot == 1'(s)) - int'(i_release && i_release_slot == 1'(s));
      end
    end
  end

  coef_handshake_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_coef_valid && !o_coef_ready |=> i_coef_valid)
  else $error("coefficient beat withdrawn before it was accepted");

  coef_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_coef_valid && o_coef_ready |-> held_r[beat_slot] == 0)
  else $error("coefficient slot overwritten while full");

  coef_release_of_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_release |-> held_r[i_release_slot] == 1)
  else $error("coefficient slot released without a complete load");

  coef_single_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write && i_wide |-> full_r == '0)
  else $error("coefficient load into the single slot while it is full");
`endif

endmodule
