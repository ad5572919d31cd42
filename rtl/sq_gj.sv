module sq_gj
  import sq_pkg::*;
  import sq_gj_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    // verilator lint_off UNUSEDSIGNAL
    // only the direction and the retry allowance are read
    input job_t i_job,
    // verilator lint_on UNUSEDSIGNAL
    input logic i_job_start,

    // loading
    input logic i_mat_valid,
    input gj_mat_t i_mat,
    output logic o_mat_ready,
    input logic i_elem_valid,
    input gj_elem_t i_elem,
    output logic o_elem_ready,

    // read-out
    output logic   o_rd_post_valid,
    output logic   o_rd_cvt_valid,
    output gj_rd_t o_rd,
    input  logic   i_rd_post_ready,
    input  logic   i_rd_cvt_ready,

    // retry request
    output logic o_retry_valid,
    output gj_retry_t o_retry,
    input logic i_retry_ready,

    output logic o_mat_free_valid,
    output logic [MAT_SLOT_W-1:0] o_mat_free_slot,
    output logic [2:0] o_lanes_busy,
    output logic o_retry_event,
    output logic o_idle
);

  localparam int unsigned GRP_MAX = GJ_MAX_N / LANES;
  localparam int unsigned GRP_W = $clog2(GRP_MAX);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned WORD_W = $clog2(GJ_MAX_N * GJ_MAX_N / LANES);

  if (LANES != 2 && LANES != 4) begin : g_lanes_check
    $error("sq_gj needs 2 or 4 lanes");
  end

  typedef struct packed {
    logic [MAT_SLOT_W-1:0] slot;
    logic [MAT_IDX_W-1:0] row;
    logic [GRP_W-1:0] grp;
    logic [LANES-1:0] mask;
    logic norm;
    logic first;
    logic [LANE_W-1:0] pivot_lane;
    logic cand;
    logic [LANE_W-1:0] cand_lane;
  } lane_op_t;

  typedef struct packed {
    logic [MAT_SLOT_W-1:0] slot;
    logic [MAT_IDX_W-1:0]  row;
  } cand_tag_t;

  // slot interface
  gj_slot_state_e [GJ_SLOTS-1:0] slot_state;
  gj_mat_t [GJ_SLOTS-1:0] slot_hdr;
  logic [GJ_SLOTS-1:0] slot_zero;
  logic [GJ_SLOTS-1:0][MAT_IDX_W-1:0] slot_step;
  logic [GJ_SLOTS-1:0][GJ_MAX_N-1:0] slot_pivoted;
  logic [GJ_SLOTS-1:0] slot_issue_req;
  logic [GJ_SLOTS-1:0] slot_issue_norm;
  logic [GJ_SLOTS-1:0][MAT_IDX_W-1:0] slot_issue_row;
  logic [GJ_SLOTS-1:0][GRP_W-1:0] slot_issue_grp;
  logic [GJ_SLOTS-1:0] slot_pivot_req;
  logic [GJ_SLOTS-1:0][FP_W-1:0] slot_pivot_mag;
  logic [GJ_SLOTS-1:0][FP_W-1:0] slot_thresh;
  logic [GJ_SLOTS-1:0][CPLX_FP_W-1:0] slot_pivot_value;
  logic [GJ_SLOTS-1:0] slot_retry_req;
  logic [GJ_SLOTS-1:0][GJ_MAX_N-1:0][MAT_IDX_W-1:0] slot_perm;
  logic [GJ_SLOTS-1:0][GJ_MAX_N-1:0][MAT_IDX_W-1:0] slot_invperm;
  logic [GJ_SLOTS-1:0][GJ_MAX_N-1:0][CPLX_FP_W-1:0] slot_pivrow;
  logic [GJ_SLOTS-1:0] slot_free;
  logic [GJ_SLOTS-1:0] slot_open;

  logic [GJ_SLOTS-1:0] hdr_valid;
  logic [GJ_SLOTS-1:0] elem_valid;
  logic [GJ_SLOTS-1:0] cand_valid;
  logic [GJ_SLOTS-1:0][MAT_IDX_W-1:0] cand_row;
  logic [GJ_SLOTS-1:0][FP_W-1:0] cand_mag;
  logic [GJ_SLOTS-1:0][CPLX_FP_W-1:0] cand_value;
  logic [GJ_SLOTS-1:0] issue_grant;
  logic [GJ_SLOTS-1:0] retire;
  logic [GJ_SLOTS-1:0] pivrow_we;
  logic [GJ_SLOTS-1:0] pivot_grant;
  logic [GJ_SLOTS-1:0] pivot_fail;
  logic [GJ_SLOTS-1:0] inv_valid;
  logic [GJ_SLOTS-1:0] retry_grant;
  logic [GJ_SLOTS-1:0] decide;
  logic [GJ_SLOTS-1:0] read_start;
  logic [GJ_SLOTS-1:0] read_end;

  // loading
  logic mat_accept;
  logic elem_accept;
  logic load_we;
  logic load_cand;
  logic load_mag_valid;
  logic [FP_W-1:0] load_mag;
  logic [CPLX_FP_W-1:0] load_mag_value;
  cand_tag_t load_mag_tag;

  // lanes
  logic [MAT_SLOT_W-1:0] issue_slot;
  logic issue_any;
  lane_op_t issue_op;
  logic [MAT_DIM_W-1:0] issue_dim;
  logic [MAT_IDX_W-1:0] issue_step;
  logic [MAT_DIM_W-1:0] issue_next_col;
  logic s1_valid_r;
  lane_op_t s1_op_r;
  logic s2_valid_r;
  lane_op_t s2_op_r;
  logic [LANES-1:0][CPLX_FP_W-1:0] s2_b_r;
  logic [LANES-1:0][CPLX_FP_W-1:0] s2_ram;
  logic [CPLX_FP_W-1:0] s2_mult;
  logic [GJ_SLOTS-1:0][CPLX_FP_W-1:0] mult_r;
  logic s3_valid_r;
  lane_op_t s3_op_r;
  logic [LANES-1:0][CPLX_FP_W-1:0] s3_a_r;
  logic [LANES-1:0][CPLX_FP_W-1:0] s3_b_r;
  logic [LANES-1:0][CPLX_FP_W-1:0] s3_c_r;
  logic [LANES-1:0] lane_out_valid;
  logic [LANES-1:0][CPLX_FP_W-1:0] lane_y;
  logic out_valid;
  lane_op_t out_op;
  logic [CPLX_FP_W-1:0] out_inv;
  logic wb_valid_r;
  // first and pivot_lane are not needed after the lanes
  /* verilator lint_off UNUSEDSIGNAL */
  lane_op_t wb_op_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0][CPLX_FP_W-1:0] wb_data_r;
  logic lane_mag_valid;
  logic [FP_W-1:0] lane_mag;
  logic [CPLX_FP_W-1:0] lane_mag_value;
  cand_tag_t lane_mag_tag;
  logic retire_valid;
  logic [MAT_SLOT_W-1:0] retire_slot;

  // pivot unit
  logic fail_valid;
  logic [MAT_SLOT_W-1:0] fail_slot;
  logic inv_any;
  logic [MAT_SLOT_W-1:0] inv_slot;
  logic [CPLX_FP_W-1:0] inv;

  // retry
  logic retry_valid_r;
  logic [MAT_SLOT_W-1:0] retry_slot_r;
  logic [GJ_SLOTS-1:0] retry_pick;
  logic [MAT_SLOT_W-1:0] retry_pick_index;
  logic retry_take;

  // first outcomes in tag order
  logic [GTAG_W-1:0] first_tag_r;
  logic [GJ_SLOTS-1:0] counted_r;
  logic [GJ_SLOTS-1:0] first_ready;
  logic [MAT_SLOT_W-1:0] first_pick;
  logic first_take;
  logic first_failed;
  logic allow;
  logic [RETRY_MAX_W-1:0] grants_r;

  // retirement
  logic [GTAG_W-1:0] next_tag_r;
  logic tag_sync_r;
  logic [GJ_SLOTS-1:0] retire_ready;
  logic [MAT_SLOT_W-1:0] retire_pick;
  logic retire_start;
  logic engine_empty;
  logic rd_busy;
  logic [MAT_SLOT_W-1:0] rd_slot;
  logic rd_done;
  logic out_re;
  logic [LANE_W-1:0] out_bank;
  logic [WORD_W-1:0] out_addr;
  logic [CPLX_FP_W-1:0] out_rdata;

  // slots

  for (genvar slot = 0; slot < GJ_SLOTS; slot++) begin : g_slot
    sq_gj_slot #(
        .LANES(LANES),
        .LOAD_DRAIN(GJ_MAG2_LAT + 1)
    ) u_slot (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_term(i_term),
        .i_hdr_valid(hdr_valid[slot]),
        .i_hdr(i_mat),
        .i_elem_valid(elem_valid[slot]),
        .i_elem_last(i_elem.last),
        .i_cand_valid(cand_valid[slot]),
        .i_cand_row(cand_row[slot]),
        .i_cand_mag(cand_mag[slot]),
        .i_cand_value(cand_value[slot]),
        .i_issue_grant(issue_grant[slot]),
        .i_retire(retire[slot]),
        .i_pivrow_we(pivrow_we[slot]),
        .i_pivrow_grp(wb_op_r.grp),
        .i_pivrow_mask(wb_op_r.mask),
        .i_pivrow_data(wb_data_r),
        .i_pivot_grant(pivot_grant[slot]),
        .i_pivot_fail(pivot_fail[slot]),
        .i_inv_valid(inv_valid[slot]),
        .i_inv(inv),
        .i_decide(decide[slot]),
        .i_allow(allow),
        .i_retry_grant(retry_grant[slot]),
        .i_read_start(read_start[slot]),
        .i_read_end(read_end[slot]),
        .o_state(slot_state[slot]),
        .o_hdr(slot_hdr[slot]),
        .o_zero(slot_zero[slot]),
        .o_step(slot_step[slot]),
        .o_pivoted(slot_pivoted[slot]),
        .o_issue_req(slot_issue_req[slot]),
        .o_issue_norm(slot_issue_norm[slot]),
        .o_issue_row(slot_issue_row[slot]),
        .o_issue_grp(slot_issue_grp[slot]),
        .o_pivot_req(slot_pivot_req[slot]),
        .o_pivot_mag(slot_pivot_mag[slot]),
        .o_pivot_value(slot_pivot_value[slot]),
        .o_retry_req(slot_retry_req[slot]),
        .o_perm(slot_perm[slot]),
        .o_invperm(slot_invperm[slot]),
        .o_pivrow(slot_pivrow[slot])
    );

    assign slot_thresh[slot] = slot_hdr[slot].thresh;
    assign slot_free[slot] = (slot_state[slot] == SLOT_FREE);
    assign slot_open[slot] = i_mat.retry ? slot_state[slot] == SLOT_RELOAD : slot_free[slot];
    assign hdr_valid[slot] = mat_accept && (i_mat.mat_slot == MAT_SLOT_W'(slot));
    assign elem_valid[slot] = elem_accept && (i_elem.mat_slot == MAT_SLOT_W'(slot));
    assign retire[slot] = (retire_valid && (retire_slot == MAT_SLOT_W'(slot))) || pivrow_we[slot];
    assign pivrow_we[slot] = wb_valid_r && wb_op_r.norm && (wb_op_r.slot == MAT_SLOT_W'(slot));
    assign pivot_fail[slot] = fail_valid && (fail_slot == MAT_SLOT_W'(slot));
    assign inv_valid[slot] = inv_any && (inv_slot == MAT_SLOT_W'(slot));
    assign retry_grant[slot] = retry_take && (retry_slot_r == MAT_SLOT_W'(slot));
    assign decide[slot] = first_take && first_failed && (first_pick == MAT_SLOT_W'(slot));
    assign read_start[slot] = retire_start && (retire_pick == MAT_SLOT_W'(slot));
    assign read_end[slot] = rd_done && (rd_slot == MAT_SLOT_W'(slot));

    // loading and the lanes never serve one slot in the same cycle
    always_comb begin
      cand_valid[slot] = 1'b0;
      cand_row[slot]   = load_mag_tag.row;
      cand_mag[slot]   = load_mag;
      cand_value[slot] = load_mag_value;
      if (lane_mag_valid && (lane_mag_tag.slot == MAT_SLOT_W'(slot))) begin
        cand_valid[slot] = 1'b1;
        cand_row[slot]   = lane_mag_tag.row;
        cand_mag[slot]   = lane_mag;
        cand_value[slot] = lane_mag_value;
      end else if (load_mag_valid && (load_mag_tag.slot == MAT_SLOT_W'(slot))) begin
        cand_valid[slot] = 1'b1;
      end
    end
  end

  // loading

  assign o_mat_ready = !i_term && slot_open[i_mat.mat_slot];
  assign o_elem_ready = !i_term;
  assign mat_accept = i_mat_valid && o_mat_ready;
  assign elem_accept = i_elem_valid && o_elem_ready;
  assign load_we = elem_accept && !slot_zero[i_elem.mat_slot];
  assign load_cand = load_we && (i_elem.col == '0);

  sq_gj_mag2 #(
      .SIDE_W($bits(cand_tag_t))
  ) u_load_mag2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_valid(load_cand),
      .i_value(i_elem.value),
      .i_side ({i_elem.mat_slot, i_elem.row}),
      .o_valid(load_mag_valid),
      .o_mag  (load_mag),
      .o_value(load_mag_value),
      .o_side (load_mag_tag)
  );

  // issue

  sq_gj_rr #(
      .N(GJ_SLOTS)
  ) u_issue_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(slot_issue_req),
      .i_advance(1'b1),
      .o_grant(issue_grant),
      .o_index(issue_slot)
  );

  assign issue_any = slot_issue_req != '0;
  assign issue_dim = slot_hdr[issue_slot].dim;
  assign issue_step = slot_step[issue_slot];
  assign issue_next_col = MAT_DIM_W'(issue_step) + 1'b1;

  always_comb begin
    issue_op.slot = issue_slot;
    issue_op.row = slot_issue_row[issue_slot];
    issue_op.grp = slot_issue_grp[issue_slot];
    issue_op.norm = slot_issue_norm[issue_slot];
    issue_op.first = (issue_op.grp == GRP_W'(issue_step >> LANE_W));
    issue_op.pivot_lane = issue_step[LANE_W-1:0];
    issue_op.cand_lane = issue_next_col[LANE_W-1:0];
    issue_op.cand = !issue_op.norm && (issue_next_col < issue_dim) &&
        (issue_op.grp == GRP_W'(issue_next_col >> LANE_W)) &&
        !slot_pivoted[issue_slot][issue_op.row];
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      issue_op.mask[lane] = (MAT_DIM_W'({issue_op.grp, LANE_W'(lane)}) < issue_dim);
    end
  end

  // s1 storage read and pivot row operands
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue_any;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r <= issue_op;
    s2_op_r <= s1_op_r;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (s1_op_r.norm) begin
        s2_b_r[lane] <= slot_pivrow[s1_op_r.slot][slot_step[s1_op_r.slot]];
      end else begin
        s2_b_r[lane] <= slot_pivrow[s1_op_r.slot][{s1_op_r.grp, LANE_W'(lane)}];
      end
    end
  end

  // s2 multiplier capture, from the group holding column k, which is issued first in its row
  assign s2_mult = s2_op_r.first ? s2_ram[s2_op_r.pivot_lane] : mult_r[s2_op_r.slot];

  always_ff @(posedge i_clk) begin
    if (s2_valid_r && !s2_op_r.norm && s2_op_r.first) begin
      mult_r[s2_op_r.slot] <= s2_mult;
    end
    s3_op_r <= s2_op_r;
    s3_b_r  <= s2_b_r;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (s2_op_r.norm) begin
        s3_a_r[lane] <= s2_ram[lane];
        s3_c_r[lane] <= GJ_CPLX_NEG_ZERO;
      end else begin
        s3_a_r[lane] <= s2_mult;
        if (s2_op_r.first && (LANE_W'(lane) == s2_op_r.pivot_lane)) begin
          s3_c_r[lane] <= GJ_CPLX_ZERO;
        end else begin
          s3_c_r[lane] <= s2_ram[lane];
        end
      end
    end
  end

  // s3 lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sq_fp_cmsub u_cmsub (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(s3_valid_r && s3_op_r.mask[lane]),
        .i_c(s3_c_r[lane]),
        .i_a(s3_a_r[lane]),
        .i_b(s3_b_r[lane]),
        .o_valid(lane_out_valid[lane]),
        .o_y(lane_y[lane])
    );
  end

  sq_gj_pipe #(
      .WIDTH($bits(lane_op_t)),
      .DEPTH(FP_CMSUB_LAT)
  ) u_lane_side (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_valid(s3_valid_r),
      .i_data (s3_op_r),
      .o_valid(out_valid),
      .o_data (out_op)
  );

  // cmul(a, inv) is the negated cmsub(-0, a, inv) bit for bit, and column k takes inv itself
  assign out_inv = slot_pivrow[out_op.slot][slot_step[out_op.slot]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      wb_valid_r <= 1'b0;
    end else begin
      wb_valid_r <= out_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wb_op_r <= out_op;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (!out_op.norm) begin
        wb_data_r[lane] <= lane_y[lane];
      end else if (out_op.first && (LANE_W'(lane) == out_op.pivot_lane)) begin
        wb_data_r[lane] <= out_inv;
      end else begin
        wb_data_r[lane] <= cplx_neg(lane_y[lane]);
      end
    end
  end

  // write-back and the candidates of column k+1, normalization groups retire at once
  sq_gj_mag2 #(
      .SIDE_W($bits(cand_tag_t))
  ) u_lane_mag2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_valid(wb_valid_r && wb_op_r.cand),
      .i_value(wb_data_r[wb_op_r.cand_lane]),
      .i_side ({wb_op_r.slot, wb_op_r.row}),
      .o_valid(lane_mag_valid),
      .o_mag  (lane_mag),
      .o_value(lane_mag_value),
      .o_side (lane_mag_tag)
  );

  sq_gj_pipe #(
      .WIDTH(MAT_SLOT_W),
      .DEPTH(GJ_MAG2_LAT)
  ) u_retire (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_valid(wb_valid_r && !wb_op_r.norm),
      .i_data (wb_op_r.slot),
      .o_valid(retire_valid),
      .o_data (retire_slot)
  );

  // storage

  sq_gj_store #(
      .LANES(LANES)
  ) u_store (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_lane_re(s1_valid_r),
      .i_lane_rslot(s1_op_r.slot),
      .i_lane_raddr({s1_op_r.row, s1_op_r.grp}),
      .o_lane_rdata(s2_ram),
      .i_lane_we(wb_valid_r),
      .i_lane_wslot(wb_op_r.slot),
      .i_lane_waddr({wb_op_r.row, wb_op_r.grp}),
      .i_lane_wmask(wb_op_r.mask),
      .i_lane_wdata(wb_data_r),
      .i_load_we(load_we),
      .i_load_slot(i_elem.mat_slot),
      .i_load_bank(i_elem.col[LANE_W-1:0]),
      .i_load_addr({i_elem.row, i_elem.col[MAT_IDX_W-1:LANE_W]}),
      .i_load_data(i_elem.value),
      .i_out_re(out_re),
      .i_out_slot(rd_slot),
      .i_out_bank(out_bank),
      .i_out_addr(out_addr),
      .o_out_rdata(out_rdata)
  );

  // pivot test and inverse pivot

  sq_gj_pivot u_pivot (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_req(slot_pivot_req),
      .i_mag(slot_pivot_mag),
      .i_thresh(slot_thresh),
      .i_value(slot_pivot_value),
      .o_grant(pivot_grant),
      .o_fail_valid(fail_valid),
      .o_fail_slot(fail_slot),
      .o_inv_valid(inv_any),
      .o_inv_slot(inv_slot),
      .o_inv(inv)
  );

  // retry allowance, decided in tag order

  // Failed first inversions finish out of tag order, so a failure is decided only when the
  // pointer reaches its tag, which it does once every earlier tag has its first outcome.
  always_comb begin
    first_pick = '0;
    for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
      first_ready[slot] = tag_sync_r && !counted_r[slot] && !slot_hdr[slot].retry &&
          ((slot_state[slot] == SLOT_DONE) || (slot_state[slot] == SLOT_FAIL)) &&
          (slot_hdr[slot].tag == first_tag_r);
      if (first_ready[slot]) begin
        first_pick = MAT_SLOT_W'(slot);
      end
    end
  end

  assign first_take = (first_ready != '0) && !i_term;
  assign first_failed = slot_state[first_pick] == SLOT_FAIL;
  assign allow = grants_r < i_job.retry_max;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      first_tag_r <= '0;
      counted_r   <= '0;
    end else begin
      if (mat_accept && engine_empty) begin
        first_tag_r <= i_mat.tag;
      end else if (first_take) begin
        first_tag_r <= first_tag_r + 1'b1;
      end
      for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
        if (hdr_valid[slot] && !i_mat.retry) begin
          counted_r[slot] <= 1'b0;
        end else if (first_take && (first_pick == MAT_SLOT_W'(slot))) begin
          counted_r[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term || i_job_start) begin
      grants_r <= '0;
    end else if (first_take && first_failed && allow) begin
      grants_r <= grants_r + 1'b1;
    end
  end

  // retry request, held until accepted

  sq_gj_rr #(
      .N(GJ_SLOTS)
  ) u_retry_arb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req(slot_retry_req & {GJ_SLOTS{!retry_valid_r}}),
      .i_advance(!retry_valid_r),
      .o_grant(retry_pick),
      .o_index(retry_pick_index)
  );

  assign retry_take = retry_valid_r && i_retry_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      retry_valid_r <= 1'b0;
      retry_slot_r  <= '0;
    end else if (!retry_valid_r) begin
      retry_valid_r <= retry_pick != '0;
      retry_slot_r  <= retry_pick_index;
    end else if (i_retry_ready) begin
      retry_valid_r <= 1'b0;
    end
  end

  assign o_retry_valid = retry_valid_r;
  assign o_retry.group = slot_hdr[retry_slot_r].group;
  assign o_retry.mat_slot = retry_slot_r;
  // a retry taken in the cycle of a termination never runs its Gram pass, so it is not counted
  assign o_retry_event = retry_take && !i_term;

  // retirement in tag order

  assign engine_empty = slot_free == '1;

  always_comb begin
    retire_pick = '0;
    for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
      retire_ready[slot] = tag_sync_r && counted_r[slot] && (slot_state[slot] == SLOT_DONE) &&
          (slot_hdr[slot].tag == next_tag_r);
      if (retire_ready[slot]) begin
        retire_pick = MAT_SLOT_W'(slot);
      end
    end
  end

  assign retire_start = !rd_busy && (retire_ready != '0) && !i_term;

  // the tag sequence restarts from the first header that finds the engine empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      next_tag_r <= '0;
      tag_sync_r <= 1'b0;
    end else if (mat_accept && engine_empty) begin
      next_tag_r <= i_mat.tag;
      tag_sync_r <= 1'b1;
    end else if (rd_done) begin
      next_tag_r <= next_tag_r + 1'b1;
    end
  end

  sq_gj_rdout #(
      .LANES(LANES)
  ) u_rdout (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_start(retire_start),
      .i_slot(retire_pick),
      .i_hdr(slot_hdr[retire_pick]),
      .i_zero(slot_zero[retire_pick]),
      .i_dl(i_job.dir == DIR_DL),
      .o_busy(rd_busy),
      .o_slot(rd_slot),
      .o_done(rd_done),
      .i_perm(slot_perm[rd_slot]),
      .i_invperm(slot_invperm[rd_slot]),
      .o_re(out_re),
      .o_bank(out_bank),
      .o_addr(out_addr),
      .i_rdata(out_rdata),
      .o_rd(o_rd),
      .o_post_valid(o_rd_post_valid),
      .o_cvt_valid(o_rd_cvt_valid),
      .i_post_ready(i_rd_post_ready),
      .i_cvt_ready(i_rd_cvt_ready)
  );

  assign o_mat_free_valid = rd_done && !i_term;
  assign o_mat_free_slot  = rd_slot;

  // status

  always_comb begin
    o_lanes_busy = '0;
    if (s3_valid_r) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        o_lanes_busy = o_lanes_busy + 3'(s3_op_r.mask[lane]);
      end
    end
  end

  assign o_idle = engine_empty;

  // tag order helpers for the assertions and the formal proof, which reads with SYNTHESIS
`ifdef FORMAL
  `define SQ_GJ_ORDER_HELPERS
`endif
`ifndef SYNTHESIS
  `define SQ_GJ_ORDER_HELPERS
`endif

`ifdef SQ_GJ_ORDER_HELPERS
  logic outcome_valid_r;
  logic [GTAG_W-1:0] outcome_tag_r;
  logic [RETRY_MAX_W-1:0] retries_taken_r;
  logic outcome_skipped;
  logic order_valid_r;
  logic [GTAG_W-1:0] order_tag_r;
  logic hdr_order_valid_r;
  logic [GTAG_W-1:0] hdr_order_tag_r;
  logic [GTAG_W-1:0] retire_tag;

  assign retire_tag = slot_hdr[retire_pick].tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      order_valid_r <= 1'b0;
      order_tag_r <= '0;
      hdr_order_valid_r <= 1'b0;
      hdr_order_tag_r <= '0;
    end else begin
      if (mat_accept && engine_empty) begin
        order_valid_r <= 1'b0;
      end else if (retire_start) begin
        order_valid_r <= 1'b1;
        order_tag_r   <= retire_tag;
      end
      if (mat_accept && !i_mat.retry) begin
        hdr_order_valid_r <= 1'b1;
        hdr_order_tag_r   <= i_mat.tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      outcome_valid_r <= 1'b0;
      outcome_tag_r   <= '0;
    end else if (mat_accept && engine_empty) begin
      outcome_valid_r <= 1'b0;
    end else if (first_take) begin
      outcome_valid_r <= 1'b1;
      outcome_tag_r   <= slot_hdr[first_pick].tag;
    end
  end

  // every first attempt not yet counted is at the pointer or after it
  always_comb begin
    outcome_skipped = 1'b0;
    for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
      if (!slot_free[slot] && !slot_hdr[slot].retry && !counted_r[slot] && tag_sync_r &&
          (GTAG_W'(slot_hdr[slot].tag - first_tag_r) >= GTAG_W'(GJ_SLOTS))) begin
        outcome_skipped = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term || i_job_start) begin
      retries_taken_r <= '0;
    end else if (retry_take) begin
      retries_taken_r <= retries_taken_r + 1'b1;
    end
  end
  `undef SQ_GJ_ORDER_HELPERS
`endif

`ifdef FORMAL
  // tag window helpers
  logic retire_skipped;
  logic [MAT_SLOT_W:0] retry_waiting;
  logic [MAT_SLOT_W:0] live;
  logic [MAT_SLOT_W:0] reading;
  logic [GTAG_W-1:0] window;
  logic [GTAG_W-1:0] decided;
  logic off_window;
  logic tag_repeated;

  assign window  = hdr_order_tag_r - next_tag_r;
  assign decided = first_tag_r - next_tag_r;

  // live tags fill the window from the retirement pointer to the last header, once each, and
  // the first-outcome pointer splits them into decided and undecided ones
  always_comb begin
    retire_skipped = 1'b0;
    retry_waiting = '0;
    live = '0;
    reading = '0;
    off_window = 1'b0;
    tag_repeated = 1'b0;
    for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
      reading = reading + (MAT_SLOT_W + 1)'(slot_state[slot] == SLOT_READ);
      if (!slot_free[slot]) begin
        live = live + 1'b1;
        if (GTAG_W'(slot_hdr[slot].tag - next_tag_r) > window ||
            counted_r[slot] != (GTAG_W'(slot_hdr[slot].tag - next_tag_r) < decided) ||
            !counted_r[slot] && (slot_hdr[slot].retry || slot_state[slot] == SLOT_READ ||
            slot_state[slot] == SLOT_RETRY || slot_state[slot] == SLOT_RELOAD)) begin
          off_window = 1'b1;
        end
        for (int unsigned other = slot + 1; other < GJ_SLOTS; other++) begin
          if (!slot_free[other] && slot_hdr[other].tag == slot_hdr[slot].tag) begin
            tag_repeated = 1'b1;
          end
        end
      end
    end
    for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
      if (!slot_free[slot] && tag_sync_r &&
          (GTAG_W'(slot_hdr[slot].tag - next_tag_r) >= GTAG_W'(GJ_SLOTS))) begin
        retire_skipped = 1'b1;
      end
      retry_waiting = retry_waiting + (MAT_SLOT_W + 1)'(slot_state[slot] == SLOT_RETRY);
    end
  end

  // allowance of the job that started last
  logic [RETRY_MAX_W-1:0] job_retry_max_r;

  always_ff @(posedge i_clk) begin
    if (i_job_start) begin
      job_retry_max_r <= i_job.retry_max;
    end
  end

  // the job queue loads other descriptors into i_job only while the engine is empty
  job_held :
  assume property (@(posedge i_clk) !i_rst_n || engine_empty ||
                   (i_job.retry_max == job_retry_max_r));

  // the sequencer sends first attempts in tag order, from any tag when the engine is empty
  headers_in_order :
  assume property (@(posedge i_clk) !(i_rst_n && mat_accept && !i_mat.retry && !engine_empty &&
                                      hdr_order_valid_r) || (i_mat.tag == hdr_order_tag_r + 1'b1));

  formal_retire_in_tag_order :
  assert property (@(posedge i_clk) !(i_rst_n && retire_start && order_valid_r) ||
                   (retire_tag == order_tag_r + 1'b1));
  formal_retire_none_skipped :
  assert property (@(posedge i_clk) !i_rst_n || !retire_skipped);
  formal_outcome_in_tag_order :
  assert property (@(posedge i_clk) !(i_rst_n && first_take && outcome_valid_r) ||
                   (slot_hdr[first_pick].tag == outcome_tag_r + 1'b1));
  formal_outcome_none_skipped :
  assert property (@(posedge i_clk) !i_rst_n || !outcome_skipped);
  formal_retire_after_outcome :
  assert property (@(posedge i_clk) !(i_rst_n && retire_start) || counted_r[retire_pick]);
  formal_grants_within_allowance :
  assert property (@(posedge i_clk) !i_rst_n || engine_empty || (grants_r <= i_job.retry_max));
  formal_grants_within_job :
  assert property (@(posedge i_clk) !i_rst_n || (grants_r <= job_retry_max_r));
  formal_retries_within_grants :
  assert property (@(posedge i_clk) !i_rst_n || (retries_taken_r <= grants_r));
  formal_grants_counted :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (grants_r == retries_taken_r + RETRY_MAX_W'(retry_waiting)));
  formal_live_window :
  assert property (@(posedge i_clk) !i_rst_n || engine_empty ||
                   (tag_sync_r && hdr_order_valid_r && 32'(window) + 1 == 32'(live) &&
                    decided <= window + 1'b1 && !off_window && !tag_repeated));
  formal_one_read :
  assert property (@(posedge i_clk) !i_rst_n || (rd_busy ? reading == 1'b1 &&
                   slot_state[rd_slot] == SLOT_READ && slot_hdr[rd_slot].tag == next_tag_r &&
                   (!order_valid_r || next_tag_r == order_tag_r) : reading == '0 &&
                   (!order_valid_r || next_tag_r == order_tag_r + 1'b1)));
  formal_outcome_pointer :
  assert property (@(posedge i_clk) !(i_rst_n && outcome_valid_r) ||
                   (first_tag_r == outcome_tag_r + 1'b1));
  formal_retry_slot_waits :
  assert property (@(posedge i_clk) !(i_rst_n && retry_valid_r) ||
                   (slot_state[retry_slot_r] == SLOT_RETRY));
`endif

`ifndef SYNTHESIS
  // slots that entered RETRY and have had no retry event since
  logic [GJ_SLOTS-1:0] in_retry_r;
  logic [GJ_SLOTS-1:0] retry_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      in_retry_r   <= '0;
      retry_owed_r <= '0;
    end else begin
      for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
        in_retry_r[slot] <= slot_state[slot] == SLOT_RETRY;
        if (o_retry_event && o_retry.mat_slot == MAT_SLOT_W'(slot)) begin
          retry_owed_r[slot] <= 1'b0;
        end else if (slot_state[slot] == SLOT_RETRY && !in_retry_r[slot]) begin
          retry_owed_r[slot] <= 1'b1;
        end
      end
    end
  end

  retire_in_tag_order :
  assert property (@(posedge i_clk) !(i_rst_n && retire_start && order_valid_r) ||
                   (retire_tag == order_tag_r + 1'b1))
  else $error("sq_gj retirement out of tag order");
  retire_in_tag_order_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    retire_start && order_valid_r |-> retire_tag == order_tag_r + 1'b1)
  else $error("sq_gj retirement out of tag order");
  outcome_in_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    first_take && outcome_valid_r |-> slot_hdr[first_pick].tag == outcome_tag_r + 1'b1)
  else $error("sq_gj first outcome taken out of tag order");
  outcome_one_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(first_ready))
  else $error("sq_gj two slots hold the tag of the next first outcome");
  retire_after_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    retire_start |-> counted_r[retire_pick])
  else $error("sq_gj retirement ahead of the first-outcome pointer");
  // the job queue also loads refused descriptors into i_job, but only while the engine is empty
  grants_within_allowance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    !engine_empty |-> grants_r <= i_job.retry_max)
  else $error("sq_gj more retries granted than the job allows");
  outcome_none_skipped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term) !outcome_skipped)
  else $error("sq_gj first-outcome pointer passed a tag that was not decided");
  retries_within_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term || i_job_start)
    retries_taken_r <= grants_r)
  else $error("sq_gj retry request without a grant");
  retire_one_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(retire_ready))
  else $error("sq_gj two finished slots hold the retiring tag");
  headers_in_tag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    mat_accept && !i_mat.retry && !engine_empty && hdr_order_valid_r |->
    i_mat.tag == hdr_order_tag_r + 1'b1)
  else $error("sq_gj headers out of tag order");
  header_only_for_open_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    i_mat_valid |-> slot_open[i_mat.mat_slot])
  else $error("sq_gj header does not match the state of its slot");
  element_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    elem_accept |-> (MAT_DIM_W'(i_elem.row) < slot_hdr[i_elem.mat_slot].dim) &&
    (MAT_DIM_W'(i_elem.col) < slot_hdr[i_elem.mat_slot].dim))
  else $error("sq_gj element outside its matrix");
  load_not_on_lane_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    load_we && wb_valid_r |-> i_elem.mat_slot != wb_op_r.slot)
  else $error("sq_gj load and write-back on one slot");
  read_out_not_on_lane_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    out_re && s1_valid_r |-> rd_slot != s1_op_r.slot)
  else $error("sq_gj read-out and lanes on one slot");
  lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    out_valid |-> (lane_out_valid & out_op.mask) == out_op.mask)
  else $error("sq_gj lane result missing at the expected latency");
  retry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    o_retry_valid && !i_retry_ready |=> o_retry_valid && $stable(
      o_retry
  ))
  else $error("sq_gj retry request dropped or changed before acceptance");
  retry_event_reloads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retry_event |=> slot_state[$past(
      o_retry.mat_slot
  )] == SLOT_RELOAD)
  else $error("sq_gj accepted retry did not move its slot to RELOAD");
  retry_event_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_retry_event |-> retry_owed_r[o_retry.mat_slot])
  else $error("sq_gj second retry event for one entry of a slot into RETRY");
  free_only_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    o_mat_free_valid |-> slot_state[o_mat_free_slot] == SLOT_READ)
  else $error("sq_gj slot freed twice");
  read_out_one_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_rd_post_valid && o_rd_cvt_valid) || i_job.dir == DIR_DL)
  else $error("sq_gj both read-out passes valid");
`endif

endmodule
