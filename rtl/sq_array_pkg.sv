package sq_array_pkg;

  import sq_pkg::*;

  // pipeline taps, counted from the sequencer output register
  localparam int unsigned DET_PLANE_SLOTS = 16;
  localparam int unsigned GRAM_LEAD = 4;
  localparam int unsigned OP_TAP = HBUF_RD_LAT + DET_PLANE_SLOTS;
  localparam int unsigned CH_TAP = OP_TAP - HBUF_RD_LAT - GRAM_LEAD;
  localparam int unsigned FLT_DELAY = GRAM_LEAD;
  localparam int unsigned CELL_STAGES = 4;
  localparam int unsigned DRAIN_TAP = OP_TAP + CELL_STAGES - 1;
  localparam int unsigned FLT_DRAIN_LAT = 3;

  localparam int unsigned MAX_PASS_ELEMS = 32;
  localparam int unsigned MAX_ROWS = MAX_UL_LAYERS;
  localparam int unsigned FOLD_W = 5;
  localparam int unsigned BEAT_W = 5;
  localparam int unsigned SLOT_CNT_W = 7;
  localparam int unsigned INDEX_W = 4;
  localparam int unsigned QUAD_W = 3;
  localparam int unsigned NO_NEXT_QUAD = 4;
  localparam int unsigned RING_W = 4;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned PRE_SLOTS = 16;

  // one plane word, a complex lane per antenna
  typedef logic [PLANE_ANT-1:0][CPLX16_W-1:0] arr_lanes_t;

  typedef struct packed {
    logic [1:0] smp_en;
    logic [1:0][SMP_ADDR_W-1:0] smp_addr;
    logic [1:0] flt_en;
    logic [1:0] flt_slot;
    logic [1:0][FLT_WORD_W-1:0] flt_word;
    logic bank;
    logic [INDEX_W-1:0] index;
    logic n8;
    logic pre;
    logic [1:0][LANE_W-1:0] lane;
  } arr_det_rd_t;

  typedef struct packed {
    logic en;
    logic gram;
    logic [CH_SLOT_W-1:0] slot;
    logic [CH_WORD_W-1:0] word;
    logic bank;
    logic [INDEX_W-1:0] index;
    logic n8;
    logic early;
  } arr_ch_rd_t;

  typedef struct packed {
    logic valid;
    logic acc;
    logic first;
    logic last;
    logic cmd_last;
    phase_e phase;
    logic [EPOCH_W-1:0] epoch;
    logic retry;
    logic [GROUP_W-1:0] group;
    logic [GROUP_W-1:0] group_next;
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [ELEM_W-1:0] elem_first;
    logic [ELEM_W-1:0] elem_count;
    logic [QUAD_W-1:0] quad_next;
    logic [MAX_PASS_ELEMS-1:0] elem_valid;
    logic [INDEX_W-1:0] index;
    logic bank;
    logic [FLT_WORD_W-1:0] flt_base;
    logic n8;
    logic [LAYER_W-1:0] layers;
    logic [FOLD_W-1:0] fold;
    logic fold_last;
    logic tiled;
    logic [1:0] tile_shift;
    logic [LAYER_W-1:0] row_base;
    logic col_fold;
    logic half;
    logic flt_write;
    logic [BEAT_W-1:0] beats;
    phase_e cmd_phase;
    logic wide;
    logic [PLANE_W-1:0] dl_plane;
  } arr_op_t;

endpackage
