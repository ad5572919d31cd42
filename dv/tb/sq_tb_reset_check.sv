module sq_tb_reset_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic o_pready,
    input logic o_pslverr,
    input logic o_irq,
    input logic o_dm_awvalid,
    input logic o_dm_wvalid,
    input logic o_dm_arvalid,
    input logic o_dm_bready,
    input logic o_dm_rready,
    input logic i_dm_bvalid,
    input logic i_dm_rvalid,
    input logic o_m0_awvalid,
    input logic o_m0_wvalid,
    input logic o_m0_arvalid,
    input logic o_m0_bready,
    input logic o_m0_rready,
    input logic i_m0_bvalid,
    input logic i_m0_rvalid,
    input logic o_m1_awvalid,
    input logic o_m1_wvalid,
    input logic o_m1_arvalid,
    input logic o_m1_bready,
    input logic o_m1_rready,
    input logic i_m1_bvalid,
    input logic i_m1_rvalid
);

  // handshakes driven by the block, aw w ar b r per manager
  logic [4:0] dm_side, m0_side, m1_side;
  logic traffic;

  assign dm_side = {o_dm_awvalid, o_dm_wvalid, o_dm_arvalid, o_dm_bready, o_dm_rready};
  assign m0_side = {o_m0_awvalid, o_m0_wvalid, o_m0_arvalid, o_m0_bready, o_m0_rready};
  assign m1_side = {o_m1_awvalid, o_m1_wvalid, o_m1_arvalid, o_m1_bready, o_m1_rready};
  assign traffic = o_dm_awvalid || o_dm_wvalid || o_dm_arvalid || i_dm_bvalid || i_dm_rvalid ||
      o_m0_awvalid || o_m0_wvalid || o_m0_arvalid || i_m0_bvalid || i_m0_rvalid || o_m1_awvalid ||
      o_m1_wvalid || o_m1_arvalid || i_m1_bvalid || i_m1_rvalid || !sq_tb_pkg::axi_idle();

  // reset cycles, and resets entered while a transfer was in flight
  logic traffic_r = 1'b0;
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_tb_pkg::reset_cycles++;
      if (traffic_r) sq_tb_pkg::reset_entries_busy++;
    end
    traffic_r <= i_rst_n && traffic;
  end

  // the two cycles after every reset edge
  apb_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (!o_pready && !o_pslverr && !o_irq) ##1 (!o_pready && !o_pslverr && !o_irq))
  else
    sq_tb_pkg::fail(
        $sformatf(
        "reset: pready %0d pslverr %0d irq %0d after a reset edge", o_pready, o_pslverr, o_irq));
  dm_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (dm_side == '0) ##1 (dm_side == '0))
  else
    sq_tb_pkg::fail($sformatf(
                    "reset: dm aw/w/ar valid, b/r ready %05b after a reset edge", dm_side));
  m0_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (m0_side == '0) ##1 (m0_side == '0))
  else
    sq_tb_pkg::fail($sformatf(
                    "reset: m0 aw/w/ar valid, b/r ready %05b after a reset edge", m0_side));
  m1_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (m1_side == '0) ##1 (m1_side == '0))
  else
    sq_tb_pkg::fail($sformatf(
                    "reset: m1 aw/w/ar valid, b/r ready %05b after a reset edge", m1_side));

endmodule

bind sq_top sq_tb_reset_check u_reset_check (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_pready(o_pready),
    .o_pslverr(o_pslverr),
    .o_irq(o_irq),
    .o_dm_awvalid(o_dm_awvalid),
    .o_dm_wvalid(o_dm_wvalid),
    .o_dm_arvalid(o_dm_arvalid),
    .o_dm_bready(o_dm_bready),
    .o_dm_rready(o_dm_rready),
    .i_dm_bvalid(i_dm_bvalid),
    .i_dm_rvalid(i_dm_rvalid),
    .o_m0_awvalid(o_m0_awvalid),
    .o_m0_wvalid(o_m0_wvalid),
    .o_m0_arvalid(o_m0_arvalid),
    .o_m0_bready(o_m0_bready),
    .o_m0_rready(o_m0_rready),
    .i_m0_bvalid(i_m0_bvalid),
    .i_m0_rvalid(i_m0_rvalid),
    .o_m1_awvalid(o_m1_awvalid),
    .o_m1_wvalid(o_m1_wvalid),
    .o_m1_arvalid(o_m1_arvalid),
    .o_m1_bready(o_m1_bready),
    .o_m1_rready(o_m1_rready),
    .i_m1_bvalid(i_m1_bvalid),
    .i_m1_rvalid(i_m1_rvalid)
);
