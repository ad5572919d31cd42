module sq_ram_sp #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64
) (
    input logic i_clk,
    input logic i_en,
    input logic i_we,
    input logic [$clog2(WORDS)-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // behavioural model of a one-port macro without write mask; read data is held until the next read
  logic [WIDTH-1:0] mem[WORDS];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < WORDS))
  else $error("sq_ram_sp address out of range");
`endif

endmodule
