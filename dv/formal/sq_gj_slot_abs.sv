// stands in for the real slot in the tag-order proof, its working states end in any cycle in done
// or, for a first attempt, in fail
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
    input logic i_hdr_valid,
    input gj_mat_t i_hdr,
    input logic i_elem_valid,
    input logic i_elem_last,
    input logic i_cand_valid,
    input logic [MAT_IDX_W-1:0] i_cand_row,
    input logic [FP_W-1:0] i_cand_mag,
    input logic [CPLX_FP_W-1:0] i_cand_value,
    input logic i_issue_grant,
    input logic i_retire,
    input logic i_pivrow_we,
    input logic [$clog2(GJ_MAX_N/LANES)-1:0] i_pivrow_grp,
    input logic [LANES-1:0] i_pivrow_mask,
    input logic [LANES-1:0][CPLX_FP_W-1:0] i_pivrow_data,
    input logic i_pivot_grant,
    input logic i_pivot_fail,
    input logic i_inv_valid,
    input logic [CPLX_FP_W-1:0] i_inv,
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

  // left undriven on purpose, the proof script makes them free in every cycle
  logic [1:0] pick;
  logic zero_pick;

  gj_slot_state_e state_r;
  gj_mat_t hdr_r;
  logic zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      state_r <= SLOT_FREE;
      zero_r  <= 1'b0;
    end else begin
      unique case (state_r)
        SLOT_FREE, SLOT_RELOAD: begin
          if (i_hdr_valid) begin
            state_r <= SLOT_LOAD;
            zero_r  <= i_hdr.singular;
          end
        end
        SLOT_LOAD: begin
          if (pick == 2'd1) begin
            state_r <= SLOT_DONE;
            zero_r  <= zero_pick;
          end else if (pick == 2'd2 && !hdr_r.retry) begin
            state_r <= SLOT_FAIL;
          end
        end
        SLOT_FAIL: begin
          if (i_decide && i_allow) begin
            state_r <= SLOT_RETRY;
          end else if (i_decide) begin
            state_r <= SLOT_DONE;
            zero_r  <= 1'b1;
          end
        end
        SLOT_RETRY: begin
          if (i_retry_grant) begin
            state_r <= SLOT_RELOAD;
          end
        end
        SLOT_DONE: begin
          if (i_read_start) begin
            state_r <= SLOT_READ;
          end
        end
        SLOT_READ: begin
          if (i_read_end) begin
            state_r <= SLOT_FREE;
          end
        end
        default: state_r <= SLOT_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hdr_valid) begin
      hdr_r <= i_hdr;
    end
  end

  assign o_state = state_r;
  assign o_hdr = hdr_r;
  assign o_zero = zero_r;
  assign o_retry_req = state_r == SLOT_RETRY;
  assign o_issue_req = 1'b0;
  assign o_pivot_req = 1'b0;

  // the sequencer sends a first header only to a free slot and a retry header only to the slot
  // that waits for it, with the tag of its group
  header_kind :
  assume property (@(posedge i_clk) !(i_rst_n && i_hdr_valid) ||
                   (i_hdr.retry ? state_r == SLOT_RELOAD && i_hdr.tag == hdr_r.tag :
                    state_r == SLOT_FREE));

endmodule
