module sq_hbuf_select
  import sq_pkg::*;
#(
    parameter int unsigned BANKS = CH_SLOTS,
    parameter int unsigned ROW_W = CH_WORD_W,
    parameter int unsigned READS = 1
) (
    // array reads, one-hot bank per port, and their OR, which sq_hbuf forms for the queue heads
    input logic [READS-1:0][BANKS-1:0] i_read,
    input logic [BANKS-1:0] i_read_any,
    input logic [READS-1:0][ROW_W-1:0] i_read_row,

    // landing queue heads, one-hot bank per head
    input logic [1:0][BANKS-1:0] i_write,
    input logic [1:0][ROW_W-1:0] i_write_row,
    input logic [1:0][SMP_DATA_W-1:0] i_write_data,

    output logic [BANKS-1:0] o_en,
    output logic [BANKS-1:0] o_we,
    output logic [BANKS-1:0][ROW_W-1:0] o_addr,
    output logic [BANKS-1:0][SMP_DATA_W-1:0] o_wdata
);

  // reads take the bank first, the lower port ahead of the higher
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      o_addr[b] = i_write[0][b] ? i_write_row[0] : i_write_row[1];
      for (int p = READS - 1; p >= 0; p--) begin
        if (i_read[p][b]) begin
          o_addr[b] = i_read_row[p];
        end
      end

      o_en[b] = i_read_any[b] || i_write[0][b] || i_write[1][b];
      o_we[b] = !i_read_any[b];
      o_wdata[b] = i_write[0][b] ? i_write_data[0] : i_write_data[1];
    end
  end

endmodule
