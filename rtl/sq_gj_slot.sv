module sq_gj_slot
  import sq_pkg::*;
  import sq_gj_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOAD_DRAIN = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,

    // loading
    input logic i_hdr_valid,
    input gj_mat_t i_hdr,
    input logic i_elem_valid,
    input logic i_elem_last,

    // pivot candidates
    input logic i_cand_valid,
    input logic [MAT_IDX_W-1:0] i_cand_row,
    input logic [FP_W-1:0] i_cand_mag,
    input logic [CPLX_FP_W-1:0] i_cand_value,

    // lanes
    input logic i_issue_grant,
    input logic i_retire,
    input logic i_pivrow_we,
    input logic [$clog2(GJ_MAX_N/LANES)-1:0] i_pivrow_grp,
    input logic [LANES-1:0] i_pivrow_mask,
    input logic [LANES-1:0][CPLX_FP_W-1:0] i_pivrow_data,

    // pivot unit
    input logic i_pivot_grant,
    input logic i_pivot_fail,
    input logic i_inv_valid,
    input logic [CPLX_FP_W-1:0] i_inv,

    // retry and read-out
    input logic i_decide,
    input logic i_allow,
    input logic i_retry_grant,
    input logic i_read_start,
    input logic i_read_end,

    output gj_slot_state_e o_state,
    output gj_mat_t o_hdr,
    output logic o_zero,
    output logic [MAT_IDX_W-1:0] o_step,
    output logic [GJ_MAX_N-1:0] o_pivoted,
    output logic o_issue_req,
    output logic o_issue_norm,
    output logic [MAT_IDX_W-1:0] o_issue_row,
    output logic [$clog2(GJ_MAX_N/LANES)-1:0] o_issue_grp,
    output logic o_pivot_req,
    output logic [FP_W-1:0] o_pivot_mag,
    output logic [CPLX_FP_W-1:0] o_pivot_value,
    output logic o_retry_req,
    output logic [GJ_MAX_N-1:0][MAT_IDX_W-1:0] o_perm,
    output logic [GJ_MAX_N-1:0][MAT_IDX_W-1:0] o_invperm,
    output logic [GJ_MAX_N-1:0][CPLX_FP_W-1:0] o_pivrow
);

  localparam int unsigned GRP_MAX = GJ_MAX_N / LANES;
  localparam int unsigned GRP_W = $clog2(GRP_MAX);
  localparam int unsigned LANE_W = $clog2(LANES);
  // one grant per cycle, retired 20 cycles later (three lane stages, the operator, write-back
  // and the candidate magnitude), so at most 20 operations are in flight
  localparam int unsigned INFLIGHT_MAX = 4 + FP_CMSUB_LAT + GJ_MAG2_LAT;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_MAX + 1);
  localparam int unsigned DRAIN_W = $clog2(LOAD_DRAIN + 1);

  gj_slot_state_e state_r;
  gj_slot_state_e state_nxt;
  gj_mat_t hdr_r;
  logic zero_r;
  logic zero_nxt;
  logic load_last_r;
  logic load_last_nxt;
  logic [DRAIN_W-1:0] drain_r;
  logic [DRAIN_W-1:0] drain_nxt;
  logic [MAT_IDX_W-1:0] step_r;
  logic [MAT_IDX_W-1:0] step_nxt;
  logic [MAT_IDX_W-1:0] pivot_row_r;
  logic [GJ_MAX_N-1:0] pivoted_r;
  logic [GJ_MAX_N-1:0] pivoted_nxt;
  logic [GJ_MAX_N-1:0][MAT_IDX_W-1:0] perm_r;
  logic [GJ_MAX_N-1:0][MAT_IDX_W-1:0] invperm_r;
  logic [GJ_MAX_N-1:0][CPLX_FP_W-1:0] pivrow_r;

  logic best_valid_r;
  logic best_valid_nxt;
  logic [FP_W-1:0] best_mag_r;
  logic [MAT_IDX_W-1:0] best_row_r;
  logic [CPLX_FP_W-1:0] best_value_r;
  logic best_take;

  logic [MAT_DIM_W-1:0] row_r;
  logic [MAT_DIM_W-1:0] row_nxt;
  logic [GRP_W-1:0] grp_r;
  logic [GRP_W-1:0] grp_nxt;
  logic [GRP_W-1:0] grp_count_r;
  logic [GRP_W-1:0] grp_count_nxt;
  logic issue_done_r;
  logic issue_done_nxt;
  logic [INFLIGHT_W-1:0] inflight_r;

  logic [MAT_DIM_W-1:0] dim;
  logic [GRP_W:0] groups;
  logic [GRP_W-1:0] last_grp;
  logic [GRP_W-1:0] grp_wrap;
  logic [MAT_DIM_W-1:0] row_step;
  logic [MAT_DIM_W-1:0] row_after;
  logic [MAT_DIM_W-1:0] elim_first_row;
  logic drained;

  assign dim = hdr_r.dim;
  assign groups = (GRP_W + 1)'((dim + MAT_DIM_W'(LANES - 1)) >> LANE_W);
  assign last_grp = GRP_W'(groups - 1'b1);
  assign grp_wrap = (grp_r == last_grp) ? '0 : grp_r + 1'b1;
  assign row_step = row_r + 1'b1;
  assign row_after = (row_step == MAT_DIM_W'(pivot_row_r)) ? row_r + MAT_DIM_W'(2) : row_step;
  assign elim_first_row = (pivot_row_r == '0) ? MAT_DIM_W'(1) : '0;
  assign drained = (inflight_r == '0) && issue_done_r;

  // pivot candidates, lowest row on a tie
  always_comb begin
    best_take = 1'b0;
    if (i_cand_valid) begin
      if (!best_valid_r || (i_cand_mag > best_mag_r)) begin
        best_take = 1'b1;
      end else if ((i_cand_mag == best_mag_r) && (i_cand_row < best_row_r)) begin
        best_take = 1'b1;
      end
    end
  end

  // slot sequence
  always_comb begin
    state_nxt = state_r;
    zero_nxt = zero_r;
    load_last_nxt = load_last_r;
    drain_nxt = drain_r;
    step_nxt = step_r;
    pivoted_nxt = pivoted_r;
    best_valid_nxt = best_valid_r || best_take;
    row_nxt = row_r;
    grp_nxt = grp_r;
    grp_count_nxt = grp_count_r;
    issue_done_nxt = issue_done_r;

    unique case (state_r)
      SLOT_FREE, SLOT_RELOAD: begin
        if (i_hdr_valid) begin
          state_nxt = SLOT_LOAD;
          zero_nxt = i_hdr.singular;
          load_last_nxt = 1'b0;
          step_nxt = '0;
          pivoted_nxt = '0;
          best_valid_nxt = 1'b0;
        end
      end
      SLOT_LOAD: begin
        // the last column-0 candidate needs LOAD_DRAIN cycles to reach the pivot search
        if (i_elem_valid && i_elem_last) begin
          load_last_nxt = 1'b1;
          drain_nxt = DRAIN_W'(LOAD_DRAIN);
        end else if (load_last_r && (drain_r != '0)) begin
          drain_nxt = drain_r - 1'b1;
        end
        if (load_last_r && (drain_r == '0)) begin
          state_nxt = zero_r ? SLOT_DONE : SLOT_PIVOT;
        end
      end
      SLOT_PIVOT: begin
        if (i_pivot_grant) begin
          state_nxt = SLOT_RECIP;
          pivoted_nxt[best_row_r] = 1'b1;
        end
      end
      SLOT_RECIP: begin
        if (i_pivot_fail) begin
          if (hdr_r.retry) begin
            state_nxt = SLOT_DONE;
            zero_nxt  = 1'b1;
          end else begin
            state_nxt = SLOT_FAIL;
          end
        end else if (i_inv_valid) begin
          state_nxt = SLOT_NORM;
          row_nxt = MAT_DIM_W'(pivot_row_r);
          grp_nxt = '0;
          issue_done_nxt = 1'b0;
        end
      end
      SLOT_NORM: begin
        if (i_issue_grant) begin
          grp_nxt = grp_wrap;
          issue_done_nxt = (grp_r == last_grp);
        end
        if (drained) begin
          state_nxt = SLOT_ELIM;
          row_nxt = elim_first_row;
          grp_nxt = GRP_W'(step_r >> LANE_W);
          grp_count_nxt = '0;
          issue_done_nxt = (elim_first_row >= dim);
          best_valid_nxt = 1'b0;
        end
      end
      SLOT_ELIM: begin
        if (i_issue_grant) begin
          grp_nxt = grp_wrap;
          grp_count_nxt = grp_count_r + 1'b1;
          if (grp_count_r == last_grp) begin
            grp_count_nxt = '0;
            row_nxt = row_after;
            issue_done_nxt = (row_after >= dim);
          end
        end
        if (drained) begin
          if (MAT_DIM_W'(step_r) == dim - 1'b1) begin
            state_nxt = SLOT_DONE;
          end else begin
            state_nxt = SLOT_PIVOT;
            step_nxt  = step_r + 1'b1;
          end
        end
      end
      SLOT_FAIL: begin
        if (i_decide && i_allow) begin
          state_nxt = SLOT_RETRY;
        end else if (i_decide) begin
          state_nxt = SLOT_DONE;
          zero_nxt  = 1'b1;
        end
      end
      SLOT_RETRY: begin
        if (i_retry_grant) begin
          state_nxt = SLOT_RELOAD;
        end
      end
      SLOT_DONE: begin
        if (i_read_start) begin
          state_nxt = SLOT_READ;
        end
      end
      SLOT_READ: begin
        if (i_read_end) begin
          state_nxt = SLOT_FREE;
        end
      end
      default: begin
        state_nxt = SLOT_FREE;
      end
    endcase
  end

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      state_r <= SLOT_FREE;
      zero_r <= 1'b0;
      load_last_r <= 1'b0;
      drain_r <= '0;
      step_r <= '0;
      pivoted_r <= '0;
      best_valid_r <= 1'b0;
      row_r <= '0;
      grp_r <= '0;
      grp_count_r <= '0;
      issue_done_r <= 1'b1;
      inflight_r <= '0;
    end else begin
      state_r <= state_nxt;
      zero_r <= zero_nxt;
      load_last_r <= load_last_nxt;
      drain_r <= drain_nxt;
      step_r <= step_nxt;
      pivoted_r <= pivoted_nxt;
      best_valid_r <= best_valid_nxt;
      row_r <= row_nxt;
      grp_r <= grp_nxt;
      grp_count_r <= grp_count_nxt;
      issue_done_r <= issue_done_nxt;
      inflight_r <= inflight_r + INFLIGHT_W'(i_issue_grant) - INFLIGHT_W'(i_retire);
    end
  end

  // header, tables and pivot row
  always_ff @(posedge i_clk) begin
    if (i_hdr_valid) begin
      hdr_r <= i_hdr;
    end
    if (best_take) begin
      best_mag_r   <= i_cand_mag;
      best_row_r   <= i_cand_row;
      best_value_r <= i_cand_value;
    end
    if (i_pivot_grant) begin
      pivot_row_r <= best_row_r;
      perm_r[step_r] <= best_row_r;
      invperm_r[best_row_r] <= step_r;
    end
    if (i_inv_valid) begin
      pivrow_r[step_r] <= i_inv;
    end
    if (i_pivrow_we) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (i_pivrow_mask[lane]) begin
          pivrow_r[{i_pivrow_grp, LANE_W'(lane)}] <= i_pivrow_data[lane];
        end
      end
    end
  end

  assign o_state = state_r;
  assign o_hdr = hdr_r;
  assign o_zero = zero_r;
  assign o_step = step_r;
  assign o_pivoted = pivoted_r;
  assign o_issue_req = ((state_r == SLOT_NORM) || (state_r == SLOT_ELIM)) && !issue_done_r;
  assign o_issue_norm = (state_r == SLOT_NORM);
  assign o_issue_row = MAT_IDX_W'(row_r);
  assign o_issue_grp = grp_r;
  assign o_pivot_req = (state_r == SLOT_PIVOT);
  assign o_pivot_mag = best_mag_r;
  assign o_pivot_value = best_value_r;
  assign o_retry_req = (state_r == SLOT_RETRY);
  assign o_perm = perm_r;
  assign o_invperm = invperm_r;
  assign o_pivrow = pivrow_r;

`ifndef SYNTHESIS
  header_only_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    i_hdr_valid |-> ((state_r == SLOT_FREE) && !i_hdr.retry) || ((state_r == SLOT_RELOAD) && i_hdr.retry))
  else $error("sq_gj_slot header for a slot that is not free or awaiting its retry");
  element_only_when_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    i_elem_valid |-> (state_r == SLOT_LOAD) && !load_last_r)
  else $error("sq_gj_slot element outside loading");
  dim_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    i_hdr_valid |-> (i_hdr.dim >= MAT_DIM_W'(1)) && (i_hdr.dim <= MAT_DIM_W'(GJ_MAX_N)))
  else $error("sq_gj_slot matrix dimension out of range");
  pivot_has_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    (state_r == SLOT_PIVOT) |-> best_valid_r)
  else $error("sq_gj_slot pivot search found no candidate");
  pivot_not_reused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    i_pivot_grant |-> !pivoted_r[best_row_r])
  else $error("sq_gj_slot pivot row chosen twice");
  grant_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term) i_issue_grant |-> o_issue_req)
  else $error("sq_gj_slot issue grant without request");
  decide_only_failed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    i_decide |-> (state_r == SLOT_FAIL) && !hdr_r.retry)
  else $error("sq_gj_slot retry decided for a slot without a failed first inversion");
  retry_grant_only_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    i_retry_grant |-> state_r == SLOT_RETRY)
  else $error("sq_gj_slot retry accepted without an allowance");
  inflight_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    !(i_retire && (inflight_r == '0)) && !(inflight_r == '1))
  else $error("sq_gj_slot lane work count out of range");
  inflight_within_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    inflight_r <= INFLIGHT_W'(INFLIGHT_MAX))
  else $error("sq_gj_slot more lane work in flight than the lane latency allows");
  lanes_idle_outside_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    (inflight_r != '0) |-> (state_r == SLOT_NORM) || (state_r == SLOT_ELIM))
  else $error("sq_gj_slot lane work outstanding outside a step");
`endif

endmodule
