module sq_fifo #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    input logic i_pop,
    output logic o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+2)-1:0] o_count
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 2);

  // the read register of the ram holds the head entry, so the ram slot is free once read
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic head_valid_r;
  logic ram_read;

  assign ram_read = ram_count_r != '0 && (!head_valid_r || i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      ram_count_r <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(i_push) - COUNT_W'(ram_read);
      if (ram_read) begin
        head_valid_r <= 1'b1;
      end else if (i_pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  sq_ram_1r1w #(
      .WORDS(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_re(ram_read),
      .i_raddr(rd_ptr_r),
      .o_rdata(o_data),
      .i_we(i_push),
      .i_waddr(wr_ptr_r),
      .i_wdata(i_data)
  );

  assign o_valid = head_valid_r;
  assign o_count = ram_count_r + COUNT_W'(head_valid_r);

  // the pointers wrap at 2^PTR_W
  if (DEPTH < 2 || DEPTH != 1 << PTR_W) begin : g_depth_check
    $error("sq_fifo: DEPTH is not a power of two of at least 2");
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_push |-> 32'(ram_count_r) < DEPTH)
  else $error("sq_fifo: push into a full fifo");
  no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> head_valid_r)
  else $error("sq_fifo: pop from an empty fifo");
`endif

endmodule
