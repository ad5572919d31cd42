module sq_post_pack
  import sq_pkg::*;
#(
    parameter int unsigned ELEMS = 2,
    parameter int unsigned LAYERS = MAX_UL_LAYERS,
    parameter int unsigned BEAT_DEPTH = 16 * DL_OUT_CREDITS,
    parameter int unsigned REQ_DEPTH = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    // the job carries fields of every unit, only the output layout is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_job_start,
    input logic i_term,
    input logic i_beat_flush,

    // rounded elements
    input logic i_valid,
    input logic [GROUP_W-1:0] i_group,
    input logic [PLANE_W-1:0] i_plane,
    input logic [ELEM_W-1:0] i_elem,
    input logic [ELEMS-1:0] i_elem_valid,
    input logic i_pass_last,
    input logic [ELEMS*LAYERS-1:0][CPLX16_W-1:0] i_words,

    // closed bursts and their beats
    output logic o_req_valid,
    output wr_req_t o_req,
    input logic i_req_pop,
    output logic o_beat_valid,
    output logic [SMP_DATA_W-1:0] o_beat_data,
    output logic [SMP_STRB_W-1:0] o_beat_strb,
    output logic o_beat_pass_end,
    output logic o_beat_phantom,
    input logic i_beat_pop,

    output logic o_idle
);

  localparam int unsigned LINE_W = ADDR_W - $clog2(BEAT_BYTES);
  localparam int unsigned OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned BYTES_W = OFFSET_W + 1;
  localparam int unsigned PAGE_LINES_W = $clog2(PAGE_BYTES / BEAT_BYTES);
  localparam int unsigned BURST_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned WORD_BYTES = CPLX16_W / 8;
  // elements of one symbol run
  localparam int unsigned RUN_W = $clog2(SC_PER_PRB * MAX_GROUP_PRB + 1);
  // first block of a group, its index times the group size plus the first block of the job
  localparam int unsigned RB_W = GROUP_W + $clog2(MAX_GROUP_PRB) + 1;
  // bytes of one block for one word of the element
  localparam int unsigned RB_BYTES = SC_PER_PRB * WORD_BYTES;
  localparam int unsigned RB_BYTES_W = RB_W + $clog2(RB_BYTES);
  // offset of the first run of a group, below NUM_PRB blocks of 16-word elements
  localparam int unsigned BASE_OFF_W = $clog2(NUM_PRB * RB_BYTES * PLANE_ANT);
  localparam int unsigned PARAM_LAT = 4;
  // bursts closed by one detection pass or precoding command at most
  localparam int unsigned CREDIT_BURSTS = 8;
  localparam int unsigned BEAT_COUNT_W = $clog2(BEAT_DEPTH + 2);
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_DEPTH + 2);
  localparam int unsigned LEN_W = $clog2(MAX_BURST_BEATS);

  if (REQ_DEPTH < CREDIT_BURSTS * DL_OUT_CREDITS) begin : g_req_depth_check
    $error("sq_post_pack: the request queue cannot hold the bursts of every output credit");
  end

  // the bytes of a beat are always one contiguous range, so it is kept as its two ends
  typedef struct packed {
    logic [SMP_DATA_W-1:0] data;
    logic [OFFSET_W-1:0] first;
    logic [OFFSET_W-1:0] last;
    logic pass_end;
    logic phantom;
  } beat_entry_t;

  // Bursts leave in group order, so the group is counted at the output instead of stored. The
  // entry is padded to 64 bits because the wrapper keeps arrays below 4,096 bits in flops.
  typedef struct packed {
    logic pad;
    logic [LINE_W-1:0] line;
    logic [LEN_W-1:0] len;
    logic group_last;
  } req_entry_t;

  // layout of the job, where a downlink element is one antenna plane of z
  logic dl_job;
  logic [1:0] group_shift;
  logic [1:0] layer_shift;
  logic [2:0] elem_shift;
  logic [ADDR_W-1:0] sym_stride;
  logic [SYM_W-1:0] last_symbol;
  logic [PLANE_W-1:0] last_plane;

  assign dl_job = i_job.dir == DIR_DL;
  assign group_shift = i_job.group_prb == 3'd4 ? 2'd2 : i_job.group_prb == 3'd2 ? 2'd1 : 2'd0;
  assign last_symbol = i_job.symbols - 1'b1;
  assign last_plane = dl_job ? PLANE_W'(i_job.planes - 1'b1) : '0;
  assign elem_shift = !dl_job ? {1'b0, layer_shift} : i_job.antennas == ANT_W'(8) ? 3'd3 : 3'd4;
  assign sym_stride = ADDR_W'(dl_job ? i_job.ant_sym_stride : i_job.lay_sym_stride);

  always_comb begin
    case (i_job.layers_pad)
      6'd8: layer_shift = 2'd3;
      6'd4: layer_shift = 2'd2;
      6'd2: layer_shift = 2'd1;
      default: layer_shift = 2'd0;
    endcase
  end

  // placement of the next group, worked out ahead of its first element
  logic [GROUP_W-1:0] expect_group_r;
  logic [2:0] param_age_r;
  logic [RB_W-1:0] p1_rb_first_r;
  logic [RB_W-1:0] p2_rb_avail_r;
  logic [RB_BYTES_W-1:0] p2_rb_bytes_r;
  logic [RUN_W-1:0] p3_run_r;
  logic [BASE_OFF_W-1:0] p3_base_off_r;
  logic [RUN_W-1:0] p4_run_r;
  logic [ADDR_W-1:0] p4_base_r;
  logic [2:0] group_blocks;
  logic [ADDR_W-1:0] plane_offset_r[MAX_PLANES];

  assign group_blocks = p2_rb_avail_r < RB_W'(i_job.group_prb) ? 3'(p2_rb_avail_r)
      : i_job.group_prb;

  always_ff @(posedge i_clk) begin
    p1_rb_first_r <= RB_W'(i_job.prb_first) + (RB_W'(expect_group_r) << group_shift);
    p2_rb_avail_r <= RB_W'(i_job.prb_last) + 1'b1 - p1_rb_first_r;
    p2_rb_bytes_r <= RB_BYTES_W'(p1_rb_first_r) * RB_BYTES_W'(RB_BYTES);
    p3_run_r <= RUN_W'(group_blocks) * RUN_W'(SC_PER_PRB);
    p3_base_off_r <= BASE_OFF_W'(p2_rb_bytes_r) << elem_shift;
    p4_run_r <= p3_run_r;
    p4_base_r <= i_job.out_addr + ADDR_W'(p3_base_off_r);
  end

  always_ff @(posedge i_clk) begin
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      plane_offset_r[plane] <= ADDR_W'(plane) * ADDR_W'(i_job.ant_plane_stride);
    end
  end

  // element position within the group, kept per plane because every plane replays its window
  logic group_start;
  logic take;
  logic beat_in;
  logic [1:0] elem_count;
  logic [RUN_W-1:0] run_elems_r[MAX_PLANES];
  logic [RUN_W-1:0] col_r[MAX_PLANES];
  logic [SYM_W-1:0] symbol_r[MAX_PLANES];
  logic [ADDR_W-1:0] run_base_r[MAX_PLANES];
  logic [ADDR_W-1:0] cur_base_r;
  logic [RUN_W-1:0] cur_run_r;
  logic [ADDR_W-1:0] start_base;
  logic [RUN_W-1:0] start_run;
  logic first_plane;
  logic [RUN_W-1:0] beat_col;
  logic [SYM_W-1:0] beat_symbol;
  logic [ADDR_W-1:0] beat_run_base;
  logic [RUN_W-1:0] beat_run_elems;
  logic [ADDR_W-1:0] beat_addr;
  logic run_end;
  logic group_end;

  // a beat without elements still ends its pass
  assign beat_in = i_valid && !i_term;
  assign take = beat_in && i_elem_valid != '0;
  assign group_start = i_elem == '0;
  assign elem_count = i_elem_valid == 2'b11 ? 2'd2 : 2'd1;
  assign first_plane = i_plane == '0;
  assign start_base = (first_plane ? p4_base_r : cur_base_r) + plane_offset_r[i_plane];
  assign start_run = first_plane ? p4_run_r : cur_run_r;
  assign beat_col = group_start ? '0 : col_r[i_plane];
  assign beat_symbol = group_start ? '0 : symbol_r[i_plane];
  assign beat_run_base = group_start ? start_base : run_base_r[i_plane];
  assign beat_run_elems = group_start ? start_run : run_elems_r[i_plane];
  assign beat_addr = group_start ? start_base
      : run_base_r[i_plane] + (ADDR_W'(col_r[i_plane]) << (elem_shift + 3'd2));
  assign run_end = beat_col + RUN_W'(elem_count) == beat_run_elems;
  assign group_end = run_end && beat_symbol == last_symbol && i_plane == last_plane;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      expect_group_r <= '0;
      param_age_r <= '0;
    end else begin
      if (take && group_start && first_plane) begin
        expect_group_r <= expect_group_r + 1'b1;
        param_age_r <= '0;
      end else if (param_age_r != 3'(PARAM_LAT)) begin
        param_age_r <= param_age_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int plane = 0; plane < MAX_PLANES; plane++) begin
        col_r[plane] <= '0;
        symbol_r[plane] <= '0;
        run_base_r[plane] <= '0;
        run_elems_r[plane] <= '0;
      end
    end else if (take) begin
      if (run_end) begin
        col_r[i_plane] <= '0;
        symbol_r[i_plane] <= beat_symbol + 1'b1;
        run_base_r[i_plane] <= beat_run_base + sym_stride;
      end else begin
        col_r[i_plane] <= beat_col + RUN_W'(elem_count);
        symbol_r[i_plane] <= beat_symbol;
        run_base_r[i_plane] <= beat_run_base;
      end
      run_elems_r[i_plane] <= beat_run_elems;
    end
    if (take && group_start && first_plane) begin
      cur_base_r <= p4_base_r;
      cur_run_r  <= p4_run_r;
    end
  end

  // stage a: address and extent of the piece
  logic a_valid_r;
  logic a_empty_r;
  logic [LINE_W-1:0] a_line_r;
  logic [OFFSET_W-1:0] a_offset_r;
  logic [BYTES_W-1:0] a_bytes_r;
  logic [2:0] a_elem_shift_r;
  logic a_whole_r;
  logic [ELEMS*LAYERS-1:0][CPLX16_W-1:0] a_words_r;
  logic a_run_end_r;
  logic a_group_end_r;
  logic a_pass_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= beat_in;
    end
  end

  always_ff @(posedge i_clk) begin
    a_empty_r <= !take;
    a_line_r <= beat_addr[ADDR_W-1:OFFSET_W];
    a_offset_r <= beat_addr[OFFSET_W-1:0];
    a_bytes_r <= BYTES_W'(elem_count) << (elem_shift + 3'd2);
    a_elem_shift_r <= elem_shift;
    a_whole_r <= dl_job;
    a_words_r <= i_words;
    a_run_end_r <= take && run_end;
    a_group_end_r <= take && group_end;
    a_pass_last_r <= i_pass_last;
  end

  // stage b: compact the layers and move the piece to its place in the line
  logic [SMP_DATA_W-1:0] piece;
  logic b_valid_r;
  logic b_empty_r;
  logic [LINE_W-1:0] b_line_r;
  logic [SMP_DATA_W-1:0] b_data_r;
  logic [OFFSET_W-1:0] b_first_r;
  logic [OFFSET_W-1:0] b_last_r;
  logic b_full_r;
  logic b_run_end_r;
  logic b_group_end_r;
  logic b_pass_last_r;

  // a precoding beat already holds its line in antenna order
  always_comb begin
    piece = '0;
    if (a_whole_r) begin
      piece = a_words_r;
    end else begin
      for (int elem = 0; elem < ELEMS; elem++) begin
        for (int layer = 0; layer < LAYERS; layer++) begin
          if (layer < (1 << a_elem_shift_r)) begin
            piece[((elem<<a_elem_shift_r)+layer)*CPLX16_W+:CPLX16_W] = a_words_r[elem*LAYERS+layer];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_empty_r <= a_empty_r;
    b_line_r <= a_line_r;
    b_data_r <= piece << {a_offset_r, 3'b000};
    b_first_r <= a_offset_r;
    b_last_r <= OFFSET_W'(BYTES_W'(a_offset_r) + a_bytes_r - 1'b1);
    b_full_r <= BYTES_W'(a_offset_r) + a_bytes_r == BYTES_W'(BEAT_BYTES);
    b_run_end_r <= a_run_end_r;
    b_group_end_r <= a_group_end_r;
    b_pass_last_r <= a_pass_last_r;
  end

  // stage c: merge into the open beat and close it at a line, run or pass end
  logic open_valid_r;
  logic [LINE_W-1:0] open_line_r;
  logic [SMP_DATA_W-1:0] open_data_r;
  logic [OFFSET_W-1:0] open_first_r;
  logic [OFFSET_W-1:0] open_last_r;
  logic [SMP_DATA_W-1:0] merged_data;
  logic [OFFSET_W-1:0] merged_first;
  logic piece_in;
  logic close_beat;
  logic flush_open;
  logic beat_push;
  logic phantom_push;
  logic [LINE_W-1:0] push_line;
  beat_entry_t beat_entry;

  assign piece_in = b_valid_r && !b_empty_r && !i_term;
  assign merged_data = open_valid_r ? open_data_r | b_data_r : b_data_r;
  assign merged_first = open_valid_r ? open_first_r : b_first_r;
  assign close_beat = b_full_r || b_run_end_r || b_pass_last_r;
  assign flush_open = b_valid_r && b_empty_r && b_pass_last_r && open_valid_r && !i_term;
  assign phantom_push = b_valid_r && b_empty_r && b_pass_last_r && !open_valid_r && !i_term;
  assign beat_push = piece_in && close_beat || flush_open;
  assign push_line = piece_in ? b_line_r : open_line_r;

  always_comb begin
    if (phantom_push) begin
      beat_entry = '{data: '0, first: '0, last: '0, pass_end: 1'b1, phantom: 1'b1};
    end else if (piece_in) begin
      beat_entry = '{
          data: merged_data,
          first: merged_first,
          last: b_last_r,
          pass_end: b_pass_last_r,
          phantom: 1'b0
      };
    end else begin
      beat_entry = '{
          data: open_data_r,
          first: open_first_r,
          last: open_last_r,
          pass_end: 1'b1,
          phantom: 1'b0
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      open_valid_r <= 1'b0;
    end else if (piece_in) begin
      open_valid_r <= !close_beat;
    end else if (flush_open) begin
      open_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (piece_in) begin
      open_line_r  <= b_line_r;
      open_data_r  <= merged_data;
      open_first_r <= merged_first;
      open_last_r  <= b_last_r;
    end
  end

  // bursts of contiguous beats, at most 16 and inside one 4 KB page, closed at every pass end
  logic burst_open_r;
  logic [LINE_W-1:0] burst_line_r;
  logic [BURST_W-1:0] burst_beats_r;
  logic [LINE_W-1:0] burst_start;
  logic [BURST_W-1:0] burst_beats;
  logic close_burst;
  logic close_empty;
  logic req_push;
  logic [BURST_W-1:0] req_beats;
  req_entry_t req_stored;

  assign burst_start = burst_open_r ? burst_line_r : push_line;
  assign burst_beats = burst_open_r ? burst_beats_r + 1'b1 : BURST_W'(1);
  assign close_burst = burst_beats == BURST_W'(MAX_BURST_BEATS)
      || push_line[PAGE_LINES_W-1:0] == '1 || piece_in && b_run_end_r || b_pass_last_r;
  assign close_empty = phantom_push && burst_open_r;
  assign req_push = beat_push && close_burst || close_empty;

  // the queue holds sample bursts only, so neither the kind nor the group is stored
  assign req_beats = close_empty ? burst_beats_r : burst_beats;
  assign req_stored = '{
          pad: 1'b0,
          line: close_empty ? burst_line_r : burst_start,
          len: LEN_W'(req_beats - 1'b1),
          group_last: !close_empty && piece_in && b_group_end_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      burst_open_r <= 1'b0;
    end else if (beat_push) begin
      burst_open_r <= !close_burst;
    end else if (close_empty) begin
      burst_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_push) begin
      burst_line_r  <= burst_start;
      burst_beats_r <= burst_beats;
    end
  end

  // beat and request queues
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic [REQ_COUNT_W-1:0] req_count;
  beat_entry_t beat_head;
  /* verilator lint_off UNUSEDSIGNAL */
  req_entry_t req_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GROUP_W-1:0] out_group_r;

  sq_fifo #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH($bits(beat_entry_t))
  ) u_beat_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_beat_flush),
      .i_push (beat_push || phantom_push),
      .i_data (beat_entry),
      .i_pop  (i_beat_pop),
      .o_valid(o_beat_valid),
      .o_data (beat_head),
      .o_count(beat_count)
  );

  sq_fifo #(
      .DEPTH(REQ_DEPTH),
      .WIDTH($bits(req_entry_t))
  ) u_req_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_term),
      .i_push (req_push),
      .i_data (req_stored),
      .i_pop  (i_req_pop),
      .o_valid(o_req_valid),
      .o_data (req_head),
      .o_count(req_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      out_group_r <= '0;
    end else if (i_req_pop && req_head.group_last) begin
      out_group_r <= out_group_r + 1'b1;
    end
  end

  assign o_req = '{
          kind: WR_SAMPLES,
          group: out_group_r,
          group_last: req_head.group_last,
          addr: {req_head.line, OFFSET_W'(0)},
          len: AXI_LEN_W'(req_head.len)
      };

  always_comb begin
    for (int byte_index = 0; byte_index < SMP_STRB_W; byte_index++) begin
      o_beat_strb[byte_index] = !beat_head.phantom && OFFSET_W'(byte_index) >= beat_head.first
          && OFFSET_W'(byte_index) <= beat_head.last;
    end
  end

  assign o_beat_data = beat_head.data;
  assign o_beat_pass_end = beat_head.pass_end;
  assign o_beat_phantom = beat_head.phantom;
  assign o_idle = !a_valid_r && !b_valid_r && !open_valid_r && !burst_open_r && beat_count == '0
      && req_count == '0;

`ifndef SYNTHESIS
  logic [ADDR_W-1:0] region_end;
  logic [ADDR_W-1:0] req_addr;

  assign req_addr = {req_stored.line, OFFSET_W'(0)};

  assign region_end = dl_job ? i_job.out_addr
      + ADDR_W'(i_job.symbols - 1'b1) * ADDR_W'(i_job.ant_sym_stride)
      + ADDR_W'(last_plane) * ADDR_W'(i_job.ant_plane_stride)
      + (ADDR_W'(i_job.prb_last) + 1) * ADDR_W'(RB_BYTES) * (ADDR_W'(1) << elem_shift)
      : i_job.out_addr + ADDR_W'(i_job.symbols - 1'b1) * ADDR_W'(i_job.lay_sym_stride)
      + (ADDR_W'(i_job.prb_last) + 1) * ADDR_W'(RB_BYTES) * ADDR_W'(i_job.layers_pad);

  group_params_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      take && group_start |-> first_plane && param_age_r == 3'(PARAM_LAT) && i_group == expect_group_r
      || !first_plane && i_group == expect_group_r - 1'b1)
  else $error("sq_post_pack: group out of order or its placement not ready");
  elements_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      take |-> i_elem_valid[0] && (i_elem_valid != 2'b01 || run_end || dl_job))
  else $error("sq_post_pack: unexpected element pattern");
  open_beat_same_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      piece_in && open_valid_r |-> b_line_r == open_line_r
      && 32'(b_first_r) == 32'(open_last_r) + 1)
  else $error("sq_post_pack: piece outside the open beat or not next to it");
  request_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      32'(req_count) <= CREDIT_BURSTS * (dl_job ? DL_OUT_CREDITS : OUT_CREDITS))
  else $error("sq_post_pack: more bursts queued than the output credits can close");
  burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      req_push |-> req_beats != '0 && 32'(req_beats) <= MAX_BURST_BEATS)
  else $error("sq_post_pack: burst longer than the bus allows");
  burst_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      beat_push && burst_open_r |-> push_line == burst_line_r + LINE_W'(burst_beats_r))
  else $error("sq_post_pack: burst not contiguous");
  beat_queue_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      beat_push || phantom_push |-> 32'(beat_count) < BEAT_DEPTH)
  else $error("sq_post_pack: output buffer overrun");
  output_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
      req_push |-> req_addr + ADDR_W'(BEAT_BYTES) > i_job.out_addr && req_addr < region_end)
  else $error("sq_post_pack: write outside the output region");

  // reset in the previous cycle, and the per-plane position
  logic was_reset_r;
  logic plane_position_clear;

  always_ff @(posedge i_clk) begin
    was_reset_r <= !i_rst_n;
  end

  always_comb begin
    plane_position_clear = 1'b1;
    for (int plane = 0; plane < MAX_PLANES; plane++) begin
      if (col_r[plane] != '0 || symbol_r[plane] != '0 || run_base_r[plane] != '0 ||
          run_elems_r[plane] != '0) begin
        plane_position_clear = 1'b0;
      end
    end
  end

  plane_position_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) was_reset_r |-> plane_position_clear)
  else $error("sq_post_pack: per-plane position not reset");
`endif

endmodule
