module sq_array
  import sq_pkg::*;
  import sq_array_pkg::*;
#(
    parameter int unsigned D = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_term,

    input logic i_cmd_valid,
    input array_cmd_t i_cmd,
    input array_dl_cmd_t i_dl_cmd,
    output logic o_cmd_ready,
    output pass_done_t o_pass_done,

    output logic o_ch_rd_en,
    output logic [CH_SLOT_W-1:0] o_ch_rd_slot,
    output logic [CH_WORD_W-1:0] o_ch_rd_word,
    input logic [SMP_DATA_W-1:0] i_ch_rd_data,

    output logic [1:0] o_smp_rd_en,
    output logic [1:0][SMP_ADDR_W-1:0] o_smp_rd_addr,
    input logic [1:0][SMP_DATA_W-1:0] i_smp_rd_data,

    output logic o_flt_wr_en,
    output logic o_flt_wr_slot,
    output logic [FLT_WORD_W-1:0] o_flt_wr_word,
    output logic [SMP_DATA_W-1:0] o_flt_wr_data,
    output logic [1:0] o_flt_rd_en,
    output logic [1:0] o_flt_rd_slot,
    output logic [1:0][FLT_WORD_W-1:0] o_flt_rd_word,
    input logic [1:0][SMP_DATA_W-1:0] i_flt_rd_data,

    input  logic  i_coef_valid,
    input  coef_t i_coef,
    output logic  o_coef_ready,

    output logic o_gram_valid,
    output gram_row_t o_gram,
    output logic o_det_valid,
    output det_drain_t o_det,
    output logic o_norm_valid,
    output norm_beat_t o_norm,
    output logic o_pre_valid,
    output pre_drain_t o_pre,

    output logic o_idle
);

  localparam int unsigned Q = D / 2;
  localparam int unsigned CH_LINE = CH_TAP + HBUF_RD_LAT;
  localparam int unsigned PRE_RD_TAP = OP_TAP - HBUF_RD_LAT;

  arr_det_rd_t det_rd;
  arr_ch_rd_t ch_rd;
  arr_op_t op0;
  phase_e owner;
  logic seq_busy;
  logic drain_busy;

  logic [HBUF_RD_LAT-1:0][$bits(arr_det_rd_t)-1:0] det_taps;
  logic [CH_LINE-1:0][$bits(arr_ch_rd_t)-1:0] ch_taps;
  logic [DRAIN_TAP-1:0][$bits(arr_op_t)-1:0] op_taps;
  arr_det_rd_t det_land;
  // verilator lint_off UNUSEDSIGNAL
  // the request tap carries the landing fields along, only the address is used there
  arr_ch_rd_t ch_req;
  // verilator lint_on UNUSEDSIGNAL
  arr_ch_rd_t ch_land;
  arr_ch_rd_t ch_land_early;
  // verilator lint_off UNUSEDSIGNAL
  // the precoding read tap takes the address fields of the operand word only
  arr_op_t op_pre;
  // verilator lint_on UNUSEDSIGNAL
  arr_op_t op_cell;
  arr_op_t op_drain;
  logic op_line_busy;

  logic [3:0][Q-1:0][CPLX16_W-1:0] row;
  logic [3:0][Q-1:0][CPLX16_W-1:0] col;
  logic cell_acc;
  logic cell_first;
  logic cell_last;
  logic conj_row;
  logic conj_out;
  logic [3:0][Q-1:0][Q-1:0][CPLX_ACC_W-1:0] shadow;
  logic [Q-1:0][CPLX16_W-1:0] coef_col;
  logic [Q-1:0][CPLX16_W-1:0] coef_col_high;
  logic shift_slot;
  logic signed [MAX_LAYERS-1:0][SHIFT_W-1:0] shift;
  logic [1:0] pre_flt_en;
  logic [1:0][FLT_WORD_W-1:0] pre_flt_word;
  logic coef_release;
  logic coef_release_slot;

  sq_array_seq #(
      .D(D)
  ) u_seq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_cmd_valid(i_cmd_valid),
      .i_cmd(i_cmd),
      .i_dl_cmd(i_dl_cmd),
      .o_cmd_ready(o_cmd_ready),
      .o_det_rd(det_rd),
      .o_ch_rd(ch_rd),
      .o_op(op0),
      .o_owner(owner),
      .o_busy(seq_busy)
  );

  // read, landing and operand taps
  sq_array_delay #(
      .WIDTH($bits(arr_det_rd_t)),
      .DEPTH(HBUF_RD_LAT)
  ) u_det_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (det_rd),
      .o_taps (det_taps)
  );

  sq_array_delay #(
      .WIDTH($bits(arr_ch_rd_t)),
      .DEPTH(CH_LINE)
  ) u_ch_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (ch_rd),
      .o_taps (ch_taps)
  );

  sq_array_delay #(
      .WIDTH($bits(arr_op_t)),
      .DEPTH(DRAIN_TAP)
  ) u_op_line (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (op0),
      .o_taps (op_taps)
  );

  assign det_land = det_taps[HBUF_RD_LAT-1];
  assign ch_req = ch_taps[CH_TAP-1];
  assign ch_land = ch_taps[CH_LINE-1];
  assign ch_land_early = ch_taps[HBUF_RD_LAT-1];
  assign op_pre = op_taps[PRE_RD_TAP-1];
  assign op_cell = op_taps[OP_TAP-1];
  assign op_drain = op_taps[DRAIN_TAP-1];

  logic [$clog2(DRAIN_TAP+1)-1:0] line_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_cnt_r <= '0;
    end else if (op0.valid) begin
      line_cnt_r <= ($clog2(DRAIN_TAP + 1))'(DRAIN_TAP);
    end else if (line_cnt_r != '0) begin
      line_cnt_r <= line_cnt_r - 1;
    end
  end

  assign op_line_busy = op0.valid || line_cnt_r != '0;

  // precoding reads its filter words straight into the operand tap
  always_comb begin
    pre_flt_en   = '0;
    pre_flt_word = '0;
    if (op_pre.valid && op_pre.phase == PH_PRECODE && op_pre.acc) begin
      pre_flt_en[0]   = op_pre.quad_next != '0;
      pre_flt_en[1]   = op_pre.quad_next != QUAD_W'(NO_NEXT_QUAD);
      pre_flt_word[0] = op_pre.flt_base + FLT_WORD_W'(op_pre.index);
      pre_flt_word[1] = op_pre.flt_base + FLT_WORD_W'(op_pre.index);
    end
  end

  // buffer reads, the downlink channel reads at the sequencer output and the uplink ones later
  assign o_smp_rd_en = det_rd.smp_en;
  assign o_smp_rd_addr = det_rd.smp_addr;
  assign o_flt_rd_en = det_rd.flt_en | pre_flt_en;
  assign o_flt_rd_slot = (|pre_flt_en) ? {op_pre.group_next[0], op_pre.group[0]} : det_rd.flt_slot;
  assign o_flt_rd_word = (|pre_flt_en) ? pre_flt_word : det_rd.flt_word;
  assign o_ch_rd_en = (ch_rd.en && ch_rd.early) || (ch_req.en && !ch_req.early);
  assign o_ch_rd_slot = (ch_rd.en && ch_rd.early) ? ch_rd.slot : ch_req.slot;
  assign o_ch_rd_word = (ch_rd.en && ch_rd.early) ? ch_rd.word : ch_req.word;

  sq_array_coef #(
      .D(D)
  ) u_coef (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_term(i_term),
      .i_wide(i_job.layers > LAYER_W'(MAX_ROWS)),
      .i_coef_valid(i_coef_valid),
      .i_coef(i_coef),
      .o_coef_ready(o_coef_ready),
      .i_rd_slot(op_cell.group[0]),
      .i_rd_row(op_cell.row_base),
      .i_rd_col(MAT_IDX_W'(op_cell.index)),
      .o_col(coef_col),
      .o_col_high(coef_col_high),
      .i_shift_slot(shift_slot),
      .o_shift(shift),
      .i_release(coef_release),
      .i_release_slot(coef_release_slot)
  );

  sq_array_stage #(
      .D(D)
  ) u_stage (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_det_land(det_land),
      .i_smp_data(i_smp_rd_data),
      .i_flt_data(i_flt_rd_data),
      .i_ch_land(ch_land),
      .i_ch_land_early(ch_land_early),
      .i_ch_data(i_ch_rd_data),
      .i_op(op_cell),
      .i_coef_col(coef_col),
      .i_coef_col_high(coef_col_high),
      .o_row(row),
      .o_col(col),
      .o_acc(cell_acc),
      .o_first(cell_first),
      .o_last(cell_last),
      .o_conj_row(conj_row),
      .o_conj_out(conj_out)
  );

  for (genvar q = 0; q < 4; q++) begin : g_quad
    sq_array_quad #(
        .Q(Q)
    ) u_quad (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_row(row[q]),
        .i_col(col[q]),
        .i_acc(cell_acc),
        .i_first(cell_first),
        .i_last(cell_last),
        .i_conj_row(conj_row),
        .i_conj_out(conj_out),
        .o_shadow(shadow[q])
    );
  end

  sq_array_drain #(
      .D(D)
  ) u_drain (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_op(op_drain),
      .i_shadow(shadow),
      .o_shift_slot(shift_slot),
      .i_shift(shift),
      .o_coef_release(coef_release),
      .o_coef_release_slot(coef_release_slot),
      .o_gram_valid(o_gram_valid),
      .o_gram(o_gram),
      .o_flt_wr_en(o_flt_wr_en),
      .o_flt_wr_slot(o_flt_wr_slot),
      .o_flt_wr_word(o_flt_wr_word),
      .o_flt_wr_data(o_flt_wr_data),
      .o_det_valid(o_det_valid),
      .o_det(o_det),
      .o_norm_valid(o_norm_valid),
      .o_norm(o_norm),
      .o_pre_valid(o_pre_valid),
      .o_pre(o_pre),
      .o_busy(drain_busy)
  );

  // completion at the last operand slot of a command
  always_comb begin
    o_pass_done = '0;
    o_pass_done.valid = op_cell.valid && op_cell.cmd_last;
    o_pass_done.phase = op_cell.cmd_phase;
    o_pass_done.group = op_cell.group;
    o_pass_done.elem_count = op_cell.elem_count;
    o_pass_done.owner = owner;
  end

  assign o_idle = !seq_busy && !op_line_busy && !drain_busy;

`ifndef SYNTHESIS
  // Filter words written since the filter command that writes each slot began, with commands
  // numbered from 1 at the sequencer output. A precoding read takes the command number of its slot
  // along the operand line to its read tap.
  int unsigned cmd_number_r;
  int unsigned pre_number_r[PRE_RD_TAP];
  int unsigned flt_writer_r[FLT_SLOTS];
  logic [FLT_SLOT_WORDS-1:0] flt_written_r[FLT_SLOTS];
  int unsigned flt_rd_number;

  assign flt_rd_number = (|pre_flt_en) ? pre_number_r[PRE_RD_TAP-1] : cmd_number_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_number_r <= 1;
      for (int age = 0; age < int'(PRE_RD_TAP); age++) begin
        pre_number_r[age] <= 0;
      end
      for (int s = 0; s < int'(FLT_SLOTS); s++) begin
        flt_writer_r[s]  <= 0;
        flt_written_r[s] <= '0;
      end
    end else begin
      if (op0.valid && op0.cmd_last) begin
        cmd_number_r <= cmd_number_r + 1;
      end
      pre_number_r[0] <= cmd_number_r;
      for (int age = 1; age < int'(PRE_RD_TAP); age++) begin
        pre_number_r[age] <= pre_number_r[age-1];
      end
      for (int s = 0; s < int'(FLT_SLOTS); s++) begin
        if (op0.valid && op0.flt_write && op0.group[0] == 1'(s) &&
            flt_writer_r[s] != cmd_number_r) begin
          flt_writer_r[s]  <= cmd_number_r;
          flt_written_r[s] <= '0;
        end
      end
      if (o_flt_wr_en) begin
        flt_written_r[o_flt_wr_slot][o_flt_wr_word] <= 1'b1;
      end
    end
  end

  // a read of a command after the writer of its slot comes after the write of its word
  for (genvar p = 0; p < 2; p++) begin : g_flt_read
    flt_read_after_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_flt_rd_en[p] && flt_writer_r[o_flt_rd_slot[p]] != 0 &&
        flt_rd_number >= flt_writer_r[o_flt_rd_slot[p]] |->
        flt_written_r[o_flt_rd_slot[p]][o_flt_rd_word[p]])
    else $error("filter store read before the write of its word");
  end

  smp_addr_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smp_rd_en[0] |-> 32'(o_smp_rd_addr[0]) < SMP_WORDS)
  else $error("sample read outside the sample buffer");

  smp_addr_in_range_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_smp_rd_en[1] |-> 32'(o_smp_rd_addr[1]) < SMP_WORDS)
  else $error("sample read outside the sample buffer");

  flt_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flt_wr_en |-> 32'(o_flt_wr_word) < FLT_SLOT_WORDS)
  else $error("filter write outside its slot");

  ch_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ch_rd_en |-> 32'(o_ch_rd_word) < CH_SLOT_WORDS)
  else $error("channel read outside its slot");

  pass_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pass_done.valid |-> o_pass_done.phase inside {PH_GRAM, PH_FILTER, PH_DETECT, PH_DL_GRAM,
      PH_DL_FILTER, PH_PRECODE})
  else $error("completion of an unknown phase");

  ch_read_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ch_rd.en && ch_rd.early && ch_req.en && !ch_req.early))
  else $error("downlink and uplink channel reads in one cycle");

  flt_read_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !((|det_rd.flt_en) && (|pre_flt_en)))
  else $error("detection and precoding filter reads in one cycle");
`endif

endmodule
