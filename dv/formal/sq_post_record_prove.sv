module sq_post_record_prove
  import sq_pkg::*;
#(
    parameter int unsigned TABLE_ENTRIES = 16,
    parameter int unsigned LAYERS = MAX_DL_LAYERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input job_t i_job,
    input logic i_job_start,
    input logic i_term,
    input status_e i_term_status,
    input logic i_flush_done,
    input logic i_req_valid,
    input wr_req_t i_req,
    input logic i_beat_valid,
    input logic [SMP_DATA_W-1:0] i_beat_data,
    input logic [SMP_STRB_W-1:0] i_beat_strb,
    input logic i_beat_pass_end,
    input logic i_beat_phantom,
    input logic [TABLE_ENTRIES-1:0] i_entry_ready,
    input logic [FP_W-1:0] i_entry_lambda,
    input logic [RF_W-1:0] i_entry_flags,
    input logic [MAX_LAYERS-1:0] i_entry_floor_mask,
    input logic [LAYERS-1:0][SHIFT_W-1:0] i_entry_shift,
    input logic [FP_W-1:0] i_sinr_rdata,
    input logic i_wr_req_ready,
    input logic i_wr_beat_ready,
    input logic i_record_ack
);

  logic req_pop;
  logic beat_pop;
  logic beat_flush;
  logic [$clog2(TABLE_ENTRIES)-1:0] entry_index;
  logic sinr_re;
  logic [$clog2(LAYERS)-1:0] sinr_layer;
  logic record_issued;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic out_free;
  logic out_backpressure;
  logic job_end;
  logic [RF_W-1:0] job_end_flags;
  logic idle;

  sq_post_record #(
      .TABLE_ENTRIES(TABLE_ENTRIES),
      .LAYERS(LAYERS)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job(i_job),
      .i_job_start(i_job_start),
      .i_term(i_term),
      .i_term_status(i_term_status),
      .i_flush_done(i_flush_done),
      .i_req_valid(i_req_valid),
      .i_req(i_req),
      .o_req_pop(req_pop),
      .i_beat_valid(i_beat_valid),
      .i_beat_data(i_beat_data),
      .i_beat_strb(i_beat_strb),
      .i_beat_pass_end(i_beat_pass_end),
      .i_beat_phantom(i_beat_phantom),
      .o_beat_pop(beat_pop),
      .o_beat_flush(beat_flush),
      .i_entry_ready(i_entry_ready),
      .o_entry_index(entry_index),
      .i_entry_lambda(i_entry_lambda),
      .i_entry_flags(i_entry_flags),
      .i_entry_floor_mask(i_entry_floor_mask),
      .i_entry_shift(i_entry_shift),
      .o_sinr_re(sinr_re),
      .o_sinr_layer(sinr_layer),
      .i_sinr_rdata(i_sinr_rdata),
      .o_record_issued(record_issued),
      .o_wr_req_valid(wr_req_valid),
      .o_wr_req(wr_req),
      .i_wr_req_ready(i_wr_req_ready),
      .o_wr_beat_valid(wr_beat_valid),
      .o_wr_beat(wr_beat),
      .i_wr_beat_ready(i_wr_beat_ready),
      .i_record_ack(i_record_ack),
      .o_out_free(out_free),
      .o_out_backpressure(out_backpressure),
      .o_job_end(job_end),
      .o_job_end_flags(job_end_flags),
      .o_idle(idle)
  );

  // the proof's own start marker, so its initial value is intended
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  start_in_reset :
  assume property (@(posedge i_clk) started_r || !i_rst_n);

endmodule
