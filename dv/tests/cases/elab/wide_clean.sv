// wide arrays and multiplexers with no fault, read at a fixed and at a registered index
module wide_clean (
    input logic i_clk,
    input logic i_we,
    input logic i_sel,
    input logic [1:0] i_index,
    input logic [2047:0] i_word,
    output logic [2047:0] o_fixed,
    output logic [2047:0] o_indexed
);
  logic [2047:0] words_r[4];
  logic [1:0] index_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      words_r[i_index] <= i_word;
    end
    index_r <= i_index;
  end

  assign o_fixed   = i_sel ? words_r[3] : (words_r[0] & ~words_r[1]) | (words_r[2] & words_r[1]);
  assign o_indexed = words_r[index_r];
endmodule
