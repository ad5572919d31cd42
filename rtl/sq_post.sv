module sq_post
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input cfg_t i_cfg,
    input logic i_term,
    input status_e i_term_status,
    input logic i_flush_done,

    // first read-out of the inverse
    input  logic   i_rd_valid,
    input  gj_rd_t i_rd,
    output logic   o_rd_ready,

    // factors to conversion
    output logic o_fac_valid,
    output factor_t o_fac,
    input logic i_fac_ready,

    // binary32 operators
    output logic o_fpu_req_valid,
    output fpu_req_t o_fpu_req,
    input logic i_fpu_req_ready,
    input fpu_rsp_t i_fpu_rsp,

    // detection drain
    input logic i_det_valid,
    input det_drain_t i_det,
    output logic o_out_free,

    // downlink: dmax and filter shifts from conversion, norm and precoding drains from the array
    input logic i_dmax_valid,
    // the group of dmax and the last flag of a shift are only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input dl_dmax_t i_dmax,
    input logic i_shift_valid,
    input dl_shift_t i_shift,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_norm_valid,
    input norm_beat_t i_norm,
    input logic i_pre_valid,
    input pre_drain_t i_pre,

    // sample and record writes
    output logic o_wr_req_valid,
    output wr_req_t o_wr_req,
    input logic i_wr_req_ready,
    output logic o_wr_beat_valid,
    output wr_beat_t o_wr_beat,
    input logic i_wr_beat_ready,
    // only the error bit of a response and the entry bits of its group are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input wr_ack_t i_wr_ack,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_out_backpressure,
    output logic o_job_end,
    output logic [RF_W-1:0] o_job_end_flags,
    output logic o_idle
);

  localparam int unsigned TABLE_ENTRIES = REC_TABLE_ENTRIES;
  localparam int unsigned TABLE_W = $clog2(TABLE_ENTRIES);
  localparam int unsigned LAYERS = MAX_UL_LAYERS;
  localparam int unsigned LAYER_SEL_W = $clog2(LAYERS);
  localparam int unsigned ELEMS = 2;
  localparam int unsigned SINR_WORDS = TABLE_ENTRIES * LAYERS;
  localparam int unsigned DL_TABLE_W = $clog2(DL_TABLE_GROUPS);
  localparam int unsigned DL_LAYER_W = $clog2(MAX_DL_LAYERS);
  localparam int unsigned UL_LAYER_BANK = LAYER_SEL_W;

  // a downlink entry holds 16 layers, so there are eight of them; entry e keeps its flags in table
  // bit e and layer l in the storage of uplink entry 2e + l[3], layer l[2:0]
  logic dl_job;

  assign dl_job = i_job.dir == DIR_DL;

  function automatic logic [TABLE_W-1:0] entry_of(input logic dl, input logic [TABLE_W-1:0] group);
    return dl ? TABLE_W'(group[DL_TABLE_W-1:0]) : group;
  endfunction

  // factor engine
  logic [TABLE_ENTRIES-1:0] table_busy_r;
  logic group_start;
  logic [TABLE_W-1:0] group_start_index;
  logic signed [SHIFT_W-1:0] fac_out_shift;
  logic [FP_W-1:0] fac_sinr;
  logic fac_floored;
  logic fac_sinr_sat;
  logic [FP_W-1:0] fac_lambda;
  logic [RF_W-1:0] fac_group_flags;
  logic factor_idle;
  logic factor_rd_ready;
  logic factor_fac_valid;
  factor_t factor_fac;
  logic factor_req_valid;
  fpu_req_t factor_req;
  fpu_rsp_t factor_rsp;
  logic scale_req_valid;
  fpu_req_t scale_req;
  fpu_rsp_t scale_rsp;

  // the operator port serves the factor engine in the uplink and the column scale in the downlink
  always_comb begin
    factor_rsp = i_fpu_rsp;
    scale_rsp = i_fpu_rsp;
    factor_rsp.valid = i_fpu_rsp.valid && !dl_job;
    scale_rsp.valid = i_fpu_rsp.valid && dl_job;
  end

  assign o_fpu_req_valid = dl_job ? scale_req_valid : factor_req_valid;
  assign o_fpu_req = dl_job ? scale_req : factor_req;

  sq_post_factor #(
      .TABLE_ENTRIES(TABLE_ENTRIES)
  ) u_factor (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_cfg(i_cfg),
      .i_term(i_term),
      .i_rd_valid(i_rd_valid && !dl_job),
      .i_rd(i_rd),
      .o_rd_ready(factor_rd_ready),
      .i_table_busy(table_busy_r),
      .o_group_start(group_start),
      .o_group_start_index(group_start_index),
      .o_fac_valid(factor_fac_valid),
      .o_fac(factor_fac),
      .i_fac_ready(i_fac_ready && !dl_job),
      .o_out_shift(fac_out_shift),
      .o_sinr(fac_sinr),
      .o_floored(fac_floored),
      .o_sinr_sat(fac_sinr_sat),
      .o_lambda(fac_lambda),
      .o_group_flags(fac_group_flags),
      .o_fpu_req_valid(factor_req_valid),
      .o_fpu_req(factor_req),
      .i_fpu_req_ready(i_fpu_req_ready && !dl_job),
      .i_fpu_rsp(factor_rsp),
      .o_idle(factor_idle)
  );

  // downlink read-out: claims the group's entry, the values are not used here
  logic dl_rd_start;
  logic dl_rd_ready;
  logic dl_claim;
  logic [TABLE_W-1:0] dl_claim_index;

  assign dl_rd_start = i_rd.row == '0 && i_rd.col == '0;
  assign dl_claim_index = entry_of(1'b1, i_rd.group[TABLE_W-1:0]);
  assign dl_rd_ready = !i_term && (!dl_rd_start || !table_busy_r[dl_claim_index]);
  assign dl_claim = dl_job && i_rd_valid && dl_rd_ready && dl_rd_start;
  assign o_rd_ready = dl_job ? dl_rd_ready : factor_rd_ready;

  // column scale
  // only the entry bits of the group being scaled are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUP_W-1:0] scale_group;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TABLE_W-1:0] scale_index;
  logic scale_fac_valid;
  factor_t scale_fac;
  logic scale_floored;
  logic scale_singular;
  logic scale_idle;
  logic [FP_W-1:0] slot_dmax_r[MAT_SLOTS];
  logic [MAT_SLOT_W-1:0] entry_slot_r[DL_TABLE_GROUPS];

  assign scale_index = entry_of(1'b1, scale_group[TABLE_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (i_dmax_valid) begin
      slot_dmax_r[i_dmax.mat_slot] <= i_dmax.dmax;
    end
    if (dl_claim) begin
      entry_slot_r[dl_claim_index[DL_TABLE_W-1:0]] <= i_rd.mat_slot;
    end
  end

  sq_post_scale u_scale (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_term(i_term),
      .i_norm_valid(i_norm_valid),
      .i_norm(i_norm),
      .o_group(scale_group),
      .i_dmax(slot_dmax_r[entry_slot_r[scale_index[DL_TABLE_W-1:0]]]),
      .i_singular(scale_singular),
      .o_fac_valid(scale_fac_valid),
      .o_fac(scale_fac),
      .i_fac_ready(i_fac_ready && dl_job),
      .o_floored(scale_floored),
      .o_fpu_req_valid(scale_req_valid),
      .o_fpu_req(scale_req),
      .i_fpu_req_ready(i_fpu_req_ready && dl_job),
      .i_fpu_rsp(scale_rsp),
      .o_idle(scale_idle)
  );

  assign o_fac_valid = dl_job ? scale_fac_valid : factor_fac_valid;
  assign o_fac = dl_job ? scale_fac : factor_fac;

  // group table, one entry per group between its factors and its record
  logic fac_fire;
  logic [TABLE_W-1:0] fac_index;
  logic [TABLE_ENTRIES-1:0] table_done_r;
  logic [TABLE_ENTRIES-1:0] table_acked_r;
  logic [FP_W-1:0] table_lambda_r[TABLE_ENTRIES];
  logic [RF_W-1:0] table_flags_r[TABLE_ENTRIES];
  logic [MAX_LAYERS-1:0] table_mask_r[TABLE_ENTRIES];
  logic [LAYERS-1:0][SHIFT_W-1:0] table_shift_r[TABLE_ENTRIES];
  logic [RF_W-1:0] layer_flags;
  logic record_issued;
  logic [TABLE_W-1:0] record_index;
  logic [TABLE_W-1:0] rec_entry;
  logic samples_acked;
  logic [TABLE_W-1:0] ack_index;

  assign fac_fire = o_fac_valid && i_fac_ready;
  assign fac_index = entry_of(dl_job, o_fac.group[TABLE_W-1:0]);
  assign scale_singular = table_flags_r[scale_index][RF_SINGULAR];
  assign samples_acked = i_wr_ack.valid && i_wr_ack.kind == WR_SAMPLES;
  assign ack_index = entry_of(dl_job, i_wr_ack.group[TABLE_W-1:0]);
  assign rec_entry = entry_of(dl_job, record_index);

  always_comb begin
    layer_flags = fac_group_flags;
    layer_flags[RF_LAYER_FLOOR] = fac_floored;
    layer_flags[RF_SINR_SAT] = fac_sinr_sat;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start || i_term) begin
      table_busy_r  <= '0;
      table_done_r  <= '0;
      table_acked_r <= '0;
    end else begin
      if (group_start) begin
        table_busy_r[group_start_index]  <= 1'b1;
        table_done_r[group_start_index]  <= 1'b0;
        table_acked_r[group_start_index] <= 1'b0;
      end
      if (dl_claim) begin
        table_busy_r[dl_claim_index]  <= 1'b1;
        table_done_r[dl_claim_index]  <= 1'b0;
        table_acked_r[dl_claim_index] <= 1'b0;
      end
      if (fac_fire && o_fac.last) begin
        table_done_r[fac_index] <= 1'b1;
      end
      // A group whose sample write failed is left unacknowledged, so it never gets a DONE record.
      // The error terminates the job, which writes the group's record with the termination status.
      if (samples_acked && !i_wr_ack.resp[1]) begin
        table_acked_r[ack_index] <= 1'b1;
      end
      if (record_issued) begin
        table_busy_r[rec_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dl_claim) begin
      table_lambda_r[dl_claim_index] <= i_rd.lambda;
      table_flags_r[dl_claim_index] <= '0;
      table_flags_r[dl_claim_index][RF_RETRIED] <= i_rd.retried;
      table_flags_r[dl_claim_index][RF_SINGULAR] <= i_rd.singular;
      table_flags_r[dl_claim_index][RF_REF_FLOOR] <= i_rd.ref_floor;
      table_mask_r[dl_claim_index] <= '0;
    end
    if (fac_fire && dl_job) begin
      table_flags_r[fac_index][RF_LAYER_FLOOR] <= table_flags_r[fac_index][RF_LAYER_FLOOR]
          | scale_floored;
      table_mask_r[fac_index][o_fac.row] <= scale_floored;
    end
    if (i_shift_valid && dl_job) begin
      table_shift_r[{
        i_shift.group[DL_TABLE_W-1:0], i_shift.row[UL_LAYER_BANK]
      }][i_shift.row[LAYER_SEL_W-1:0]] <= i_shift.shift;
    end
    if (fac_fire && !dl_job) begin
      table_shift_r[fac_index][o_fac.row[LAYER_SEL_W-1:0]] <= fac_out_shift;
      if (o_fac.row == '0) begin
        table_lambda_r[fac_index] <= fac_lambda;
        table_flags_r[fac_index]  <= layer_flags;
        table_mask_r[fac_index]   <= MAX_LAYERS'(fac_floored);
      end else begin
        table_flags_r[fac_index] <= table_flags_r[fac_index] | layer_flags;
        table_mask_r[fac_index][o_fac.row] <= fac_floored;
      end
    end
  end

  // sinr per layer in the uplink, column scale in the downlink
  logic sinr_re;
  logic [DL_LAYER_W-1:0] sinr_layer;
  logic [FP_W-1:0] sinr_rdata;
  logic [$clog2(SINR_WORDS)-1:0] sinr_raddr;
  logic [$clog2(SINR_WORDS)-1:0] sinr_waddr;
  logic [LAYERS-1:0][SHIFT_W-1:0] rec_shift_low;
  logic [LAYERS-1:0][SHIFT_W-1:0] rec_shift_high;

  assign sinr_raddr = dl_job ? {rec_entry[DL_TABLE_W-1:0], sinr_layer}
      : {record_index, sinr_layer[LAYER_SEL_W-1:0]};
  assign sinr_waddr = dl_job ? {fac_index[DL_TABLE_W-1:0], o_fac.row}
      : {fac_index, o_fac.row[LAYER_SEL_W-1:0]};
  assign rec_shift_low = dl_job ? table_shift_r[{rec_entry[DL_TABLE_W-1:0], 1'b0}]
      : table_shift_r[record_index];
  assign rec_shift_high = dl_job ? table_shift_r[{rec_entry[DL_TABLE_W-1:0], 1'b1}] : '0;

  sq_ram_1r1w #(
      .WORDS(SINR_WORDS),
      .WIDTH(FP_W)
  ) u_sinr_ram (
      .i_clk(i_clk),
      .i_re(sinr_re),
      .i_raddr(sinr_raddr),
      .o_rdata(sinr_rdata),
      .i_we(fac_fire),
      .i_waddr(sinr_waddr),
      .i_wdata(dl_job ? o_fac.scale : fac_sinr)
  );

  // detection drain of the running job, with the output shifts of its group, or the precoding drain
  // with its fixed shift
  logic det_take;
  logic pre_take;
  logic det_valid_r;
  logic [GROUP_W-1:0] det_group_r;
  logic [PLANE_W-1:0] det_plane_r;
  logic [ELEM_W-1:0] det_elem_r;
  logic [ELEMS-1:0] det_elem_valid_r;
  logic det_pass_last_r;
  logic [ELEMS*LAYERS-1:0][CPLX_ACC_W-1:0] det_values_r;
  logic [LAYERS-1:0][SHIFT_W-1:0] det_shift_r;
  logic [LAYERS-1:0] layer_used;

  assign det_take = i_det_valid && !i_term && i_det.epoch == i_job.epoch && !dl_job;
  assign pre_take = i_pre_valid && !i_term && i_pre.epoch == i_job.epoch && dl_job;

  // The last pass of a job can end after the next job has started. Its beats are dropped, but the
  // scheduler still counts its output credit as taken, so the pass end returns the credit here. It
  // waits a cycle when a credit of the beat queue leaves in the same cycle.
  logic stale_end;
  logic stale_free_r;
  logic record_free;

  assign stale_end = !i_term && (i_det_valid && i_det.pass_last && !det_take ||
      i_pre_valid && i_pre.pass_last && !pre_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_free_r <= 1'b0;
    end else begin
      stale_free_r <= !i_term && (stale_end || stale_free_r && record_free);
    end
  end

  assign o_out_free = record_free || stale_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      det_valid_r <= 1'b0;
    end else begin
      det_valid_r <= det_take || pre_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (det_take) begin
      det_group_r <= i_det.group;
      det_plane_r <= '0;
      det_elem_r <= i_det.elem;
      det_elem_valid_r <= i_det.elem_valid;
      det_pass_last_r <= i_det.pass_last;
      det_values_r <= i_det.values[ELEMS*LAYERS-1:0];
      det_shift_r <= table_shift_r[i_det.group[TABLE_W-1:0]];
    end else if (pre_take) begin
      det_group_r <= i_pre.group;
      det_plane_r <= i_pre.plane;
      det_elem_r <= i_pre.elem;
      det_elem_valid_r <= i_pre.elem_valid;
      det_pass_last_r <= i_pre.pass_last;
      det_values_r <= i_pre.values;
      det_shift_r <= {LAYERS{SHIFT_W'(DL_OUT_SHIFT)}};
    end
  end

  always_comb begin
    for (int layer = 0; layer < LAYERS; layer++) begin
      layer_used[layer] = 32'(layer) < 32'(i_job.layers) || dl_job;
    end
  end

  logic round_valid;
  logic round_idle;
  logic [GROUP_W-1:0] round_group;
  logic [PLANE_W-1:0] round_plane;
  logic [PLANE_W-1:0] plane_delay_r[POST_ROUND_LAT];
  logic [ELEM_W-1:0] round_elem;
  logic [ELEMS-1:0] round_elem_valid;
  logic round_pass_last;
  logic [ELEMS*LAYERS-1:0][CPLX16_W-1:0] round_words;

  sq_post_round #(
      .ELEMS (ELEMS),
      .LAYERS(LAYERS)
  ) u_round (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_valid(det_valid_r),
      .i_group(det_group_r),
      .i_elem(det_elem_r),
      .i_elem_valid(det_elem_valid_r),
      .i_pass_last(det_pass_last_r),
      .i_values(det_values_r),
      .i_shift(det_shift_r),
      .i_layer_used(layer_used),
      .o_valid(round_valid),
      .o_group(round_group),
      .o_elem(round_elem),
      .o_elem_valid(round_elem_valid),
      .o_pass_last(round_pass_last),
      .o_words(round_words),
      .o_idle(round_idle)
  );

  always_ff @(posedge i_clk) begin
    plane_delay_r[0] <= det_plane_r;
    for (int stage = 1; stage < POST_ROUND_LAT; stage++) begin
      plane_delay_r[stage] <= plane_delay_r[stage-1];
    end
  end

  assign round_plane = plane_delay_r[POST_ROUND_LAT-1];

  // packing into beats and bursts
  logic pack_term;
  logic beat_flush;
  logic req_valid;
  wr_req_t req;
  logic req_pop;
  logic beat_valid;
  logic [SMP_DATA_W-1:0] beat_data;
  logic [SMP_STRB_W-1:0] beat_strb;
  logic beat_pass_end;
  logic beat_phantom;
  logic beat_pop;
  logic pack_idle;

  sq_post_pack #(
      .ELEMS (ELEMS),
      .LAYERS(LAYERS)
  ) u_pack (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_term(pack_term),
      .i_beat_flush(beat_flush),
      .i_valid(round_valid),
      .i_group(round_group),
      .i_plane(round_plane),
      .i_elem(round_elem),
      .i_elem_valid(round_elem_valid),
      .i_pass_last(round_pass_last),
      .i_words(round_words),
      .o_req_valid(req_valid),
      .o_req(req),
      .i_req_pop(req_pop),
      .o_beat_valid(beat_valid),
      .o_beat_data(beat_data),
      .o_beat_strb(beat_strb),
      .o_beat_pass_end(beat_pass_end),
      .o_beat_phantom(beat_phantom),
      .i_beat_pop(beat_pop),
      .o_idle(pack_idle)
  );

  assign pack_term = i_term;

  // records and the write port
  logic [TABLE_ENTRIES-1:0] entry_ready;
  logic record_idle;

  // the record sequencer looks entries up by group modulo 16
  always_comb begin
    for (int entry = 0; entry < TABLE_ENTRIES; entry++) begin
      logic [TABLE_W-1:0] index;
      index = entry_of(dl_job, TABLE_W'(entry));
      entry_ready[entry] = table_busy_r[index] && table_done_r[index] && table_acked_r[index];
    end
  end

  sq_post_record #(
      .TABLE_ENTRIES(TABLE_ENTRIES),
      .LAYERS(MAX_DL_LAYERS)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_term(i_term),
      .i_term_status(i_term_status),
      .i_flush_done(i_flush_done),
      .i_req_valid(req_valid),
      .i_req(req),
      .o_req_pop(req_pop),
      .i_beat_valid(beat_valid),
      .i_beat_data(beat_data),
      .i_beat_strb(beat_strb),
      .i_beat_pass_end(beat_pass_end),
      .i_beat_phantom(beat_phantom),
      .o_beat_pop(beat_pop),
      .o_beat_flush(beat_flush),
      .i_entry_ready(entry_ready),
      .o_entry_index(record_index),
      .i_entry_lambda(table_lambda_r[rec_entry]),
      .i_entry_flags(table_flags_r[rec_entry]),
      .i_entry_floor_mask(table_mask_r[rec_entry]),
      .i_entry_shift({rec_shift_high, rec_shift_low}),
      .o_sinr_re(sinr_re),
      .o_sinr_layer(sinr_layer),
      .i_sinr_rdata(sinr_rdata),
      .o_record_issued(record_issued),
      .o_wr_req_valid(o_wr_req_valid),
      .o_wr_req(o_wr_req),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_beat_valid(o_wr_beat_valid),
      .o_wr_beat(o_wr_beat),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_record_ack(i_wr_ack.valid && i_wr_ack.kind == WR_RECORD),
      .o_out_free(record_free),
      .o_out_backpressure(o_out_backpressure),
      .o_job_end(o_job_end),
      .o_job_end_flags(o_job_end_flags),
      .o_idle(record_idle)
  );

  assign o_idle = factor_idle && scale_idle && !det_take && !pre_take && !det_valid_r
      && round_idle && pack_idle && record_idle;

`ifndef SYNTHESIS
  // drain beats inside sq_post_round, counted at its ports
  int unsigned round_beats_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      round_beats_r <= 0;
    end else begin
      round_beats_r <= round_beats_r + 32'(det_valid_r) - 32'(round_valid);
    end
  end

  // groups with a failed sample write since their entry was claimed
  logic [TABLE_ENTRIES-1:0] table_failed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start || i_term) begin
      table_failed_r <= '0;
    end else begin
      if (group_start) begin
        table_failed_r[group_start_index] <= 1'b0;
      end
      if (dl_claim) begin
        table_failed_r[dl_claim_index] <= 1'b0;
      end
      if (samples_acked && i_wr_ack.resp[1]) begin
        table_failed_r[ack_index] <= 1'b1;
      end
    end
  end

  table_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      group_start |-> !table_busy_r[group_start_index])
  else $error("sq_post: group table entry reused before its record");
  ul_layers_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      fac_fire && !dl_job |-> 32'(o_fac.row) < LAYERS)
  else $error("sq_post: layer beyond the uplink table");
  det_group_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      det_take && i_det.elem_valid != '0 |-> table_busy_r[i_det.group[TABLE_W-1:0]] && table_done_r[i_det.group[TABLE_W-1:0]])
  else $error("sq_post: detection drain of a group without factors");
  ack_for_busy_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      samples_acked |-> table_busy_r[ack_index])
  else $error("sq_post: sample acknowledgement of an unknown group");
  no_done_after_write_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_issued |-> !table_failed_r[rec_entry])
  else $error("sq_post: DONE record of a group whose sample write failed");
  dl_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      dl_claim |-> !table_busy_r[dl_claim_index])
  else $error("sq_post: downlink table entry reused before its record");
  norm_group_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_norm_valid && i_norm.epoch == i_job.epoch |-> dl_job && table_busy_r[entry_of(
      1'b1, i_norm.group[TABLE_W-1:0]
  )] && !table_done_r[entry_of(
      1'b1, i_norm.group[TABLE_W-1:0]
  )])
  else $error("sq_post: norm beat of a group without its read-out");
  pre_group_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      pre_take && i_pre.elem_valid != '0 |-> table_busy_r[entry_of(
      1'b1, i_pre.group[TABLE_W-1:0]
  )] && table_done_r[entry_of(
      1'b1, i_pre.group[TABLE_W-1:0]
  )])
  else $error("sq_post: precoding drain of a group without its column scale");
  shift_group_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_shift_valid |-> dl_job && table_busy_r[entry_of(
      1'b1, i_shift.group[TABLE_W-1:0]
  )])
  else $error("sq_post: filter shift of a group without its read-out");
  stale_credit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(stale_end && stale_free_r && record_free))
  else $error("sq_post: credit of a dropped pass end lost");
  idle_round_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |-> round_beats_r == 0)
  else $error("sq_post: idle with a drain beat in sq_post_round");
  dmax_slot_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      i_dmax_valid && dl_job |-> scale_idle || i_dmax.mat_slot != entry_slot_r[scale_index[DL_TABLE_W-1:0]])
  else $error("sq_post: dmax of the slot being scaled replaced");
`endif

endmodule
