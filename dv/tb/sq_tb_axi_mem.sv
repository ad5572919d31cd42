module sq_tb_axi_mem #(
    parameter int PORT   = 0,
    parameter int DATA_W = 512,
    parameter int ID_W   = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ID_W-1:0] i_awid,
    input logic [63:0] i_awaddr,
    input logic [7:0] i_awlen,
    input logic [2:0] i_awsize,
    input logic [1:0] i_awburst,
    input logic [3:0] i_awcache,
    input logic [2:0] i_awprot,
    input logic i_awvalid,
    output logic o_awready,
    input logic [DATA_W-1:0] i_wdata,
    input logic [DATA_W/8-1:0] i_wstrb,
    input logic i_wlast,
    input logic i_wvalid,
    output logic o_wready,
    output logic [ID_W-1:0] o_bid,
    output logic [1:0] o_bresp,
    output logic o_bvalid,
    input logic i_bready,
    input logic [ID_W-1:0] i_arid,
    input logic [63:0] i_araddr,
    input logic [7:0] i_arlen,
    input logic [2:0] i_arsize,
    input logic [1:0] i_arburst,
    input logic [3:0] i_arcache,
    input logic [2:0] i_arprot,
    input logic i_arvalid,
    output logic o_arready,
    output logic [ID_W-1:0] o_rid,
    output logic [DATA_W-1:0] o_rdata,
    output logic [1:0] o_rresp,
    output logic o_rlast,
    output logic o_rvalid,
    input logic i_rready
);

  import "DPI-C" function void sq_tb_axi_tick(
    input int port,
    input bit rst_n,
    input bit awvalid,
    input longint awaddr,
    input int awid,
    input int awlen,
    input int awsize,
    input int awburst,
    input int awcache,
    input int awprot,
    input bit wvalid,
    input bit [511:0] wdata,
    input bit [63:0] wstrb,
    input bit wlast,
    input bit bready,
    input bit arvalid,
    input longint araddr,
    input int arid,
    input int arlen,
    input int arsize,
    input int arburst,
    input int arcache,
    input int arprot,
    input bit rready,
    output bit awready,
    output bit wready,
    output bit bvalid,
    output int bid,
    output int bresp,
    output bit arready,
    output bit rvalid,
    output int rid,
    output bit [511:0] rdata,
    output int rresp,
    output bit rlast
  );

  bit awready, wready, bvalid, arready, rvalid, rlast;
  int bid, bresp, rid, rresp;
  bit [511:0] rdata;
  bit [511:0] wdata_wide;
  bit [ 63:0] wstrb_wide;

  always_comb begin
    wdata_wide = '0;
    wstrb_wide = '0;
    wdata_wide[DATA_W-1:0] = i_wdata;
    wstrb_wide[DATA_W/8-1:0] = i_wstrb;
  end

  // outputs are registered, so a ready or valid never depends on the block in the same cycle
  always @(posedge i_clk) begin
    sq_tb_axi_tick(PORT, i_rst_n, i_awvalid, i_awaddr, int'(i_awid), int'(i_awlen), int'(i_awsize),
                   int'(i_awburst), int'(i_awcache), int'(i_awprot), i_wvalid, wdata_wide,
                   wstrb_wide, i_wlast, i_bready, i_arvalid, i_araddr, int'(i_arid), int'(i_arlen),
                   int'(i_arsize), int'(i_arburst), int'(i_arcache), int'(i_arprot), i_rready,
                   awready, wready, bvalid, bid, bresp, arready, rvalid, rid, rdata, rresp, rlast);
    o_awready <= awready;
    o_wready <= wready;
    o_bvalid <= bvalid;
    o_bid <= ID_W'(bid);
    o_bresp <= 2'(bresp);
    o_arready <= arready;
    o_rvalid <= rvalid;
    o_rid <= ID_W'(rid);
    o_rdata <= rdata[DATA_W-1:0];
    o_rresp <= 2'(rresp);
    o_rlast <= rlast;
  end

  // handshake rules on the block side
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(
      i_awaddr
  ) && $stable(
      i_awid
  ) && $stable(
      i_awlen
  ));
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(
      i_araddr
  ) && $stable(
      i_arid
  ) && $stable(
      i_arlen
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      i_wdata
  ) && $stable(
      i_wstrb
  ) && $stable(
      i_wlast
  ));

endmodule
