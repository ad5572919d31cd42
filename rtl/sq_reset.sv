module sq_reset #(
    parameter int unsigned COPIES = 10
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_port_rst_n,
    output logic [COPIES-1:0] o_rst_n
);

  // The first stage sits at the centre of the block and closes the ports from the first edge of a
  // reset. The copies, one per unit and placed at it, reset the units a cycle later. No path of
  // the reset then spans more than half the die. Synthesis would merge the copies into one, so
  // each is kept.
  logic port_rst_n_r;

  always_ff @(posedge i_clk) begin
    port_rst_n_r <= i_rst_n;
  end

  assign o_port_rst_n = port_rst_n_r;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic rst_n_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      rst_n_r <= port_rst_n_r;
    end

    assign o_rst_n[copy] = rst_n_r;
  end

  // assertions
`ifndef SYNTHESIS
  // every copy follows the port two cycles later, so no unit leaves reset before another
  copies_enter_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> ##2 o_rst_n == '0)
  else $error("sq_reset: copies %b two cycles after i_rst_n low", o_rst_n);

  copies_leave_reset :
  assert property (@(posedge i_clk) i_rst_n |-> ##2 o_rst_n == '1)
  else $error("sq_reset: copies %b two cycles after i_rst_n high", o_rst_n);

  port_stage_follows :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_port_rst_n)
  else $error("sq_reset: port stage high a cycle after i_rst_n low");
`endif

endmodule
