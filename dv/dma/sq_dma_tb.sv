module sq_dma_tb;

  import sq_pkg::*;
  import sq_dma_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  logic rst_n;

  always #1 clk = !clk;

  // sample managers
  logic [SMP_ID_W-1:0] m0_awid;
  logic [ADDR_W-1:0] m0_awaddr;
  logic [7:0] m0_awlen;
  logic [2:0] m0_awsize;
  logic [1:0] m0_awburst;
  logic [3:0] m0_awcache;
  logic [2:0] m0_awprot;
  logic m0_awvalid;
  logic m0_awready;
  logic [SMP_DATA_W-1:0] m0_wdata;
  logic [SMP_STRB_W-1:0] m0_wstrb;
  logic m0_wlast;
  logic m0_wvalid;
  logic m0_wready;
  logic [SMP_ID_W-1:0] m0_bid;
  logic [1:0] m0_bresp;
  logic m0_bvalid;
  logic m0_bready;
  logic [SMP_ID_W-1:0] m0_arid;
  logic [ADDR_W-1:0] m0_araddr;
  logic [7:0] m0_arlen;
  logic [2:0] m0_arsize;
  logic [1:0] m0_arburst;
  logic [3:0] m0_arcache;
  logic [2:0] m0_arprot;
  logic m0_arvalid;
  logic m0_arready;
  logic [SMP_ID_W-1:0] m0_rid;
  logic [SMP_DATA_W-1:0] m0_rdata;
  logic [1:0] m0_rresp;
  logic m0_rlast;
  logic m0_rvalid;
  logic m0_rready;
  logic [SMP_ID_W-1:0] m1_awid;
  logic [ADDR_W-1:0] m1_awaddr;
  logic [7:0] m1_awlen;
  logic [2:0] m1_awsize;
  logic [1:0] m1_awburst;
  logic [3:0] m1_awcache;
  logic [2:0] m1_awprot;
  logic m1_awvalid;
  logic m1_awready;
  logic [SMP_DATA_W-1:0] m1_wdata;
  logic [SMP_STRB_W-1:0] m1_wstrb;
  logic m1_wlast;
  logic m1_wvalid;
  logic m1_wready;
  logic [SMP_ID_W-1:0] m1_bid;
  logic [1:0] m1_bresp;
  logic m1_bvalid;
  logic m1_bready;
  logic [SMP_ID_W-1:0] m1_arid;
  logic [ADDR_W-1:0] m1_araddr;
  logic [7:0] m1_arlen;
  logic [2:0] m1_arsize;
  logic [1:0] m1_arburst;
  logic [3:0] m1_arcache;
  logic [2:0] m1_arprot;
  logic m1_arvalid;
  logic m1_arready;
  logic [SMP_ID_W-1:0] m1_rid;
  logic [SMP_DATA_W-1:0] m1_rdata;
  logic [1:0] m1_rresp;
  logic m1_rlast;
  logic m1_rvalid;
  logic m1_rready;

  sq_dma_tb_axi #(
      .INDEX(0)
  ) u_axi_m0 (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m0_awid),
      .awaddr(m0_awaddr),
      .awlen(m0_awlen),
      .awsize(m0_awsize),
      .awburst(m0_awburst),
      .awcache(m0_awcache),
      .awprot(m0_awprot),
      .awvalid(m0_awvalid),
      .awready(m0_awready),
      .wdata(m0_wdata),
      .wstrb(m0_wstrb),
      .wlast(m0_wlast),
      .wvalid(m0_wvalid),
      .wready(m0_wready),
      .bid(m0_bid),
      .bresp(m0_bresp),
      .bvalid(m0_bvalid),
      .bready(m0_bready),
      .arid(m0_arid),
      .araddr(m0_araddr),
      .arlen(m0_arlen),
      .arsize(m0_arsize),
      .arburst(m0_arburst),
      .arcache(m0_arcache),
      .arprot(m0_arprot),
      .arvalid(m0_arvalid),
      .arready(m0_arready),
      .rid(m0_rid),
      .rdata(m0_rdata),
      .rresp(m0_rresp),
      .rlast(m0_rlast),
      .rvalid(m0_rvalid),
      .rready(m0_rready)
  );

  sq_dma_tb_axi #(
      .INDEX(1)
  ) u_axi_m1 (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m1_awid),
      .awaddr(m1_awaddr),
      .awlen(m1_awlen),
      .awsize(m1_awsize),
      .awburst(m1_awburst),
      .awcache(m1_awcache),
      .awprot(m1_awprot),
      .awvalid(m1_awvalid),
      .awready(m1_awready),
      .wdata(m1_wdata),
      .wstrb(m1_wstrb),
      .wlast(m1_wlast),
      .wvalid(m1_wvalid),
      .wready(m1_wready),
      .bid(m1_bid),
      .bresp(m1_bresp),
      .bvalid(m1_bvalid),
      .bready(m1_bready),
      .arid(m1_arid),
      .araddr(m1_araddr),
      .arlen(m1_arlen),
      .arsize(m1_arsize),
      .arburst(m1_arburst),
      .arcache(m1_arcache),
      .arprot(m1_arprot),
      .arvalid(m1_arvalid),
      .arready(m1_arready),
      .rid(m1_rid),
      .rdata(m1_rdata),
      .rresp(m1_rresp),
      .rlast(m1_rlast),
      .rvalid(m1_rvalid),
      .rready(m1_rready)
  );

  // job and control
  job_t job;
  logic job_start;
  logic term;
  logic fetch_valid;
  fetch_req_t fetch;
  logic fetch_ready;
  logic fetch_done_valid;
  fetch_kind_e fetch_done_kind;
  logic [1:0] hbuf_wr_valid;
  hbuf_wr_t [1:0] hbuf_wr;
  logic [1:0] hbuf_wr_ready;
  logic wr_req_valid;
  wr_req_t wr_req;
  logic wr_req_ready;
  logic wr_beat_valid;
  wr_beat_t wr_beat;
  logic wr_beat_ready;
  wr_ack_t wr_ack;
  dma_err_t dma_err;
  logic read_starved;
  logic dma_idle;

  // array side of the buffers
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

  sq_dma u_dma (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_m0_awid(m0_awid),
      .o_m0_awaddr(m0_awaddr),
      .o_m0_awlen(m0_awlen),
      .o_m0_awsize(m0_awsize),
      .o_m0_awburst(m0_awburst),
      .o_m0_awcache(m0_awcache),
      .o_m0_awprot(m0_awprot),
      .o_m0_awvalid(m0_awvalid),
      .i_m0_awready(m0_awready),
      .o_m0_wdata(m0_wdata),
      .o_m0_wstrb(m0_wstrb),
      .o_m0_wlast(m0_wlast),
      .o_m0_wvalid(m0_wvalid),
      .i_m0_wready(m0_wready),
      .i_m0_bid(m0_bid),
      .i_m0_bresp(m0_bresp),
      .i_m0_bvalid(m0_bvalid),
      .o_m0_bready(m0_bready),
      .o_m0_arid(m0_arid),
      .o_m0_araddr(m0_araddr),
      .o_m0_arlen(m0_arlen),
      .o_m0_arsize(m0_arsize),
      .o_m0_arburst(m0_arburst),
      .o_m0_arcache(m0_arcache),
      .o_m0_arprot(m0_arprot),
      .o_m0_arvalid(m0_arvalid),
      .i_m0_arready(m0_arready),
      .i_m0_rid(m0_rid),
      .i_m0_rdata(m0_rdata),
      .i_m0_rresp(m0_rresp),
      .i_m0_rlast(m0_rlast),
      .i_m0_rvalid(m0_rvalid),
      .o_m0_rready(m0_rready),
      .o_m1_awid(m1_awid),
      .o_m1_awaddr(m1_awaddr),
      .o_m1_awlen(m1_awlen),
      .o_m1_awsize(m1_awsize),
      .o_m1_awburst(m1_awburst),
      .o_m1_awcache(m1_awcache),
      .o_m1_awprot(m1_awprot),
      .o_m1_awvalid(m1_awvalid),
      .i_m1_awready(m1_awready),
      .o_m1_wdata(m1_wdata),
      .o_m1_wstrb(m1_wstrb),
      .o_m1_wlast(m1_wlast),
      .o_m1_wvalid(m1_wvalid),
      .i_m1_wready(m1_wready),
      .i_m1_bid(m1_bid),
      .i_m1_bresp(m1_bresp),
      .i_m1_bvalid(m1_bvalid),
      .o_m1_bready(m1_bready),
      .o_m1_arid(m1_arid),
      .o_m1_araddr(m1_araddr),
      .o_m1_arlen(m1_arlen),
      .o_m1_arsize(m1_arsize),
      .o_m1_arburst(m1_arburst),
      .o_m1_arcache(m1_arcache),
      .o_m1_arprot(m1_arprot),
      .o_m1_arvalid(m1_arvalid),
      .i_m1_arready(m1_arready),
      .i_m1_rid(m1_rid),
      .i_m1_rdata(m1_rdata),
      .i_m1_rresp(m1_rresp),
      .i_m1_rlast(m1_rlast),
      .i_m1_rvalid(m1_rvalid),
      .o_m1_rready(m1_rready),
      .i_job(job),
      .i_job_start(job_start),
      .i_term(term),
      .i_fetch_valid(fetch_valid),
      .i_fetch(fetch),
      .o_fetch_ready(fetch_ready),
      .o_fetch_done_valid(fetch_done_valid),
      .o_fetch_done_kind(fetch_done_kind),
      .o_hbuf_wr_valid(hbuf_wr_valid),
      .o_hbuf_wr(hbuf_wr),
      .i_hbuf_wr_ready(hbuf_wr_ready),
      .i_wr_req_valid(wr_req_valid),
      .i_wr_req(wr_req),
      .o_wr_req_ready(wr_req_ready),
      .i_wr_beat_valid(wr_beat_valid),
      .i_wr_beat(wr_beat),
      .o_wr_beat_ready(wr_beat_ready),
      .o_wr_ack(wr_ack),
      .o_err(dma_err),
      .o_read_starved(read_starved),
      .o_idle(dma_idle)
  );

  sq_hbuf u_hbuf (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_dma_wr_valid(hbuf_wr_valid),
      .i_dma_wr(hbuf_wr),
      .o_dma_wr_ready(hbuf_wr_ready),
      .i_ch_rd_en(ch_rd_en),
      .i_ch_rd_slot(ch_rd_slot),
      .i_ch_rd_word(ch_rd_word),
      .o_ch_rd_data(ch_rd_data),
      .i_smp_rd_en(smp_rd_en),
      .i_smp_rd_addr(smp_rd_addr),
      .o_smp_rd_data(smp_rd_data),
      .i_flt_wr_en(flt_wr_en),
      .i_flt_wr_slot(flt_wr_slot),
      .i_flt_wr_word(flt_wr_word),
      .i_flt_wr_data(flt_wr_data),
      .i_flt_rd_en(flt_rd_en),
      .i_flt_rd_slot(flt_rd_slot),
      .i_flt_rd_word(flt_rd_word),
      .o_flt_rd_data(flt_rd_data)
  );

  // test configuration
  typedef struct {
    int n;
    int l;
    int g;
    int s;
    int first;
    int last;
    addr_t h;
    addr_t y;
    addr_t out;
    addr_t rec;
    int sym_stride;
    int plane_stride;
    int lay_stride;
    bit dl;
    int mode;
  } cfg_t;

  localparam int MODE_NORMAL = 0;
  localparam int MODE_READ_ERR = 1;
  localparam int MODE_WRITE_ERR = 2;
  localparam int MODE_ABORT = 3;
  localparam int MODE_RESET = 4;
  localparam int MODE_ABORT_FETCH = 5;
  localparam int MODE_TERM_JOIN = 6;

  cfg_t cfg;
  int groups;
  int antenna_counts[4] = '{8, 16, 32, 64};
  int dl_layers[5] = '{1, 2, 4, 8, 16};
  bit active;
  longint unsigned now;
  int busy_pct;
  localparam real WR_RATE_FLOOR = 0.9;
  // m1 alone takes 0.3 beats per cycle, and a choice that never waits on a manager without a free
  // tag while the other has one keeps m1 busy
  localparam real ASYM_RATE_FLOOR = 0.3;

  function automatic int group_rbs(int g);
    int rb0 = cfg.first + g * cfg.g;
    int rb1 = rb0 + cfg.g - 1;
    if (rb1 > cfg.last) rb1 = cfg.last;
    return rb1 - rb0 + 1;
  endfunction

  function automatic int chan_beats();
    return (4 * cfg.n * cfg.l + 63) / 64;
  endfunction

  function automatic int plane_ants();
    return cfg.n < 16 ? cfg.n : 16;
  endfunction

  function automatic int layers_pow2();
    int lp = 1;
    while (lp < cfg.l) lp *= 2;
    return lp;
  endfunction

  // layer slots per subcarrier of s
  function automatic int layer_slots();
    return layers_pow2() < 4 ? 4 : layers_pow2();
  endfunction

  function automatic int smp_words(int g);
    int a = plane_ants();
    if (cfg.dl) return 4 * layer_slots() * 12 * group_rbs(g) / 64;
    return 4 * a * 12 * group_rbs(g) / 64 * (cfg.n / a);
  endfunction

  // fetches in flight
  typedef struct {
    fetch_kind_e kind;
    int group;
    int sym;
    int slot;
    int base;
    int words;
    int landed;
    int reads_left;
    bit done;
  } fetch_t;

  fetch_t fetches[int];
  int fetch_order[2][$];
  int smp_free_order[$];
  int next_fid;
  addr_t exp_src[int];
  int exp_fid[int];
  int key_fid[int];

  // expected words of one fetch, key is sel * 1024 + buffer word
  function automatic void fetch_words(fetch_t f, ref int keys[$], ref addr_t srcs[$]);
    keys = {};
    srcs = {};
    if (f.kind == FETCH_CHAN) begin
      int nb = chan_beats();
      for (int b = 0; b < nb; b++) begin
        keys.push_back(f.slot * 64 + b);
        srcs.push_back(cfg.h + addr_t'(f.group) * addr_t'(nb) * 64 + addr_t'(64 * b));
      end
    end else if (cfg.dl) begin
      // s element (symbol, subcarrier k, layer l) at in + symbol * lay_sym_stride + 4 * (Ls * k + l)
      int ls = layer_slots();
      int rb0 = cfg.first + f.group * cfg.g;
      int beats = 4 * ls * 12 * group_rbs(f.group) / 64;
      addr_t base = cfg.y + addr_t'(f.sym) * addr_t'(cfg.lay_stride) + addr_t'(4 * ls * 12 * rb0);
      for (int b = 0; b < beats; b++) begin
        keys.push_back(1024 + (f.base + b) % 768);
        srcs.push_back(base + addr_t'(64 * b));
      end
    end else begin
      int a = plane_ants();
      int p_count = cfg.n / a;
      int rb0 = cfg.first + f.group * cfg.g;
      int beats = 4 * a * 12 * group_rbs(f.group) / 64;
      for (int p = 0; p < p_count; p++) begin
        addr_t base = cfg.y + addr_t'(f.sym) * addr_t'(cfg.sym_stride)
            + addr_t'(p) * addr_t'(cfg.plane_stride) + addr_t'(4 * a * 12 * rb0);
        for (int b = 0; b < beats; b++) begin
          int w = (a == 16) ? (f.base + b * p_count + p) % 768 : (f.base + b) % 768;
          keys.push_back(1024 + w);
          srcs.push_back(base + addr_t'(64 * b));
        end
      end
    end
  endfunction

  // scheduler model
  int ch_next;
  int smp_next_g;
  int smp_next_s;
  bit [15:0] slot_busy;
  int ring_head;
  int ring_used;
  int fetch_done_count[2];
  int fetch_issued[2];

  function automatic int free_slot();
    int c[$];
    for (int i = 0; i < 16; i++) if (!slot_busy[i]) c.push_back(i);
    if (c.size() == 0) return -1;
    return c[$urandom_range(c.size()-1)];
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      fetch_valid <= 1'b0;
    end else begin
      if (fetch_valid && fetch_ready) begin
        fetch_t f;
        int keys[$];
        addr_t srcs[$];
        f.kind = fetch.kind;
        f.group = int'(fetch.group);
        f.sym = int'(fetch.symbol);
        f.slot = int'(fetch.ch_slot);
        f.base = int'(fetch.smp_base);
        f.landed = 0;
        f.done = 0;
        fetch_words(f, keys, srcs);
        f.words = keys.size();
        f.reads_left = f.words;
        fetches[next_fid] = f;
        fetch_order[f.kind].push_back(next_fid);
        foreach (keys[i]) begin
          if (exp_src.exists(keys[i]))
            fail($sformatf("tb: buffer word %0d allocated twice", keys[i]));
          exp_src[keys[i]] = srcs[i];
          exp_fid[keys[i]] = next_fid;
        end
        fetch_issued[f.kind]++;
        next_fid++;
      end
      if (!fetch_valid || fetch_ready) begin
        bit want_ch;
        bit want_smp;
        int slot;
        slot = free_slot();
        want_ch = ch_next < groups && slot >= 0 && ch_next <= smp_next_g + lookahead;
        want_smp = smp_next_g < groups && smp_next_g < ch_next &&
            ring_used + smp_words(smp_next_g) <= 768;
        if ((want_ch || want_smp) && $urandom_range(99) < busy_pct) begin
          if (want_ch && (!want_smp || $urandom_range(1) == 0)) begin
            fetch.kind <= FETCH_CHAN;
            fetch.group <= GROUP_W'(ch_next);
            fetch.ch_slot <= CH_SLOT_W'(slot);
            fetch.symbol <= SYM_W'($urandom);
            fetch.smp_base <= SMP_ADDR_W'($urandom_range(767));
            slot_busy[slot] = 1;
            ch_next++;
          end else begin
            fetch.kind <= FETCH_SMP;
            fetch.group <= GROUP_W'(smp_next_g);
            fetch.symbol <= SYM_W'(smp_next_s);
            fetch.ch_slot <= CH_SLOT_W'($urandom);
            fetch.smp_base <= SMP_ADDR_W'(ring_head);
            ring_head = (ring_head + smp_words(smp_next_g)) % 768;
            ring_used += smp_words(smp_next_g);
            smp_next_s++;
            if (smp_next_s == cfg.s) begin
              smp_next_s = 0;
              smp_next_g++;
            end
          end
          fetch_valid <= 1'b1;
        end else begin
          fetch_valid <= 1'b0;
        end
      end
    end
  end

  // landing monitor, which also steers the colliding reads
  bit discarding;
  bit stopped;
  int late_landings [2];
  bit hog;
  int last_ch_key;
  int last_smp_word;

  always @(posedge clk) begin
    if ($urandom_range(199) == 0) hog <= !hog;
    for (int m = 0; m < 2; m++) begin
      if (hbuf_wr_valid[m] && hbuf_wr_ready[m]) begin
        if (hbuf_wr[m].sel == HBUF_CHAN) last_ch_key <= int'(hbuf_wr[m].addr);
        else last_smp_word <= int'(hbuf_wr[m].addr);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && active) begin
      for (int m = 0; m < 2; m++) begin
        if (hbuf_wr_valid[m] && hbuf_wr_ready[m]) begin
          int key;
          key = (hbuf_wr[m].sel == HBUF_SMP ? 1024 : 0) + int'(hbuf_wr[m].addr);
          if (!exp_src.exists(key)) begin
            fail($sformatf("landing into word %0d that no fetch expects", key));
          end else begin
            if (hbuf_wr[m].data != beat_data(exp_src[key]))
              fail($sformatf(
                   "word %0d landed with data of another address (expected %h)", key, exp_src[key]
                   ));
            if (resp_at(exp_src[key]) != AXI_RESP_OKAY)
              fail($sformatf("beat %h with an error response landed", exp_src[key]));
            fetches[exp_fid[key]].landed++;
            if (stopped) begin
              late_landings[m]++;
              if (late_landings[m] > 1) fail($sformatf("m%0d landed read data after the stop", m));
            end
            if (fetches[exp_fid[key]].done)
              fail($sformatf("word %0d landed after its fetch completed", key));
          end
        end
      end
    end
  end

  // completions and buffer read-back through the array ports
  int vr_ch [$];
  int vr_smp[$];
  typedef struct {
    bit valid;
    bit check;
    int key;
  } rd_pipe_t;
  rd_pipe_t ch_pipe [3];
  rd_pipe_t smp_pipe[2] [3];

  function automatic void release_fetch(int fid);
    int keys[$];
    addr_t srcs[$];
    fetch_words(fetches[fid], keys, srcs);
    foreach (keys[i]) begin
      exp_src.delete(keys[i]);
      exp_fid.delete(keys[i]);
    end
    if (fetches[fid].kind == FETCH_CHAN) begin
      slot_busy[fetches[fid].slot] = 0;
      fetches.delete(fid);
    end
  endfunction

  function automatic void read_done(int key);
    int fid = exp_fid[key];
    fetches[fid].reads_left--;
    if (fetches[fid].reads_left == 0) release_fetch(fid);
  endfunction

  // sample bank of a word, as the buffer chapter defines it
  function automatic int smp_bank_of(int w);
    return ((w % 4) + ((w / 4) % 4)) % 4 + 4 * (w / 256);
  endfunction

  function automatic bit same_bank(int a, int b);
    return smp_bank_of(a) == smp_bank_of(b) && a != b;
  endfunction

  // a random word in the bank of word w
  function automatic int word_in_bank(int w);
    int row = int'($urandom_range(63));
    int lane = smp_bank_of(w) % 4;
    return 256 * (w / 256) + 4 * row + ((lane - row % 4 + 4) % 4);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      ch_rd_en  <= 1'b0;
      smp_rd_en <= '0;
      foreach (ch_pipe[i]) ch_pipe[i].valid = 0;
      foreach (smp_pipe[p, i]) smp_pipe[p][i].valid = 0;
    end else begin
      // completion order per kind
      if (fetch_done_valid) begin
        int fid;
        fetch_done_count[fetch_done_kind]++;
        if (fetch_order[fetch_done_kind].size() == 0) begin
          fail("fetch completion with no fetch outstanding");
        end else begin
          int keys[$];
          addr_t srcs[$];
          fid = fetch_order[fetch_done_kind].pop_front();
          fetches[fid].done = 1;
          if (fetch_done_kind == FETCH_SMP) smp_free_order.push_back(fid);
          if (!discarding && fetches[fid].landed != fetches[fid].words)
            fail($sformatf(
                 "fetch %0d completed with %0d of %0d words landed",
                 fid,
                 fetches[fid].landed,
                 fetches[fid].words
                 ));
          if (discarding || (quiet && fid % 4 != 0)) begin
            // the bandwidth case reads back one fetch in four, so the read-back does not limit it
            fetches[fid].reads_left = 0;
            release_fetch(fid);
          end else begin
            // newest words first, while they may still wait in a landing queue
            fetch_words(fetches[fid], keys, srcs);
            keys.sort();
            for (int i = keys.size() - 1; i >= 0; i--) begin
              if (fetch_done_kind == FETCH_CHAN) vr_ch.push_back(keys[i]);
              else vr_smp.push_back(keys[i]);
            end
          end
        end
      end

      // read results, two cycles after the request
      if (ch_pipe[2].valid && ch_pipe[2].check) begin
        if (ch_rd_data != beat_data(exp_src[ch_pipe[2].key]))
          fail($sformatf("channel word %0d reads back wrong", ch_pipe[2].key));
        read_done(ch_pipe[2].key);
      end
      for (int p = 0; p < 2; p++) begin
        if (smp_pipe[p][2].valid && smp_pipe[p][2].check) begin
          if (smp_rd_data[p] != beat_data(exp_src[smp_pipe[p][2].key]))
            fail($sformatf(
                 "sample word %0d reads back wrong on port %0d", smp_pipe[p][2].key - 1024, p));
          read_done(smp_pipe[p][2].key);
        end
      end
      ch_pipe[2] = ch_pipe[1];
      ch_pipe[1] = ch_pipe[0];
      for (int p = 0; p < 2; p++) begin
        smp_pipe[p][2] = smp_pipe[p][1];
        smp_pipe[p][1] = smp_pipe[p][0];
      end

      // sample ring frees in order
      while (smp_free_order.size() != 0 && fetches[smp_free_order[0]].reads_left == 0) begin
        int fid;
        fid = smp_free_order.pop_front();
        ring_used -= fetches[fid].words;
        fetches.delete(fid);
      end

      // new reads, checked ones first, otherwise random ones to collide with landing
      ch_pipe[0].valid = 0;
      if (vr_ch.size() != 0 && $urandom_range(99) < 90) begin
        ch_pipe[0] = '{valid: 1, check: 1, key: vr_ch.pop_front()};
      end else if (!quiet && $urandom_range(99) < (hog ? 90 : 30)) begin
        ch_pipe[0] = '{valid: 1, check: 0, key: int'($urandom_range(1023))};
        if (hog) ch_pipe[0].key = (last_ch_key / 64) * 64 + int'($urandom_range(63));
      end
      ch_rd_en   <= ch_pipe[0].valid;
      ch_rd_slot <= CH_SLOT_W'(ch_pipe[0].key / 64);
      ch_rd_word <= CH_WORD_W'(ch_pipe[0].key % 64);

      for (int p = 0; p < 2; p++) begin
        smp_pipe[p][0].valid = 0;
        if (vr_smp.size() != 0 && (quiet || $urandom_range(
                99
            ) < 90) && !(p == 1 && smp_pipe[0][0].valid && same_bank(
                smp_pipe[0][0].key - 1024, vr_smp[0] - 1024
            ))) begin
          smp_pipe[p][0] = '{valid: 1, check: 1, key: vr_smp.pop_front()};
        end else if (!quiet && $urandom_range(99) < (hog ? 90 : 30)) begin
          int w;
          w = int'($urandom_range(767));
          if (hog) w = word_in_bank(last_smp_word);
          if (!(p == 1 && smp_pipe[0][0].valid && same_bank(smp_pipe[0][0].key - 1024, w)))
            smp_pipe[p][0] = '{valid: 1, check: 0, key: 1024 + w};
        end
        smp_rd_en[p]   <= smp_pipe[p][0].valid;
        smp_rd_addr[p] <= SMP_ADDR_W'(smp_pipe[p][0].key - 1024);
      end
    end
  end

  // filter store, one slot written while the other is read
  logic [SMP_DATA_W-1:0] flt_model[2][64];
  logic [SMP_DATA_W-1:0] flt_expect[2][3];
  bit flt_valid[2][3];
  bit flt_slot_w;
  bit flt_written[2][64];
  int flt_checks;

  function automatic logic [SMP_DATA_W-1:0] random_word();
    logic [SMP_DATA_W-1:0] d;
    for (int j = 0; j < 16; j++) d[j*32+:32] = $urandom;
    return d;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      flt_wr_en <= 1'b0;
      flt_rd_en <= '0;
      foreach (flt_valid[p, i]) flt_valid[p][i] = 0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (flt_valid[p][2] && flt_rd_data[p] != flt_expect[p][2])
          fail($sformatf("filter read port %0d returns wrong data", p));
        if (flt_valid[p][2]) flt_checks++;
        flt_valid[p][2]  = flt_valid[p][1];
        flt_expect[p][2] = flt_expect[p][1];
        flt_valid[p][1]  = flt_valid[p][0];
        flt_expect[p][1] = flt_expect[p][0];
      end
      if ($urandom_range(99) < 2) flt_slot_w = !flt_slot_w;
      begin
        bit we;
        logic [FLT_WORD_W-1:0] ww;
        logic [SMP_DATA_W-1:0] wd;
        we = 1'($urandom_range(1));
        ww = FLT_WORD_W'($urandom_range(63));
        wd = random_word();
        for (int p = 0; p < 2; p++) begin
          logic [FLT_WORD_W-1:0] rw;
          bit re;
          bit rs;
          rw = FLT_WORD_W'($urandom_range(63));
          re = 1'($urandom_range(1));
          rs = ($urandom_range(3) == 0) ? flt_slot_w : !flt_slot_w;
          flt_valid[p][0] = re && flt_written[rs][rw];
          flt_expect[p][0] = flt_model[rs][rw];
          flt_rd_en[p]   <= re;
          flt_rd_slot[p] <= rs;
          flt_rd_word[p] <= rw;
        end
        flt_wr_en   <= we;
        flt_wr_slot <= flt_slot_w;
        flt_wr_word <= ww;
        flt_wr_data <= wd;
        if (we) begin
          flt_model[flt_slot_w][ww]   = wd;
          flt_written[flt_slot_w][ww] = 1;
        end
      end
    end
  end

  // packer model
  typedef struct {
    wr_kind_e kind;
    int group;
    bit last;
    addr_t addr;
    int beats;
    int first;
  } wreq_t;

  wreq_t plan[$];
  wreq_t sent[$];
  int plan_pos;
  logic [SMP_DATA_W-1:0] beat_store[$];
  logic [SMP_STRB_W-1:0] strb_store[$];
  int rec_pending[$];
  bit rec_out[int];
  int next_ack_group;
  int rec_next;
  bit term_seen;
  int rec_acks;
  int beat_idx;
  wreq_t beat_q[$];
  int req_first[int];
  int unwritten_count[int];
  addr_t unwritten_addr[int];

  // a request that joins an open group in the first cycle of a termination
  int join_pos;
  bit join_fired;
  logic join_go;
  int join_quiet;

  function automatic void plan_writes();
    addr_t cursor = cfg.out;
    int gap;
    plan = {};
    beat_store = {};
    strb_store = {};
    for (int g = 0; g < groups; g++) begin
      int count = short_writes ? 24 : int'($urandom_range(3, 1));
      if (fixed_beats != 0) count = fixed_count;
      else if (cfg.mode == MODE_TERM_JOIN) count = 2;
      for (int k = 0; k < count; k++) begin
        wreq_t r;
        r.kind  = WR_SAMPLES;
        r.group = g;
        r.last  = (k == count - 1);
        if ($urandom_range(3) == 0) begin
          addr_t near;
          near = (((cursor >> 12) + 1) << 12) - addr_t'(64 * $urandom_range(8, 1));
          if (near > cursor) cursor = near;
        end
        // bursts of a power-of-two length on their own alignment never cross 4 KB
        if (fixed_beats != 0)
          cursor = (cursor + addr_t'(64 * fixed_beats - 1)) & ~addr_t'(64 * fixed_beats - 1);
        r.addr = cursor;
        r.beats = ($urandom_range(3) == 0) ? int'($urandom_range(40, 17)) :
            int'($urandom_range(16, 1));
        if (short_writes) r.beats = 1;
        if (fixed_beats != 0) r.beats = fixed_beats;
        r.first = beat_store.size();
        for (int b = 0; b < r.beats; b++) begin
          logic [SMP_STRB_W-1:0] st;
          st = {$urandom, $urandom};
          if ($urandom_range(1) == 0) st = '1;
          beat_store.push_back(random_word());
          strb_store.push_back(st);
        end
        plan.push_back(r);
        gap = int'($urandom_range(3));
        cursor += addr_t'(64) * addr_t'(r.beats) + addr_t'(64) * addr_t'(gap);
      end
    end
  endfunction

  // z element (symbol, plane p, subcarrier k, antenna a) at
  // out + symbol * ant_sym_stride + p * ant_plane_stride + 4 * (A * k + a)
  function automatic void plan_dl_writes();
    int a = plane_ants();
    plan = {};
    beat_store = {};
    strb_store = {};
    for (int g = 0; g < groups; g++) begin
      int rb0 = cfg.first + g * cfg.g;
      for (int sym = 0; sym < cfg.s; sym++) begin
        for (int p = 0; p < cfg.n / a; p++) begin
          wreq_t r;
          r.kind = WR_SAMPLES;
          r.group = g;
          r.last = sym == cfg.s - 1 && p == cfg.n / a - 1;
          r.addr = cfg.out + addr_t'(sym) * addr_t'(cfg.sym_stride)
              + addr_t'(p) * addr_t'(cfg.plane_stride) + addr_t'(4 * a * 12 * rb0);
          r.beats = 4 * a * 12 * group_rbs(g) / 64;
          r.first = beat_store.size();
          for (int b = 0; b < r.beats; b++) begin
            beat_store.push_back(random_word());
            strb_store.push_back('1);
          end
          plan.push_back(r);
        end
      end
    end
  endfunction

  function automatic bit request_written(wreq_t r);
    for (int b = 0; b < r.beats; b++) begin
      if (!wdone.exists(r.addr + addr_t'(64 * b))) return 0;
    end
    return 1;
  endfunction

  function automatic bit request_failed(wreq_t r);
    for (int b = 0; b < r.beats; b++) begin
      if (resp_at(r.addr + addr_t'(64 * b)) != AXI_RESP_OKAY) return 1;
    end
    return 0;
  endfunction

  function automatic void check_written(wreq_t r);
    for (int b = 0; b < r.beats; b++) begin
      for (int j = 0; j < 64; j++) begin
        addr_t a = r.addr + addr_t'(64) * addr_t'(b) + addr_t'(j);
        if (!wdone.exists(a)) begin
          fail($sformatf("ack for group %0d before the response of byte %h", r.group, a));
          return;
        end
        if (strb_store[r.first+b][j]) begin
          if (!wmem.exists(a) || wmem[a] != beat_store[r.first+b][j*8+:8]) begin
            fail($sformatf("byte %h of group %0d written wrong", a, r.group));
            return;
          end
        end else if (wmem.exists(a)) begin
          fail($sformatf("byte %h written with its strobe low", a));
          return;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      wr_req_valid  <= 1'b0;
      wr_beat_valid <= 1'b0;
    end else begin
      // requests, records take precedence when one is pending
      if (wr_req_valid && wr_req_ready) begin
        wreq_t r;
        r.kind  = wr_req.kind;
        r.group = int'(wr_req.group);
        r.last  = wr_req.group_last;
        r.addr  = wr_req.addr;
        r.beats = int'(wr_req.len) + 1;
        r.first = req_first[sent.size()];
        sent.push_back(r);
        beat_q.push_back(r);
      end
      // on termination the packer drops the rest of its samples at some point and sends every
      // remaining record without waiting for sample acknowledgements
      if (term) begin
        if (!term_seen && $urandom_range(1) == 0) plan_pos = plan.size();
        if (cfg.mode == MODE_TERM_JOIN) plan_pos = plan.size();
        term_seen = 1;
        if ($urandom_range(99) < 5) plan_pos = plan.size();
        while (rec_next < groups) begin
          rec_pending.push_back(rec_next);
          rec_next++;
        end
      end
      if (!wr_req_valid || wr_req_ready) begin
        wr_req_valid <= 1'b0;
        if (cfg.mode == MODE_TERM_JOIN && !join_fired && plan_pos == join_pos) begin
          // the second request of the group, together with the termination
          if (join_go) begin
            wr_req.kind <= WR_SAMPLES;
            wr_req.group <= GROUP_W'(plan[plan_pos].group);
            wr_req.group_last <= plan[plan_pos].last;
            wr_req.addr <= plan[plan_pos].addr;
            wr_req.len <= 8'(plan[plan_pos].beats - 1);
            req_first[sent.size()] = plan[plan_pos].first;
            plan_pos++;
            join_fired = 1;
            wr_req_valid <= 1'b1;
          end
        end else if ($urandom_range(99) < busy_pct) begin
          if (rec_pending.size() != 0 && (plan_pos == plan.size() || $urandom_range(1) == 0)) begin
            int g;
            g = rec_pending.pop_front();
            wr_req.kind <= WR_RECORD;
            wr_req.group <= GROUP_W'(g);
            wr_req.group_last <= 1'b0;
            wr_req.addr <= cfg.rec + addr_t'(128 * g);
            wr_req.len <= 8'd1;
            req_first[sent.size()] = beat_store.size();
            for (int b = 0; b < 2; b++) begin
              beat_store.push_back(random_word());
              strb_store.push_back('1);
            end
            rec_out[g] = 1;
            wr_req_valid <= 1'b1;
          end else if (plan_pos < plan.size() && plan[plan_pos].group <= next_ack_group + 6) begin
            wr_req.kind <= WR_SAMPLES;
            wr_req.group <= GROUP_W'(plan[plan_pos].group);
            wr_req.group_last <= plan[plan_pos].last;
            wr_req.addr <= plan[plan_pos].addr;
            wr_req.len <= 8'(plan[plan_pos].beats - 1);
            req_first[sent.size()] = plan[plan_pos].first;
            plan_pos++;
            wr_req_valid <= 1'b1;
          end
        end
      end

      // beats of accepted requests in order
      if (wr_beat_valid && wr_beat_ready) begin
        beat_idx++;
        if (beat_idx == beat_q[0].beats) begin
          void'(beat_q.pop_front());
          beat_idx = 0;
        end
      end
      if (!wr_beat_valid || wr_beat_ready) begin
        wr_beat_valid <= 1'b0;
        if (beat_q.size() != 0 && $urandom_range(99) < busy_pct) begin
          wr_beat.data  <= beat_store[beat_q[0].first+beat_idx];
          wr_beat.strb  <= strb_store[beat_q[0].first+beat_idx];
          wr_beat.last  <= (beat_idx + 1 == beat_q[0].beats);
          wr_beat_valid <= 1'b1;
        end
      end

      // acknowledgements
      if (wr_ack.valid) begin
        if (wr_ack.kind == WR_SAMPLES && term_seen) begin
          // A terminated group may be acknowledged in parts. Its last part must follow the
          // responses of every request of the group taken before it, checked at the case end.
          if (int'(wr_ack.group) >= groups) begin
            fail($sformatf("sample ack for group %0d", wr_ack.group));
          end else begin
            int g;
            g = int'(wr_ack.group);
            unwritten_count[g] = 0;
            foreach (sent[i]) begin
              bit in_group;
              in_group = sent[i].kind == WR_SAMPLES && sent[i].group == g;
              if (in_group && !request_written(sent[i])) begin
                if (unwritten_count[g] == 0) unwritten_addr[g] = sent[i].addr;
                unwritten_count[g]++;
              end
            end
          end
        end else if (wr_ack.kind == WR_SAMPLES) begin
          bit failed;
          failed = 0;
          if (int'(wr_ack.group) != next_ack_group)
            fail($sformatf(
                 "sample ack for group %0d, expected group %0d", wr_ack.group, next_ack_group));
          foreach (sent[i]) begin
            if (sent[i].kind == WR_SAMPLES && sent[i].group == int'(wr_ack.group)) begin
              check_written(sent[i]);
              failed |= request_failed(sent[i]);
            end
          end
          if (wr_ack.resp[1] != failed)
            fail($sformatf("sample ack of group %0d has resp %0d", wr_ack.group, wr_ack.resp));
          if (int'(wr_ack.group) == rec_next) begin
            rec_pending.push_back(rec_next);
            rec_next++;
          end
          next_ack_group++;
        end else begin
          if (!rec_out.exists(int'(wr_ack.group))) begin
            fail($sformatf("record ack for group %0d that has no record outstanding", wr_ack.group
                 ));
          end else begin
            foreach (sent[i]) begin
              if (sent[i].kind == WR_RECORD && sent[i].group == int'(wr_ack.group)) begin
                check_written(sent[i]);
                if (wr_ack.resp[1] != request_failed(sent[i]))
                  fail($sformatf("record ack of group %0d has resp %0d", wr_ack.group, wr_ack.resp
                       ));
              end
            end
            rec_out.delete(int'(wr_ack.group));
            rec_acks++;
          end
        end
      end
    end
  end

  // the joining request waits until the bursts of the group's first request have their responses
  always @(posedge clk) begin
    bit quiet_now;
    quiet_now = plan_pos == join_pos && !wr_req_valid && beat_q.size() == 0
        && u_axi_m0.wr_out == 0 && u_axi_m1.wr_out == 0 && !m0_awvalid && !m1_awvalid
        && !m0_wvalid && !m1_wvalid;
    join_go <= 1'b0;
    if (!rst_n || !active || cfg.mode != MODE_TERM_JOIN || join_fired || !quiet_now) begin
      join_quiet = 0;
    end else begin
      join_quiet++;
      if (join_quiet == 8) join_go <= 1'b1;
    end
  end

  // error reports and termination
  int term_errs;
  int rec_errs;
  longint unsigned term_at;
  int ar_in_term[2];
  int term_delay;
  longint unsigned abort_at;

  always @(posedge clk) begin
    if (!rst_n || !active) begin
      term <= 1'b0;
    end else begin
      if (dma_err.valid) begin
        if (dma_err.resp[1] != 1'b1) fail("error reported with an OKAY response");
        if (dma_err.chan == CH_REC_WRITE) begin
          rec_errs++;
          if (!in_rec(dma_err.addr) || !write_bursts.exists(dma_err.addr))
            fail($sformatf("record error at %h is not a record burst", dma_err.addr));
        end else begin
          term_errs++;
          if (term_errs > 1) fail("second terminating error in one job");
          if (dma_err.chan == CH_SMP_WRITE) begin
            if (!write_bursts.exists(dma_err.addr) || in_rec(dma_err.addr))
              fail($sformatf("sample write error at %h is not a sample burst", dma_err.addr));
          end else begin
            if (!read_bursts.exists(dma_err.addr))
              fail($sformatf("read error at %h is not a burst", dma_err.addr));
            if ((dma_err.chan == CH_CHAN_READ) != (dma_err.addr >= cfg.h && dma_err.addr < cfg.y))
              fail($sformatf("read error at %h reported on channel %0d", dma_err.addr, dma_err.chan
                   ));
          end
          if (term_at == 0) term_at = now + longint'(term_delay);
        end
      end
      if (cfg.mode == MODE_ABORT && now == abort_at) term_at = now;
      if (cfg.mode == MODE_ABORT_FETCH && term_at == 0) begin
        foreach (fetches[i]) begin
          if (fetches[i].kind == FETCH_SMP && fetches[i].group != 0 && fetches[i].landed != 0
              && fetches[i].landed < fetches[i].words)
            term_at = now;
        end
      end
      if (cfg.mode == MODE_TERM_JOIN && join_go) term_at = now;
      if (term_at != 0 && now >= term_at && !term) begin
        term <= 1'b1;
      end

      // the AR held in each manager when termination starts may still go out, nothing after it
      if (term && m0_arvalid && m0_arready) begin
        ar_in_term[0]++;
        if (ar_in_term[0] > 1) fail("m0 issued a read during termination");
      end
      if (term && m1_arvalid && m1_arready) begin
        ar_in_term[1]++;
        if (ar_in_term[1] > 1) fail("m1 issued a read during termination");
      end
    end
  end

  always @(posedge clk) begin
    discarding <= active && (term || term_errs != 0 || read_err_beats != 0 || write_err_bursts[0] != 0);
    stopped <= active && (term || term_errs != 0);
  end

  // scenario control
  function automatic void clear_tb();
    fetches.delete();
    fetch_order[0].delete();
    fetch_order[1].delete();
    smp_free_order.delete();
    exp_src.delete();
    exp_fid.delete();
    vr_ch.delete();
    vr_smp.delete();
    next_fid = 0;
    ch_next = 0;
    smp_next_g = 0;
    smp_next_s = 0;
    slot_busy = '0;
    ring_head = int'($urandom_range(767));
    ring_used = 0;
    fetch_done_count = '{0, 0};
    fetch_issued = '{0, 0};
    sent.delete();
    beat_q.delete();
    rec_pending.delete();
    rec_out.delete();
    req_first.delete();
    plan_pos = 0;
    next_ack_group = 0;
    rec_next = 0;
    term_seen = 0;
    rec_acks = 0;
    beat_idx = 0;
    term_errs = 0;
    rec_errs = 0;
    late_landings = '{0, 0};
    term_at = 0;
    ar_in_term = '{0, 0};
    unwritten_count.delete();
    unwritten_addr.delete();
    join_fired = 0;
    clear_shared();
  endfunction

  function automatic void set_job();
    job = '0;
    job.dir = cfg.dl ? DIR_DL : DIR_UL;
    job.mode = cfg.dl ? MODE_ZF : MODE_MMSE;
    job.layers_pad = (LAYER_W + 1)'(layers_pow2());
    job.lay_sym_stride = 32'(cfg.lay_stride);
    job.antennas = ANT_W'(cfg.n);
    job.planes = (PLANE_W + 1)'(cfg.n < 16 ? 1 : cfg.n / 16);
    job.layers = LAYER_W'(cfg.l);
    job.prb_first = PRB_W'(cfg.first);
    job.prb_last = PRB_W'(cfg.last);
    job.group_prb = GSIZE_W'(cfg.g);
    job.groups = GROUP_W'(groups);
    job.symbols = SYM_W'(cfg.s);
    job.h_addr = cfg.h;
    job.in_addr = cfg.y;
    job.out_addr = cfg.out;
    job.rec_addr = cfg.rec;
    job.ant_sym_stride = 32'(cfg.sym_stride);
    job.ant_plane_stride = 32'(cfg.plane_stride);
  endfunction

  task automatic knobs(int lat, int pct);
    u_axi_m0.max_lat = lat;
    u_axi_m1.max_lat = lat;
    u_axi_m0.b_lat   = lat / 2 + 1;
    u_axi_m1.b_lat   = lat / 2 + 1;
    u_axi_m0.ar_pct  = pct;
    u_axi_m1.ar_pct  = pct;
    u_axi_m0.r_pct   = pct;
    u_axi_m1.r_pct   = 100 - pct / 2;
    u_axi_m0.aw_pct  = pct;
    u_axi_m1.aw_pct  = pct;
    u_axi_m0.w_pct   = pct;
    u_axi_m1.w_pct   = 100 - pct / 2;
    u_axi_m0.b_pct   = pct;
    u_axi_m1.b_pct   = pct;
  endtask

  function automatic bit job_finished();
    return fetch_done_count[0] == groups && fetch_done_count[1] == groups * cfg.s
        && (term_seen || next_ack_group == groups) && rec_acks == groups && fetches.size() == 0
        && dma_idle && !fetch_valid && !wr_req_valid;
  endfunction

  task automatic start_job();
    rst_n <= keep_reset_high;
    active <= 1'b0;
    job_start <= 1'b0;
    repeat (int'($urandom_range(5, 2))) @(posedge clk);
    clear_tb();
    u_axi_m0.clear_stats();
    u_axi_m1.clear_stats();
    set_job();
    if (cfg.dl) plan_dl_writes();
    else plan_writes();
    // traffic from the first cycle after reset
    rst_n <= 1'b1;
    active <= 1'b1;
    job_start <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
  endtask

  int passed;
  int failed;
  bit keep_reset_high;
  bit short_writes;
  int fixed_beats;
  int fixed_count;
  bit quiet;
  int lookahead;
  int starved_cycles;

  always @(posedge clk) if (active && read_starved) starved_cycles++;

  // output write window, from the first beat offered to the last W beat taken
  longint unsigned wr_first;
  longint unsigned wr_last;

  always @(posedge clk) begin
    if (active && wr_beat_valid && wr_first == 0) wr_first = now;
    if (active && (m0_wvalid && m0_wready || m1_wvalid && m1_wready)) wr_last = now;
  end
  int max_rd;
  int max_wr;

  task automatic run_case(string name);
    int fails_before = int'(fail_count);
    longint unsigned start;
    bit timeout = 0;
    groups = (cfg.last - cfg.first + 1 + cfg.g - 1) / cfg.g;
    term_delay = int'($urandom_range(20, 1));
    rec_lo = cfg.rec;
    rec_hi = cfg.rec + addr_t'(128 * groups);
    start_job();
    start = now;
    abort_at = now + longint'($urandom_range(1500, 200));
    if (cfg.mode == MODE_RESET) begin
      repeat (int'($urandom_range(1500, 100))) @(posedge clk);
      start_job();
      start = now;
    end
    while (!job_finished() && !timeout) begin
      @(posedge clk);
      timeout = (now - start) > 400000;
    end
    if (timeout)
      fail($sformatf(
           "%s timed out (fetch %0d/%0d %0d/%0d, acks %0d, records %0d of %0d)",
           name,
           fetch_done_count[0],
           fetch_issued[0],
           fetch_done_count[1],
           fetch_issued[1],
           next_ack_group,
           rec_acks,
           groups
           ));
    repeat (4) @(posedge clk);
    foreach (unwritten_count[g]) begin
      if (unwritten_count[g] != 0)
        fail($sformatf(
             "%s: group %0d acknowledged before the response of its request at %h",
             name,
             g,
             unwritten_addr[g]
             ));
    end
    if (cfg.mode == MODE_TERM_JOIN && !join_fired)
      fail($sformatf("%s: the joining request was never sent", name));
    if ((read_err_beats != 0 || write_err_bursts[0] != 0) != (term_errs == 1))
      fail($sformatf(
           "%s: %0d terminating errors reported for %0d read and %0d write error responses",
           name,
           term_errs,
           read_err_beats,
           write_err_bursts[0]
           ));
    if ((write_err_bursts[1] != 0) != (rec_errs == 1))
      fail($sformatf(
           "%s: %0d record errors reported for %0d record error responses",
           name,
           rec_errs,
           write_err_bursts[1]
           ));
    if (cfg.mode == MODE_ABORT_FETCH && !term_seen)
      fail($sformatf("%s: no symbol fetch was caught part-landed", name));
    if (u_axi_m0.ar_count + u_axi_m1.ar_count >= 32 && (u_axi_m0.ar_count == 0 || u_axi_m1.ar_count == 0))
      fail($sformatf("%s: reads used one manager only", name));
    if (u_axi_m0.rd_max > max_rd) max_rd = int'(u_axi_m0.rd_max);
    if (u_axi_m1.rd_max > max_rd) max_rd = int'(u_axi_m1.rd_max);
    if (u_axi_m0.wr_max > max_wr) max_wr = int'(u_axi_m0.wr_max);
    if (u_axi_m1.wr_max > max_wr) max_wr = int'(u_axi_m1.wr_max);
    active <= 1'b0;
    @(posedge clk);
    if (int'(fail_count) == fails_before) begin
      passed++;
      $display(
          "PASS %s (%0d cycles, read bursts %0d/%0d, write bursts %0d/%0d, %0.2f read beats per cycle)",
          name, now - start, u_axi_m0.ar_count, u_axi_m1.ar_count, u_axi_m0.aw_count,
          u_axi_m1.aw_count, real'(u_axi_m0.r_beats + u_axi_m1.r_beats) / real'(now - start));
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  function automatic void random_cfg(int n, int mode);
    int span;
    cfg.n = n;
    cfg.l = int'($urandom_range(16, 1));
    cfg.g = (int'($urandom_range(2)) == 0) ? 1 : ((int'($urandom_range(1)) == 0) ? 2 : 4);
    cfg.s = int'($urandom_range(4, 1));
    span = int'($urandom_range(24, 1));
    cfg.first = int'($urandom_range(272 - span));
    cfg.last = cfg.first + span - 1;
    cfg.h = (addr_t'($urandom_range(255)) << 20) + addr_t'(64 * $urandom_range(255));
    cfg.y = cfg.h + (addr_t'(16) << 20) + addr_t'(64 * $urandom_range(4095));
    cfg.plane_stride = 64 * (273 * 12 * 64 / 64 + int'($urandom_range(63)));
    cfg.sym_stride = cfg.plane_stride * 4 + 64 * int'($urandom_range(63));
    // derived, not drawn, so that the uplink cases keep the stimulus of earlier runs
    cfg.lay_stride = cfg.plane_stride + 128;
    cfg.dl = 0;
    cfg.out = cfg.y + (addr_t'(64) << 20) + addr_t'(64 * $urandom_range(4095));
    cfg.rec = cfg.out + (addr_t'(16) << 20) + addr_t'(64 * $urandom_range(4095));
    cfg.mode = mode;
    error_regions = {};
  endfunction

  function automatic void random_dl_cfg(int n, int l, int mode);
    int span;
    cfg.n = n;
    cfg.l = l;
    cfg.g = (int'($urandom_range(2)) == 0) ? 1 : ((int'($urandom_range(1)) == 0) ? 2 : 4);
    cfg.s = int'($urandom_range(4, 1));
    span = int'($urandom_range(24, 1));
    cfg.first = int'($urandom_range(272 - span));
    cfg.last = cfg.first + span - 1;
    cfg.h = (addr_t'($urandom_range(255)) << 20) + addr_t'(64 * $urandom_range(255));
    cfg.y = cfg.h + (addr_t'(16) << 20) + addr_t'(64 * $urandom_range(4095));
    cfg.lay_stride = 64 * (273 * 12 * 16 * 4 / 64 + int'($urandom_range(63)));
    cfg.plane_stride = 64 * (273 * 12 * 64 / 64 + int'($urandom_range(63)));
    cfg.sym_stride = cfg.plane_stride * 4 + 64 * int'($urandom_range(63));
    cfg.out = cfg.y + (addr_t'(64) << 20) + addr_t'(64 * $urandom_range(4095));
    cfg.rec = cfg.out + (addr_t'(16) << 20) + addr_t'(64 * $urandom_range(4095));
    cfg.dl = 1;
    cfg.mode = mode;
    error_regions = {};
  endfunction

  // a random antenna count of at least l
  function automatic int dl_antennas(int l);
    int c[$];
    foreach (antenna_counts[i]) if (antenna_counts[i] >= l) c.push_back(antenna_counts[i]);
    return c[$urandom_range(c.size()-1)];
  endfunction

  // span of the job in resource blocks, with a partial last group when g > 1
  function automatic void dl_span(int span);
    if (cfg.g > 1 && span % cfg.g == 0) span++;
    cfg.first = int'($urandom_range(273 - span));
    cfg.last  = cfg.first + span - 1;
  endfunction

  function automatic void add_error(addr_t a, logic [1:0] resp);
    region_t r;
    r.lo   = a & ~addr_t'(63);
    r.hi   = r.lo + 64;
    r.resp = resp;
    error_regions.push_back(r);
  endfunction

  always @(posedge clk) now <= now + 1;

  always @(posedge clk) begin
    if ($test$plusargs("probe") && quiet && now % 200 == 0)
      $display(
          "%0t ring %0d fetches %0d rd_out %0d/%0d vr %0d/%0d ch %0d smp %0d.%0d fv %0d fr %0d starved %0d",
          $time,
          ring_used,
          fetches.size(),
          u_axi_m0.rd_out,
          u_axi_m1.rd_out,
          vr_ch.size(),
          vr_smp.size(),
          ch_next,
          smp_next_g,
          smp_next_s,
          fetch_valid,
          fetch_ready,
          read_starved
      );
  end

  bit trace;
  initial trace = 0;
  always @(posedge clk)
    if ($test$plusargs("trace") && (cfg.mode == MODE_ABORT || cfg.mode == MODE_ABORT_FETCH))
      trace = 1;
    else trace = 0;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (m0_arvalid && m0_arready)
        $display("%0t m0 AR id %0d addr %h len %0d", $time, m0_arid, m0_araddr, m0_arlen);
      if (m1_arvalid && m1_arready)
        $display("%0t m1 AR id %0d addr %h len %0d", $time, m1_arid, m1_araddr, m1_arlen);
      if (m0_rvalid && m0_rready)
        $display("%0t m0 R id %0d last %0d d %h", $time, m0_rid, m0_rlast, m0_rdata[31:0]);
      if (m1_rvalid && m1_rready)
        $display("%0t m1 R id %0d last %0d d %h", $time, m1_rid, m1_rlast, m1_rdata[31:0]);
      for (int m = 0; m < 2; m++)
      if (hbuf_wr_valid[m] && hbuf_wr_ready[m])
        $display(
            "%0t land%0d sel %0d addr %0d d %h",
            $time,
            m,
            hbuf_wr[m].sel,
            hbuf_wr[m].addr,
            hbuf_wr[m].data[31:0]
        );
      if (m0_awvalid && m0_awready)
        $display("%0t m0 AW id %0d addr %h len %0d", $time, m0_awid, m0_awaddr, m0_awlen);
      if (m1_awvalid && m1_awready)
        $display("%0t m1 AW id %0d addr %h len %0d", $time, m1_awid, m1_awaddr, m1_awlen);
      if (m0_bvalid && m0_bready) $display("%0t m0 B id %0d resp %0d", $time, m0_bid, m0_bresp);
      if (m1_bvalid && m1_bready) $display("%0t m1 B id %0d resp %0d", $time, m1_bid, m1_bresp);
      if (wr_req_valid && wr_req_ready)
        $display(
            "%0t wreq kind %0d g %0d last %0d addr %h len %0d",
            $time,
            wr_req.kind,
            wr_req.group,
            wr_req.group_last,
            wr_req.addr,
            wr_req.len
        );
      if (wr_ack.valid)
        $display("%0t ack kind %0d g %0d resp %0d", $time, wr_ack.kind, wr_ack.group, wr_ack.resp);
      if (fetch_valid && fetch_ready)
        $display(
            "%0t fetch kind %0d g %0d s %0d slot %0d base %0d",
            $time,
            fetch.kind,
            fetch.group,
            fetch.symbol,
            fetch.ch_slot,
            fetch.smp_base
        );
    end
  end

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    salt = $urandom;
    now = 0;
    passed = 0;
    failed = 0;
    max_rd = 0;
    max_wr = 0;
    busy_pct = 80;
    active = 0;
    short_writes = 0;
    fixed_beats = 0;
    fixed_count = 0;
    keep_reset_high = 0;
    quiet = 0;
    starved_cycles = 0;
    lookahead = 4;
    rst_n = 0;
    term_at = 0;
    foreach (flt_written[s, w]) flt_written[s][w] = 0;
    hog = 0;
    last_ch_key = 0;
    last_smp_word = 0;

    // every antenna count under backpressure
    foreach (antenna_counts[i]) begin
      for (int g = 1; g <= 4; g *= 2) begin
        random_cfg(antenna_counts[i], MODE_NORMAL);
        cfg.g = g;
        knobs(int'($urandom_range(200, 20)), int'($urandom_range(90, 40)));
        run_case($sformatf(
                 "traffic N=%0d L=%0d G=%0d S=%0d rb %0d-%0d",
                 cfg.n,
                 cfg.l,
                 cfg.g,
                 cfg.s,
                 cfg.first,
                 cfg.last
                 ));
      end
    end

    // long latency, no backpressure, to fill the tag tables
    random_cfg(64, MODE_NORMAL);
    cfg.l = 16;
    cfg.g = 4;
    cfg.s = 3;
    cfg.first = 200;
    cfg.last = 263;
    busy_pct = 100;
    lookahead = 16;
    knobs(200, 100);
    starved_cycles = 0;
    run_case("outstanding read limit N=64 L=16 G=4");
    lookahead = 4;
    $display("read-starved cycles %0d", starved_cycles);
    if (starved_cycles == 0) begin
      $display("ERROR no read-starved cycle while the tags were exhausted");
      failed++;
    end

    // sustained reads at the reference configuration, memory latency 100 to 200 cycles
    random_cfg(64, MODE_NORMAL);
    cfg.l = 8;
    cfg.g = 1;
    cfg.s = 12;
    cfg.first = 100;
    cfg.last = 111;
    busy_pct = 100;
    knobs(200, 100);
    u_axi_m0.min_lat = 100;
    u_axi_m1.min_lat = 100;
    u_axi_m1.r_pct = 100;
    u_axi_m1.w_pct = 100;
    quiet = 1;
    run_case("read bandwidth N=64 L=8 G=1 S=12");
    quiet = 0;
    u_axi_m0.min_lat = 1;
    u_axi_m1.min_lat = 1;

    // output writes at one beat per cycle against 70 % on every ready and valid line of both
    // managers. The packer delivers at most one beat per cycle, so the floor is set below that
    // rather than at the 1.4 beats per cycle of the two buses.
    random_dl_cfg(64, 16, MODE_NORMAL);
    cfg.g = 4;
    cfg.s = 14;
    cfg.first = 100;
    cfg.last = 147;
    busy_pct = 100;
    knobs(200, 70);
    u_axi_m1.r_pct = 70;
    u_axi_m1.w_pct = 70;
    wr_first = 0;
    wr_last = 0;
    quiet = 1;
    run_case("write bandwidth N=64 L=16 G=4 S=14");
    quiet = 0;
    begin
      real rate;
      rate = real'(u_axi_m0.w_beats + u_axi_m1.w_beats) / real'(wr_last - wr_first + 1);
      $display("write bandwidth: %0d beats on m0, %0d on m1 in %0d cycles, %0.3f beats per cycle",
               u_axi_m0.w_beats, u_axi_m1.w_beats, wr_last - wr_first + 1, rate);
      if (rate < WR_RATE_FLOOR) begin
        $display("ERROR write bandwidth %0.3f beats per cycle, floor %0.2f", rate, WR_RATE_FLOOR);
        failed++;
      end
    end

    // single-beat writes with slow responses
    random_cfg(8, MODE_NORMAL);
    cfg.s = 1;
    cfg.last = cfg.first + 3;
    short_writes = 1;
    knobs(200, 100);
    u_axi_m0.b_lat = 400;
    u_axi_m1.b_lat = 400;
    run_case("outstanding write limit");
    short_writes = 0;
    busy_pct = 80;

    // runs ending near every 4 KB boundary, partial last group
    random_cfg(16, MODE_NORMAL);
    cfg.g = 4;
    cfg.first = 266;
    cfg.last = 272;
    cfg.y = (cfg.y & ~addr_t'(4095)) + 4096 - 64 * 5;
    cfg.h = (cfg.h & ~addr_t'(4095)) + 4096 - 64 * 3;
    cfg.plane_stride = 4096 * 3 + 64;
    cfg.sym_stride = 4096 * 13 + 192;
    knobs(50, 70);
    run_case("4 KB crossings N=16 G=4 partial group");

    // read errors on a channel block and on samples
    random_cfg(32, MODE_READ_ERR);
    cfg.last = cfg.first + 7;
    knobs(100, 70);
    add_error(cfg.h + addr_t'(64 * chan_beats() + (chan_beats() > 1 ? 64 : 0)), AXI_RESP_SLVERR);
    run_case("channel read SLVERR");

    random_cfg(64, MODE_READ_ERR);
    cfg.last = cfg.first + 7;
    add_error(
        cfg.y + addr_t'(cfg.sym_stride) + addr_t'(768) * addr_t'(cfg.first) + addr_t'(768) * addr_t'(cfg.g),
        AXI_RESP_DECERR);
    keep_reset_high = 1;
    run_case("sample read DECERR, next job without reset");
    keep_reset_high = 0;

    // write errors on samples and on records
    random_cfg(8, MODE_WRITE_ERR);
    cfg.last = cfg.first + 5;
    groups   = (cfg.last - cfg.first + 1 + cfg.g - 1) / cfg.g;
    add_error(cfg.out + 64, AXI_RESP_SLVERR);
    run_case("sample write SLVERR");

    random_cfg(16, MODE_WRITE_ERR);
    cfg.last = cfg.first + 5;
    add_error(cfg.rec + 128, AXI_RESP_DECERR);
    keep_reset_high = 1;
    run_case("record write DECERR, next job without reset");
    keep_reset_high = 0;

    // termination without error
    random_cfg(32, MODE_ABORT);
    cfg.s = 3;
    run_case("termination mid-job");

    // reset in mid-traffic, then the job again from the first cycle after reset
    random_cfg(64, MODE_RESET);
    cfg.s = 2;
    run_case("reset in mid-traffic");

    // downlink symbol fetches and z writes, the first job right after the uplink one
    keep_reset_high = 1;
    foreach (dl_layers[i]) begin
      for (int g = 1; g <= 4; g *= 2) begin
        random_dl_cfg(dl_antennas(dl_layers[i]), dl_layers[i], MODE_NORMAL);
        cfg.g = g;
        dl_span(int'($urandom_range(24, 1)));
        knobs(int'($urandom_range(200, 20)), int'($urandom_range(90, 40)));
        run_case($sformatf(
                 "downlink N=%0d L=%0d G=%0d S=%0d rb %0d-%0d",
                 cfg.n,
                 cfg.l,
                 cfg.g,
                 cfg.s,
                 cfg.first,
                 cfg.last
                 ));
        keep_reset_high = 0;
      end
    end

    begin
      int l;
      l = int'($urandom_range(16, 1));
      random_dl_cfg(dl_antennas(l), l, MODE_NORMAL);
      knobs(int'($urandom_range(200, 20)), int'($urandom_range(90, 40)));
      run_case($sformatf("downlink random L=%0d N=%0d G=%0d", cfg.l, cfg.n, cfg.g));
    end

    // symbol runs and z writes across 4 KB boundaries, partial last group
    random_dl_cfg(64, 16, MODE_NORMAL);
    cfg.g = 4;
    cfg.first = 266;
    cfg.last = 272;
    cfg.y = (cfg.y & ~addr_t'(4095)) + 4096 - 64 * 5;
    cfg.lay_stride = 4096 * 13 + 64 * 7;
    cfg.out = (cfg.out & ~addr_t'(4095)) + 4096 - 64 * 3;
    cfg.plane_stride = 4096 * 3 + 64;
    cfg.sym_stride = 4096 * 13 + 192;
    knobs(50, 70);
    run_case("downlink 4 KB crossings N=64 L=16 G=4 partial group");

    random_dl_cfg(8, 3, MODE_NORMAL);
    cfg.g = 2;
    cfg.first = 0;
    cfg.last = 44;
    cfg.y = (cfg.y & ~addr_t'(4095)) + 4096 - 64;
    cfg.lay_stride = 4096 * 9 - 64 * 2;
    cfg.out = (cfg.out & ~addr_t'(4095)) + 4096 - 64 * 2;
    knobs(50, 70);
    run_case("downlink 4 KB crossings N=8 L=3 G=2 partial group");

    // symbol read error, started without reset after the previous job
    random_dl_cfg(32, 8, MODE_READ_ERR);
    cfg.g = 2;
    cfg.s = 3;
    dl_span(7);
    begin
      int rb;
      rb = cfg.first + cfg.g;
      add_error(cfg.y + addr_t'(cfg.lay_stride) + addr_t'(4 * layer_slots() * 12 * rb) + 64,
                AXI_RESP_SLVERR);
    end
    knobs(100, 70);
    keep_reset_high = 1;
    run_case("downlink symbol read SLVERR, next job without reset");
    keep_reset_high = 0;

    // z write error on plane 2 of group 1, under backpressure
    random_dl_cfg(64, int'($urandom_range(16, 1)), MODE_WRITE_ERR);
    cfg.g = 1;
    cfg.s = 2;
    dl_span(6);
    begin
      int rb;
      rb = cfg.first + 1;
      add_error(cfg.out + addr_t'(2 * cfg.plane_stride) + addr_t'(4 * 16 * 12 * rb) + 128,
                AXI_RESP_DECERR);
    end
    knobs(150, 50);
    run_case($sformatf("downlink z write DECERR N=64 L=%0d", cfg.l));

    // termination while a symbol fetch is partly landed
    random_dl_cfg(16, 16, MODE_ABORT_FETCH);
    cfg.g = 2;
    cfg.s = 4;
    dl_span(12);
    knobs(200, 60);
    run_case("downlink termination mid-fetch N=16 L=16 G=2");

    // back to the uplink without reset
    random_cfg(64, MODE_NORMAL);
    knobs(int'($urandom_range(200, 20)), int'($urandom_range(90, 40)));
    keep_reset_high = 1;
    run_case("uplink after downlink without reset");
    keep_reset_high = 0;

    // termination in the cycle that the second request of a group is taken, after the bursts of
    // its first request have their responses and while nothing is being split
    random_cfg(8, MODE_TERM_JOIN);
    cfg.g = 1;
    cfg.s = 1;
    cfg.last = cfg.first + 5;
    knobs(100, 70);
    join_pos = 2 * int'($urandom_range(5)) + 1;
    run_case($sformatf("termination as group %0d continues", join_pos / 2));

    // 200 four-beat bursts on asymmetric buses: m0 takes every W beat and answers after 400
    // cycles, m1 takes 30 % of the W beats and answers after 20 cycles
    random_cfg(8, MODE_NORMAL);
    cfg.g = 1;
    cfg.s = 1;
    cfg.last = cfg.first + 7;
    fixed_beats = 4;
    fixed_count = 25;
    busy_pct = 100;
    knobs(20, 100);
    u_axi_m0.b_lat = 400;
    u_axi_m0.b_min = 400;
    u_axi_m1.b_lat = 20;
    u_axi_m1.b_min = 20;
    u_axi_m1.r_pct = 100;
    u_axi_m1.w_pct = 30;
    wr_first = 0;
    wr_last = 0;
    run_case("asymmetric write buses");
    begin
      real rate;
      rate = real'(u_axi_m0.w_beats + u_axi_m1.w_beats) / real'(wr_last - wr_first + 1);
      $display(
          "asymmetric write buses: %0d and %0d bursts, %0d beats in %0d cycles, %0.3f beats per cycle",
          u_axi_m0.aw_count, u_axi_m1.aw_count, u_axi_m0.w_beats + u_axi_m1.w_beats,
          wr_last - wr_first + 1, rate);
      if (rate < ASYM_RATE_FLOOR) begin
        $display("ERROR asymmetric write rate %0.3f beats per cycle, floor %0.2f", rate,
                 ASYM_RATE_FLOOR);
        failed++;
      end
    end
    fixed_beats = 0;
    busy_pct = 80;
    u_axi_m0.b_min = 1;
    u_axi_m1.b_min = 1;

    $display("max outstanding per manager: %0d reads, %0d writes", max_rd, max_wr);
    if (max_rd > 32 || max_wr > 16) begin
      $display("ERROR outstanding limits exceeded");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sq_dma unit test failed");
    $finish;
  end

endmodule
