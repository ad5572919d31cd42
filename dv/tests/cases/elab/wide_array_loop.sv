// the read index of a wide register array comes from its own read word
module wide_array_loop (
    input logic i_clk,
    input logic i_we,
    input logic i_index,
    input logic [2047:0] i_word,
    output logic [2047:0] o_word
);
  logic [2047:0] words_r[2];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      words_r[i_index] <= i_word;
    end
  end

  assign o_word = words_r[o_word[5]];
endmodule
