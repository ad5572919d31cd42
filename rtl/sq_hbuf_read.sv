module sq_hbuf_read
  import sq_pkg::*;
#(
    parameter int unsigned BANKS = CH_SLOTS,
    parameter int unsigned ENTRIES = 4,
    parameter hbuf_sel_e SEL = HBUF_CHAN
) (
    input logic i_clk,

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
  logic hit;
  logic [SMP_DATA_W-1:0] hit_data;

  always_comb begin
    hit = 1'b0;
    hit_data = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_en && i_queued_valid[e] && i_queued[e].sel == SEL && i_queued[e].addr == i_addr) begin
        hit = 1'b1;
        hit_data = i_queued[e].data;
      end
    end
  end

  logic hit_r;
  logic [SMP_DATA_W-1:0] hit_data_r;
  logic [BANK_W-1:0] bank_r;

  always_ff @(posedge i_clk) begin
    hit_r <= hit;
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

endmodule
