module sq_gj_rdout
  import sq_pkg::*;
  import sq_gj_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,

    // start of a retirement
    input logic i_start,
    input logic [MAT_SLOT_W-1:0] i_slot,
    input gj_mat_t i_hdr,
    input logic i_zero,
    input logic i_dl,
    output logic o_busy,
    output logic [MAT_SLOT_W-1:0] o_slot,
    output logic o_done,

    // permutation tables of the slot being read
    input logic [GJ_MAX_N-1:0][MAT_IDX_W-1:0] i_perm,
    input logic [GJ_MAX_N-1:0][MAT_IDX_W-1:0] i_invperm,

    // slot storage
    output logic o_re,
    output logic [$clog2(LANES)-1:0] o_bank,
    output logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] o_addr,
    input logic [CPLX_FP_W-1:0] i_rdata,

    // consumers
    output gj_rd_t o_rd,
    output logic   o_post_valid,
    output logic   o_cvt_valid,
    input  logic   i_post_ready,
    input  logic   i_cvt_ready
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [MAT_IDX_W-1:0] row;
    logic [MAT_IDX_W-1:0] col;
    logic pass;
    logic row_last;
    logic last;
  } entry_t;

  logic busy_r;
  logic busy_nxt;
  logic [MAT_SLOT_W-1:0] slot_r;
  // the threshold and the slot field of the header are not read out
  /* verilator lint_off UNUSEDSIGNAL */
  gj_mat_t hdr_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic zero_r;
  logic dl_r;
  logic post_taken_r;
  logic cvt_taken_r;
  logic post_done;
  logic cvt_done;
  logic pass_r;
  logic pass_nxt;
  logic [MAT_IDX_W-1:0] row_r;
  logic [MAT_IDX_W-1:0] row_nxt;
  logic [MAT_IDX_W-1:0] col_r;
  logic [MAT_IDX_W-1:0] col_nxt;
  logic issue_done_r;
  logic issue_done_nxt;

  logic read_valid_r;
  entry_t read_entry_r;
  entry_t read_entry;
  entry_t fifo_entry_r[DEPTH];
  logic [CPLX_FP_W-1:0] fifo_value_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W:0] count_r;

  logic [MAT_IDX_W-1:0] last_idx;
  logic issue;
  logic push;
  logic pop;
  logic head_valid;
  entry_t head;
  logic [MAT_IDX_W-1:0] src_row;
  logic [MAT_IDX_W-1:0] src_col;

  assign last_idx = MAT_IDX_W'(hdr_r.dim - 1'b1);
  assign head_valid = count_r != '0;
  assign head = fifo_entry_r[rd_ptr_r];
  assign issue = busy_r && !issue_done_r && ((count_r + (PTR_W + 1)'(read_valid_r)) < (PTR_W + 1)'(DEPTH));
  assign push = read_valid_r;
  // in the downlink pass 0 goes to both consumers, and each takes the element once
  assign post_done = head.pass || post_taken_r || i_post_ready;
  assign cvt_done = !(head.pass || dl_r) || cvt_taken_r || i_cvt_ready;
  assign pop = head_valid && post_done && cvt_done;

  // b[k][j] = a[perm[k]][q] with perm[q] = j
  assign src_row = i_perm[row_r];
  assign src_col = i_invperm[col_r];
  assign o_re = issue && !zero_r;
  assign o_bank = src_col[LANE_W-1:0];
  assign o_addr = {src_row, src_col[MAT_IDX_W-1:LANE_W]};

  assign read_entry.row = row_r;
  assign read_entry.col = col_r;
  assign read_entry.pass = pass_r;
  assign read_entry.row_last = (col_r == last_idx);
  assign read_entry.last = (col_r == last_idx) && (row_r == last_idx);

  // element order, pass 0 then pass 1
  always_comb begin
    busy_nxt = busy_r;
    pass_nxt = pass_r;
    row_nxt = row_r;
    col_nxt = col_r;
    issue_done_nxt = issue_done_r;
    if (i_start) begin
      busy_nxt = 1'b1;
      pass_nxt = 1'b0;
      row_nxt = '0;
      col_nxt = '0;
      issue_done_nxt = 1'b0;
    end else if (issue) begin
      col_nxt = col_r + 1'b1;
      if (col_r == last_idx) begin
        col_nxt = '0;
        row_nxt = row_r + 1'b1;
        if (row_r == last_idx) begin
          row_nxt = '0;
          pass_nxt = 1'b1;
          issue_done_nxt = pass_r;
        end
      end
    end
    if (o_done) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_term) begin
      busy_r <= 1'b0;
      slot_r <= '0;
      dl_r <= 1'b0;
      pass_r <= 1'b0;
      row_r <= '0;
      col_r <= '0;
      issue_done_r <= 1'b1;
      read_valid_r <= 1'b0;
      post_taken_r <= 1'b0;
      cvt_taken_r <= 1'b0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      if (i_start) begin
        slot_r <= i_slot;
        dl_r   <= i_dl;
      end
      pass_r <= pass_nxt;
      row_r <= row_nxt;
      col_r <= col_nxt;
      issue_done_r <= issue_done_nxt;
      read_valid_r <= issue;
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      post_taken_r <= !pop && (post_taken_r || (o_post_valid && i_post_ready));
      cvt_taken_r <= !pop && (cvt_taken_r || (o_cvt_valid && i_cvt_ready));
      count_r <= count_r + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      hdr_r  <= i_hdr;
      zero_r <= i_zero;
    end
    read_entry_r <= read_entry;
    if (push) begin
      fifo_entry_r[wr_ptr_r] <= read_entry_r;
      fifo_value_r[wr_ptr_r] <= zero_r ? GJ_CPLX_ZERO : i_rdata;
    end
  end

  assign o_busy = busy_r;
  assign o_slot = slot_r;
  assign o_done = pop && head.pass && head.last;
  assign o_post_valid = head_valid && !head.pass && !post_taken_r;
  assign o_cvt_valid = head_valid && (head.pass || dl_r) && !cvt_taken_r;

  always_comb begin
    o_rd = '0;
    o_rd.epoch = hdr_r.epoch;
    o_rd.tag = hdr_r.tag;
    o_rd.group = hdr_r.group;
    o_rd.mat_slot = slot_r;
    o_rd.dim = hdr_r.dim;
    o_rd.row = head.row;
    o_rd.col = head.col;
    o_rd.value = fifo_value_r[rd_ptr_r];
    o_rd.row_last = head.row_last;
    o_rd.last = head.last;
    o_rd.retried = hdr_r.retry;
    o_rd.singular = hdr_r.singular || zero_r;
    o_rd.ref_floor = hdr_r.ref_floor;
    o_rd.lambda = hdr_r.lambda;
  end

`ifdef FORMAL
  // the last element of pass 1 is waiting, being read or queued, exactly once per read-out
  logic [2:0] finals;
  logic final_not_last;

  always_comb begin
    finals = 3'(!issue_done_r) + 3'(read_valid_r && read_entry_r.pass && read_entry_r.last);
    final_not_last = 1'b0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if ((PTR_W'(PTR_W'(entry) - rd_ptr_r) < count_r[PTR_W-1:0] || count_r[PTR_W]) &&
          fifo_entry_r[entry].pass && fifo_entry_r[entry].last) begin
        finals = finals + 1'b1;
        if (PTR_W'(entry) != PTR_W'(wr_ptr_r - 1'b1) || read_valid_r) begin
          final_not_last = 1'b1;
        end
      end
    end
  end

  formal_idle_empty :
  assert property (@(posedge i_clk) !i_rst_n || busy_r ||
                   (count_r == '0 && !read_valid_r && issue_done_r));
  formal_one_final :
  assert property (@(posedge i_clk) !(i_rst_n && busy_r) || (finals == 3'd1 && !final_not_last));
  formal_queue_count :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (32'(count_r) + 32'(read_valid_r) <= DEPTH &&
                    wr_ptr_r == rd_ptr_r + count_r[PTR_W-1:0]));
`endif

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term) i_start |-> !busy_r)
  else $error("sq_gj_rdout start while a read-out runs");
  fifo_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    (count_r <= (PTR_W + 1)'(DEPTH)) && !(push && !pop && (count_r == (PTR_W + 1)'(DEPTH))))
  else $error("sq_gj_rdout output queue overflow");
  post_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    o_post_valid && !i_post_ready |=> o_post_valid && $stable(
      o_rd
  ))
  else $error("sq_gj_rdout pass 0 element changed while stalled");
  cvt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    o_cvt_valid && !i_cvt_ready |=> o_cvt_valid && $stable(
      o_rd
  ))
  else $error("sq_gj_rdout pass 1 element changed while stalled");
  both_only_downlink_pass0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    o_post_valid && o_cvt_valid |-> dl_r && !head.pass)
  else $error("sq_gj_rdout element sent to both consumers outside a downlink pass 0");
  taken_only_downlink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_term)
    post_taken_r || cvt_taken_r |-> dl_r && head_valid && !head.pass)
  else $error("sq_gj_rdout element half taken outside a downlink pass 0");
`endif

endmodule
