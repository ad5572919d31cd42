module sq_hbuf_read
  import sq_pkg::*;
#(
    parameter int unsigned BANKS = CH_SLOTS,
    parameter int unsigned ENTRIES = 4,
    parameter hbuf_sel_e SEL = HBUF_CHAN
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_en,
    input logic [SMP_ADDR_W-1:0] i_addr,
    input logic [$clog2(BANKS)-1:0] i_bank,

    // landing queue entries
    input logic [ENTRIES-1:0] i_queued_valid,
    input hbuf_wr_t [ENTRIES-1:0] i_queued,

    input logic [BANKS-1:0][SMP_DATA_W-1:0] i_bank_data,
    output logic [SMP_DATA_W-1:0] o_data
);

  localparam int unsigned BANK_W = $clog2(BANKS);

  // a word still in a landing queue is served from it
  logic [ENTRIES-1:0] match;
  logic hit;
  logic [SMP_DATA_W-1:0] hit_data;

  always_comb begin
    hit_data = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      match[e] = i_en && i_queued_valid[e] && i_queued[e].sel == SEL && i_queued[e].addr == i_addr;
      if (match[e]) begin
        hit_data = i_queued[e].data;
      end
    end
  end

  assign hit = |match;

  logic hit_r;
  logic [SMP_DATA_W-1:0] hit_data_r;
  logic [BANK_W-1:0] bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= 1'b0;
    end else begin
      hit_r <= hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hit) begin
      hit_data_r <= hit_data;
    end
    if (i_en) begin
      bank_r <= i_bank;
    end
  end

  // output register, two cycles after the request
  always_ff @(posedge i_clk) begin
    o_data <= hit_r ? hit_data_r : i_bank_data[bank_r];
  end

  if (HBUF_RD_LAT != 2) begin : g_latency_check
    $error("sq_hbuf_read: the port has two register stages, HBUF_RD_LAT differs");
  end

  // assertions
`ifndef SYNTHESIS
  control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_en, hit_r}))
  else $error("sq_hbuf_read: read enable or queue hit unknown");

  request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> !$isunknown({i_addr, i_bank}))
  else $error("sq_hbuf_read: read address unknown");

  bank_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> 32'(i_bank) < BANKS)
  else $error("sq_hbuf_read: bank outside the buffer");

  queue_hit_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(match))
  else $error("sq_hbuf_read: read found its word in two queue entries");

  queue_word_returned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit |-> ##HBUF_RD_LAT o_data == $past(
      hit_data, HBUF_RD_LAT
  ))
  else $error("sq_hbuf_read: queued word not returned at the read latency");
`endif

endmodule
