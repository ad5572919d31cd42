  // array ports
  logic ch_rd_en;
  logic [CH_SLOT_W-1:0] ch_rd_slot;
  logic [CH_WORD_W-1:0] ch_rd_word;
  logic [SMP_DATA_W-1:0] ch_rd_data;
  logic [1:0] smp_rd_en;
  logic [1:0][SMP_ADDR_W-1:0] smp_rd_addr;
  logic [1:0][SMP_DATA_W-1:0] smp_rd_data;
  logic flt_wr_en;
  logic flt_wr_slot;
  logic [FLT_WORD_W-1:0] flt_wr_word;
  logic [SMP_DATA_W-1:0] flt_wr_data;
  logic [1:0] flt_rd_en;
  logic [1:0] flt_rd_slot;
  logic [1:0][FLT_WORD_W-1:0] flt_rd_word;
  logic [1:0][SMP_DATA_W-1:0] flt_rd_data;
  logic coef_valid;
  coef_t coef;
  logic coef_ready;
  logic gram_valid;
  gram_row_t gram;
  logic det_valid;
  det_drain_t det;
  logic norm_valid;
  norm_beat_t norm;
  logic pre_valid;
  pre_drain_t pre;

  sq_array #(
      .D(D)
  ) u_array (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_job(job),
      .i_term(term),
      .i_cmd_valid(cmd_valid),
      .i_cmd(cmd),
      .i_dl_cmd(cmd_dl),
      .o_cmd_ready(cmd_ready),
      .o_pass_done(pass_done),
      .o_ch_rd_en(ch_rd_en),
      .o_ch_rd_slot(ch_rd_slot),
      .o_ch_rd_word(ch_rd_word),
      .i_ch_rd_data(ch_rd_data),
      .o_smp_rd_en(smp_rd_en),
      .o_smp_rd_addr(smp_rd_addr),
      .i_smp_rd_data(smp_rd_data),
      .o_flt_wr_en(flt_wr_en),
      .o_flt_wr_slot(flt_wr_slot),
      .o_flt_wr_word(flt_wr_word),
      .o_flt_wr_data(flt_wr_data),
      .o_flt_rd_en(flt_rd_en),
      .o_flt_rd_slot(flt_rd_slot),
      .o_flt_rd_word(flt_rd_word),
      .i_flt_rd_data(flt_rd_data),
      .i_coef_valid(coef_valid),
      .i_coef(coef),
      .o_coef_ready(coef_ready),
      .o_gram_valid(gram_valid),
      .o_gram(gram),
      .o_det_valid(det_valid),
      .o_det(det),
      .o_norm_valid(norm_valid),
      .o_norm(norm),
      .o_pre_valid(pre_valid),
      .o_pre(pre),
      .o_idle(array_idle)
  );

  // buffer models with the fixed read latency of the buffer unit
  logic [SMP_DATA_W-1:0] ch_mem[CH_SLOTS][CH_SLOT_WORDS];
  logic [SMP_DATA_W-1:0] smp_mem[SMP_WORDS];
  logic [SMP_DATA_W-1:0] flt_mem[FLT_SLOTS][FLT_SLOT_WORDS];
  logic [HBUF_RD_LAT-1:0][SMP_DATA_W-1:0] ch_pipe;
  logic [HBUF_RD_LAT-1:0][1:0][SMP_DATA_W-1:0] smp_pipe;
  logic [HBUF_RD_LAT-1:0][1:0][SMP_DATA_W-1:0] flt_pipe;

  always_ff @(posedge clk) begin
    ch_pipe[0] <= ch_rd_en ? ch_mem[ch_rd_slot][ch_rd_word] : 'x;
    for (int p = 0; p < 2; p++) begin
      smp_pipe[0][p] <= smp_rd_en[p] ? smp_mem[smp_rd_addr[p]] : 'x;
      flt_pipe[0][p] <= flt_rd_en[p] ? flt_mem[flt_rd_slot[p]][flt_rd_word[p]] : 'x;
    end
    for (int i = 1; i < HBUF_RD_LAT; i++) begin
      ch_pipe[i]  <= ch_pipe[i-1];
      smp_pipe[i] <= smp_pipe[i-1];
      flt_pipe[i] <= flt_pipe[i-1];
    end
    if (flt_wr_en) begin
      flt_mem[flt_wr_slot][flt_wr_word] <= flt_wr_data;
    end
  end

  assign ch_rd_data  = ch_pipe[HBUF_RD_LAT-1];
  assign smp_rd_data = smp_pipe[HBUF_RD_LAT-1];
  assign flt_rd_data = flt_pipe[HBUF_RD_LAT-1];

  // uplink buffer layouts
  typedef struct {
    int re;
    int im;
  } cint_t;

  function automatic logic [CPLX16_W-1:0] pack16(cint_t v);
    return {v.im[15:0], v.re[15:0]};
  endfunction

  function automatic void put_chan(int slot, int ants, int layers, int a, int l, cint_t v);
    int word;
    int lane;
    if (ants == 8) begin
      word = l / 2;
      lane = 8 * (l % 2) + a;
    end else begin
      word = (a / 16) * layers + l;
      lane = a % 16;
    end
    ch_mem[slot][word][lane*CPLX16_W+:CPLX16_W] = pack16(v);
  endfunction

  // antenna a of element e of a run that starts at word base of the ring
  function automatic void put_sample(int base, int ants, int planes, int e, int a, cint_t v);
    int word;
    int lane;
    if (ants == 8) begin
      word = (base + e / 2) % int'(SMP_WORDS);
      lane = 8 * (e % 2) + a;
    end else begin
      word = (base + e * planes + a / 16) % int'(SMP_WORDS);
      lane = a % 16;
    end
    smp_mem[word][lane*CPLX16_W+:CPLX16_W] = pack16(v);
  endfunction
