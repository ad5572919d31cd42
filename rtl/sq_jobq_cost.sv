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

  localparam int unsigned COST_W = 24;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned CMP_W = SUM_W + 4;
  localparam int unsigned INV_CYC_W = 14;
  localparam int unsigned NUM_L = 1 << LAYER_W;
  localparam int unsigned STAGES = 7;
  localparam int unsigned GS_W = 6;
  localparam int unsigned TRI_W = 8;
  localparam int unsigned APPLY_W = 16;
  localparam int unsigned GF_W = 12;
  localparam int unsigned CHUNK_CYC_W = 10;
  localparam int unsigned SHAPES = 2 * 4 * NUM_L;
  localparam int unsigned Q = D / 2;
  // A UL chunk is one detection pass of 2D elements, a DL chunk one whole precoding window (16
  // elements at D = 16, 4 below it, twice that at N = 8), charged per group because a group whose
  // next group's filter is late ends in a window of its own.
  localparam int unsigned UL_CHUNK_SHIFT = $clog2(D / 2);
  localparam bit DL_FOLDED = D < 16;
  localparam int unsigned DL_GATE_CYCLES = 2 * (ARRAY_FLT_TAIL - 17);
  // a retry Gram pass can wait for the 16-beat drain of the pass before it
  localparam int unsigned RETRY_DRAIN = 16;

  // batch interval, 20 L up to 8 layers, ceil(75 L^2 ceil(L / 4) / 64) above
  localparam int unsigned COST_LANES = 4;
  localparam int unsigned BATCH_PER_LAYER = 20;
  localparam int unsigned BATCH_LANE_NUM = 75;
  localparam int unsigned BATCH_LANE_DEN = 64;

  // read-out, 2 L^2 + 60 ceil(L / 4) + 32 (UL) and 2 L^2 + 8 L + 112 + k U + 2 K (DL)
  localparam int unsigned UL_READOUT_PER_LANE_ROW = 60;
  localparam int unsigned UL_READOUT_LATENCY = 32;
  localparam int unsigned DL_READOUT_PER_LAYER = 8;
  localparam int unsigned DL_READOUT_LATENCY = 112;

  // Another lane count changes the batch interval and the read-out, which the tables would then
  // under-count, so the build stops instead.
  if (GJ_LANES != COST_LANES) begin : g_lanes_check
    $error("sq_jobq_cost: the cost tables are written for 4 Gauss-Jordan lanes");
  end

  typedef logic [NUM_L-1:0][INV_CYC_W-1:0] inv_table_t;
  typedef logic [SHAPES-1:0][INV_CYC_W-1:0] engine_table_t;
  typedef logic [SHAPES-1:0][GF_W-1:0] fixed_table_t;
  typedef logic [SHAPES-1:0][CHUNK_CYC_W-1:0] chunk_table_t;
  typedef logic [SHAPES-1:0][GF_W-1:0] retry_table_t;

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min2(input int a, input int b);
    return (a < b) ? a : b;
  endfunction

  // Gram term of one group, also the array cycles of a retry before its drain wait
  function automatic int gram_cycles(input int dir, input int n, input int l);
    int ants;
    int planes;
    int row_tiles;
    int gram_folds;
    int reduce;
    int words;
    int window;
    int layer_tiles;
    int drain_left;
    int cycles;
    ants   = min2(n, int'(PLANE_ANT));
    planes = n / ants;
    if (dir == 0) begin
      row_tiles = max2((l + int'(Q) - 1) / int'(Q), 1);
      gram_folds = (l > int'(Q)) ? row_tiles : 1;
      reduce = (l > int'(Q)) ? ants : ants / 4;
      words = (n == 8) ? (l + 1) / 2 : l;
      window = max2(max2(l, 4), reduce + max2(words - 4, 0));
      layer_tiles = (l <= int'(Q)) ? 1 : (l <= 2 * int'(Q)) ? 2 : 4;
      drain_left = max2(min2(l, int'(Q)) - 1, int'(D) / layer_tiles - 1 - (16 - ants));
      cycles = gram_folds * planes * window + max2(0, drain_left + 1 - planes * window);
    end else if (!DL_FOLDED) begin
      cycles = (l > 8) ? n : max2(planes * l, 16);
    end else begin
      row_tiles = max2((l + 1) / 2, 1);
      gram_folds = (l > int'(Q)) ? row_tiles : 1;
      reduce = (l > int'(Q)) ? ants : ants / 4;
      words = (n == 8) ? (l + 1) / 2 : l;
      window = max2(max2(l, 4), reduce + max2(words - 4, 0));
      cycles = (l > 8) ? 32 * row_tiles * planes : gram_folds * planes * window;
    end
    return cycles;
  endfunction

  // Gram, filter and gate cycles of one group, the same for every group of a job. The UL terms
  // follow the pass lengths of the array.
  function automatic int fixed_cycles(input int dir, input int n, input int l);
    int ants;
    int planes;
    int row_tiles;
    int flt_folds;
    int layer_tiles;
    int drain_left;
    int flt_window;
    int cycles;
    ants   = min2(n, int'(PLANE_ANT));
    planes = n / ants;
    cycles = gram_cycles(dir, n, l);
    if (dir == 0) begin
      row_tiles = max2((l + int'(Q) - 1) / int'(Q), 1);
      flt_folds = (n > 8 && int'(PLANE_ANT) > 2 * int'(D)) ?
          row_tiles * int'(PLANE_ANT) / (2 * int'(D)) : row_tiles;
      layer_tiles = (l <= int'(Q)) ? 1 : (l <= 2 * int'(Q)) ? 2 : 4;
      drain_left = max2(min2(l, int'(Q)) - 1, int'(D) / layer_tiles - 1 - (16 - ants));
      flt_window = (planes - 1) * min2(flt_folds * l, 16);
      cycles += flt_folds * planes * l + max2(0, drain_left + 1 - l);
      cycles += 2 * max2(0, int'(ARRAY_FLT_TAIL) - flt_window);
    end else if (!DL_FOLDED) begin
      cycles += 2 * ((planes - 1) * l + 16);
      cycles += int'(DL_GATE_CYCLES);
    end else begin
      // folded downlink filter: two column halves per row tile above N = 8
      row_tiles = max2((l + 1) / 2, 1);
      flt_folds = (n > 8) ? 2 * row_tiles : row_tiles;
      cycles += 2 * (flt_folds * l * planes + 1);
      cycles += int'(DL_GATE_CYCLES);
    end
    return cycles;
  endfunction

  // cycles of one chunk of elements
  function automatic int chunk_cycles(input int dir, input int n, input int l);
    int planes;
    planes = max2(n / int'(PLANE_ANT), 1);
    if (dir == 0) begin
      return ((l <= int'(Q)) ? 1 : (l <= 2 * int'(Q)) ? 2 : 4) * 16 * planes;
    end else if (!DL_FOLDED) begin
      return planes * 16;
    end
    return planes * max2(4 * l, 16);
  endfunction

  // Batch interval, at least that of the engine for L layers. Up to eight layers the interleaved
  // pipeline latency bounds it, above eight the lane beats per row.
  function automatic int batch_cycles(input int l);
    int lane_rows;
    lane_rows = (l + int'(COST_LANES) - 1) / int'(COST_LANES);
    if (l <= int'(MAX_UL_LAYERS)) begin
      return int'(BATCH_PER_LAYER) * l;
    end
    return (int'(BATCH_LANE_NUM) * l * l * lane_rows + int'(BATCH_LANE_DEN) - 1)
        / int'(BATCH_LANE_DEN);
  endfunction

  // Inversion cycles per group, the batch interval or the read-out, whichever is longer. The
  // read-out port stays on a group through both passes and the wait for its factors, in the
  // downlink its norm pass with two commands ahead and, above 8 layers, the previous write pass.
  function automatic int engine_cycles(input int dir, input int n, input int l);
    int planes;
    int lane_rows;
    int norm;
    int longest;
    int readout;
    planes = max2(n / int'(PLANE_ANT), 1);
    lane_rows = (l + int'(COST_LANES) - 1) / int'(COST_LANES);
    if (dir == 0) begin
      readout = 2 * l * l + int'(UL_READOUT_PER_LANE_ROW) * lane_rows + int'(UL_READOUT_LATENCY);
    end else begin
      if (!DL_FOLDED) begin
        norm = (planes - 1) * l + 16;
        longest = max2(norm, 16);
      end else begin
        norm = ((n > 8) ? 2 : 1) * ((l + 1) / 2) * l * planes + 1;
        longest = max2(norm, max2(4 * l, 16));
      end
      longest = max2(longest, gram_cycles(dir, n, l));
      readout = 2 * l * l + int'(DL_READOUT_PER_LAYER) * l + int'(DL_READOUT_LATENCY)
          + ((l > 8) ? 2 : 1) * norm + 2 * longest;
    end
    return max2(readout, batch_cycles(l));
  endfunction

  // array cycles of one retry
  function automatic int retry_cycles(input int dir, input int n, input int l);
    return gram_cycles(dir, n, l) + int'(RETRY_DRAIN);
  endfunction

  // Per-shape tables, entry dir * 128 + log2(N / 8) * 32 + L. Entries of shapes that fail the
  // field checks are filled too but never admitted.
  function automatic fixed_table_t fixed_table();
    fixed_table_t table_value;
    for (int dir = 0; dir < 2; dir++) begin
      for (int ant_class = 0; ant_class < 4; ant_class++) begin
        for (int l = 0; l < int'(NUM_L); l++) begin
          table_value[dir*4*NUM_L+ant_class*NUM_L+l] = GF_W'(fixed_cycles(dir, 8 << ant_class, l));
        end
      end
    end
    return table_value;
  endfunction

  function automatic chunk_table_t chunk_table();
    chunk_table_t table_value;
    for (int dir = 0; dir < 2; dir++) begin
      for (int ant_class = 0; ant_class < 4; ant_class++) begin
        for (int l = 0; l < int'(NUM_L); l++) begin
          table_value[dir*4*NUM_L+ant_class*NUM_L+l] =
              CHUNK_CYC_W'(chunk_cycles(dir, 8 << ant_class, l));
        end
      end
    end
    return table_value;
  endfunction

  function automatic engine_table_t engine_table();
    engine_table_t table_value;
    for (int dir = 0; dir < 2; dir++) begin
      for (int ant_class = 0; ant_class < 4; ant_class++) begin
        for (int l = 0; l < int'(NUM_L); l++) begin
          table_value[dir*4*NUM_L+ant_class*NUM_L+l] =
              INV_CYC_W'(engine_cycles(dir, 8 << ant_class, l));
        end
      end
    end
    return table_value;
  endfunction

  function automatic retry_table_t retry_table();
    retry_table_t table_value;
    for (int dir = 0; dir < 2; dir++) begin
      for (int ant_class = 0; ant_class < 4; ant_class++) begin
        for (int l = 0; l < int'(NUM_L); l++) begin
          table_value[dir*4*NUM_L+ant_class*NUM_L+l] = GF_W'(retry_cycles(dir, 8 << ant_class, l));
        end
      end
    end
    return table_value;
  endfunction

  function automatic inv_table_t inv_table();
    inv_table_t table_value;
    for (int l = 0; l < NUM_L; l++) begin
      table_value[l] = INV_CYC_W'(batch_cycles(l));
    end
    return table_value;
  endfunction

  // largest entry over the shapes that pass the field checks
  typedef enum int {
    TABLE_FIXED,
    TABLE_CHUNK,
    TABLE_ENGINE,
    TABLE_RETRY,
    TABLE_BATCH
  } table_e;

  function automatic int largest_entry(input table_e table_id);
    int largest;
    int entry;
    largest = 0;
    for (int dir = 0; dir < 2; dir++) begin
      for (int ant_class = 0; ant_class < 4; ant_class++) begin
        for (int l = 1; l <= ((dir == 0) ? int'(MAX_UL_LAYERS) : int'(MAX_DL_LAYERS)); l++) begin
          int n;
          n = 8 << ant_class;
          if (l <= n) begin
            unique case (table_id)
              TABLE_FIXED: entry = fixed_cycles(dir, n, l);
              TABLE_CHUNK: entry = chunk_cycles(dir, n, l);
              TABLE_ENGINE: entry = engine_cycles(dir, n, l);
              TABLE_RETRY: entry = retry_cycles(dir, n, l);
              default: entry = batch_cycles(l);
            endcase
            largest = max2(largest, entry);
          end
        end
      end
    end
    return largest;
  endfunction

  localparam int FIXED_LARGEST = largest_entry(TABLE_FIXED);
  localparam int CHUNK_LARGEST = largest_entry(TABLE_CHUNK);
  localparam int ENGINE_LARGEST = largest_entry(TABLE_ENGINE);
  localparam int RETRY_LARGEST = largest_entry(TABLE_RETRY);
  localparam int BATCH_LARGEST = largest_entry(TABLE_BATCH);

  // A truncated entry would under-count a job and admit it over budget, so the build stops
  // instead.
  if (FIXED_LARGEST >= 1 << GF_W || RETRY_LARGEST >= 1 << GF_W) begin : g_fixed_width_check
    $error("sq_jobq_cost: a Gram, filter or retry entry does not fit GF_W bits");
  end
  if (CHUNK_LARGEST >= 1 << CHUNK_CYC_W) begin : g_chunk_width_check
    $error("sq_jobq_cost: a chunk entry does not fit CHUNK_CYC_W bits");
  end
  if (ENGINE_LARGEST >= 1 << INV_CYC_W || BATCH_LARGEST >= 1 << INV_CYC_W) begin : g_inv_width_check
    $error("sq_jobq_cost: an inversion entry does not fit INV_CYC_W bits");
  end

  localparam inv_table_t INV_CYCLES = inv_table();
  localparam engine_table_t ENGINE_CYCLES = engine_table();
  localparam retry_table_t RETRY_CYCLES = retry_table();
  localparam fixed_table_t FIXED_CYCLES = fixed_table();
  localparam chunk_table_t CHUNK_CYCLES = chunk_table();

  logic [STAGES-1:0] stage_valid_r;

  // stage 1: shapes and table entries
  logic [1:0] group_shift;
  logic [1:0] ant_class;
  logic [2:0] last_group_prb;
  logic [1:0] prb_span_low;
  logic [$clog2(SHAPES)-1:0] shape;
  logic [1:0] s1_chunk_shift_r;
  logic [GROUP_W-1:0] s1_groups_r;
  logic [GS_W-1:0] s1_gs_full_r;
  logic [GS_W-1:0] s1_gs_last_r;
  logic [GF_W-1:0] s1_fixed_r;
  logic [CHUNK_CYC_W-1:0] s1_chunk_cycles_r;
  logic [INV_CYC_W-1:0] s1_inv_group_r;
  logic [INV_CYC_W-1:0] s1_inv_retry_r;
  logic [SLOT_ID_W-1:0] s1_slot_r;
  logic [RETRY_MAX_W-1:0] s1_retries_r;
  logic [GF_W-1:0] s1_retry_cycles_r;

  // stage 2: element chunks, inversion total
  logic [TRI_W-1:0] tri_full;
  logic [TRI_W-1:0] tri_last;
  logic [TRI_W-1:0] chunk_round;
  logic [GROUP_W-1:0] s2_groups_r;
  logic [TRI_W-1:0] s2_chunks_full_r;
  logic [TRI_W-1:0] s2_chunks_last_r;
  logic [CHUNK_CYC_W-1:0] s2_chunk_cycles_r;
  logic [GF_W-1:0] s2_fixed_r;
  logic [COST_W-1:0] s2_inv_total_r;
  logic [COST_W-1:0] s2_retry_array_r;
  logic [COST_W-1:0] s2_retry_inv_r;

  // stage 3: apply cycles
  logic [APPLY_W-1:0] s3_apply_full_r;
  logic [APPLY_W-1:0] s3_apply_last_r;
  logic [GF_W-1:0] s3_gram_filter_r;
  logic [GROUP_W-1:0] s3_groups_r;
  logic [COST_W-1:0] s3_inv_total_r;
  logic [COST_W-1:0] s3_retry_array_r;

  // stage 4: cycles per group
  logic [APPLY_W-1:0] s4_group_full_r;
  logic [APPLY_W-1:0] s4_group_last_r;
  logic [GROUP_W-1:0] s4_full_groups_r;
  logic [COST_W-1:0] s4_inv_total_r;
  logic [COST_W-1:0] s4_retry_array_r;

  // stages 5 and 6: job totals
  logic [COST_W-1:0] s5_full_total_r;
  logic [APPLY_W-1:0] s5_group_last_r;
  logic [COST_W-1:0] s5_inv_total_r;
  logic [COST_W-1:0] s5_retry_array_r;
  logic [COST_W-1:0] s6_array_total_r;
  logic [COST_W-1:0] s6_inv_total_r;

  // stage 7: sums with the slot
  logic slot_match;
  logic [SUM_W-1:0] s7_array_sum_r;
  logic [SUM_W-1:0] s7_inv_sum_r;
  logic [CMP_W-1:0] s7_limit_r;
  logic [COST_W-1:0] s7_array_total_r;
  logic [COST_W-1:0] s7_inv_total_r;

  // result, held until committed or flushed
  logic result_valid_r;
  logic refuse_r;
  logic admit;
  logic result_within_limit;
  logic [SUM_W-1:0] array_sum_r;
  logic [SUM_W-1:0] inv_sum_r;
  logic [CMP_W-1:0] limit_r;
  logic [COST_W-1:0] array_total_r;
  logic [COST_W-1:0] inv_total_r;

  // admitted slot
  logic have_slot_r;
  logic [SLOT_ID_W-1:0] slot_r;
  logic [SUM_W-1:0] acc_array_r;
  logic [SUM_W-1:0] acc_inv_r;
  logic [CMP_W-1:0] acc_limit_r;
  logic sums_within_limit;

  logic unused;
  assign unused = ^{i_job.epoch, i_job.mode, i_job.planes, i_job.layers_pad, i_job.prb_first[PRB_W-1:2],
      i_job.prb_last[PRB_W-1:2], i_job.noise, i_job.tag, i_job.desc_addr, i_job.h_addr,
      i_job.in_addr, i_job.out_addr, i_job.rec_addr, i_job.ant_sym_stride,
      i_job.ant_plane_stride, i_job.lay_sym_stride};

  // valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r  <= '0;
      result_valid_r <= 1'b0;
    end else if (i_flush) begin
      stage_valid_r  <= '0;
      result_valid_r <= 1'b0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], i_start};
      if (stage_valid_r[STAGES-1]) begin
        result_valid_r <= 1'b1;
      end else if (admit || i_start) begin
        result_valid_r <= 1'b0;
      end
    end
  end

  // stage 1
  always_comb begin
    unique case (i_job.group_prb)
      3'd2: group_shift = 2'd1;
      3'd4: group_shift = 2'd2;
      default: group_shift = 2'd0;
    endcase
    unique case (i_job.antennas)
      ANT_W'(16): ant_class = 2'd1;
      ANT_W'(32): ant_class = 2'd2;
      ANT_W'(64): ant_class = 2'd3;
      default: ant_class = 2'd0;
    endcase
  end

  // the last group keeps (last - first) mod G + 1 resource blocks
  assign prb_span_low = i_job.prb_last[1:0] - i_job.prb_first[1:0];
  assign last_group_prb = 3'(prb_span_low & (2'(i_job.group_prb) - 2'd1)) + 3'd1;
  assign shape = {i_job.dir, ant_class, i_job.layers};

  always_ff @(posedge i_clk) begin
    if (i_job.dir == DIR_UL) begin
      s1_chunk_shift_r <= 2'(UL_CHUNK_SHIFT);
    end else if (!DL_FOLDED) begin
      s1_chunk_shift_r <= (ant_class == 2'd0) ? 2'd3 : 2'd2;
    end else begin
      s1_chunk_shift_r <= (ant_class == 2'd0) ? 2'd1 : 2'd0;
    end
    s1_groups_r <= i_job.groups;
    s1_gs_full_r <= GS_W'(i_job.symbols) << group_shift;
    s1_gs_last_r <= GS_W'(i_job.symbols) * GS_W'(last_group_prb);
    s1_fixed_r <= FIXED_CYCLES[shape];
    s1_chunk_cycles_r <= CHUNK_CYCLES[shape];
    s1_inv_group_r <= ENGINE_CYCLES[shape];
    s1_slot_r <= i_job.slot;
  end

  // a job takes at most min(RETRY_MAX, n) retries
  always_ff @(posedge i_clk) begin
    s1_retries_r <= (GROUP_W'(i_job.retry_max) < i_job.groups) ? i_job.retry_max :
        RETRY_MAX_W'(i_job.groups);
    s1_retry_cycles_r <= RETRY_CYCLES[shape];
    s1_inv_retry_r <= INV_CYCLES[i_job.layers];
  end

  // stage 2: E = 12 G S, so a chunk of 4 << shift elements is ceil(3 G S >> shift)
  assign tri_full = TRI_W'(s1_gs_full_r) + (TRI_W'(s1_gs_full_r) << 1);
  assign tri_last = TRI_W'(s1_gs_last_r) + (TRI_W'(s1_gs_last_r) << 1);
  assign chunk_round = (TRI_W'(1) << s1_chunk_shift_r) - TRI_W'(1);

  always_ff @(posedge i_clk) begin
    s2_groups_r <= s1_groups_r;
    s2_chunks_full_r <= (tri_full + chunk_round) >> s1_chunk_shift_r;
    s2_chunks_last_r <= (tri_last + chunk_round) >> s1_chunk_shift_r;
    s2_chunk_cycles_r <= s1_chunk_cycles_r;
    s2_fixed_r <= s1_fixed_r;
    s2_inv_total_r <= COST_W'(s1_groups_r) * COST_W'(s1_inv_group_r);
    s2_retry_array_r <= COST_W'(s1_retries_r) * COST_W'(s1_retry_cycles_r);
    s2_retry_inv_r <= COST_W'(s1_retries_r) * COST_W'(s1_inv_retry_r);
  end

  // stage 3
  always_ff @(posedge i_clk) begin
    s3_apply_full_r <= APPLY_W'(s2_chunks_full_r) * APPLY_W'(s2_chunk_cycles_r);
    s3_apply_last_r <= APPLY_W'(s2_chunks_last_r) * APPLY_W'(s2_chunk_cycles_r);
    s3_gram_filter_r <= s2_fixed_r;
    s3_groups_r <= s2_groups_r;
    s3_inv_total_r <= s2_inv_total_r + s2_retry_inv_r;
    s3_retry_array_r <= s2_retry_array_r;
  end

  // stage 4
  always_ff @(posedge i_clk) begin
    s4_group_full_r  <= s3_apply_full_r + APPLY_W'(s3_gram_filter_r);
    s4_group_last_r  <= s3_apply_last_r + APPLY_W'(s3_gram_filter_r);
    s4_full_groups_r <= s3_groups_r - GROUP_W'(1);
    s4_inv_total_r   <= s3_inv_total_r;
    s4_retry_array_r <= s3_retry_array_r;
  end

  // stages 5 and 6: every group but the last is full
  always_ff @(posedge i_clk) begin
    s5_full_total_r  <= COST_W'(s4_full_groups_r) * COST_W'(s4_group_full_r);
    s5_group_last_r  <= s4_group_last_r;
    s5_inv_total_r   <= s4_inv_total_r;
    s5_retry_array_r <= s4_retry_array_r;
    s6_array_total_r <= s5_full_total_r + COST_W'(s5_group_last_r) + s5_retry_array_r;
    s6_inv_total_r   <= s5_inv_total_r;
  end

  // stage 7: a job of the same slot as the last admitted job adds to its sums
  assign slot_match = have_slot_r && s1_slot_r == slot_r;

  always_ff @(posedge i_clk) begin
    s7_array_sum_r <= (slot_match ? acc_array_r : '0) + SUM_W'(s6_array_total_r);
    s7_inv_sum_r <= (slot_match ? acc_inv_r : '0) + SUM_W'(s6_inv_total_r);
    s7_limit_r <= (CMP_W'(i_slot_len) << 3) + CMP_W'(i_slot_len);
    s7_array_total_r <= s6_array_total_r;
    s7_inv_total_r <= s6_inv_total_r;
  end

  // decision, two short adders deep
  always_ff @(posedge i_clk) begin
    if (stage_valid_r[STAGES-1]) begin
      refuse_r <= CMP_W'(s7_array_sum_r) * CMP_W'(10) > s7_limit_r
          || CMP_W'(s7_inv_sum_r) * CMP_W'(10) > s7_limit_r;
      array_sum_r <= s7_array_sum_r;
      inv_sum_r <= s7_inv_sum_r;
      limit_r <= s7_limit_r;
      array_total_r <= s7_array_total_r;
      inv_total_r <= s7_inv_total_r;
    end
  end

  // the result registers only ever load a consistent decision, which the proof relies on
  assign result_within_limit = (CMP_W'(array_sum_r) * CMP_W'(10) <= limit_r)
      && (CMP_W'(inv_sum_r) * CMP_W'(10) <= limit_r);
  assign admit = i_commit && result_valid_r && !refuse_r;

  // admitted sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_slot_r <= 1'b0;
      slot_r <= '0;
      acc_array_r <= '0;
      acc_inv_r <= '0;
      acc_limit_r <= '0;
    end else if (admit) begin
      have_slot_r <= 1'b1;
      slot_r <= s1_slot_r;
      acc_array_r <= array_sum_r;
      acc_inv_r <= inv_sum_r;
      acc_limit_r <= limit_r;
    end
  end

  assign sums_within_limit = (CMP_W'(acc_array_r) * CMP_W'(10) <= acc_limit_r)
      && (CMP_W'(acc_inv_r) * CMP_W'(10) <= acc_limit_r);

  assign o_valid = result_valid_r;
  assign o_refuse = refuse_r;
  assign o_array_cycles = array_total_r;
  assign o_inv_cycles = inv_total_r;

`ifndef SYNTHESIS
  start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> stage_valid_r == '0)
  else $error("sq_jobq_cost: new descriptor while one is being costed");

  job_stable_while_costing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |stage_valid_r || result_valid_r |-> $stable(
      i_job
  ))
  else $error("sq_jobq_cost: descriptor changed while being costed");

  commit_only_admitted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> result_valid_r && !refuse_r)
  else $error("sq_jobq_cost: commit of a refused or missing decision");

  admitted_sums_in_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> sums_within_limit)
  else $error("sq_jobq_cost: admitted sums exceed nine tenths of the slot");

  decision_consistent :
  assert property (@(posedge i_clk) !i_rst_n || !result_valid_r || refuse_r || result_within_limit)
  else $error("sq_jobq_cost: admission decision does not match its sums");

  sums_never_over_budget :
  assert property (@(posedge i_clk) !i_rst_n || sums_within_limit)
  else $error("sq_jobq_cost: admitted sums exceed nine tenths of the slot");

  retries_within_allowance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[0] |-> s1_retries_r <= i_job.retry_max && GROUP_W'(s1_retries_r) <= i_job.groups
      && (s1_retries_r == i_job.retry_max || GROUP_W'(s1_retries_r) == i_job.groups))
  else $error("sq_jobq_cost: retry count is not min(RETRY_MAX, groups)");
`endif

`ifdef FORMAL
  formal_decision_consistent :
  assert property (@(posedge i_clk) !i_rst_n || !result_valid_r || refuse_r || result_within_limit);

  formal_sums_never_over_budget :
  assert property (@(posedge i_clk) !i_rst_n || sums_within_limit);
`endif

endmodule
