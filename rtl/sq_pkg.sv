package sq_pkg;

  // radio limits
  localparam int unsigned MAX_ANT = 64;
  localparam int unsigned MAX_UL_LAYERS = 8;
  localparam int unsigned MAX_DL_LAYERS = 16;
  localparam int unsigned MAX_LAYERS = 16;
  localparam int unsigned PLANE_ANT = 16;
  localparam int unsigned MAX_PLANES = 4;
  localparam int unsigned NUM_PRB = 273;
  localparam int unsigned SC_PER_PRB = 12;
  localparam int unsigned MAX_SYMBOLS = 14;
  localparam int unsigned MAX_GROUP_PRB = 4;
  localparam int unsigned MAX_GROUP_ELEMS = SC_PER_PRB * MAX_GROUP_PRB * MAX_SYMBOLS;

  localparam int unsigned ANT_W = 7;
  localparam int unsigned LAYER_W = 5;
  localparam int unsigned LAYER_IDX_W = 4;
  localparam int unsigned PRB_W = 9;
  localparam int unsigned GROUP_W = 9;
  localparam int unsigned GSIZE_W = 3;
  localparam int unsigned SYM_W = 4;
  localparam int unsigned ELEM_W = 10;
  localparam int unsigned PLANE_W = 2;
  localparam int unsigned SLOT_ID_W = 8;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned RETRY_MAX_W = 9;

  // bus widths
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned DESC_DATA_W = 256;
  localparam int unsigned DESC_ID_W = 1;
  localparam int unsigned SMP_DATA_W = 512;
  localparam int unsigned SMP_STRB_W = SMP_DATA_W / 8;
  localparam int unsigned SMP_ID_W = 5;
  localparam int unsigned SMP_RD_TAGS = 32;
  localparam int unsigned SMP_WR_TAGS = 16;
  localparam int unsigned MAX_BURST_BEATS = 16;
  // write beats queued in each sample manager, so that one stalled W channel does not hold the
  // beat stream of the other
  localparam int unsigned SMP_W_DEPTH = 16;
  // acknowledgement ring of sq_dma_wr and group table of sq_post
  localparam int unsigned WR_ACK_ENTRIES = 16;
  localparam int unsigned REC_TABLE_ENTRIES = 16;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BEAT_BYTES = SMP_DATA_W / 8;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = $clog2(PAGE_BYTES);
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  // normal non-cacheable bufferable
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0011;

  // read fetch table, a reference is the kind bit and the entry index
  localparam int unsigned FETCH_CHAN_ENTRIES = 16;
  localparam int unsigned FETCH_SMP_ENTRIES = 32;
  localparam int unsigned FETCH_REF_W = 1 + $clog2(FETCH_SMP_ENTRIES);

  // buffers
  localparam int unsigned CH_SLOTS = 16;
  localparam int unsigned CH_SLOT_W = 4;
  localparam int unsigned CH_SLOT_WORDS = 64;
  localparam int unsigned CH_WORD_W = 6;
  localparam int unsigned SMP_WORDS = 768;
  localparam int unsigned SMP_ADDR_W = 10;
  localparam int unsigned FLT_SLOTS = 2;
  localparam int unsigned FLT_SLOT_WORDS = 64;
  localparam int unsigned FLT_WORD_W = 6;
  localparam int unsigned HBUF_RD_LAT = 2;
  localparam int unsigned OUT_CREDITS = 4;
  // a precoding command drains 16 lines in 16 cycles, which four credits cannot cover over the
  // credit loop of about 80 cycles
  localparam int unsigned DL_OUT_CREDITS = 8;
  // Filter-store gate count loaded as the last slot of a filter command issues. It reaches 1 in
  // the first cycle in which a read finds row 0 of the last plane written, and row k can be read
  // k cycles after row 0, so the last row of a plane comes L - 1 cycles later than this.
  localparam int unsigned ARRAY_FLT_TAIL = HBUF_RD_LAT + 25;

  // gauss-jordan
  localparam int unsigned MAT_SLOTS = 8;
  localparam int unsigned MAT_SLOT_W = 3;
  localparam int unsigned MAT_DIM_W = 5;
  localparam int unsigned MAT_IDX_W = 4;
  localparam int unsigned GTAG_W = 8;

  // binary32 operator latencies
  localparam int unsigned FP_MUL_LAT = 3;
  localparam int unsigned FP_ADD_LAT = 3;
  localparam int unsigned FP_CMSUB_LAT = FP_MUL_LAT + 2 * FP_ADD_LAT;
  localparam int unsigned FP_RECIP_LAT = 1 + 2 * (2 * FP_MUL_LAT + FP_ADD_LAT);
  localparam int unsigned FP_RSQRT_LAT = 1 + 2 * (4 * FP_MUL_LAT + FP_ADD_LAT);
  localparam int unsigned FP_MAG2_LAT = FP_MUL_LAT + FP_ADD_LAT;

  // shared operator unit, request accepted to response valid
  localparam int unsigned FPU_ADD_LAT = FP_ADD_LAT + 2;
  localparam int unsigned FPU_MUL_LAT = FP_MUL_LAT + 2;
  localparam int unsigned FPU_RECIP_LAT = FP_RECIP_LAT + 2;
  localparam int unsigned FPU_RSQRT_LAT = FP_RSQRT_LAT + 2;
  localparam int unsigned FPU_MAG2_LAT = FP_MAG2_LAT + 2;
  localparam int unsigned FPU_MAX_LAT = FPU_RSQRT_LAT;

  // fixed point to binary32, and the output rounding of sq_post
  localparam int unsigned CVT_FIX2F_LAT = 3;
  localparam int unsigned POST_ROUND_LAT = 2;

  // array values
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned ACC_W = 48;
  localparam int unsigned CPLX16_W = 2 * SAMPLE_W;
  localparam int unsigned CPLX_ACC_W = 2 * ACC_W;
  localparam int unsigned FP_W = 32;
  localparam int unsigned CPLX_FP_W = 2 * FP_W;
  localparam int unsigned SHIFT_W = 8;

  // binary32 fields
  localparam int unsigned FP_EXP_W = 8;
  localparam int unsigned FP_FRAC_W = 23;
  localparam int unsigned FP_MANT_W = FP_FRAC_W + 1;
  localparam int unsigned FP_BIAS = 127;
  localparam logic [FP_EXP_W-1:0] FP_EXP_MAX = 8'hff;
  // largest biased exponent of a finite value
  localparam int FP_EXP_MAX_FINITE = int'(FP_EXP_MAX) - 1;
  localparam int unsigned FP_SEED_IDX_W = 7;
  localparam int unsigned FP_SEED_W = 8;

  // binary32 constants
  localparam logic [FP_W-1:0] FP_ZERO = 32'h0000_0000;
  localparam logic [FP_W-1:0] FP_ONE = 32'h3f80_0000;
  localparam logic [FP_W-1:0] FP_TWO = 32'h4000_0000;
  localparam logic [FP_W-1:0] FP_QNAN = 32'h7fc0_0000;
  localparam logic [FP_W-1:0] FP_POS_INF = 32'h7f80_0000;

  // register map (byte offsets)
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RING_TAIL = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_SLOT_LEN = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_PIVOT_THRESH = 12'h02c;
  localparam logic [APB_ADDR_W-1:0] REG_RETRY_LOAD = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_MMSE_FLOOR = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_REF_FLOOR = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_RETRY_MAX = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_TAG = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_STATUS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CODE = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_CYCLES = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE = 12'h080;

  localparam logic [31:0] ID_VALUE = 32'h5351_0100;
  localparam logic [31:0] SLOT_LEN_RESET = 32'd184320;
  localparam logic [31:0] PIVOT_THRESH_RESET = 32'h3380_0000;
  localparam logic [31:0] RETRY_LOAD_RESET = 32'h3c00_0000;
  localparam logic [31:0] MMSE_FLOOR_RESET = 32'h3580_0000;
  localparam logic [31:0] REF_FLOOR_RESET = 32'h2f80_0000;
  localparam logic [RETRY_MAX_W-1:0] RETRY_MAX_RESET = 9'd511;

  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_ABORT_BIT = 1;
  localparam int unsigned STATUS_IDLE_BIT = 0;
  localparam int unsigned STATUS_BUSY_BIT = 1;
  localparam int unsigned STATUS_HALTED_BIT = 2;
  localparam int unsigned IRQ_DONE_BIT = 0;
  localparam int unsigned IRQ_FAIL_BIT = 1;
  localparam int unsigned IRQ_HALT_BIT = 2;
  localparam int unsigned IRQ_W = 3;

  // descriptor ring
  localparam int unsigned RING_SIZE_W = 5;
  localparam int unsigned RING_SIZE_MAX = 15;
  localparam int unsigned RING_INDEX_W = 16;

  // descriptor
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned REC_BYTES = 128;
  localparam int unsigned REC_BEATS = REC_BYTES / BEAT_BYTES;

  typedef enum logic {
    DIR_UL = 1'b0,
    DIR_DL = 1'b1
  } dir_e;

  typedef enum logic [1:0] {
    MODE_MMSE = 2'd0,
    MODE_ZF   = 2'd1,
    MODE_RZF  = 2'd2
  } mode_e;

  typedef enum logic [7:0] {
    ST_PENDING = 8'd0,
    ST_DONE = 8'd1,
    ST_INVALID = 8'd2,
    ST_REFUSED = 8'd3,
    ST_BUS_ERROR = 8'd4,
    ST_ABORTED = 8'd5
  } status_e;

  typedef enum logic [3:0] {
    CH_NONE = 4'd0,
    CH_CHAN_READ = 4'd1,
    CH_SMP_READ = 4'd2,
    CH_SMP_WRITE = 4'd3,
    CH_REC_WRITE = 4'd4,
    CH_DESC_READ = 4'd5,
    CH_DESC_WRITE = 4'd6
  } err_chan_e;

  // invalid-field cause bits of the status word
  localparam int unsigned INV_ANT = 0;
  localparam int unsigned INV_LAYERS = 1;
  localparam int unsigned INV_RANGE = 2;
  localparam int unsigned INV_GROUP = 3;
  localparam int unsigned INV_SYMBOLS = 4;
  localparam int unsigned INV_ALIGN = 5;
  localparam int unsigned INV_NOISE = 6;
  localparam int unsigned INV_MODE = 7;
  localparam int unsigned INV_W = 8;

  // record flags
  localparam int unsigned RF_RETRIED = 0;
  localparam int unsigned RF_SINGULAR = 1;
  localparam int unsigned RF_REF_FLOOR = 2;
  localparam int unsigned RF_LAYER_FLOOR = 3;
  localparam int unsigned RF_SINR_SAT = 4;
  localparam int unsigned RF_RETRY_DENIED = 5;
  localparam int unsigned RF_W = 8;

  // group record in memory, last byte first
  localparam int unsigned REC_GROUP_W = 16;
  localparam int unsigned REC_ZERO_WORDS = 8;

  typedef struct packed {
    logic [MAX_LAYERS-1:0][FP_W-1:0] value;  // 0x40
    logic [REC_ZERO_WORDS-1:0][FP_W-1:0] zero;  // 0x20
    logic [MAX_LAYERS-1:0][SHIFT_W-1:0] shift;  // 0x10
    logic [FP_W-MAX_LAYERS-1:0] mask_pad;
    logic [MAX_LAYERS-1:0] floor_mask;  // 0x0c
    logic [TAG_W-1:0] tag;  // 0x08
    logic [FP_W-1:0] lambda;  // 0x04
    logic [RF_W-1:0] flags;
    status_e status;
    logic [REC_GROUP_W-1:0] group;  // 0x00
  } record_t;

  typedef struct packed {
    logic [SLOT_ID_W-1:0] slot;
    logic [SYM_W-1:0] symbols;
    logic reserved19;
    logic [GSIZE_W-1:0] group_prb;
    logic [LAYER_W-1:0] layers;
    logic [ANT_W-1:0] antennas;
    logic reserved3;
    logic [1:0] mode;
    logic dir;
  } desc_ctrl_t;

  // job as decoded by the job queue, held for the whole job
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic dir;
    mode_e mode;
    logic [ANT_W-1:0] antennas;
    logic [PLANE_W:0] planes;
    logic [LAYER_W-1:0] layers;
    logic [LAYER_W:0] layers_pad;
    logic [PRB_W-1:0] prb_first;
    logic [PRB_W-1:0] prb_last;
    logic [GSIZE_W-1:0] group_prb;
    logic [GROUP_W-1:0] groups;
    logic [SYM_W-1:0] symbols;
    logic [SLOT_ID_W-1:0] slot;
    logic [RETRY_MAX_W-1:0] retry_max;
    logic [FP_W-1:0] noise;
    logic [TAG_W-1:0] tag;
    logic [ADDR_W-1:0] desc_addr;
    logic [ADDR_W-1:0] h_addr;
    logic [ADDR_W-1:0] in_addr;
    logic [ADDR_W-1:0] out_addr;
    logic [ADDR_W-1:0] rec_addr;
    logic [31:0] ant_sym_stride;
    logic [31:0] ant_plane_stride;
    logic [31:0] lay_sym_stride;
  } job_t;

  // software-visible configuration
  typedef struct packed {
    logic enable;
    logic [ADDR_W-1:0] ring_base;
    logic [RING_SIZE_W-1:0] ring_size_log2;
    logic [RING_INDEX_W-1:0] ring_head;
    logic [31:0] slot_len;
    logic [FP_W-1:0] pivot_thresh;
    logic [FP_W-1:0] retry_load;
    logic [FP_W-1:0] mmse_floor;
    logic [FP_W-1:0] ref_floor;
    logic [RETRY_MAX_W-1:0] retry_max;
  } cfg_t;

  typedef struct packed {
    logic [RING_INDEX_W-1:0] ring_tail;
    logic busy;
    logic halted;
    logic idle;
  } jobq_stat_t;

  // end of a job or a ring halt, one-cycle valid
  typedef struct packed {
    logic valid;
    logic done;
    logic fail;
    logic halt;
    logic [TAG_W-1:0] tag;
    logic [31:0] status_word;
    logic [31:0] err_code;
    logic [ADDR_W-1:0] err_addr;
    logic [31:0] job_cycles;
  } job_report_t;

  // bus error seen by the sample managers, one-cycle valid
  typedef struct packed {
    logic valid;
    err_chan_e chan;
    logic [1:0] resp;
    logic [ADDR_W-1:0] addr;
  } dma_err_t;

  // per-cycle events counted by the register block
  typedef enum logic [2:0] {
    PH_IDLE = 3'd0,
    PH_GRAM = 3'd1,
    PH_FILTER = 3'd2,
    PH_DETECT = 3'd3,
    PH_DL_GRAM = 3'd4,
    PH_DL_FILTER = 3'd5,
    PH_PRECODE = 3'd6
  } phase_e;

  typedef struct packed {
    phase_e array_phase;
    logic [2:0] gj_lanes_busy;
    logic retry;
    logic read_starved;
    logic out_backpressure;
  } perf_t;

  // fetch requests from the scheduler to the DMA
  typedef enum logic {
    FETCH_CHAN = 1'b0,
    FETCH_SMP  = 1'b1
  } fetch_kind_e;

  typedef struct packed {
    fetch_kind_e kind;
    logic [GROUP_W-1:0] group;
    logic [SYM_W-1:0] symbol;
    logic [CH_SLOT_W-1:0] ch_slot;
    logic [SMP_ADDR_W-1:0] smp_base;
  } fetch_req_t;

  // beat landing from the DMA into the buffers
  typedef enum logic {
    HBUF_CHAN = 1'b0,
    HBUF_SMP  = 1'b1
  } hbuf_sel_e;

  typedef struct packed {
    hbuf_sel_e sel;
    logic [SMP_ADDR_W-1:0] addr;
    logic [SMP_DATA_W-1:0] data;
  } hbuf_wr_t;

  // output writes from the packer to the DMA
  typedef enum logic {
    WR_SAMPLES = 1'b0,
    WR_RECORD  = 1'b1
  } wr_kind_e;

  typedef struct packed {
    wr_kind_e kind;
    logic [GROUP_W-1:0] group;
    logic group_last;
    logic [ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
  } wr_req_t;

  typedef struct packed {
    logic [SMP_DATA_W-1:0] data;
    logic [SMP_STRB_W-1:0] strb;
    logic last;
  } wr_beat_t;

  // tag payload of a write burst in a sample manager, returned with its response
  typedef struct packed {
    wr_kind_e kind;
    logic [GROUP_W-1:0] entry;
  } wr_info_t;

  // write acknowledgements from the DMA to the packer
  typedef struct packed {
    logic valid;
    wr_kind_e kind;
    logic [GROUP_W-1:0] group;
    logic [1:0] resp;
  } wr_ack_t;

  // scheduler command to the array
  typedef struct packed {
    phase_e phase;
    logic [EPOCH_W-1:0] epoch;
    logic retry;
    logic [GROUP_W-1:0] group;
    logic [CH_SLOT_W-1:0] ch_slot;
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [GROUP_W-1:0] group_next;
    logic [ELEM_W-1:0] elem_first;
    logic [ELEM_W-1:0] elem_count;
    logic [ELEM_W-1:0] elem_count_next;
    logic [SMP_ADDR_W-1:0] smp_base;
    logic [SMP_ADDR_W-1:0] smp_base_next;
  } array_cmd_t;

  // command completion, plus the phase that owns the array issue slot in every cycle
  typedef struct packed {
    logic valid;
    phase_e phase;
    logic [GROUP_W-1:0] group;
    logic [ELEM_W-1:0] elem_count;
    phase_e owner;
  } pass_done_t;

  // gram drain, one matrix row per cycle
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic retry;
    logic [GROUP_W-1:0] group;
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [MAT_IDX_W-1:0] row;
    logic last;
    logic [MAX_LAYERS-1:0][CPLX_ACC_W-1:0] values;
  } gram_row_t;

  // detection drain, two elements of up to eight layers per cycle
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [GROUP_W-1:0] group;
    logic [ELEM_W-1:0] elem;
    logic [1:0] elem_valid;
    logic pass_last;
    logic [MAX_LAYERS-1:0][CPLX_ACC_W-1:0] values;
  } det_drain_t;

  // matrix handed to the inversion engine
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [GTAG_W-1:0] tag;
    logic [GROUP_W-1:0] group;
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [MAT_DIM_W-1:0] dim;
    logic retry;
    logic singular;
    logic ref_floor;
    logic [FP_W-1:0] thresh;
    logic [FP_W-1:0] lambda;
  } gj_mat_t;

  typedef struct packed {
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [MAT_IDX_W-1:0] row;
    logic [MAT_IDX_W-1:0] col;
    logic [CPLX_FP_W-1:0] value;
    logic last;
  } gj_elem_t;

  // inverse read out in row-major order, pass 0 to the factor unit and pass 1 to conversion
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [GTAG_W-1:0] tag;
    logic [GROUP_W-1:0] group;
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [MAT_DIM_W-1:0] dim;
    logic [MAT_IDX_W-1:0] row;
    logic [MAT_IDX_W-1:0] col;
    logic [CPLX_FP_W-1:0] value;
    logic row_last;
    logic last;
    logic retried;
    logic singular;
    logic ref_floor;
    logic [FP_W-1:0] lambda;
  } gj_rd_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [MAT_SLOT_W-1:0] mat_slot;
  } gj_retry_t;

  // per-layer factors from the factor unit to conversion
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [MAT_IDX_W-1:0] row;
    logic last;
    logic [FP_W-1:0] scale;
    logic signed [SHIFT_W-1:0] filter_exp;
  } factor_t;

  // filter coefficients B' from conversion into the array
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [MAT_IDX_W-1:0] row;
    logic [MAT_IDX_W-1:0] col;
    logic [CPLX16_W-1:0] value;
    logic signed [SHIFT_W-1:0] row_shift;
    logic last;
  } coef_t;

  // downlink
  localparam int unsigned DL_MIN_LAYER_SLOTS = 4;
  localparam int unsigned DL_OUT_SHIFT = 15;
  localparam int unsigned DL_TABLE_GROUPS = 8;
  localparam int unsigned NORM_KEEP_BITS = 15;
  localparam int unsigned NORM_EXP_W = 6;
  localparam int unsigned NORM_ENERGY_W = 36;

  typedef enum logic {
    DLF_NORM  = 1'b0,
    DLF_WRITE = 1'b1
  } dl_flt_pass_e;

  // downlink fields that travel beside an array command
  typedef struct packed {
    dl_flt_pass_e flt_pass;
    logic [PLANE_W-1:0] plane;
  } array_dl_cmd_t;

  // norm pass drain, one word (plane, layer) per cycle
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [GROUP_W-1:0] group;
    logic [PLANE_W-1:0] plane;
    logic [MAT_IDX_W-1:0] layer;
    logic last;
    logic [NORM_EXP_W-1:0] exp;
    logic signed [SHIFT_W-1:0] coef_exp;
    logic [NORM_ENERGY_W-1:0] energy;
  } norm_beat_t;

  // precoding drain, one 64-byte line of z per cycle
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [GROUP_W-1:0] group;
    logic [PLANE_W-1:0] plane;
    logic [ELEM_W-1:0] elem;
    logic [1:0] elem_valid;
    logic pass_last;
    logic [PLANE_ANT-1:0][CPLX_ACC_W-1:0] values;
  } pre_drain_t;

  // write-pass filter shift of one layer, conversion to the record
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [MAT_IDX_W-1:0] row;
    logic last;
    logic signed [SHIFT_W-1:0] shift;
  } dl_shift_t;

  // largest gram diagonal of a matrix slot, conversion to the column-scale floor
  typedef struct packed {
    logic [MAT_SLOT_W-1:0] mat_slot;
    logic [GROUP_W-1:0] group;
    logic [FP_W-1:0] dmax;
  } dl_dmax_t;

  // downlink record fields kept per group until the record is issued
  typedef struct packed {
    logic [RF_W-1:0] flags;
    logic [FP_W-1:0] lambda;
    logic [MAX_DL_LAYERS-1:0] floor_mask;
    logic [MAX_DL_LAYERS-1:0][SHIFT_W-1:0] shift;
  } dl_rec_fields_t;

  // shared binary32 operator port
  typedef enum logic [2:0] {
    FOP_ADD   = 3'd0,
    FOP_SUB   = 3'd1,
    FOP_MUL   = 3'd2,
    FOP_RECIP = 3'd3,
    FOP_RSQRT = 3'd4,
    FOP_MAG2  = 3'd5
  } fop_e;

  localparam int unsigned FPU_TAG_W = 8;
  localparam int unsigned FPU_CLIENTS = 2;

  typedef struct packed {
    fop_e op;
    logic [FPU_TAG_W-1:0] tag;
    logic [FP_W-1:0] a;
    logic [FP_W-1:0] b;
  } fpu_req_t;

  typedef struct packed {
    logic valid;
    logic [FPU_TAG_W-1:0] tag;
    logic [FP_W-1:0] y;
  } fpu_rsp_t;

  // binary32 compare of the numerics chapter, with subnormals read as zeros of their sign and
  // nan unordered
  function automatic logic [FP_W-1:0] fp_flush(input logic [FP_W-1:0] x);
    return x[FP_W-2-:FP_EXP_W] == '0 ? {x[FP_W-1], {(FP_W - 1) {1'b0}}} : x;
  endfunction

  // the sign bit takes no part in the test
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp_is_nan(input logic [FP_W-1:0] x);
    return x[FP_W-2-:FP_EXP_W] == FP_EXP_MAX && x[FP_FRAC_W-1:0] != '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic fp_le(input logic [FP_W-1:0] a, input logic [FP_W-1:0] b);
    logic [FP_W-1:0] a_key;
    logic [FP_W-1:0] b_key;
    a_key = a[FP_W-2-:FP_EXP_W] == '0 ? 32'h8000_0000 : (a[FP_W-1] ? ~a : {1'b1, a[FP_W-2:0]});
    b_key = b[FP_W-2-:FP_EXP_W] == '0 ? 32'h8000_0000 : (b[FP_W-1] ? ~b : {1'b1, b[FP_W-2:0]});
    return !fp_is_nan(a) && !fp_is_nan(b) && a_key <= b_key;
  endfunction

  function automatic logic fp_lt(input logic [FP_W-1:0] a, input logic [FP_W-1:0] b);
    return fp_le(a, b) && !fp_le(b, a);
  endfunction

endpackage
