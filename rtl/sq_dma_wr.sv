module sq_dma_wr
  import sq_pkg::*;
#(
    parameter int unsigned GROUP_ENTRIES = WR_ACK_ENTRIES,
    parameter int unsigned TABLE_ENTRIES = REC_TABLE_ENTRIES,
    parameter int unsigned ROUTE_DEPTH   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,

    // requests and beats from the packer
    input logic i_wr_req_valid,
    input wr_req_t i_wr_req,
    output logic o_wr_req_ready,
    input logic i_wr_beat_valid,
    input wr_beat_t i_wr_beat,
    output logic o_wr_beat_ready,
    output wr_ack_t o_wr_ack,

    // pieces to the managers
    output logic [1:0] o_piece_valid,
    output logic [ADDR_W-1:0] o_piece_addr,
    output logic [AXI_LEN_W-1:0] o_piece_len,
    output wr_info_t o_piece_info,
    input logic [1:0] i_piece_ready,
    input logic [1:0] i_tag_free,
    input logic [1:0][$clog2(SMP_WR_TAGS*MAX_BURST_BEATS+1)-1:0] i_owed_beats,

    // beats to the managers
    output logic [1:0] o_beat_valid,
    output logic o_beat_last,
    input logic [1:0] i_beat_ready,

    // responses from the managers
    input logic [1:0] i_resp_valid,
    input wr_info_t [1:0] i_resp_info,
    input logic [1:0][1:0] i_resp_code,
    input logic [1:0][ADDR_W-1:0] i_resp_addr,

    // errors
    output logic o_smp_err_valid,
    output logic [1:0] o_smp_err_resp,
    output logic [ADDR_W-1:0] o_smp_err_addr,
    output logic o_rec_err_valid,
    output logic [1:0] o_rec_err_resp,
    output logic [ADDR_W-1:0] o_rec_err_addr,
    output logic o_idle
);

  localparam int unsigned ENTRY_W = $clog2(GROUP_ENTRIES);
  localparam int unsigned ROUTE_W = $clog2(ROUTE_DEPTH);
  localparam int unsigned LEFT_W = AXI_LEN_W + 1;
  // an entry counts at most one burst per write tag of the two managers
  localparam int unsigned CNT_W = $clog2(2 * SMP_WR_TAGS + 1);
  localparam int unsigned BEAT_IDX_W = $clog2(MAX_BURST_BEATS);

  // pointers wrap at a power of two
  if (GROUP_ENTRIES < 2 || GROUP_ENTRIES != 2 ** ENTRY_W || ENTRY_W > GROUP_W) begin : g_ring_check
    $error("sq_dma_wr needs a power-of-two ring of 2 to 2^GROUP_W entries");
  end

  if (ROUTE_DEPTH < 2 || ROUTE_DEPTH != 2 ** ROUTE_W) begin : g_route_check
    $error("sq_dma_wr needs a power-of-two route depth of at least 2");
  end

  // A record that waits for ring space holds back the rest of the open sample group behind it, so
  // the ring must take one entry for every group that the record table can hold.
  if (GROUP_ENTRIES < TABLE_ENTRIES) begin : g_table_check
    $error("sq_dma_wr ring smaller than the record table");
  end

  typedef struct packed {
    logic manager;
    logic [BEAT_IDX_W-1:0] last_beat;
    logic request_end;
  } route_t;

  // acknowledgement ring, one entry per sample group or record in request order
  logic [GROUP_ENTRIES-1:0] grp_rec_r;
  logic [GROUP_ENTRIES-1:0][GROUP_W-1:0] grp_num_r;
  logic [GROUP_ENTRIES-1:0][CNT_W-1:0] grp_cnt_r;
  logic [GROUP_ENTRIES-1:0] grp_closed_r;
  logic [GROUP_ENTRIES-1:0][1:0] grp_resp_r;
  logic [ENTRY_W-1:0] grp_head_r;
  logic [ENTRY_W-1:0] grp_tail_r;
  logic [ENTRY_W:0] grp_count_r;
  logic grp_open_r;
  logic [ENTRY_W-1:0] grp_open_idx_r;
  logic grp_full;

  assign grp_full = grp_count_r == (ENTRY_W + 1)'(GROUP_ENTRIES);

  // current request
  logic cur_valid_r;
  wr_kind_e cur_kind_r;
  logic cur_group_last_r;
  logic [ADDR_W-1:0] cur_addr_r;
  logic [LEFT_W-1:0] cur_left_r;
  logic [ENTRY_W-1:0] cur_entry_r;
  logic req_take;
  logic new_group;
  logic join_open;
  logic piece_end;
  logic piece_take;

  // the next request is taken in the cycle the last piece of the current one issues
  assign o_wr_req_ready = (!cur_valid_r || (piece_take && piece_end))
      && ((i_wr_req.kind == WR_SAMPLES && grp_open_r) || !grp_full);
  assign req_take = i_wr_req_valid && o_wr_req_ready;
  assign new_group = req_take && (i_wr_req.kind == WR_RECORD || !grp_open_r);
  assign join_open = req_take && i_wr_req.kind == WR_SAMPLES && grp_open_r;

  // piece split at 16 beats and 4 KB
  logic [LEFT_W-1:0] to_page;
  logic [LEFT_W-1:0] piece_beats;
  logic piece_group_end;
  logic piece_manager;
  logic route_full;

  assign to_page = LEFT_W'(PAGE_BEATS) - LEFT_W'(cur_addr_r[PAGE_SHIFT-1:BEAT_SHIFT]);

  always_comb begin
    piece_beats = LEFT_W'(MAX_BURST_BEATS);
    if (cur_left_r < piece_beats) begin
      piece_beats = cur_left_r;
    end
    if (to_page < piece_beats) begin
      piece_beats = to_page;
    end
  end

  assign piece_end = piece_beats == cur_left_r;
  assign piece_group_end = piece_end && (cur_group_last_r || cur_kind_r == WR_RECORD || i_term);

  // manager choice from registers of the ports: a free tag first, then fewer beats owed
  always_comb begin
    piece_manager = i_owed_beats[1] < i_owed_beats[0];
    if (i_tag_free[0] != i_tag_free[1]) begin
      piece_manager = i_tag_free[1];
    end
    if (cur_kind_r == WR_RECORD) begin
      piece_manager = 1'b1;
    end
  end

  assign o_piece_valid[0] = cur_valid_r && !route_full && !piece_manager;
  assign o_piece_valid[1] = cur_valid_r && !route_full && piece_manager;
  assign o_piece_addr = cur_addr_r;
  assign o_piece_len = AXI_LEN_W'(piece_beats - 1'b1);
  assign o_piece_info.kind = cur_kind_r;
  assign o_piece_info.entry = GROUP_W'(cur_entry_r);
  assign piece_take = |(o_piece_valid & i_piece_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (req_take) begin
      cur_valid_r <= 1'b1;
    end else if (piece_take && piece_end) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      cur_kind_r <= i_wr_req.kind;
      cur_group_last_r <= i_wr_req.group_last;
      cur_addr_r <= i_wr_req.addr;
      cur_left_r <= LEFT_W'(i_wr_req.len) + 1'b1;
      cur_entry_r <= (i_wr_req.kind == WR_SAMPLES && grp_open_r) ? grp_open_idx_r : grp_tail_r;
    end else if (piece_take) begin
      cur_addr_r <= cur_addr_r + (ADDR_W'(piece_beats) << BEAT_SHIFT);
      cur_left_r <= cur_left_r - piece_beats;
    end
  end

  // beat routing in piece order
  route_t [ROUTE_DEPTH-1:0] route_r;
  logic [ROUTE_W-1:0] route_head_r;
  logic [ROUTE_W-1:0] route_tail_r;
  logic [ROUTE_W:0] route_count_r;
  logic [BEAT_IDX_W-1:0] beat_idx_r;
  route_t route_head;
  logic route_any;
  logic beat_take;
  logic beat_piece_end;

  assign route_full = route_count_r == (ROUTE_W + 1)'(ROUTE_DEPTH);
  assign route_any = route_count_r != '0;
  assign route_head = route_r[route_head_r];
  assign beat_piece_end = beat_idx_r == route_head.last_beat;
  assign o_wr_beat_ready = route_any && i_beat_ready[route_head.manager];
  assign beat_take = i_wr_beat_valid && o_wr_beat_ready;
  assign o_beat_valid[0] = i_wr_beat_valid && route_any && !route_head.manager;
  assign o_beat_valid[1] = i_wr_beat_valid && route_any && route_head.manager;
  assign o_beat_last = beat_piece_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      route_head_r <= '0;
      route_tail_r <= '0;
      route_count_r <= '0;
      beat_idx_r <= '0;
    end else begin
      route_tail_r <= route_tail_r + ROUTE_W'(piece_take);
      route_head_r <= route_head_r + ROUTE_W'(beat_take && beat_piece_end);
      route_count_r <= route_count_r + (ROUTE_W + 1)'(piece_take)
          - (ROUTE_W + 1)'(beat_take && beat_piece_end);
      if (beat_take) begin
        beat_idx_r <= beat_piece_end ? '0 : beat_idx_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (piece_take) begin
      route_r[route_tail_r].manager <= piece_manager;
      route_r[route_tail_r].last_beat <= BEAT_IDX_W'(piece_beats - 1'b1);
      route_r[route_tail_r].request_end <= piece_end;
    end
  end

  // responses
  logic [1:0] resp_smp;
  logic rec_resp;
  logic [1:0] resp_err;

  for (genvar m = 0; m < 2; m++) begin : g_resp
    assign resp_smp[m] = i_resp_valid[m] && i_resp_info[m].kind == WR_SAMPLES;
    assign resp_err[m] = i_resp_code[m][1];
  end

  // acknowledgement in request order
  logic grp_retire;
  logic ack_valid_r;
  wr_kind_e ack_kind_r;
  logic [GROUP_W-1:0] ack_group_r;
  logic [1:0] ack_resp_r;

  assign grp_retire = grp_count_r != '0 && grp_closed_r[grp_head_r] && grp_cnt_r[grp_head_r] == '0;

  // A terminated group may never see its group_last, so termination closes the open entry once no
  // request of it is being split, and closes every sample request at its own end. A request that
  // joins the open entry keeps it open in the cycle it is taken, and closes it with its last piece.
  logic cur_in_open;
  logic piece_close;
  logic term_close;

  assign cur_in_open = cur_valid_r && cur_kind_r == WR_SAMPLES && cur_entry_r == grp_open_idx_r;
  assign piece_close = piece_take && piece_group_end && !(join_open && cur_in_open);
  assign term_close  = i_term && grp_open_r && !cur_in_open && !join_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grp_head_r <= '0;
      grp_tail_r <= '0;
      grp_count_r <= '0;
      grp_open_r <= 1'b0;
      grp_open_idx_r <= '0;
      grp_closed_r <= '0;
      ack_valid_r <= 1'b0;
    end else begin
      grp_head_r  <= grp_head_r + ENTRY_W'(grp_retire);
      grp_tail_r  <= grp_tail_r + ENTRY_W'(new_group);
      grp_count_r <= grp_count_r + (ENTRY_W + 1)'(new_group) - (ENTRY_W + 1)'(grp_retire);
      if (req_take && i_wr_req.kind == WR_SAMPLES) begin
        grp_open_r <= !i_wr_req.group_last && !i_term;
        if (!grp_open_r) begin
          grp_open_idx_r <= grp_tail_r;
        end
      end else if (term_close) begin
        grp_open_r <= 1'b0;
      end
      if (new_group) begin
        grp_closed_r[grp_tail_r] <= 1'b0;
      end
      if (piece_close) begin
        grp_closed_r[cur_entry_r] <= 1'b1;
      end
      if (term_close) begin
        grp_closed_r[grp_open_idx_r] <= 1'b1;
      end
      ack_valid_r <= grp_retire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_group) begin
      grp_num_r[grp_tail_r] <= i_wr_req.group;
      grp_rec_r[grp_tail_r] <= i_wr_req.kind == WR_RECORD;
    end
    for (int i = 0; i < GROUP_ENTRIES; i++) begin
      if (new_group && grp_tail_r == ENTRY_W'(i)) begin
        grp_cnt_r[i]  <= '0;
        grp_resp_r[i] <= AXI_RESP_OKAY;
      end else begin
        grp_cnt_r[i] <= grp_cnt_r[i]
            + CNT_W'(piece_take && cur_entry_r == ENTRY_W'(i))
            - CNT_W'(i_resp_valid[0] && i_resp_info[0].entry == GROUP_W'(i))
            - CNT_W'(i_resp_valid[1] && i_resp_info[1].entry == GROUP_W'(i));
        for (int m = 0; m < 2; m++) begin
          if (i_resp_valid[m] && i_resp_info[m].entry == GROUP_W'(i) && resp_err[m]
              && !grp_resp_r[i][1]) begin
            grp_resp_r[i] <= i_resp_code[m];
          end
        end
      end
    end
    ack_kind_r  <= grp_rec_r[grp_head_r] ? WR_RECORD : WR_SAMPLES;
    ack_group_r <= grp_num_r[grp_head_r];
    ack_resp_r  <= grp_resp_r[grp_head_r];
  end

  assign o_wr_ack.valid = ack_valid_r;
  assign o_wr_ack.kind  = ack_kind_r;
  assign o_wr_ack.group = ack_group_r;
  assign o_wr_ack.resp  = ack_resp_r;

  // errors, reported per burst
  always_comb begin
    o_smp_err_valid = 1'b0;
    o_smp_err_resp  = i_resp_code[0];
    o_smp_err_addr  = i_resp_addr[0];
    if (resp_smp[0] && resp_err[0]) begin
      o_smp_err_valid = 1'b1;
    end else if (resp_smp[1] && resp_err[1]) begin
      o_smp_err_valid = 1'b1;
      o_smp_err_resp  = i_resp_code[1];
      o_smp_err_addr  = i_resp_addr[1];
    end
  end

  assign rec_resp = i_resp_valid[1] && i_resp_info[1].kind == WR_RECORD;
  assign o_rec_err_valid = rec_resp && resp_err[1];
  assign o_rec_err_resp = i_resp_code[1];
  assign o_rec_err_addr = i_resp_addr[1];
  assign o_idle = !cur_valid_r && !route_any && grp_count_r == '0 && !ack_valid_r;

  // assertions
`ifndef SYNTHESIS
  // entries from the head up to the tail
  logic [GROUP_ENTRIES-1:0] entry_live;

  always_comb begin
    for (int i = 0; i < GROUP_ENTRIES; i++) begin
      logic [ENTRY_W-1:0] offset;
      offset = ENTRY_W'(i) - grp_head_r;
      entry_live[i] = {1'b0, offset} < grp_count_r;
    end
  end

  // the packer may withdraw a request once termination starts, never a beat
  req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_req_valid && !o_wr_req_ready && !i_term |=> i_term || (i_wr_req_valid && $stable(
      i_wr_req
  )))
  else $error("write request changed while stalled");

  beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_beat_valid && !o_wr_beat_ready |=> i_wr_beat_valid && $stable(
      i_wr_beat
  ))
  else $error("write beat changed while stalled");

  beat_last_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> i_wr_beat.last == (beat_piece_end && route_head.request_end))
  else $error("packer last flag does not match the request length");

  group_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_take && i_wr_req.kind == WR_SAMPLES && grp_open_r && !i_term
      |-> i_wr_req.group == grp_num_r[grp_open_idx_r])
  else $error("sample request of a new group before the previous group ended");

  group_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      req_take |-> i_wr_req.addr[BEAT_SHIFT-1:0] == '0)
  else $error("write request not aligned to the bus width");

  records_on_m1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_piece_valid[0] |-> cur_kind_r == WR_SAMPLES)
  else $error("record routed to manager 0");

  group_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      piece_take |-> grp_cnt_r[cur_entry_r] != '1)
  else $error("group piece count overflow");

  piece_for_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) piece_take |-> entry_live[cur_entry_r])
  else $error("write piece taken for a retired entry");

  for (genvar m = 0; m < 2; m++) begin : g_resp_check
    resp_for_live_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_resp_valid[m] |-> 32'(i_resp_info[m].entry) < GROUP_ENTRIES
        && entry_live[ENTRY_W'(i_resp_info[m].entry)])
    else $error("m%0d write response for a retired entry", m);
  end

  no_retire_while_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grp_retire |-> !(cur_valid_r && cur_entry_r == grp_head_r))
  else $error("entry acknowledged while a request of it is being split");
`endif

endmodule
