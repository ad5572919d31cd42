// managers and write path with ports only, the proof script makes their outputs free

module sq_dma_rd
  import sq_pkg::*;
#(
    parameter int unsigned TAGS  = SMP_RD_TAGS,
    parameter int unsigned REF_W = FETCH_REF_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_burst_valid,
    input logic [ADDR_W-1:0] i_burst_addr,
    input logic [AXI_LEN_W-1:0] i_burst_len,
    input hbuf_sel_e i_burst_sel,
    input logic [SMP_ADDR_W-1:0] i_burst_dest,
    input logic [1:0] i_burst_stride,
    input logic [REF_W-1:0] i_burst_ref,
    output logic o_burst_ready,
    output logic o_tag_free,
    output logic [$clog2(TAGS*MAX_BURST_BEATS+1)-1:0] o_beats_out,
    output logic [SMP_ID_W-1:0] o_arid,
    output logic [ADDR_W-1:0] o_araddr,
    output logic [7:0] o_arlen,
    output logic [2:0] o_arsize,
    output logic [1:0] o_arburst,
    output logic [3:0] o_arcache,
    output logic [2:0] o_arprot,
    output logic o_arvalid,
    input logic i_arready,
    input logic [SMP_ID_W-1:0] i_rid,
    input logic [SMP_DATA_W-1:0] i_rdata,
    input logic [1:0] i_rresp,
    input logic i_rlast,
    input logic i_rvalid,
    output logic o_rready,
    input logic i_discard,
    output logic o_land_valid,
    output hbuf_wr_t o_land,
    input logic i_land_ready,
    output logic o_done_valid,
    output logic [REF_W-1:0] o_done_ref,
    output logic o_err_now,
    output logic o_err_valid,
    output logic [1:0] o_err_resp,
    output hbuf_sel_e o_err_sel,
    output logic [ADDR_W-1:0] o_err_addr,
    output logic o_idle
);
endmodule

module sq_dma_wr
  import sq_pkg::*;
#(
    parameter int unsigned GROUP_ENTRIES = WR_ACK_ENTRIES,
    parameter int unsigned TABLE_ENTRIES = REC_TABLE_ENTRIES,
    parameter int unsigned ROUTE_DEPTH   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_term,
    input logic i_wr_req_valid,
    input wr_req_t i_wr_req,
    output logic o_wr_req_ready,
    input logic i_wr_beat_valid,
    input wr_beat_t i_wr_beat,
    output logic o_wr_beat_ready,
    output wr_ack_t o_wr_ack,
    output logic [1:0] o_piece_valid,
    output logic [ADDR_W-1:0] o_piece_addr,
    output logic [AXI_LEN_W-1:0] o_piece_len,
    output wr_info_t o_piece_info,
    input logic [1:0] i_piece_ready,
    input logic [1:0] i_tag_free,
    input logic [1:0][$clog2(SMP_WR_TAGS*MAX_BURST_BEATS+1)-1:0] i_owed_beats,
    output logic [1:0] o_beat_valid,
    output logic o_beat_last,
    input logic [1:0] i_beat_ready,
    input logic [1:0] i_resp_valid,
    input wr_info_t [1:0] i_resp_info,
    input logic [1:0][1:0] i_resp_code,
    input logic [1:0][ADDR_W-1:0] i_resp_addr,
    output logic o_smp_err_valid,
    output logic [1:0] o_smp_err_resp,
    output logic [ADDR_W-1:0] o_smp_err_addr,
    output logic o_rec_err_valid,
    output logic [1:0] o_rec_err_resp,
    output logic [ADDR_W-1:0] o_rec_err_addr,
    output logic o_idle
);
endmodule

module sq_dma_wr_port
  import sq_pkg::*;
#(
    parameter int unsigned TAGS    = SMP_WR_TAGS,
    parameter int unsigned INFO_W  = $bits(wr_info_t),
    parameter int unsigned W_DEPTH = SMP_W_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input logic i_piece_valid,
    input logic [ADDR_W-1:0] i_piece_addr,
    input logic [AXI_LEN_W-1:0] i_piece_len,
    input logic [INFO_W-1:0] i_piece_info,
    output logic o_piece_ready,
    output logic o_tag_free,
    output logic [$clog2(TAGS*MAX_BURST_BEATS+1)-1:0] o_owed_beats,
    input logic i_beat_valid,
    input logic [SMP_DATA_W-1:0] i_beat_data,
    input logic [SMP_STRB_W-1:0] i_beat_strb,
    input logic i_beat_last,
    output logic o_beat_ready,
    output logic [SMP_ID_W-1:0] o_awid,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic [AXI_LEN_W-1:0] o_awlen,
    output logic [2:0] o_awsize,
    output logic [1:0] o_awburst,
    output logic [3:0] o_awcache,
    output logic [2:0] o_awprot,
    output logic o_awvalid,
    input logic i_awready,
    output logic [SMP_DATA_W-1:0] o_wdata,
    output logic [SMP_STRB_W-1:0] o_wstrb,
    output logic o_wlast,
    output logic o_wvalid,
    input logic i_wready,
    input logic [SMP_ID_W-1:0] i_bid,
    input logic [1:0] i_bresp,
    input logic i_bvalid,
    output logic o_bready,
    output logic o_resp_valid,
    output logic [INFO_W-1:0] o_resp_info,
    output logic [1:0] o_resp_code,
    output logic [ADDR_W-1:0] o_resp_addr,
    output logic o_idle
);
endmodule
