module sq_post_round
  import sq_pkg::*;
#(
    parameter int unsigned ELEMS  = 2,
    parameter int unsigned LAYERS = MAX_UL_LAYERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic i_valid,
    input logic [GROUP_W-1:0] i_group,
    input logic [ELEM_W-1:0] i_elem,
    input logic [ELEMS-1:0] i_elem_valid,
    input logic i_pass_last,
    input logic [ELEMS*LAYERS-1:0][CPLX_ACC_W-1:0] i_values,
    input logic [LAYERS-1:0][SHIFT_W-1:0] i_shift,
    input logic [LAYERS-1:0] i_layer_used,

    output logic o_valid,
    output logic [GROUP_W-1:0] o_group,
    output logic [ELEM_W-1:0] o_elem,
    output logic [ELEMS-1:0] o_elem_valid,
    output logic o_pass_last,
    output logic [ELEMS*LAYERS-1:0][CPLX16_W-1:0] o_words,
    output logic o_idle
);

  localparam int unsigned PARTS = 2 * ELEMS * LAYERS;
  localparam int unsigned SUM_W = ACC_W + 1;
  localparam int unsigned WIDE_W = 64;
  localparam int signed SHIFT_ZERO = ACC_W;
  localparam int signed LEFT_CAP = SAMPLE_W;
  localparam logic signed [SAMPLE_W-1:0] SAT_POS = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAT_NEG = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [ELEM_W-1:0] elem;
    logic [ELEMS-1:0] elem_valid;
    logic pass_last;
  } beat_meta_t;

  beat_meta_t s1_meta_r;
  beat_meta_t s2_meta_r;
  logic s1_valid_r;
  logic s2_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_meta_r <= '{group: i_group, elem: i_elem, elem_valid: i_elem_valid, pass_last: i_pass_last};
    s2_meta_r <= s1_meta_r;
  end

  // real and imaginary parts of every layer of every element
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    localparam int unsigned LAYER = (part / 2) % LAYERS;
    localparam int unsigned WORD = part / 2;
    localparam int unsigned HALF = part % 2;

    logic signed [ACC_W-1:0] value;
    logic signed [SHIFT_W-1:0] shift;
    logic signed [SUM_W-1:0] rounded;
    logic signed [SUM_W-1:0] s1_sum_r;
    logic signed [SHIFT_W-1:0] s1_shift_r;
    logic s1_used_r;
    logic signed [WIDE_W-1:0] wide;
    logic signed [SAMPLE_W-1:0] result;

    assign value = i_values[WORD][HALF*ACC_W+:ACC_W];
    assign shift = i_shift[LAYER];

    // stage 1: add half of the dropped weight
    always_comb begin
      if (shift > 0 && shift < SHIFT_W'(SHIFT_ZERO)) begin
        rounded = SUM_W'(value) + (SUM_W'(1) <<< (shift - 1'b1));
      end else begin
        rounded = SUM_W'(value);
      end
    end

    always_ff @(posedge i_clk) begin
      s1_sum_r   <= rounded;
      s1_shift_r <= shift;
      s1_used_r  <= i_layer_used[LAYER];
    end

    // stage 2: shift and saturate
    always_comb begin
      if (s1_shift_r >= SHIFT_W'(SHIFT_ZERO)) begin
        wide = '0;
      end else if (s1_shift_r >= 0) begin
        wide = WIDE_W'(s1_sum_r >>> s1_shift_r);
      end else if (-s1_shift_r >= SHIFT_W'(LEFT_CAP)) begin
        wide = s1_sum_r == '0 ? '0 : s1_sum_r < 0 ? WIDE_W'(SAT_NEG) : WIDE_W'(SAT_POS);
      end else begin
        wide = WIDE_W'(s1_sum_r) <<< (-s1_shift_r);
      end
      if (!s1_used_r) begin
        result = '0;
      end else if (wide > WIDE_W'(SAT_POS)) begin
        result = SAT_POS;
      end else if (wide < WIDE_W'(SAT_NEG)) begin
        result = SAT_NEG;
      end else begin
        result = SAMPLE_W'(wide);
      end
    end

    always_ff @(posedge i_clk) begin
      o_words[WORD][HALF*SAMPLE_W+:SAMPLE_W] <= result;
    end
  end

  assign o_valid = s2_valid_r;
  assign o_group = s2_meta_r.group;
  assign o_elem = s2_meta_r.elem;
  assign o_elem_valid = s2_meta_r.elem_valid;
  assign o_pass_last = s2_meta_r.pass_last;
  assign o_idle = !s1_valid_r && !s2_valid_r;

`ifndef SYNTHESIS
  latency_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_valid |-> ##POST_ROUND_LAT o_valid)
  else $error("sq_post_round result missing at POST_ROUND_LAT");
  no_spurious_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
      i_valid, POST_ROUND_LAT
  ))
  else $error("sq_post_round result without input");
`endif

endmodule
