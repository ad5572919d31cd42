module sq_array_quad
  import sq_pkg::*;
#(
    parameter int unsigned Q = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [Q-1:0][CPLX16_W-1:0] i_row,
    input logic [Q-1:0][CPLX16_W-1:0] i_col,
    input logic i_acc,
    input logic i_first,
    input logic i_last,
    input logic i_conj_row,
    input logic i_conj_out,
    output logic [Q-1:0][Q-1:0][CPLX_ACC_W-1:0] o_shadow
);

  typedef struct packed {
    logic acc;
    logic first;
    logic last;
    logic conj_row;
    logic conj_out;
  } cell_ctl_t;

  cell_ctl_t ctl_in;
  cell_ctl_t ctl0_r;
  cell_ctl_t ctl1_r;
  cell_ctl_t ctl2_r;
  logic [Q-1:0][CPLX16_W-1:0] row0_r;
  logic [Q-1:0][CPLX16_W-1:0] col0_r;
  logic signed [Q-1:0][SAMPLE_W-1:0] row_re_r;
  logic signed [Q-1:0][SAMPLE_W-1:0] row_im_r;
  logic signed [Q-1:0][SAMPLE_W:0] row_sum_r;
  logic signed [Q-1:0][SAMPLE_W-1:0] col_re_r;
  logic signed [Q-1:0][SAMPLE_W:0] col_dif_r;
  logic signed [Q-1:0][SAMPLE_W:0] col_sum_r;

  assign ctl_in = '{
          acc: i_acc,
          first: i_first,
          last: i_last,
          conj_row: i_conj_row,
          conj_out: i_conj_out
      };

  // operand and control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl0_r <= '0;
      ctl1_r <= '0;
      ctl2_r <= '0;
    end else begin
      ctl0_r <= ctl_in;
      ctl1_r <= ctl0_r;
      ctl2_r <= ctl1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    row0_r <= i_row;
    col0_r <= i_col;
  end

  // pre-adds, once per row and once per column
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < Q; i++) begin
      logic signed [SAMPLE_W-1:0] re;
      logic signed [SAMPLE_W-1:0] im;
      re = row0_r[i][SAMPLE_W-1:0];
      im = row0_r[i][CPLX16_W-1:SAMPLE_W];
      row_re_r[i] <= re;
      row_im_r[i] <= im;
      row_sum_r[i] <= ctl0_r.conj_row ? (SAMPLE_W + 1)'(re) - (SAMPLE_W + 1)'(im)
                                        : (SAMPLE_W + 1)'(re) + (SAMPLE_W + 1)'(im);
    end
    for (int j = 0; j < Q; j++) begin
      logic signed [SAMPLE_W-1:0] re;
      logic signed [SAMPLE_W-1:0] im;
      re = col0_r[j][SAMPLE_W-1:0];
      im = col0_r[j][CPLX16_W-1:SAMPLE_W];
      col_re_r[j]  <= re;
      col_dif_r[j] <= (SAMPLE_W + 1)'(im) - (SAMPLE_W + 1)'(re);
      col_sum_r[j] <= (SAMPLE_W + 1)'(re) + (SAMPLE_W + 1)'(im);
    end
  end

  for (genvar i = 0; i < Q; i++) begin : g_row
    for (genvar j = 0; j < Q; j++) begin : g_col
      sq_array_cell u_cell (
          .i_clk(i_clk),
          .i_row_re(row_re_r[i]),
          .i_row_im(row_im_r[i]),
          .i_row_sum(row_sum_r[i]),
          .i_col_re(col_re_r[j]),
          .i_col_dif(col_dif_r[j]),
          .i_col_sum(col_sum_r[j]),
          .i_acc(ctl2_r.acc),
          .i_first(ctl2_r.first),
          .i_last(ctl2_r.last),
          .i_conj_row(ctl2_r.conj_row),
          .i_conj_out(ctl2_r.conj_out),
          .o_shadow(o_shadow[i][j])
      );
    end
  end

endmodule
