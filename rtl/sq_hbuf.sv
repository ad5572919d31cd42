module sq_hbuf
  import sq_pkg::*;
#(
    parameter int unsigned LAND_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // landing writes from the two managers
    input logic [1:0] i_dma_wr_valid,
    input hbuf_wr_t [1:0] i_dma_wr,
    output logic [1:0] o_dma_wr_ready,

    // channel read
    input logic i_ch_rd_en,
    input logic [CH_SLOT_W-1:0] i_ch_rd_slot,
    input logic [CH_WORD_W-1:0] i_ch_rd_word,
    output logic [SMP_DATA_W-1:0] o_ch_rd_data,

    // sample reads
    input logic [1:0] i_smp_rd_en,
    input logic [1:0][SMP_ADDR_W-1:0] i_smp_rd_addr,
    output logic [1:0][SMP_DATA_W-1:0] o_smp_rd_data,

    // filter store
    input logic i_flt_wr_en,
    input logic i_flt_wr_slot,
    input logic [FLT_WORD_W-1:0] i_flt_wr_word,
    input logic [SMP_DATA_W-1:0] i_flt_wr_data,
    input logic [1:0] i_flt_rd_en,
    input logic [1:0] i_flt_rd_slot,
    input logic [1:0][FLT_WORD_W-1:0] i_flt_rd_word,
    output logic [1:0][SMP_DATA_W-1:0] o_flt_rd_data
);

  // sample banks, one per lane of every segment of SMP_LANES * SMP_BANK_WORDS words
  localparam int unsigned SMP_LANES = 4;
  localparam int unsigned SMP_BANKS = 12;
  localparam int unsigned SMP_SEGMENTS = SMP_BANKS / SMP_LANES;
  localparam int unsigned SMP_BANK_WORDS = SMP_WORDS / SMP_BANKS;
  localparam int unsigned SMP_BANK_W = $clog2(SMP_BANKS);
  localparam int unsigned SMP_LANE_W = $clog2(SMP_LANES);
  localparam int unsigned SMP_ROW_W = $clog2(SMP_BANK_WORDS);
  localparam int unsigned SMP_SEGMENT_W = $clog2(SMP_SEGMENTS);
  localparam int unsigned SMP_SEGMENT_LSB = SMP_LANE_W + SMP_ROW_W;
  localparam int unsigned HEAD_BANK_W = CH_SLOT_W > SMP_BANK_W ? CH_SLOT_W : SMP_BANK_W;
  localparam int unsigned ENTRIES = 2 * LAND_DEPTH;

  if (SMP_WORDS % SMP_BANKS != 0 || SMP_BANKS % SMP_LANES != 0 || SMP_LANES != 1 << SMP_LANE_W
      || SMP_BANK_WORDS != 1 << SMP_ROW_W) begin : g_smp_bank_check
    $error("sq_hbuf: the sample buffer does not split into lanes and banks of powers of two");
  end

  if (SMP_LANES < 2 || SMP_SEGMENTS < 2 || SMP_LANE_W > SMP_ROW_W
      || SMP_SEGMENT_LSB + SMP_SEGMENT_W != SMP_ADDR_W) begin : g_smp_addr_check
    $error("sq_hbuf: the sample address is not a segment, a row and a lane field");
  end

  if (CH_SLOT_W != $clog2(CH_SLOTS) || CH_WORD_W != $clog2(CH_SLOT_WORDS)) begin : g_ch_bank_check
    $error("sq_hbuf: the channel slot or word field does not match the slot geometry");
  end

  // the read ports compare the whole landing address, so a channel address must fill it
  if (CH_SLOT_W + CH_WORD_W != SMP_ADDR_W) begin : g_ch_addr_check
    $error("sq_hbuf: a channel address is not exactly a slot and a word of the landing address");
  end

  // The lane adds the next SMP_LANE_W address bits to the low ones, so that at four lanes words
  // 1, 2 or 4 apart never share a bank. Each function takes only some bits, hence the waiver.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SMP_BANK_W-1:0] smp_bank(input logic [SMP_ADDR_W-1:0] addr);
    logic [SMP_LANE_W-1:0] lane;
    lane = addr[SMP_LANE_W-1:0] + addr[2*SMP_LANE_W-1:SMP_LANE_W];
    return SMP_BANK_W'({addr[SMP_SEGMENT_LSB+:SMP_SEGMENT_W], lane});
  endfunction

  function automatic logic [SMP_ROW_W-1:0] smp_row(input logic [SMP_ADDR_W-1:0] addr);
    return addr[SMP_SEGMENT_LSB-1:SMP_LANE_W];
  endfunction

  function automatic logic [CH_SLOT_W-1:0] ch_slot(input logic [SMP_ADDR_W-1:0] addr);
    return addr[CH_WORD_W+:CH_SLOT_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // landing queues
  logic [1:0][LAND_DEPTH-1:0] land_valid;
  hbuf_wr_t [1:0][LAND_DEPTH-1:0] land_entry;
  logic [1:0] land_pop;

  for (genvar q = 0; q < 2; q++) begin : g_land
    sq_hbuf_land #(
        .DEPTH(LAND_DEPTH)
    ) u_land (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_dma_wr_valid[q]),
        .i_entry(i_dma_wr[q]),
        .o_ready(o_dma_wr_ready[q]),
        .i_pop  (land_pop[q]),
        .o_valid(land_valid[q]),
        .o_entry(land_entry[q])
    );
  end

  // banks used by the array this cycle
  logic [CH_SLOTS-1:0] ch_use;
  logic [1:0][SMP_BANKS-1:0] smp_port_use;
  logic [SMP_BANKS-1:0] smp_use;

  always_comb begin
    ch_use = '0;
    smp_port_use = '0;
    if (i_ch_rd_en) begin
      ch_use[i_ch_rd_slot] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (i_smp_rd_en[p]) begin
        smp_port_use[p][smp_bank(i_smp_rd_addr[p])] = 1'b1;
      end
    end
  end

  assign smp_use = smp_port_use[0] | smp_port_use[1];

  // drain of the queue heads into free banks
  hbuf_wr_t [1:0] head;
  logic [1:0][HEAD_BANK_W-1:0] head_bank;
  logic [1:0] head_blocked;
  logic [1:0] head_want;
  logic same_bank;
  logic prefer_q1_r;
  logic [1:0][CH_SLOTS-1:0] ch_write;
  logic [1:0][SMP_BANKS-1:0] smp_write;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      head[q] = land_entry[q][0];
      if (head[q].sel == HBUF_CHAN) begin
        head_bank[q] = HEAD_BANK_W'(ch_slot(head[q].addr));
        head_blocked[q] = ch_use[ch_slot(head[q].addr)];
      end else begin
        head_bank[q] = HEAD_BANK_W'(smp_bank(head[q].addr));
        head_blocked[q] = smp_use[smp_bank(head[q].addr)];
      end
      head_want[q] = land_valid[q][0] && !head_blocked[q];
    end
  end

  assign same_bank   = head[0].sel == head[1].sel && head_bank[0] == head_bank[1];
  assign land_pop[0] = head_want[0] && !(same_bank && head_want[1] && prefer_q1_r);
  assign land_pop[1] = head_want[1] && !(same_bank && head_want[0] && !prefer_q1_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_q1_r <= 1'b0;
    end else if (same_bank && &head_want) begin
      prefer_q1_r <= !prefer_q1_r;
    end
  end

  always_comb begin
    ch_write  = '0;
    smp_write = '0;
    for (int q = 0; q < 2; q++) begin
      if (land_pop[q] && head[q].sel == HBUF_CHAN) begin
        ch_write[q][ch_slot(head[q].addr)] = 1'b1;
      end
      if (land_pop[q] && head[q].sel == HBUF_SMP) begin
        smp_write[q][smp_bank(head[q].addr)] = 1'b1;
      end
    end
  end

  // channel slots, one bank per slot
  logic [CH_SLOTS-1:0] ch_en;
  logic [CH_SLOTS-1:0] ch_we;
  logic [CH_SLOTS-1:0][CH_WORD_W-1:0] ch_addr;
  logic [CH_SLOTS-1:0][SMP_DATA_W-1:0] ch_wdata;
  logic [CH_SLOTS-1:0][SMP_DATA_W-1:0] ch_rdata;

  sq_hbuf_select #(
      .BANKS(CH_SLOTS),
      .ROW_W(CH_WORD_W),
      .READS(1)
  ) u_ch_select (
      .i_read(ch_use),
      .i_read_any(ch_use),
      .i_read_row(i_ch_rd_word),
      .i_write(ch_write),
      .i_write_row({head[1].addr[CH_WORD_W-1:0], head[0].addr[CH_WORD_W-1:0]}),
      .i_write_data({head[1].data, head[0].data}),
      .o_en(ch_en),
      .o_we(ch_we),
      .o_addr(ch_addr),
      .o_wdata(ch_wdata)
  );

  for (genvar b = 0; b < CH_SLOTS; b++) begin : g_ch
    sq_hbuf_bank #(
        .WORDS(CH_SLOT_WORDS)
    ) u_bank (
        .i_clk(i_clk),
        .i_en(ch_en[b]),
        .i_we(ch_we[b]),
        .i_addr(ch_addr[b]),
        .i_wdata(ch_wdata[b]),
        .o_rdata(ch_rdata[b])
    );
  end

  // sample buffer, banks by lane and segment
  logic [SMP_BANKS-1:0] smp_en;
  logic [SMP_BANKS-1:0] smp_we;
  logic [SMP_BANKS-1:0][SMP_ROW_W-1:0] smp_addr;
  logic [SMP_BANKS-1:0][SMP_DATA_W-1:0] smp_wdata;
  logic [SMP_BANKS-1:0][SMP_DATA_W-1:0] smp_rdata;

  sq_hbuf_select #(
      .BANKS(SMP_BANKS),
      .ROW_W(SMP_ROW_W),
      .READS(2)
  ) u_smp_select (
      .i_read(smp_port_use),
      .i_read_any(smp_use),
      .i_read_row({smp_row(i_smp_rd_addr[1]), smp_row(i_smp_rd_addr[0])}),
      .i_write(smp_write),
      .i_write_row({smp_row(head[1].addr), smp_row(head[0].addr)}),
      .i_write_data({head[1].data, head[0].data}),
      .o_en(smp_en),
      .o_we(smp_we),
      .o_addr(smp_addr),
      .o_wdata(smp_wdata)
  );

  for (genvar b = 0; b < SMP_BANKS; b++) begin : g_smp
    sq_hbuf_bank #(
        .WORDS(SMP_BANK_WORDS)
    ) u_bank (
        .i_clk(i_clk),
        .i_en(smp_en[b]),
        .i_we(smp_we[b]),
        .i_addr(smp_addr[b]),
        .i_wdata(smp_wdata[b]),
        .o_rdata(smp_rdata[b])
    );
  end

  // read ports
  hbuf_wr_t [ENTRIES-1:0] queued;
  logic [ENTRIES-1:0] queued_valid;

  always_comb begin
    for (int q = 0; q < 2; q++) begin
      for (int e = 0; e < LAND_DEPTH; e++) begin
        queued[q*LAND_DEPTH+e] = land_entry[q][e];
        queued_valid[q*LAND_DEPTH+e] = land_valid[q][e];
      end
    end
  end

  sq_hbuf_read #(
      .BANKS(CH_SLOTS),
      .ENTRIES(ENTRIES),
      .SEL(HBUF_CHAN)
  ) u_ch_read (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_en(i_ch_rd_en),
      .i_addr({i_ch_rd_slot, i_ch_rd_word}),
      .i_bank(i_ch_rd_slot),
      .i_queued_valid(queued_valid),
      .i_queued(queued),
      .i_bank_data(ch_rdata),
      .o_data(o_ch_rd_data)
  );

  for (genvar p = 0; p < 2; p++) begin : g_smp_read
    sq_hbuf_read #(
        .BANKS(SMP_BANKS),
        .ENTRIES(ENTRIES),
        .SEL(HBUF_SMP)
    ) u_read (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_en(i_smp_rd_en[p]),
        .i_addr(i_smp_rd_addr[p]),
        .i_bank(smp_bank(i_smp_rd_addr[p])),
        .i_queued_valid(queued_valid),
        .i_queued(queued),
        .i_bank_data(smp_rdata),
        .o_data(o_smp_rd_data[p])
    );
  end

  // filter ping-pong, one register-file copy of both slots per read port
  logic [1:0][SMP_DATA_W-1:0] flt_rdata;

  for (genvar c = 0; c < 2; c++) begin : g_flt
    sq_ram_1r1w #(
        .WORDS(FLT_SLOTS * FLT_SLOT_WORDS),
        .WIDTH(SMP_DATA_W)
    ) u_copy (
        .i_clk(i_clk),
        .i_re(i_flt_rd_en[c]),
        .i_raddr({i_flt_rd_slot[c], i_flt_rd_word[c]}),
        .o_rdata(flt_rdata[c]),
        .i_we(i_flt_wr_en),
        .i_waddr({i_flt_wr_slot, i_flt_wr_word}),
        .i_wdata(i_flt_wr_data)
    );
  end

  // output register, two cycles after the request
  always_ff @(posedge i_clk) begin
    o_flt_rd_data <= flt_rdata;
  end

  // assertions
`ifndef SYNTHESIS
  logic [ENTRIES-1:0][ENTRIES-1:0] dup;

  always_comb begin
    dup = '0;
    for (int a = 0; a < ENTRIES; a++) begin
      for (int b = a + 1; b < ENTRIES; b++) begin
        dup[a][b] = queued_valid[a] && queued_valid[b] && queued[a].sel == queued[b].sel
            && queued[a].addr == queued[b].addr;
      end
    end
  end

  landing_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dup == '0)
  else $error("two queued landing writes to one buffer word");

  smp_read_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &i_smp_rd_en |-> smp_bank(
      i_smp_rd_addr[0]
  ) != smp_bank(
      i_smp_rd_addr[1]
  ) || i_smp_rd_addr[0] == i_smp_rd_addr[1])
  else $error("two sample reads of one cycle in one bank");

  for (genvar p = 0; p < 2; p++) begin : g_check
    smp_read_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_smp_rd_en[p] |-> 32'(i_smp_rd_addr[p]) < SMP_WORDS)
    else $error("sample read address out of range");

    smp_write_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dma_wr_valid[p] && i_dma_wr[p].sel == HBUF_SMP |-> 32'(i_dma_wr[p].addr) < SMP_WORDS)
    else $error("sample landing address out of range");

    dma_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dma_wr_valid[p] && !o_dma_wr_ready[p] |=> i_dma_wr_valid[p] && $stable(
        i_dma_wr[p]
    ))
    else $error("landing write changed while stalled");
  end

`endif

endmodule
