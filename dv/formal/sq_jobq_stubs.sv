// descriptor check and admission cost with ports only, the proof script makes their outputs free

module sq_jobq_check
  import sq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input logic [8*DESC_BYTES-1:0] i_desc,
    input logic [ADDR_W-1:0] i_desc_addr,
    input logic [RETRY_MAX_W-1:0] i_retry_max,
    output logic o_valid,
    output job_t o_job,
    output logic [INV_W-1:0] o_cause
);
endmodule

module sq_jobq_cost
  import sq_pkg::*;
#(
    parameter int unsigned D = 16,
    parameter int unsigned GJ_LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input job_t i_job,
    input logic [31:0] i_slot_len,
    input logic i_flush,
    input logic i_commit,
    output logic o_valid,
    output logic o_refuse,
    output logic [23:0] o_array_cycles,
    output logic [23:0] o_inv_cycles
);
endmodule
