module sq_tb_apb (
    input logic i_clk,
    output logic o_psel,
    output logic o_penable,
    output logic o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [3:0] o_pstrb,
    output logic [2:0] o_pprot,
    input logic [31:0] i_prdata,
    input logic i_pready,
    input logic i_pslverr
);

  localparam int MAX_WAIT = 64;

  logic [31:0] last_rdata;
  logic last_err;
  int last_waits;

  // transfer seen at the rising edge
  logic xfer_r;
  logic [31:0] rdata_r;
  logic err_r;

  always @(posedge i_clk) begin
    xfer_r  <= o_psel && o_penable && i_pready;
    rdata_r <= i_prdata;
    err_r   <= i_pslverr;
  end

  // inputs change on the falling edge, so the block never samples them in transition
  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? data : $urandom;
    o_pstrb = write ? strb : 4'h0;
    o_pprot = 3'($urandom);
    @(negedge i_clk);
    o_penable  = 1'b1;
    last_waits = 0;
    forever begin
      @(negedge i_clk);
      last_waits++;
      if (xfer_r || last_waits >= MAX_WAIT) break;
    end
    last_rdata = rdata_r;
    last_err = err_r;
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
  endtask

  task automatic idle();
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  endtask

endmodule
