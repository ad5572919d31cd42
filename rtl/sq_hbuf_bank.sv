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

endmodule
