module sq_gj_pipe #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_valid,
    input logic [WIDTH-1:0] i_data,
    output logic o_valid,
    output logic [WIDTH-1:0] o_data
);

  logic [DEPTH-1:0] valid_r;
  logic [WIDTH-1:0] data_r  [DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    data_r[0] <= i_data;
    for (int unsigned stage = 1; stage < DEPTH; stage++) begin
      data_r[stage] <= data_r[stage-1];
    end
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_data  = data_r[DEPTH-1];

  if (DEPTH < 2) begin : g_bad_depth
    $error("sq_gj_pipe needs a depth of at least 2");
  end

`ifndef SYNTHESIS
  valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(valid_r))
  else $error("sq_gj_pipe valid unknown");

  // valid in, DEPTH cycles to valid out, unless flushed
  logic [DEPTH-1:0] valid_shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      valid_shadow_r <= '0;
    end else begin
      valid_shadow_r <= {valid_shadow_r[DEPTH-2:0], i_valid};
    end
  end

  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == valid_shadow_r[DEPTH-1])
  else $error("sq_gj_pipe output count differs from input count");
  flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> valid_r == '0)
  else $error("sq_gj_pipe valid survived a flush");
`endif

endmodule
