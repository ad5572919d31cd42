`timescale 1ns / 1ps

module sq_gate_x_tb;
  import sq_pkg::*;

  // Interface chapter, Reset: one cycle low is a complete reset.
  localparam int RESET_CYCLES = 1;
  localparam int RUN_CYCLES = 200;
  localparam int CONTROLS = 18;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic [DESC_ID_W-1:0] dm_awid;
  logic [ADDR_W-1:0] dm_awaddr;
  logic [7:0] dm_awlen;
  logic [2:0] dm_awsize;
  logic [1:0] dm_awburst;
  logic [3:0] dm_awcache;
  logic [2:0] dm_awprot;
  logic dm_awvalid;
  logic dm_awready;
  logic [DESC_DATA_W-1:0] dm_wdata;
  logic [DESC_DATA_W/8-1:0] dm_wstrb;
  logic dm_wlast;
  logic dm_wvalid;
  logic dm_wready;
  logic [DESC_ID_W-1:0] dm_bid;
  logic [1:0] dm_bresp;
  logic dm_bvalid;
  logic dm_bready;
  logic [DESC_ID_W-1:0] dm_arid;
  logic [ADDR_W-1:0] dm_araddr;
  logic [7:0] dm_arlen;
  logic [2:0] dm_arsize;
  logic [1:0] dm_arburst;
  logic [3:0] dm_arcache;
  logic [2:0] dm_arprot;
  logic dm_arvalid;
  logic dm_arready;
  logic [DESC_ID_W-1:0] dm_rid;
  logic [DESC_DATA_W-1:0] dm_rdata;
  logic [1:0] dm_rresp;
  logic dm_rlast;
  logic dm_rvalid;
  logic dm_rready;
  logic [SMP_ID_W-1:0] m0_awid;
  logic [ADDR_W-1:0] m0_awaddr;
  logic [7:0] m0_awlen;
  logic [2:0] m0_awsize;
  logic [1:0] m0_awburst;
  logic [3:0] m0_awcache;
  logic [2:0] m0_awprot;
  logic m0_awvalid;
  logic m0_awready;
  logic [SMP_DATA_W-1:0] m0_wdata;
  logic [SMP_DATA_W/8-1:0] m0_wstrb;
  logic m0_wlast;
  logic m0_wvalid;
  logic m0_wready;
  logic [SMP_ID_W-1:0] m0_bid;
  logic [1:0] m0_bresp;
  logic m0_bvalid;
  logic m0_bready;
  logic [SMP_ID_W-1:0] m0_arid;
  logic [ADDR_W-1:0] m0_araddr;
  logic [7:0] m0_arlen;
  logic [2:0] m0_arsize;
  logic [1:0] m0_arburst;
  logic [3:0] m0_arcache;
  logic [2:0] m0_arprot;
  logic m0_arvalid;
  logic m0_arready;
  logic [SMP_ID_W-1:0] m0_rid;
  logic [SMP_DATA_W-1:0] m0_rdata;
  logic [1:0] m0_rresp;
  logic m0_rlast;
  logic m0_rvalid;
  logic m0_rready;
  logic [SMP_ID_W-1:0] m1_awid;
  logic [ADDR_W-1:0] m1_awaddr;
  logic [7:0] m1_awlen;
  logic [2:0] m1_awsize;
  logic [1:0] m1_awburst;
  logic [3:0] m1_awcache;
  logic [2:0] m1_awprot;
  logic m1_awvalid;
  logic m1_awready;
  logic [SMP_DATA_W-1:0] m1_wdata;
  logic [SMP_DATA_W/8-1:0] m1_wstrb;
  logic m1_wlast;
  logic m1_wvalid;
  logic m1_wready;
  logic [SMP_ID_W-1:0] m1_bid;
  logic [1:0] m1_bresp;
  logic m1_bvalid;
  logic m1_bready;
  logic [SMP_ID_W-1:0] m1_arid;
  logic [ADDR_W-1:0] m1_araddr;
  logic [7:0] m1_arlen;
  logic [2:0] m1_arsize;
  logic [1:0] m1_arburst;
  logic [3:0] m1_arcache;
  logic [2:0] m1_arprot;
  logic m1_arvalid;
  logic m1_arready;
  logic [SMP_ID_W-1:0] m1_rid;
  logic [SMP_DATA_W-1:0] m1_rdata;
  logic [1:0] m1_rresp;
  logic m1_rlast;
  logic m1_rvalid;
  logic m1_rready;
  logic irq;

  // Interface chapter, Reset: these outputs are low from the first edge that samples i_rst_n low.
  // pslverr is only required to be known once the reset edge has been sampled.
  localparam logic [CONTROLS-1:0] GATED = {1'b1, 1'b0, {CONTROLS - 2{1'b1}}};

  logic [CONTROLS-1:0] control;
  int cycle = 0;
  int errors = 0;

  sq_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_dm_awid(dm_awid),
      .o_dm_awaddr(dm_awaddr),
      .o_dm_awlen(dm_awlen),
      .o_dm_awsize(dm_awsize),
      .o_dm_awburst(dm_awburst),
      .o_dm_awcache(dm_awcache),
      .o_dm_awprot(dm_awprot),
      .o_dm_awvalid(dm_awvalid),
      .i_dm_awready(dm_awready),
      .o_dm_wdata(dm_wdata),
      .o_dm_wstrb(dm_wstrb),
      .o_dm_wlast(dm_wlast),
      .o_dm_wvalid(dm_wvalid),
      .i_dm_wready(dm_wready),
      .i_dm_bid(dm_bid),
      .i_dm_bresp(dm_bresp),
      .i_dm_bvalid(dm_bvalid),
      .o_dm_bready(dm_bready),
      .o_dm_arid(dm_arid),
      .o_dm_araddr(dm_araddr),
      .o_dm_arlen(dm_arlen),
      .o_dm_arsize(dm_arsize),
      .o_dm_arburst(dm_arburst),
      .o_dm_arcache(dm_arcache),
      .o_dm_arprot(dm_arprot),
      .o_dm_arvalid(dm_arvalid),
      .i_dm_arready(dm_arready),
      .i_dm_rid(dm_rid),
      .i_dm_rdata(dm_rdata),
      .i_dm_rresp(dm_rresp),
      .i_dm_rlast(dm_rlast),
      .i_dm_rvalid(dm_rvalid),
      .o_dm_rready(dm_rready),
      .o_m0_awid(m0_awid),
      .o_m0_awaddr(m0_awaddr),
      .o_m0_awlen(m0_awlen),
      .o_m0_awsize(m0_awsize),
      .o_m0_awburst(m0_awburst),
      .o_m0_awcache(m0_awcache),
      .o_m0_awprot(m0_awprot),
      .o_m0_awvalid(m0_awvalid),
      .i_m0_awready(m0_awready),
      .o_m0_wdata(m0_wdata),
      .o_m0_wstrb(m0_wstrb),
      .o_m0_wlast(m0_wlast),
      .o_m0_wvalid(m0_wvalid),
      .i_m0_wready(m0_wready),
      .i_m0_bid(m0_bid),
      .i_m0_bresp(m0_bresp),
      .i_m0_bvalid(m0_bvalid),
      .o_m0_bready(m0_bready),
      .o_m0_arid(m0_arid),
      .o_m0_araddr(m0_araddr),
      .o_m0_arlen(m0_arlen),
      .o_m0_arsize(m0_arsize),
      .o_m0_arburst(m0_arburst),
      .o_m0_arcache(m0_arcache),
      .o_m0_arprot(m0_arprot),
      .o_m0_arvalid(m0_arvalid),
      .i_m0_arready(m0_arready),
      .i_m0_rid(m0_rid),
      .i_m0_rdata(m0_rdata),
      .i_m0_rresp(m0_rresp),
      .i_m0_rlast(m0_rlast),
      .i_m0_rvalid(m0_rvalid),
      .o_m0_rready(m0_rready),
      .o_m1_awid(m1_awid),
      .o_m1_awaddr(m1_awaddr),
      .o_m1_awlen(m1_awlen),
      .o_m1_awsize(m1_awsize),
      .o_m1_awburst(m1_awburst),
      .o_m1_awcache(m1_awcache),
      .o_m1_awprot(m1_awprot),
      .o_m1_awvalid(m1_awvalid),
      .i_m1_awready(m1_awready),
      .o_m1_wdata(m1_wdata),
      .o_m1_wstrb(m1_wstrb),
      .o_m1_wlast(m1_wlast),
      .o_m1_wvalid(m1_wvalid),
      .i_m1_wready(m1_wready),
      .i_m1_bid(m1_bid),
      .i_m1_bresp(m1_bresp),
      .i_m1_bvalid(m1_bvalid),
      .o_m1_bready(m1_bready),
      .o_m1_arid(m1_arid),
      .o_m1_araddr(m1_araddr),
      .o_m1_arlen(m1_arlen),
      .o_m1_arsize(m1_arsize),
      .o_m1_arburst(m1_arburst),
      .o_m1_arcache(m1_arcache),
      .o_m1_arprot(m1_arprot),
      .o_m1_arvalid(m1_arvalid),
      .i_m1_arready(m1_arready),
      .i_m1_rid(m1_rid),
      .i_m1_rdata(m1_rdata),
      .i_m1_rresp(m1_rresp),
      .i_m1_rlast(m1_rlast),
      .i_m1_rvalid(m1_rvalid),
      .o_m1_rready(m1_rready),
      .o_irq(irq)
  );

  always #1 clk = ~clk;

  assign control = {
    pready, pslverr, irq,
    dm_awvalid, dm_wvalid, dm_bready, dm_arvalid, dm_rready,
    m0_awvalid, m0_wvalid, m0_bready, m0_arvalid, m0_rready,
    m1_awvalid, m1_wvalid, m1_bready, m1_arvalid, m1_rready
  };

  // idle inputs, with every AXI ready high
  initial begin
    psel = '0;
    penable = '0;
    pwrite = '0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    dm_awready = 1'b1;
    dm_wready = 1'b1;
    dm_bid = '0;
    dm_bresp = '0;
    dm_bvalid = '0;
    dm_arready = 1'b1;
    dm_rid = '0;
    dm_rdata = '0;
    dm_rresp = '0;
    dm_rlast = '0;
    dm_rvalid = '0;
    m0_awready = 1'b1;
    m0_wready = 1'b1;
    m0_bid = '0;
    m0_bresp = '0;
    m0_bvalid = '0;
    m0_arready = 1'b1;
    m0_rid = '0;
    m0_rdata = '0;
    m0_rresp = '0;
    m0_rlast = '0;
    m0_rvalid = '0;
    m1_awready = 1'b1;
    m1_wready = 1'b1;
    m1_bid = '0;
    m1_bresp = '0;
    m1_bvalid = '0;
    m1_arready = 1'b1;
    m1_rid = '0;
    m1_rdata = '0;
    m1_rresp = '0;
    m1_rlast = '0;
    m1_rvalid = '0;
  end

  // from the first falling edge, in reset and after it, every control output must be known
  always @(negedge clk) begin
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 10) $display("cycle %0d: control outputs %b", cycle, control);
    end
    if (!rst_n && (control & GATED) != '0) begin
      errors++;
      if (errors <= 10) $display("cycle %0d: control outputs %b in reset", cycle, control);
    end
    cycle++;
  end

  // an ID read in the first cycle out of reset must be served normally
  initial begin
    logic [APB_DATA_W-1:0] id;
    logic id_error;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    paddr = REG_ID;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1 && cycle < 20) @(negedge clk);
    id = prdata;
    id_error = pslverr;
    psel = 1'b0;
    penable = 1'b0;
    if (id !== ID_VALUE || id_error !== 1'b0) begin
      errors++;
      $display("ID read after reset: 0x%h, pslverr %b", id, id_error);
    end
    repeat (RUN_CYCLES) @(negedge clk);
    if (errors == 0) begin
      $display("PASS gate_x (control outputs known from reset to cycle %0d, ID 0x%h)", cycle, id);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL gate_x (%0d errors)", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
