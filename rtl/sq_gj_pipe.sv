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

  // Arrival cycles of the inputs in flight, kept apart from the valid chain, so that every output
  // is checked against the input DEPTH cycles before it. A flush forgets them.
  int unsigned cycle_r;
  int unsigned arrival_r[DEPTH];
  int unsigned head_r;
  int unsigned tail_r;
  int unsigned in_flight_r;
  logic oldest_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      head_r <= 0;
      tail_r <= 0;
      in_flight_r <= 0;
    end else begin
      if (i_valid) begin
        arrival_r[tail_r] <= cycle_r;
        tail_r <= tail_r == DEPTH - 1 ? 0 : tail_r + 1;
      end
      if (o_valid) begin
        head_r <= head_r == DEPTH - 1 ? 0 : head_r + 1;
      end
      in_flight_r <= in_flight_r + 32'(i_valid) - 32'(o_valid);
    end
    cycle_r <= cycle_r + 1;
  end

  assign oldest_due = in_flight_r != 0 && cycle_r - arrival_r[head_r] == DEPTH;

  output_at_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == oldest_due)
  else $error("sq_gj_pipe output not DEPTH cycles after its input, or without one");
`endif

endmodule
