module sq_jobq_cost
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input job_t i_job,
    input logic [31:0] i_slot_len,
    input logic i_flush,
    input logic i_commit,

    output logic o_valid,
    output logic o_refuse,
    output logic [23:0] o_array_cycles,
    output logic [23:0] o_inv_cycles
);

  localparam int unsigned COST_W = 24;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned CMP_W = SUM_W + 4;
  localparam int unsigned INV_CYC_W = 14;
  localparam int unsigned NUM_L = 1 << LAYER_W;
  localparam int unsigned STAGES = 7;
  localparam int unsigned GS_W = 6;
  localparam int unsigned TRI_W = 8;
  localparam int unsigned APPLY_W = 16;
  localparam int unsigned GF_W = 9;
  localparam int unsigned UL_FILTER_GAP = 8;

  typedef logic [NUM_L-1:0][INV_CYC_W-1:0] inv_table_t;

  // inversion cycles per group, the batch interval of the engine for L layers
  function automatic inv_table_t inv_table();
    inv_table_t table_value;
    for (int l = 0; l < NUM_L; l++) begin
      if (l <= int'(MAX_UL_LAYERS)) begin
        table_value[l] = INV_CYC_W'((5 * l * l * l + 15) / 16);
      end else begin
        table_value[l] = INV_CYC_W'((75 * l * l * l + 255) / 256);
      end
    end
    return table_value;
  endfunction

  localparam inv_table_t INV_CYCLES = inv_table();

  logic [STAGES-1:0] stage_valid_r;

  // stage 1: shapes
  logic [1:0] group_shift;
  logic [1:0] plane_shift;
  logic [2:0] last_group_prb;
  logic [1:0] prb_span_low;
  logic s1_dir_r;
  logic [ANT_W-1:0] s1_antennas_r;
  logic [1:0] s1_plane_shift_r;
  logic [2:0] s1_ul_shift_r;
  logic [LAYER_W-1:0] s1_dl_layers_r;
  logic [GROUP_W-1:0] s1_groups_r;
  logic [GS_W-1:0] s1_gs_full_r;
  logic [GS_W-1:0] s1_gs_last_r;
  logic [7:0] s1_plane_layers_r;
  logic [INV_CYC_W-1:0] s1_inv_group_r;
  logic [SLOT_ID_W-1:0] s1_slot_r;

  // stage 2: element chunks, gram and filter, inversion total
  logic [TRI_W-1:0] tri_full;
  logic [TRI_W-1:0] tri_last;
  logic s2_dir_r;
  logic [1:0] s2_plane_shift_r;
  logic [2:0] s2_ul_shift_r;
  logic [LAYER_W-1:0] s2_dl_layers_r;
  logic [GROUP_W-1:0] s2_groups_r;
  logic [TRI_W-1:0] s2_chunks_full_r;
  logic [TRI_W-1:0] s2_chunks_last_r;
  logic [GF_W-1:0] s2_gram_filter_r;
  logic [COST_W-1:0] s2_inv_total_r;

  // stage 3: apply cycles
  logic [APPLY_W-1:0] s3_apply_full_r;
  logic [APPLY_W-1:0] s3_apply_last_r;
  logic [GF_W-1:0] s3_gram_filter_r;
  logic [GROUP_W-1:0] s3_groups_r;
  logic [COST_W-1:0] s3_inv_total_r;

  // stage 4: cycles per group
  logic [APPLY_W-1:0] s4_group_full_r;
  logic [APPLY_W-1:0] s4_group_last_r;
  logic [GROUP_W-1:0] s4_full_groups_r;
  logic [COST_W-1:0] s4_inv_total_r;

  // stages 5 and 6: job totals
  logic [COST_W-1:0] s5_full_total_r;
  logic [APPLY_W-1:0] s5_group_last_r;
  logic [COST_W-1:0] s5_inv_total_r;
  logic [COST_W-1:0] s6_array_total_r;
  logic [COST_W-1:0] s6_inv_total_r;

  // stage 7: sums with the slot
  logic slot_match;
  logic [SUM_W-1:0] s7_array_sum_r;
  logic [SUM_W-1:0] s7_inv_sum_r;
  logic [CMP_W-1:0] s7_limit_r;
  logic [COST_W-1:0] s7_array_total_r;
  logic [COST_W-1:0] s7_inv_total_r;

  // result, held until committed or flushed
  logic result_valid_r;
  logic refuse_r;
  logic admit;
  logic result_within_limit;
  logic [SUM_W-1:0] array_sum_r;
  logic [SUM_W-1:0] inv_sum_r;
  logic [CMP_W-1:0] limit_r;
  logic [COST_W-1:0] array_total_r;
  logic [COST_W-1:0] inv_total_r;

  // admitted slot
  logic have_slot_r;
  logic [SLOT_ID_W-1:0] slot_r;
  logic [SUM_W-1:0] acc_array_r;
  logic [SUM_W-1:0] acc_inv_r;
  logic [CMP_W-1:0] acc_limit_r;
  logic sums_within_limit;

  logic unused;
  assign unused = ^{i_job.epoch, i_job.mode, i_job.layers_pad, i_job.prb_first[PRB_W-1:2],
      i_job.prb_last[PRB_W-1:2], i_job.noise, i_job.tag, i_job.desc_addr, i_job.h_addr,
      i_job.in_addr, i_job.out_addr, i_job.rec_addr, i_job.ant_sym_stride,
      i_job.ant_plane_stride, i_job.lay_sym_stride};

  // valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r  <= '0;
      result_valid_r <= 1'b0;
    end else if (i_flush) begin
      stage_valid_r  <= '0;
      result_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], i_start};
      if (stage_valid_r[STAGES-1]) begin
        result_valid_r <= 1'b1;
      end else if (admit || i_start) begin
        result_valid_r <= 1'b0;
      end
    end
  end

  // stage 1
  always_comb begin
    unique case (i_job.group_prb)
      3'd2: group_shift = 2'd1;
      3'd4: group_shift = 2'd2;
      default: group_shift = 2'd0;
    endcase
    unique case (i_job.planes)
      3'd2: plane_shift = 2'd1;
      3'd4: plane_shift = 2'd2;
      default: plane_shift = 2'd0;
    endcase
  end

  // the last group keeps (last - first) mod G + 1 resource blocks
  assign prb_span_low   = i_job.prb_last[1:0] - i_job.prb_first[1:0];
  assign last_group_prb = 3'(prb_span_low & (2'(i_job.group_prb) - 2'd1)) + 3'd1;

  always_ff @(posedge i_clk) begin
    s1_dir_r <= i_job.dir;
    s1_antennas_r <= i_job.antennas;
    s1_plane_shift_r <= plane_shift;
    s1_ul_shift_r <= 3'(plane_shift) + 3'd2;
    s1_dl_layers_r <= (i_job.layers > LAYER_W'(MAX_LAYERS)) ? i_job.layers : LAYER_W'(MAX_LAYERS);
    s1_groups_r <= i_job.groups;
    s1_gs_full_r <= GS_W'(i_job.symbols) << group_shift;
    s1_gs_last_r <= GS_W'(i_job.symbols) * GS_W'(last_group_prb);
    s1_plane_layers_r <= 8'(i_job.layers) << plane_shift;
    s1_inv_group_r <= INV_CYCLES[i_job.layers];
    s1_slot_r <= i_job.slot;
  end

  // stage 2: E = 12 G S, so ceil(E / 8) = ceil(3 G S / 2)
  assign tri_full = TRI_W'(s1_gs_full_r) + (TRI_W'(s1_gs_full_r) << 1);
  assign tri_last = TRI_W'(s1_gs_last_r) + (TRI_W'(s1_gs_last_r) << 1);

  always_ff @(posedge i_clk) begin
    s2_dir_r <= s1_dir_r;
    s2_plane_shift_r <= s1_plane_shift_r;
    s2_ul_shift_r <= s1_ul_shift_r;
    s2_dl_layers_r <= s1_dl_layers_r;
    s2_groups_r <= s1_groups_r;
    if (s1_dir_r == DIR_UL) begin
      s2_chunks_full_r <= (tri_full + TRI_W'(1)) >> 1;
      s2_chunks_last_r <= (tri_last + TRI_W'(1)) >> 1;
      s2_gram_filter_r <= (GF_W'(s1_plane_layers_r) << 1) + GF_W'(UL_FILTER_GAP);
    end else begin
      s2_chunks_full_r <= (tri_full + TRI_W'(1)) >> 1;
      s2_chunks_last_r <= (tri_last + TRI_W'(1)) >> 1;
      s2_gram_filter_r <= GF_W'(s1_antennas_r) + GF_W'(s1_plane_layers_r);
    end
    s2_inv_total_r <= COST_W'(s1_groups_r) * COST_W'(s1_inv_group_r);
  end

  // stage 3: UL apply is chunks * max(N, 16) / 4, DL apply is chunks * P * max(L, 16) / 2
  always_ff @(posedge i_clk) begin
    if (s2_dir_r == DIR_UL) begin
      s3_apply_full_r <= APPLY_W'(s2_chunks_full_r) << s2_ul_shift_r;
      s3_apply_last_r <= APPLY_W'(s2_chunks_last_r) << s2_ul_shift_r;
    end else begin
      s3_apply_full_r <= ((APPLY_W'(s2_chunks_full_r) * APPLY_W'(s2_dl_layers_r))
                          << s2_plane_shift_r) >> 1;
      s3_apply_last_r <= ((APPLY_W'(s2_chunks_last_r) * APPLY_W'(s2_dl_layers_r))
                          << s2_plane_shift_r) >> 1;
    end
    s3_gram_filter_r <= s2_gram_filter_r;
    s3_groups_r <= s2_groups_r;
    s3_inv_total_r <= s2_inv_total_r;
  end

  // stage 4
  always_ff @(posedge i_clk) begin
    s4_group_full_r  <= s3_apply_full_r + APPLY_W'(s3_gram_filter_r);
    s4_group_last_r  <= s3_apply_last_r + APPLY_W'(s3_gram_filter_r);
    s4_full_groups_r <= s3_groups_r - GROUP_W'(1);
    s4_inv_total_r   <= s3_inv_total_r;
  end

  // stages 5 and 6: every group but the last is full
  always_ff @(posedge i_clk) begin
    s5_full_total_r  <= COST_W'(s4_full_groups_r) * COST_W'(s4_group_full_r);
    s5_group_last_r  <= s4_group_last_r;
    s5_inv_total_r   <= s4_inv_total_r;
    s6_array_total_r <= s5_full_total_r + COST_W'(s5_group_last_r);
    s6_inv_total_r   <= s5_inv_total_r;
  end

  // stage 7: a job of the same slot as the last admitted job adds to its sums
  assign slot_match = have_slot_r && s1_slot_r == slot_r;

  always_ff @(posedge i_clk) begin
    s7_array_sum_r <= (slot_match ? acc_array_r : '0) + SUM_W'(s6_array_total_r);
    s7_inv_sum_r <= (slot_match ? acc_inv_r : '0) + SUM_W'(s6_inv_total_r);
    s7_limit_r <= (CMP_W'(i_slot_len) << 3) + CMP_W'(i_slot_len);
    s7_array_total_r <= s6_array_total_r;
    s7_inv_total_r <= s6_inv_total_r;
  end

  // decision, two short adders deep
  always_ff @(posedge i_clk) begin
    if (stage_valid_r[STAGES-1]) begin
      refuse_r <= CMP_W'(s7_array_sum_r) * CMP_W'(10) > s7_limit_r
          || CMP_W'(s7_inv_sum_r) * CMP_W'(10) > s7_limit_r;
      array_sum_r <= s7_array_sum_r;
      inv_sum_r <= s7_inv_sum_r;
      limit_r <= s7_limit_r;
      array_total_r <= s7_array_total_r;
      inv_total_r <= s7_inv_total_r;
    end
  end

  // the result registers only ever load a consistent decision, which the proof relies on
  assign result_within_limit = (CMP_W'(array_sum_r) * CMP_W'(10) <= limit_r)
      && (CMP_W'(inv_sum_r) * CMP_W'(10) <= limit_r);
  assign admit = i_commit && result_valid_r && !refuse_r;

  // admitted sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_slot_r <= 1'b0;
      slot_r <= '0;
      acc_array_r <= '0;
      acc_inv_r <= '0;
      acc_limit_r <= '0;
    end else if (admit) begin
      have_slot_r <= 1'b1;
      slot_r <= s1_slot_r;
      acc_array_r <= array_sum_r;
      acc_inv_r <= inv_sum_r;
      acc_limit_r <= limit_r;
    end
  end

  assign sums_within_limit = (CMP_W'(acc_array_r) * CMP_W'(10) <= acc_limit_r)
      && (CMP_W'(acc_inv_r) * CMP_W'(10) <= acc_limit_r);

  assign o_valid = result_valid_r;
  assign o_refuse = refuse_r;
  assign o_array_cycles = array_total_r;
  assign o_inv_cycles = inv_total_r;

`ifndef SYNTHESIS
  start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> stage_valid_r == '0)
  else $error("sq_jobq_cost: new descriptor while one is being costed");

  job_stable_while_costing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |stage_valid_r || result_valid_r |-> $stable(
      i_job
  ))
  else $error("sq_jobq_cost: descriptor changed while being costed");

  commit_only_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> result_valid_r && !refuse_r)
  else $error("sq_jobq_cost: commit of a refused or missing decision");

  admitted_sums_in_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> sums_within_limit)
  else $error("sq_jobq_cost: admitted sums exceed nine tenths of the slot");

  decision_consistent :
  assert property (@(posedge i_clk) !i_rst_n || !result_valid_r || refuse_r || result_within_limit)
  else $error("sq_jobq_cost: admission decision does not match its sums");

  sums_never_over_budget :
  assert property (@(posedge i_clk) !i_rst_n || sums_within_limit)
  else $error("sq_jobq_cost: admitted sums exceed nine tenths of the slot");
`endif

`ifdef FORMAL
  formal_decision_consistent :
  assert property (@(posedge i_clk) !i_rst_n || !result_valid_r || refuse_r || result_within_limit);

  formal_sums_never_over_budget :
  assert property (@(posedge i_clk) !i_rst_n || sums_within_limit);
`endif

endmodule
