// datapath units with their valid pipelines only, the proof script makes the other outputs free

module sq_cvt_fix2f
  import sq_pkg::*;
#(
    parameter int unsigned IN_W   = ACC_W,
    parameter int unsigned FRAC   = 30,
    parameter int unsigned META_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [IN_W-1:0] i_value,
    input logic [META_W-1:0] i_meta,
    output logic o_valid,
    output logic [FP_W-1:0] o_y,
    output logic [META_W-1:0] o_meta
);

  logic [CVT_FIX2F_LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CVT_FIX2F_LAT-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[CVT_FIX2F_LAT-1];

endmodule

module sq_cvt_f2fix
  import sq_pkg::*;
#(
    parameter int unsigned SHIFT_IN_W = 10,
    parameter int unsigned META_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [FP_W-1:0] i_x,
    input logic signed [SHIFT_IN_W-1:0] i_shift,
    input logic [META_W-1:0] i_meta,
    output logic o_valid,
    output logic signed [SAMPLE_W-1:0] o_y,
    output logic [META_W-1:0] o_meta
);

  // the three register stages of the converter
  localparam int unsigned LAT = 3;

  logic [LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LAT-1];

endmodule

module sq_fp_mul
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [FP_W-1:0] i_a,
    input logic [FP_W-1:0] i_b,
    output logic o_valid,
    output logic [FP_W-1:0] o_y
);

  logic [FP_MUL_LAT-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FP_MUL_LAT-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[FP_MUL_LAT-1];

endmodule

module sq_ram_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64
) (
    input logic i_clk,
    input logic i_re,
    input logic [$clog2(WORDS)-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input logic i_we,
    input logic [$clog2(WORDS)-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata
);
endmodule
