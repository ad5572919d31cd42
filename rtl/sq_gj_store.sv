module sq_gj_store
  import sq_pkg::*;
  import sq_gj_pkg::*;
#(
    parameter int unsigned LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // lane reads, one word of every bank of one slot
    input logic i_lane_re,
    input logic [MAT_SLOT_W-1:0] i_lane_rslot,
    input logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] i_lane_raddr,
    output logic [LANES-1:0][CPLX_FP_W-1:0] o_lane_rdata,

    // lane write-back
    input logic i_lane_we,
    input logic [MAT_SLOT_W-1:0] i_lane_wslot,
    input logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] i_lane_waddr,
    input logic [LANES-1:0] i_lane_wmask,
    input logic [LANES-1:0][CPLX_FP_W-1:0] i_lane_wdata,

    // loading
    input logic i_load_we,
    input logic [MAT_SLOT_W-1:0] i_load_slot,
    input logic [$clog2(LANES)-1:0] i_load_bank,
    input logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] i_load_addr,
    input logic [CPLX_FP_W-1:0] i_load_data,

    // read-out
    input logic i_out_re,
    input logic [MAT_SLOT_W-1:0] i_out_slot,
    input logic [$clog2(LANES)-1:0] i_out_bank,
    input logic [$clog2(GJ_MAX_N*GJ_MAX_N/LANES)-1:0] i_out_addr,
    output logic [CPLX_FP_W-1:0] o_out_rdata
);

  localparam int unsigned WORDS = GJ_MAX_N * GJ_MAX_N / LANES;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned BANK_W = $clog2(LANES);

  logic [GJ_SLOTS-1:0][LANES-1:0] re;
  logic [GJ_SLOTS-1:0][LANES-1:0][WORD_W-1:0] raddr;
  logic [GJ_SLOTS-1:0][LANES-1:0] we;
  logic [GJ_SLOTS-1:0][LANES-1:0][WORD_W-1:0] waddr;
  logic [GJ_SLOTS-1:0][LANES-1:0][CPLX_FP_W-1:0] wdata;
  logic [GJ_SLOTS-1:0][LANES-1:0][CPLX_FP_W-1:0] rdata;
  logic [GJ_SLOTS-1:0][LANES-1:0] lane_rhit;
  logic [GJ_SLOTS-1:0][LANES-1:0] out_rhit;
  logic [GJ_SLOTS-1:0][LANES-1:0] lane_whit;
  logic [GJ_SLOTS-1:0][LANES-1:0] load_whit;
  logic [MAT_SLOT_W-1:0] lane_rslot_r;
  logic [MAT_SLOT_W-1:0] out_slot_r;
  logic [BANK_W-1:0] out_bank_r;

  // the lanes and the other users never address the same slot
  always_comb begin
    for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
      for (int unsigned bank = 0; bank < LANES; bank++) begin
        lane_rhit[slot][bank] = i_lane_re && (i_lane_rslot == MAT_SLOT_W'(slot));
        out_rhit[slot][bank] = i_out_re && (i_out_slot == MAT_SLOT_W'(slot)) &&
            (i_out_bank == BANK_W'(bank));
        lane_whit[slot][bank] = i_lane_we && (i_lane_wslot == MAT_SLOT_W'(slot)) &&
            i_lane_wmask[bank];
        load_whit[slot][bank] = i_load_we && (i_load_slot == MAT_SLOT_W'(slot)) &&
            (i_load_bank == BANK_W'(bank));
        re[slot][bank] = lane_rhit[slot][bank] || out_rhit[slot][bank];
        raddr[slot][bank] = lane_rhit[slot][bank] ? i_lane_raddr : i_out_addr;
        we[slot][bank] = lane_whit[slot][bank] || load_whit[slot][bank];
        waddr[slot][bank] = lane_whit[slot][bank] ? i_lane_waddr : i_load_addr;
        wdata[slot][bank] = lane_whit[slot][bank] ? i_lane_wdata[bank] : i_load_data;
      end
    end
  end

  for (genvar slot = 0; slot < GJ_SLOTS; slot++) begin : g_slot
    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      sq_ram_1r1w #(
          .WORDS(WORDS),
          .WIDTH(CPLX_FP_W)
      ) u_ram (
          .i_clk(i_clk),
          .i_re(re[slot][bank]),
          .i_raddr(raddr[slot][bank]),
          .o_rdata(rdata[slot][bank]),
          .i_we(we[slot][bank]),
          .i_waddr(waddr[slot][bank]),
          .i_wdata(wdata[slot][bank])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    lane_rslot_r <= i_lane_rslot;
    out_slot_r   <= i_out_slot;
    out_bank_r   <= i_out_bank;
  end

  assign o_lane_rdata = rdata[lane_rslot_r];
  assign o_out_rdata  = rdata[out_slot_r][out_bank_r];

`ifndef SYNTHESIS
  no_read_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_rhit & out_rhit) == '0)
  else $error("sq_gj_store lane and read-out reads meet on one bank");
  no_write_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_whit & load_whit) == '0)
  else $error("sq_gj_store lane write-back and load meet on one bank");

  // a 1r1w macro returns old or undefined data for a word written in the read cycle
  logic [GJ_SLOTS-1:0][LANES-1:0] lane_read_written;

  always_comb begin
    for (int unsigned slot = 0; slot < GJ_SLOTS; slot++) begin
      for (int unsigned bank = 0; bank < LANES; bank++) begin
        lane_read_written[slot][bank] = lane_rhit[slot][bank] && we[slot][bank] &&
            (waddr[slot][bank] == i_lane_raddr);
      end
    end
  end

  lane_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_read_written == '0)
  else $error("sq_gj_store lane read of a word written in the same cycle");
`endif

endmodule
