module sq_post_record
  import sq_pkg::*;
#(
    parameter int unsigned TABLE_ENTRIES = 16,
    parameter int unsigned LAYERS = MAX_UL_LAYERS
) (
    input logic i_clk,
    input logic i_rst_n,
    // the job carries fields of every unit, only extents, tag and record base are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_job_start,
    input logic i_term,
    input status_e i_term_status,
    input logic i_flush_done,

    // sample bursts from the packer
    input logic i_req_valid,
    input wr_req_t i_req,
    output logic o_req_pop,
    input logic i_beat_valid,
    input logic [SMP_DATA_W-1:0] i_beat_data,
    input logic [SMP_STRB_W-1:0] i_beat_strb,
    input logic i_beat_pass_end,
    input logic i_beat_phantom,
    output logic o_beat_pop,
    output logic o_beat_flush,

    // group table
    input logic [TABLE_ENTRIES-1:0] i_entry_ready,
    output logic [$clog2(TABLE_ENTRIES)-1:0] o_entry_index,
    input logic [FP_W-1:0] i_entry_lambda,
    input logic [RF_W-1:0] i_entry_flags,
    input logic [MAX_LAYERS-1:0] i_entry_floor_mask,
    input logic [LAYERS-1:0][SHIFT_W-1:0] i_entry_shift,
    output logic o_sinr_re,
    output logic [$clog2(LAYERS)-1:0] o_sinr_layer,
    input logic [FP_W-1:0] i_sinr_rdata,
    output logic o_record_issued,

    // writes
    output logic o_wr_req_valid,
    output wr_req_t o_wr_req,
    input logic i_wr_req_ready,
    output logic o_wr_beat_valid,
    output wr_beat_t o_wr_beat,
    input logic i_wr_beat_ready,
    input logic i_record_ack,

    output logic o_out_free,
    output logic o_out_backpressure,
    output logic o_job_end,
    output logic [RF_W-1:0] o_job_end_flags,
    output logic o_idle
);

  localparam int unsigned TABLE_W = $clog2(TABLE_ENTRIES);
  localparam int unsigned LAYER_W_IDX = $clog2(LAYERS);
  localparam int unsigned ACC_DEPTH = 4;
  localparam int unsigned ACC_PTR_W = $clog2(ACC_DEPTH);
  localparam int unsigned REC_SHIFT = $clog2(REC_BYTES);
  localparam int unsigned RECORD_BITS = $bits(record_t);
  localparam int unsigned UL_READS = MAX_UL_LAYERS;

  typedef enum logic [2:0] {
    REC_IDLE,
    REC_READ,
    REC_CAPTURE,
    REC_HOLD,
    REC_READY,
    REC_SEND
  } rec_state_e;

  typedef struct packed {
    logic is_record;
    logic [AXI_LEN_W-1:0] len;
  } accepted_t;

  // job progress
  logic job_active_r;
  logic term_seen_r;
  logic term_mode_r;
  logic [GROUP_W-1:0] next_group_r;
  logic [GROUP_W:0] acks_r;
  logic [RF_W-1:0] flags_or_r;
  logic all_issued;

  assign all_issued = next_group_r == i_job.groups;

  // an uplink record reads its eight layers only, so its timing does not depend on the table size
  logic [LAYER_W_IDX:0] read_layers;

  assign read_layers = i_job.dir == DIR_DL ? (LAYER_W_IDX + 1)'(LAYERS) : (LAYER_W_IDX + 1)'(UL_READS);

  // record builder
  rec_state_e rec_state_r;
  logic [LAYER_W_IDX:0] read_count_r;
  logic [LAYER_W_IDX-1:0] capture_layer_r;
  logic capture_r;
  logic [LAYERS-1:0][FP_W-1:0] sinr_r;
  record_t rec_r;
  logic [REC_BEATS-1:0][SMP_DATA_W-1:0] rec_beats;
  logic [RF_W-1:0] rec_flags_r;
  logic [RF_W-1:0] entry_flags;
  logic rec_term_r;
  logic rec_latch;
  logic rec_beats_done;
  logic start_done_record;
  logic start_term_record;

  assign o_entry_index = next_group_r[TABLE_W-1:0];
  assign start_done_record = rec_state_r == REC_IDLE && job_active_r && !term_seen_r && !i_term
      && !all_issued && i_entry_ready[o_entry_index];
  assign start_term_record = rec_state_r == REC_IDLE && job_active_r && term_mode_r && !all_issued;
  assign o_sinr_re = rec_state_r == REC_READ;
  assign o_sinr_layer = read_count_r[LAYER_W_IDX-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_state_r <= REC_IDLE;
    end else begin
      case (rec_state_r)
        REC_IDLE: begin
          if (start_term_record) begin
            rec_state_r <= REC_READY;
          end else if (start_done_record) begin
            rec_state_r <= REC_READ;
          end
        end
        REC_READ: begin
          if (i_term) begin
            rec_state_r <= REC_IDLE;
          end else if (read_count_r + 1'b1 == read_layers) begin
            rec_state_r <= REC_CAPTURE;
          end
        end
        REC_CAPTURE: rec_state_r <= i_term ? REC_IDLE : REC_HOLD;
        REC_HOLD: rec_state_r <= i_term ? REC_IDLE : REC_READY;
        REC_READY: begin
          if (rec_latch) begin
            rec_state_r <= REC_SEND;
          end else if (i_term && !rec_term_r) begin
            rec_state_r <= REC_IDLE;
          end
        end
        REC_SEND: if (rec_beats_done) rec_state_r <= REC_IDLE;
        default: rec_state_r <= REC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_count_r <= '0;
      capture_r <= 1'b0;
    end else begin
      if (rec_state_r == REC_IDLE) begin
        read_count_r <= '0;
      end else if (rec_state_r == REC_READ) begin
        read_count_r <= read_count_r + 1'b1;
      end
      capture_r <= o_sinr_re;
    end
  end

  always_ff @(posedge i_clk) begin
    capture_layer_r <= o_sinr_layer;
    if (capture_r) begin
      sinr_r[capture_layer_r] <= 32'(capture_layer_r) < 32'(i_job.layers) ? i_sinr_rdata : '0;
    end
  end

  // Only a group denied its retry is singular with RETRIED and REF_FLOOR both clear, so its flag
  // is derived here instead of being carried through the factor unit and the downlink table.
  always_comb begin
    entry_flags = i_entry_flags;
    entry_flags[RF_RETRY_DENIED] = i_entry_flags[RF_SINGULAR] && !i_entry_flags[RF_RETRIED]
        && !i_entry_flags[RF_REF_FLOOR];
  end

  // record images
  record_t term_record;
  record_t done_record;

  always_comb begin
    term_record = '0;
    term_record.group = REC_GROUP_W'(next_group_r);
    term_record.status = i_term_status;
    term_record.tag = i_job.tag;

    done_record = '0;
    done_record.group = REC_GROUP_W'(next_group_r);
    done_record.status = ST_DONE;
    done_record.flags = entry_flags;
    done_record.lambda = i_entry_lambda;
    done_record.tag = i_job.tag;
    done_record.floor_mask = i_entry_floor_mask;
    for (int layer = 0; layer < LAYERS; layer++) begin
      if (32'(layer) < 32'(i_job.layers)) begin
        done_record.shift[layer] = i_entry_shift[layer];
        done_record.value[layer] = sinr_r[layer];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_term_record) begin
      rec_r <= term_record;
      rec_flags_r <= '0;
      rec_term_r <= 1'b1;
    end else if (rec_state_r == REC_HOLD) begin
      rec_r <= done_record;
      rec_flags_r <= entry_flags;
      rec_term_r <= 1'b0;
    end
  end

  assign rec_beats = rec_r;

  // write request register and the order of accepted writes
  logic req_valid_r;
  wr_req_t req_r;
  logic req_is_record_r;
  logic req_fire;
  logic take_sample;
  accepted_t acc_r[ACC_DEPTH];
  logic [ACC_PTR_W:0] acc_count_r;
  logic [ACC_PTR_W-1:0] acc_head_r;
  logic [ACC_PTR_W-1:0] acc_tail_r;
  logic acc_pop;
  logic [AXI_LEN_W-1:0] beat_index_r;
  logic beat_fire;
  accepted_t acc_head;
  logic acc_has_sample;
  wr_req_t record_req;

  assign record_req = '{
          kind: WR_RECORD,
          group: next_group_r,
          group_last: 1'b1,
          addr: i_job.rec_addr + (ADDR_W'(next_group_r) << REC_SHIFT),
          len: AXI_LEN_W'(REC_BEATS - 1)
      };
  assign rec_latch = !req_valid_r && rec_state_r == REC_READY && 32'(acc_count_r) < ACC_DEPTH;
  assign take_sample = !req_valid_r && !rec_latch && i_req_valid && !i_term && !term_seen_r
      && 32'(acc_count_r) < ACC_DEPTH;
  assign o_req_pop = take_sample;
  assign req_fire = req_valid_r && i_wr_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (rec_latch || take_sample) begin
      req_valid_r <= 1'b1;
    end else if (req_fire) begin
      req_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_latch) begin
      req_r <= record_req;
      req_is_record_r <= 1'b1;
    end else if (take_sample) begin
      req_r <= i_req;
      req_is_record_r <= 1'b0;
    end
  end

  assign o_wr_req_valid = req_valid_r;
  assign o_wr_req = req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_count_r <= '0;
      acc_head_r  <= '0;
      acc_tail_r  <= '0;
    end else begin
      if (req_fire) begin
        acc_tail_r <= acc_tail_r + 1'b1;
      end
      if (acc_pop) begin
        acc_head_r <= acc_head_r + 1'b1;
      end
      acc_count_r <= acc_count_r + (ACC_PTR_W + 1)'(req_fire) - (ACC_PTR_W + 1)'(acc_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_fire) begin
      acc_r[acc_tail_r] <= '{is_record: req_is_record_r, len: req_r.len};
    end
  end

  always_comb begin
    acc_has_sample = req_valid_r && !req_is_record_r;
    for (int entry = 0; entry < ACC_DEPTH; entry++) begin
      if (ACC_PTR_W'(entry) - acc_head_r < acc_count_r[ACC_PTR_W-1:0] || acc_count_r[ACC_PTR_W])
      begin
        acc_has_sample = acc_has_sample || !acc_r[entry].is_record;
      end
    end
  end

  // beats in the order of the accepted writes
  assign acc_head = acc_r[acc_head_r];

  always_comb begin
    o_wr_beat_valid = 1'b0;
    o_wr_beat = '{data: i_beat_data, strb: i_beat_strb, last: beat_index_r == acc_head.len};
    if (acc_count_r != '0) begin
      if (acc_head.is_record) begin
        o_wr_beat_valid = 1'b1;
        o_wr_beat.data  = beat_index_r == '0 ? rec_beats[0] : rec_beats[1];
        o_wr_beat.strb  = '1;
      end else begin
        o_wr_beat_valid = i_beat_valid && !i_beat_phantom;
      end
    end
  end

  assign beat_fire = o_wr_beat_valid && i_wr_beat_ready;
  assign acc_pop   = beat_fire && o_wr_beat.last;
  // a pass that ended without a beat of its own leaves a marker that only returns the credit
  logic phantom_pop;

  assign phantom_pop = i_beat_valid && i_beat_phantom;
  assign o_beat_pop = beat_fire && !acc_head.is_record || phantom_pop;
  assign rec_beats_done = acc_pop && acc_head.is_record;
  assign o_beat_flush = (i_term || term_seen_r) && !acc_has_sample;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_index_r <= '0;
    end else if (acc_pop) begin
      beat_index_r <= '0;
    end else if (beat_fire) begin
      beat_index_r <= beat_index_r + 1'b1;
    end
  end

  // output credits and backpressure events
  logic out_free_r;
  logic backpressure_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_free_r <= 1'b0;
      backpressure_r <= 1'b0;
    end else begin
      out_free_r <= o_beat_pop && i_beat_pass_end && !i_term && !term_seen_r;
      backpressure_r <= o_wr_beat_valid && !i_wr_beat_ready
          || req_valid_r && !req_is_record_r && !i_wr_req_ready;
    end
  end

  assign o_out_free = out_free_r;
  assign o_out_backpressure = backpressure_r;

  // job state, one record per group in group order
  logic job_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
      term_seen_r <= 1'b0;
      term_mode_r <= 1'b0;
      next_group_r <= '0;
      acks_r <= '0;
      flags_or_r <= '0;
      job_end_r <= 1'b0;
    end else begin
      job_end_r <= 1'b0;
      if (i_job_start) begin
        job_active_r <= 1'b1;
        term_seen_r <= 1'b0;
        term_mode_r <= 1'b0;
        next_group_r <= '0;
        acks_r <= '0;
        flags_or_r <= '0;
      end else begin
        if (i_term && job_active_r) begin
          term_seen_r <= 1'b1;
        end
        if (i_flush_done && (i_term || term_seen_r) && job_active_r) begin
          term_mode_r <= 1'b1;
        end
        if (rec_latch) begin
          next_group_r <= next_group_r + 1'b1;
          flags_or_r   <= flags_or_r | rec_flags_r;
        end
        if (i_record_ack && job_active_r) begin
          acks_r <= acks_r + 1'b1;
          if (acks_r + 1'b1 == {1'b0, i_job.groups}) begin
            job_active_r <= 1'b0;
            job_end_r <= 1'b1;
          end
        end
      end
    end
  end

  assign o_record_issued = rec_latch && !term_mode_r;
  assign o_job_end = job_end_r;
  assign o_job_end_flags = flags_or_r;
  // A record in REC_READY is latched in the cycle it is seen, so idle waits for REC_IDLE.
  assign o_idle = rec_state_r == REC_IDLE && !req_valid_r && acc_count_r == '0;

  // the accepted-write pointers wrap at 2^ACC_PTR_W
  if (ACC_DEPTH < 2 || ACC_DEPTH != 1 << ACC_PTR_W) begin : g_acc_depth_check
    $error("sq_post_record: ACC_DEPTH must be a power of two of at least 2");
  end

  if (RECORD_BITS != 8 * REC_BYTES || REC_BEATS != 2 || LAYERS > MAX_LAYERS) begin : g_record_check
    $error("sq_post_record: the record is two beats of at most MAX_LAYERS layers");
  end

`ifdef FORMAL
  // records sent in this job, and the group count it started with
  logic [GROUP_W:0] records_r;
  logic [GROUP_W-1:0] job_groups_r;
  logic record_held;
  logic building;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      records_r <= '0;
    end else if (req_fire && req_is_record_r) begin
      records_r <= records_r + 1'b1;
    end
    if (i_job_start) begin
      job_groups_r <= i_job.groups;
    end
  end

  assign record_held = req_valid_r && req_is_record_r;
  assign building = rec_state_r != REC_IDLE && rec_state_r != REC_SEND;

  // jobs never overlap, the job register holds during a job, and a record response answers a
  // record that was sent
  job_start_after_end :
  assume property (@(posedge i_clk) !(i_rst_n && i_job_start) || !job_active_r);
  job_held :
  assume property (@(posedge i_clk) !(i_rst_n && job_active_r && !i_job_start) ||
                   (i_job.groups == job_groups_r));
  ack_for_record :
  assume property (@(posedge i_clk) !(i_rst_n && i_record_ack) ||
                   (job_active_r && acks_r < records_r));

  formal_records_in_order :
  assert property (@(posedge i_clk) !(i_rst_n && req_fire && req_is_record_r) ||
                   (req_r.group == records_r[GROUP_W-1:0] && records_r < {1'b0, job_groups_r}));
  formal_records_complete :
  assert property (@(posedge i_clk) !(i_rst_n && o_job_end) || (records_r == {1'b0, job_groups_r}));
  formal_records_counted :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (32'(next_group_r) == 32'(records_r) + 32'(record_held) &&
                    acks_r <= records_r && next_group_r <= job_groups_r &&
                    (!record_held || req_r.group + 1'b1 == next_group_r) &&
                    (!building || next_group_r < job_groups_r) && (job_active_r || !building && !record_held)));
`endif

`ifndef SYNTHESIS
  // helper registers for the one-record-per-group properties
  logic [GROUP_W:0] issued_r;
  logic [GROUP_W-1:0] last_issued_r;
  logic any_issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      issued_r <= '0;
      any_issued_r <= 1'b0;
    end else if (req_fire && req_is_record_r) begin
      issued_r <= issued_r + 1'b1;
      any_issued_r <= 1'b1;
      last_issued_r <= req_r.group;
    end
  end

  // reset in the previous cycle
  logic was_reset_r;

  always_ff @(posedge i_clk) begin
    was_reset_r <= !i_rst_n;
  end

  records_in_order_formal :
  assert property (@(posedge i_clk) !i_rst_n || !(req_fire && req_is_record_r)
      || 32'(req_r.group) == 32'(issued_r) && 32'(issued_r) < 32'(i_job.groups))
  else $error("sq_post_record: record out of order, repeated or beyond the job");
  records_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_fire && req_is_record_r && any_issued_r |-> req_r.group == last_issued_r + 1'b1)
  else $error("sq_post_record: record not for the next group");
  record_acks_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_ack |-> acks_r < issued_r)
  else $error("sq_post_record: record response without a record");
  req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ))
  else $error("sq_post_record: write request changed while waiting");
  // record beats never come from the beat queue, so a marker may leave it while a record is sent
  phantom_between_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phantom_pop |-> beat_index_r == '0 || acc_count_r != '0 && acc_head.is_record)
  else $error("sq_post_record: pass marker inside a sample burst");
  beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      o_wr_beat_valid && !i_wr_beat_ready |=> o_wr_beat_valid && $stable(
      o_wr_beat
  ))
  else $error("sq_post_record: write beat changed while waiting");
  denied_only_singular :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_latch && rec_flags_r[RF_RETRY_DENIED] |-> rec_flags_r[RF_SINGULAR]
      && !rec_flags_r[RF_RETRIED])
  else $error("sq_post_record: retry denied on a group that is not singular");
  read_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      was_reset_r |-> read_count_r == '0 && !capture_r)
  else $error("sq_post_record: SINR read state not reset");
  record_beats_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_state_r == REC_SEND |-> req_is_record_r || acc_count_r != '0 || req_valid_r)
  else $error("sq_post_record: record beats lost");
`endif

endmodule
