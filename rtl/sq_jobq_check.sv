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

  localparam int unsigned LAST_PRB = NUM_PRB - 1;
  localparam int unsigned ALIGN_W = $clog2(DESC_BYTES);

  // descriptor byte offsets
  localparam int unsigned OFS_CTRL = 'h00;
  localparam int unsigned OFS_RANGE = 'h04;
  localparam int unsigned OFS_NOISE = 'h08;
  localparam int unsigned OFS_TAG = 'h0c;
  localparam int unsigned OFS_H = 'h10;
  localparam int unsigned OFS_IN = 'h18;
  localparam int unsigned OFS_OUT = 'h20;
  localparam int unsigned OFS_REC = 'h28;
  localparam int unsigned OFS_ANT_SYM = 'h30;
  localparam int unsigned OFS_ANT_PLANE = 'h34;
  localparam int unsigned OFS_LAY_SYM = 'h38;

  // range word
  localparam int unsigned RANGE_FIRST_LSB = 0;
  localparam int unsigned RANGE_LAST_LSB = 16;
  localparam logic [31:0] RANGE_RESERVED = 32'hfe00_fe00;

  desc_ctrl_t ctrl;
  logic [31:0] range_word;
  logic [PRB_W-1:0] prb_first;
  logic [PRB_W-1:0] prb_last;
  logic [FP_W-1:0] noise;
  logic [ADDR_W-1:0] h_addr;
  logic [ADDR_W-1:0] in_addr;
  logic [ADDR_W-1:0] out_addr;
  logic [ADDR_W-1:0] rec_addr;
  logic [31:0] ant_sym_stride;
  logic [31:0] ant_plane_stride;
  logic [31:0] lay_sym_stride;

  logic [INV_W-1:0] cause;
  logic [LAYER_W-1:0] max_layers;
  logic [LAYER_W:0] layers_pad;
  logic [PLANE_W:0] planes;
  logic [PRB_W:0] prb_count;
  logic [PRB_W:0] prb_count_rounded;
  logic [GROUP_W-1:0] groups;
  logic [ALIGN_W-1:0] align_bits;

  // status word is written by the block, never read
  logic unused;
  assign unused = ^i_desc[8*DESC_BYTES-1-:32];

  job_t job_r;
  logic [INV_W-1:0] cause_r;
  logic valid_r;

  // fields
  assign ctrl = desc_ctrl_t'(i_desc[8*OFS_CTRL+:32]);
  assign range_word = i_desc[8*OFS_RANGE+:32];
  assign prb_first = range_word[RANGE_FIRST_LSB+:PRB_W];
  assign prb_last = range_word[RANGE_LAST_LSB+:PRB_W];
  assign noise = i_desc[8*OFS_NOISE+:FP_W];
  assign h_addr = i_desc[8*OFS_H+:ADDR_W];
  assign in_addr = i_desc[8*OFS_IN+:ADDR_W];
  assign out_addr = i_desc[8*OFS_OUT+:ADDR_W];
  assign rec_addr = i_desc[8*OFS_REC+:ADDR_W];
  assign ant_sym_stride = i_desc[8*OFS_ANT_SYM+:32];
  assign ant_plane_stride = i_desc[8*OFS_ANT_PLANE+:32];
  assign lay_sym_stride = i_desc[8*OFS_LAY_SYM+:32];

  assign align_bits = h_addr[ALIGN_W-1:0] | in_addr[ALIGN_W-1:0] | out_addr[ALIGN_W-1:0]
      | rec_addr[ALIGN_W-1:0] | ant_sym_stride[ALIGN_W-1:0] | ant_plane_stride[ALIGN_W-1:0]
      | lay_sym_stride[ALIGN_W-1:0];

  // field checks
  assign max_layers = (ctrl.dir == DIR_DL) ? LAYER_W'(MAX_DL_LAYERS) : LAYER_W'(MAX_UL_LAYERS);

  always_comb begin
    cause = '0;
    cause[INV_ANT] = !(ctrl.antennas inside {7'd8, 7'd16, 7'd32, 7'd64});
    cause[INV_LAYERS] = ctrl.layers == '0 || 7'(ctrl.layers) > ctrl.antennas
        || ctrl.layers > max_layers;
    cause[INV_RANGE] = prb_first > prb_last || prb_last > PRB_W'(LAST_PRB);
    cause[INV_GROUP] = !(ctrl.group_prb inside {3'd1, 3'd2, 3'd4});
    cause[INV_SYMBOLS] = ctrl.symbols == '0 || ctrl.symbols > SYM_W'(MAX_SYMBOLS);
    cause[INV_ALIGN] = align_bits != '0 || ctrl.reserved3 || ctrl.reserved19
        || (range_word & RANGE_RESERVED) != '0;

    // subnormals read as zero, so a negative subnormal passes like a negative zero
    cause[INV_NOISE] = noise[FP_W-2-:FP_EXP_W] == FP_EXP_MAX
        || (noise[FP_W-1] && noise[FP_W-2-:FP_EXP_W] != '0);
    cause[INV_MODE] = (ctrl.dir == DIR_UL) ?
        !(ctrl.mode inside {MODE_MMSE, MODE_ZF}) : !(ctrl.mode inside {MODE_ZF, MODE_RZF});
  end

  // derived sizes
  always_comb begin
    planes = (PLANE_W + 1)'(1);
    if (ctrl.antennas == 7'd64) begin
      planes = (PLANE_W + 1)'(4);
    end else if (ctrl.antennas == 7'd32) begin
      planes = (PLANE_W + 1)'(2);
    end

    if (ctrl.layers <= LAYER_W'(1)) begin
      layers_pad = (LAYER_W + 1)'(1);
    end else if (ctrl.layers <= LAYER_W'(2)) begin
      layers_pad = (LAYER_W + 1)'(2);
    end else if (ctrl.layers <= LAYER_W'(4)) begin
      layers_pad = (LAYER_W + 1)'(4);
    end else if (ctrl.layers <= LAYER_W'(8)) begin
      layers_pad = (LAYER_W + 1)'(8);
    end else if (ctrl.layers <= LAYER_W'(16)) begin
      layers_pad = (LAYER_W + 1)'(16);
    end else begin
      layers_pad = (LAYER_W + 1)'(32);
    end
  end

  assign prb_count = (PRB_W + 1)'(prb_last) - (PRB_W + 1)'(prb_first) + (PRB_W + 1)'(1);
  assign prb_count_rounded = prb_count + (PRB_W + 1)'(ctrl.group_prb) - (PRB_W + 1)'(1);

  always_comb begin
    unique case (ctrl.group_prb)
      3'd2: groups = GROUP_W'(prb_count_rounded >> 1);
      3'd4: groups = GROUP_W'(prb_count_rounded >> 2);
      default: groups = GROUP_W'(prb_count_rounded);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      cause_r <= cause;
      job_r.epoch <= '0;
      job_r.dir <= ctrl.dir;
      job_r.mode <= mode_e'(ctrl.mode);
      job_r.antennas <= ctrl.antennas;
      job_r.planes <= planes;
      job_r.layers <= ctrl.layers;
      job_r.layers_pad <= layers_pad;
      job_r.prb_first <= prb_first;
      job_r.prb_last <= prb_last;
      job_r.group_prb <= ctrl.group_prb;
      job_r.groups <= groups;
      job_r.symbols <= ctrl.symbols;
      job_r.slot <= ctrl.slot;
      job_r.retry_max <= i_retry_max;
      job_r.noise <= noise;
      job_r.tag <= i_desc[8*OFS_TAG+:TAG_W];
      job_r.desc_addr <= i_desc_addr;
      job_r.h_addr <= h_addr;
      job_r.in_addr <= in_addr;
      job_r.out_addr <= out_addr;
      job_r.rec_addr <= rec_addr;
      job_r.ant_sym_stride <= ant_sym_stride;
      job_r.ant_plane_stride <= ant_plane_stride;
      job_r.lay_sym_stride <= lay_sym_stride;
    end
  end

  assign o_valid = valid_r;
  assign o_job   = job_r;
  assign o_cause = cause_r;

`ifndef SYNTHESIS
  valid_fields_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_cause == '0 |-> o_job.groups != '0
      && 32'(o_job.planes) * PLANE_ANT >= 32'(o_job.antennas)
      && o_job.layers_pad >= (LAYER_W + 1)'(o_job.layers)
      && o_job.layers_pad < (LAYER_W + 1)'(2) * (LAYER_W + 1)'(o_job.layers))
  else $error("sq_jobq_check: decoded sizes inconsistent with a valid descriptor");
`endif

endmodule
