module sq_hbuf_bank
  import sq_pkg::*;
#(
    parameter int unsigned WORDS = 64,
    parameter int unsigned MACRO_WIDTH = 256
) (
    input logic i_clk,
    input logic i_en,
    input logic i_we,
    input logic [$clog2(WORDS)-1:0] i_addr,
    input logic [SMP_DATA_W-1:0] i_wdata,
    output logic [SMP_DATA_W-1:0] o_rdata
);

  localparam int unsigned MACROS = SMP_DATA_W / MACRO_WIDTH;

  for (genvar i = 0; i < MACROS; i++) begin : g_macro
    sq_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(MACRO_WIDTH)
    ) u_ram (
        .i_clk(i_clk),
        .i_en(i_en),
        .i_we(i_we),
        .i_addr(i_addr),
        .i_wdata(i_wdata[i*MACRO_WIDTH+:MACRO_WIDTH]),
        .o_rdata(o_rdata[i*MACRO_WIDTH+:MACRO_WIDTH])
    );
  end

  if (MACROS == 0 || MACROS * MACRO_WIDTH != SMP_DATA_W) begin : g_width_check
    $error("sq_hbuf_bank: MACRO_WIDTH must divide the buffer word");
  end

`ifndef SYNTHESIS
  // The bank has no reset, so an enable that is still unknown before the first reset edge is let
  // through. Once known it must stay known, and every access must carry a known kind and row.
  enable_stays_known :
  assert property (@(posedge i_clk) !$isunknown(i_en) |=> !$isunknown(i_en))
  else $error("sq_hbuf_bank: enable unknown after it was known");

  access_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_we, i_addr}))
  else $error("sq_hbuf_bank: access with an unknown write enable or row");

  // one access per cycle, and the read ports take the data one cycle after the read, so a write
  // or an idle cycle must leave the last read data in place
  read_data_held :
  assert property (@(posedge i_clk) !(i_en && !i_we) |=> $stable(o_rdata))
  else $error("sq_hbuf_bank: read data changed without a read");
`endif

endmodule
