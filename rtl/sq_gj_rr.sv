module sq_gj_rr #(
    parameter int unsigned N = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [N-1:0] i_req,
    input logic i_advance,
    output logic [N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_index
);

  localparam int unsigned IDX_W = $clog2(N);

  logic [IDX_W-1:0] last_r;
  logic [IDX_W-1:0] last_nxt;

  // first request after the last grant, wrapping
  always_comb begin
    o_grant = '0;
    o_index = '0;
    for (int unsigned step = 1; step <= N; step++) begin
      logic [IDX_W-1:0] candidate;
      candidate = last_r + IDX_W'(step);
      if (i_req[candidate] && (o_grant == '0)) begin
        o_grant[candidate] = 1'b1;
        o_index = candidate;
      end
    end
  end

  always_comb begin
    last_nxt = last_r;
    if (i_advance && (o_grant != '0)) begin
      last_nxt = o_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= IDX_W'(N - 1);
    end else begin
      last_r <= last_nxt;
    end
  end

  if ((N < 2) || ((N & (N - 1)) != 0)) begin : g_bad_size
    $error("sq_gj_rr needs a power of two of at least 2 requesters");
  end

`ifndef SYNTHESIS
  grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("sq_gj_rr grant not one-hot");
  grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("sq_gj_rr grant without request");
  grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_grant != '0))
  else $error("sq_gj_rr request left without grant");
`endif

endmodule
