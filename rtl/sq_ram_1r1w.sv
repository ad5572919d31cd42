module sq_ram_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64
) (
    input logic i_clk,
    input logic i_re,
    input logic [$clog2(WORDS)-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input logic i_we,
    input logic [$clog2(WORDS)-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata
);

  // behavioural model of a one-read one-write register file; a read of the address written in
  // the same cycle returns the old content, as the macro does
  logic [WIDTH-1:0] mem[WORDS];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  read_in_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < WORDS))
  else $error("sq_ram_1r1w read address out of range");
  write_in_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < WORDS))
  else $error("sq_ram_1r1w write address out of range");
`endif

endmodule
