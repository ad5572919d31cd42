module sq_cvt_coef
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // the job carries fields of every unit, only the direction is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_job_start,
    input logic i_term,

    input  logic   i_rd_valid,
    // the read-out carries the fields of both read-outs
    /* verilator lint_off UNUSEDSIGNAL */
    input  gj_rd_t i_rd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   o_rd_ready,

    input logic i_fac_valid,
    input factor_t i_fac,
    output logic o_fac_ready,

    output logic o_coef_valid,
    output coef_t o_coef,
    input logic i_coef_ready,
    output logic o_coef_done_valid,
    output logic [GROUP_W-1:0] o_coef_done_group,

    // write-pass filter shifts for the downlink record
    output logic o_shift_valid,
    output dl_shift_t o_shift,

    output logic o_idle
);

  localparam int unsigned FAC_DEPTH = 2 * MAX_LAYERS;
  localparam int unsigned ELEM_DEPTH = 2 * MAX_LAYERS;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned FAC_COUNT_W = $clog2(FAC_DEPTH + 2);
  localparam int unsigned ELEM_COUNT_W = $clog2(ELEM_DEPTH + 2);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 2);
  localparam int unsigned EXP_ARITH_W = 10;
  localparam int signed SHIFT_MIN = -16;
  localparam int signed SHIFT_MAX = 63;
  localparam int signed NORM_SHIFT_MIN = -128;
  localparam int signed NORM_SHIFT_MAX = 127;
  localparam int signed COEF_BIAS = 15;
  localparam int unsigned EMAX_TOP = FP_BIAS - 1;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [MAT_IDX_W-1:0] row;
    logic [MAT_IDX_W-1:0] col;
    logic row_last;
    logic last;
    logic singular;
    logic norm;
    logic dl_write;
    logic signed [SHIFT_W-1:0] filter_exp;
  } mul_meta_t;

  typedef struct packed {
    logic [CPLX_FP_W-1:0] value;
    logic [GROUP_W-1:0] group;
    logic [MAT_IDX_W-1:0] row;
    logic [MAT_IDX_W-1:0] col;
    logic row_last;
    logic last;
  } scaled_t;

  typedef struct packed {
    logic signed [EXP_ARITH_W-1:0] fix_shift;
    logic signed [SHIFT_W-1:0] row_shift;
  } row_info_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [MAT_IDX_W-1:0] row;
    logic [MAT_IDX_W-1:0] col;
    logic last;
    logic signed [SHIFT_W-1:0] row_shift;
  } fix_meta_t;

  // a downlink inverse arrives twice, for the norm load and then for the write load, and only the
  // write load takes a factor
  logic dl_job;
  logic write_load_r;
  logic norm_load;
  logic use_fac;

  assign dl_job = i_job.dir == DIR_DL;
  assign norm_load = dl_job && !write_load_r;
  assign use_fac = !norm_load;

  // factors, kept per group until the second read-out
  logic fac_push;
  logic fac_pop;
  logic fac_head_valid;
  factor_t fac_head;
  logic [FAC_COUNT_W-1:0] fac_count;
  logic [FAC_COUNT_W-1:0] fac_groups_r;
  logic rd_fire;

  assign o_fac_ready = !i_term && 32'(fac_count) < FAC_DEPTH;
  assign fac_push = i_fac_valid && o_fac_ready;
  assign fac_pop = rd_fire && i_rd.row_last && use_fac;

  sq_fifo #(
      .DEPTH(FAC_DEPTH),
      .WIDTH($bits(factor_t))
  ) u_fac_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_push (fac_push),
      .i_data (i_fac),
      .i_pop  (fac_pop),
      .o_valid(fac_head_valid),
      .o_data (fac_head),
      .o_count(fac_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      fac_groups_r <= '0;
    end else begin
      fac_groups_r <= fac_groups_r + FAC_COUNT_W'(fac_push && i_fac.last)
          - FAC_COUNT_W'(rd_fire && i_rd.last && use_fac);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term || i_job_start) begin
      write_load_r <= 1'b0;
    end else if (rd_fire && i_rd.last && dl_job) begin
      write_load_r <= !write_load_r;
    end
  end

  // second read-out, taken only once the group's factors are complete
  logic [ELEM_COUNT_W-1:0] elem_count;
  logic [ELEM_COUNT_W-1:0] scale_inflight_r;
  logic elem_push;

  assign o_rd_ready = !i_term && (norm_load || fac_head_valid && fac_groups_r != '0)
      && 32'(elem_count) + 32'(scale_inflight_r) < ELEM_DEPTH;
  assign rd_fire = i_rd_valid && o_rd_ready;

  // fold the bias factor into the row
  mul_meta_t mul_meta_in;
  mul_meta_t mul_meta_r[FP_MUL_LAT];
  logic mul_valid_re;
  logic mul_valid_im;
  logic [FP_W-1:0] mul_re;
  logic [FP_W-1:0] mul_im;
  logic [FP_W-1:0] row_scale;

  // a product with 1 has the bits that the norm coefficients need
  assign row_scale = use_fac ? fac_head.scale : FP_ONE;
  assign mul_meta_in = '{
          group: i_rd.group,
          row: i_rd.row,
          col: i_rd.col,
          row_last: i_rd.row_last,
          last: i_rd.last,
          singular: i_rd.singular,
          norm: norm_load,
          dl_write: dl_job && write_load_r,
          filter_exp: use_fac ? fac_head.filter_exp : '0
      };

  sq_fp_mul u_scale_re (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_fire),
      .i_a(i_rd.value[FP_W-1:0]),
      .i_b(row_scale),
      .o_valid(mul_valid_re),
      .o_y(mul_re)
  );

  sq_fp_mul u_scale_im (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_fire),
      .i_a(i_rd.value[CPLX_FP_W-1:FP_W]),
      .i_b(row_scale),
      .o_valid(mul_valid_im),
      .o_y(mul_im)
  );

  always_ff @(posedge i_clk) begin
    mul_meta_r[0] <= mul_meta_in;
    for (int stage = 1; stage < FP_MUL_LAT; stage++) begin
      mul_meta_r[stage] <= mul_meta_r[stage-1];
    end
  end

  // row exponent
  mul_meta_t scaled_meta;
  logic [CPLX_FP_W-1:0] scaled_value;
  logic [FP_EXP_W-1:0] part_emax;
  logic [FP_EXP_W-1:0] row_emax_r;
  logic [FP_EXP_W-1:0] row_emax;
  logic signed [EXP_ARITH_W-1:0] row_exp;
  logic signed [EXP_ARITH_W-1:0] row_shift_wide;
  logic signed [SHIFT_W-1:0] row_shift;
  scaled_t scaled;
  row_info_t row_info;

  assign scaled_meta = mul_meta_r[FP_MUL_LAT-1];
  assign scaled_value = scaled_meta.singular ? '0 : {mul_im, mul_re};
  assign part_emax = scaled_value[FP_W-2-:FP_EXP_W] > scaled_value[CPLX_FP_W-2-:FP_EXP_W]
      ? scaled_value[FP_W-2-:FP_EXP_W] : scaled_value[CPLX_FP_W-2-:FP_EXP_W];
  assign row_emax = scaled_meta.col == '0 || part_emax > row_emax_r ? part_emax : row_emax_r;
  assign row_exp = row_emax == '0 ? '0 : EXP_ARITH_W'(EMAX_TOP) - EXP_ARITH_W'($signed(
      {1'b0, row_emax}
  ));
  assign row_shift_wide = EXP_ARITH_W'(COEF_BIAS) + row_exp - EXP_ARITH_W'(scaled_meta.filter_exp);

  always_comb begin
    if (scaled_meta.norm) begin
      if (row_exp < EXP_ARITH_W'(NORM_SHIFT_MIN)) begin
        row_shift = SHIFT_W'(NORM_SHIFT_MIN);
      end else if (row_exp > EXP_ARITH_W'(NORM_SHIFT_MAX)) begin
        row_shift = SHIFT_W'(NORM_SHIFT_MAX);
      end else begin
        row_shift = SHIFT_W'(row_exp);
      end
    end else if (row_shift_wide < EXP_ARITH_W'(SHIFT_MIN)) begin
      row_shift = SHIFT_W'(SHIFT_MIN);
    end else if (row_shift_wide > EXP_ARITH_W'(SHIFT_MAX)) begin
      row_shift = SHIFT_W'(SHIFT_MAX);
    end else begin
      row_shift = SHIFT_W'(row_shift_wide);
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_valid_re) begin
      row_emax_r <= row_emax;
    end
  end

  assign elem_push = mul_valid_re && !i_term;
  assign scaled = '{
          value: scaled_value,
          group: scaled_meta.group,
          row: scaled_meta.row,
          col: scaled_meta.col,
          row_last: scaled_meta.row_last,
          last: scaled_meta.last
      };
  assign row_info = '{fix_shift: row_exp + EXP_ARITH_W'(COEF_BIAS), row_shift: row_shift};

  // products in flight are counted to the multiplier output, which a termination does not clear
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_inflight_r <= '0;
    end else begin
      scale_inflight_r <= scale_inflight_r + ELEM_COUNT_W'(rd_fire) - ELEM_COUNT_W'(mul_valid_re);
    end
  end

  // rows wait here until their exponent is known
  logic elem_head_valid;
  scaled_t elem_head;
  logic elem_pop;
  logic row_head_valid;
  row_info_t row_head;
  logic [ELEM_COUNT_W-1:0] row_count;

  sq_fifo #(
      .DEPTH(ELEM_DEPTH),
      .WIDTH($bits(scaled_t))
  ) u_elem_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_push (elem_push),
      .i_data (scaled),
      .i_pop  (elem_pop),
      .o_valid(elem_head_valid),
      .o_data (elem_head),
      .o_count(elem_count)
  );

  sq_fifo #(
      .DEPTH(ELEM_DEPTH),
      .WIDTH($bits(row_info_t))
  ) u_row_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_push (elem_push && scaled_meta.row_last),
      .i_data (row_info),
      .i_pop  (elem_pop && elem_head.row_last),
      .o_valid(row_head_valid),
      .o_data (row_head),
      .o_count(row_count)
  );

  // conversion to 16 bits
  logic [OUT_COUNT_W-1:0] out_count;
  logic [OUT_COUNT_W-1:0] fix_inflight_r;
  fix_meta_t fix_meta_in;
  fix_meta_t fix_meta_out;
  logic fix_valid;
  logic fix_im_valid;
  logic signed [SAMPLE_W-1:0] fix_re;
  logic signed [SAMPLE_W-1:0] fix_im;
  logic out_push;
  logic out_pop;
  coef_t out_coef;

  assign elem_pop = !i_term && elem_head_valid && row_head_valid
      && 32'(out_count) + 32'(fix_inflight_r) < OUT_DEPTH;
  assign fix_meta_in = '{
          group: elem_head.group,
          row: elem_head.row,
          col: elem_head.col,
          last: elem_head.last,
          row_shift: row_head.row_shift
      };

  sq_cvt_f2fix #(
      .SHIFT_IN_W(EXP_ARITH_W),
      .META_W($bits(fix_meta_t))
  ) u_fix_re (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(elem_pop),
      .i_x(elem_head.value[FP_W-1:0]),
      .i_shift(row_head.fix_shift),
      .i_meta(fix_meta_in),
      .o_valid(fix_valid),
      .o_y(fix_re),
      .o_meta(fix_meta_out)
  );

  // the imaginary converter carries no metadata
  /* verilator lint_off UNUSEDSIGNAL */
  logic fix_im_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  sq_cvt_f2fix #(
      .SHIFT_IN_W(EXP_ARITH_W),
      .META_W(1)
  ) u_fix_im (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(elem_pop),
      .i_x(elem_head.value[CPLX_FP_W-1:FP_W]),
      .i_shift(row_head.fix_shift),
      .i_meta(1'b0),
      .o_valid(fix_im_valid),
      .o_y(fix_im),
      .o_meta(fix_im_meta)
  );

  assign out_push = fix_valid && !i_term;
  assign out_coef = '{
          group: fix_meta_out.group,
          row: fix_meta_out.row,
          col: fix_meta_out.col,
          value: {fix_im, fix_re},
          row_shift: fix_meta_out.row_shift,
          last: fix_meta_out.last
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_inflight_r <= '0;
    end else begin
      fix_inflight_r <= fix_inflight_r + OUT_COUNT_W'(elem_pop) - OUT_COUNT_W'(fix_valid);
    end
  end

  sq_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(coef_t))
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_push (out_push),
      .i_data (out_coef),
      .i_pop  (out_pop),
      .o_valid(o_coef_valid),
      .o_data (o_coef),
      .o_count(out_count)
  );

  assign out_pop = o_coef_valid && i_coef_ready;

  // group done once its last coefficient is taken
  logic done_valid_r;
  logic [GROUP_W-1:0] done_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= out_pop && o_coef.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_pop) begin
      done_group_r <= o_coef.group;
    end
  end

  assign o_coef_done_valid = done_valid_r;
  assign o_coef_done_group = done_group_r;

  // filter shift of each write-load row, in row order
  logic shift_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      shift_valid_r <= 1'b0;
    end else begin
      shift_valid_r <= elem_push && scaled_meta.row_last && scaled_meta.dl_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (elem_push && scaled_meta.row_last) begin
      o_shift <= '{
          group: scaled_meta.group,
          row: scaled_meta.row,
          last: scaled_meta.last,
          shift: row_shift
      };
    end
  end

  assign o_shift_valid = shift_valid_r;

  assign o_idle = fac_count == '0 && scale_inflight_r == '0 && elem_count == '0
      && fix_inflight_r == '0 && out_count == '0 && !done_valid_r && !shift_valid_r;

`ifndef SYNTHESIS
  coef_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_coef_valid && !i_coef_ready |=> o_coef_valid && $stable(
      o_coef
  ))
  else $error("sq_cvt_coef: coefficient changed while waiting");
  factor_matches_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      rd_fire && use_fac |-> fac_head.group == i_rd.group && fac_head.row == i_rd.row
      && (fac_head.last == i_rd.last || !i_rd.row_last))
  else $error("sq_cvt_coef: read-out row without its factor");
  rows_follow_elements :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term) row_count <= elem_count)
  else $error("sq_cvt_coef: row queue ahead of its elements");
  scale_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid_re == mul_valid_im)
  else $error("sq_cvt_coef: scale multipliers out of step");
  no_result_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !mul_valid_re && !mul_valid_im && !fix_valid && !fix_im_valid)
  else $error("sq_cvt_coef: multiplier or converter result while idle");
  inflight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(scale_inflight_r) <= FP_MUL_LAT && 32'(fix_inflight_r) <= OUT_DEPTH)
  else $error("sq_cvt_coef: more results in flight than the pipelines hold");
  fix_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fix_valid == fix_im_valid)
  else $error("sq_cvt_coef: converters out of step");
`endif

endmodule
