module sq_macro_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_W = $clog2(WORDS)
) (
    input logic rclk,
    input logic ren_in,
    input logic [ADDR_W-1:0] raddr_in,
    output logic [WIDTH-1:0] rdata_out,
    input logic wclk,
    input logic wen_in,
    input logic [ADDR_W-1:0] waddr_in,
    input logic [WIDTH-1:0] wdata_in,
    input logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[WORDS];

  // A read of the word written in the same cycle returns the old word. The output is unknown
  // after a cycle without a read, and an unknown enable or address spoils the whole array.
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < WORDS; word++) begin
        mem[word] <= 'x;
      end
    end
  end

endmodule
