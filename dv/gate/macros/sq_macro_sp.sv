module sq_macro_sp #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [ADDR_W-1:0] addr_in,
    input logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[WORDS];

  // The output is unknown after a write or an idle cycle, so that a wrapper which relies on a
  // held read fails in simulation. An unknown enable or address spoils the whole array.
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
    if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && (we_in !== 1'b0 || $isunknown(addr_in))) begin
      for (int word = 0; word < WORDS; word++) begin
        mem[word] <= 'x;
      end
    end
  end

endmodule
