module sq_dma_tb_axi
  import sq_pkg::*;
  import sq_dma_tb_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [SMP_ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic awvalid,
    output logic awready,
    input logic [SMP_DATA_W-1:0] wdata,
    input logic [SMP_STRB_W-1:0] wstrb,
    input logic wlast,
    input logic wvalid,
    output logic wready,
    output logic [SMP_ID_W-1:0] bid,
    output logic [1:0] bresp,
    output logic bvalid,
    input logic bready,
    input logic [SMP_ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic [3:0] arcache,
    input logic [2:0] arprot,
    input logic arvalid,
    output logic arready,
    output logic [SMP_ID_W-1:0] rid,
    output logic [SMP_DATA_W-1:0] rdata,
    output logic [1:0] rresp,
    output logic rlast,
    output logic rvalid,
    input logic rready
);

  // knobs, percent chance per cycle
  int unsigned ar_pct = 70;
  int unsigned r_pct = 80;
  int unsigned aw_pct = 70;
  int unsigned w_pct = 80;
  int unsigned b_pct = 80;
  int unsigned max_lat = 200;
  int unsigned min_lat = 1;
  int unsigned b_lat = 100;
  int unsigned b_min = 1;

  typedef struct {
    logic [SMP_ID_W-1:0] id;
    addr_t addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    logic [1:0] resp;
  } burst_t;

  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  bit rd_busy[32];
  bit wr_busy[32];
  int unsigned rd_out;
  int unsigned wr_out;
  int unsigned rd_max;
  int unsigned wr_max;
  int unsigned ar_count;
  int unsigned aw_count;
  int unsigned r_beats;
  int unsigned w_beats;
  int unsigned rec_writes;
  longint unsigned cycle;
  int r_sel;
  int b_sel;
  int unsigned reset_cycles;

  function automatic void check_addr(string ch, logic [ADDR_W-1:0] a, logic [7:0] len,
                                     logic [2:0] size, logic [1:0] burst, logic [3:0] cache,
                                     logic [2:0] prot);
    if (len > 8'd15) fail($sformatf("m%0d %s burst of %0d beats", INDEX, ch, len + 1));
    if (a[5:0] != 0) fail($sformatf("m%0d %s address %h not aligned", INDEX, ch, a));
    if ({20'h0, a[11:0]} + (32'(len) + 1) * 64 > 4096)
      fail($sformatf("m%0d %s burst at %h len %0d crosses 4 KB", INDEX, ch, a, len));
    if (size != 3'd6 || burst != AXI_BURST_INCR || cache != 4'b0011 || prot != 3'b000)
      fail($sformatf("m%0d %s attributes wrong", INDEX, ch));
  endfunction

  function automatic void reset_model();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    foreach (rd_busy[i]) rd_busy[i] = 0;
    foreach (wr_busy[i]) wr_busy[i] = 0;
    rd_out = 0;
    wr_out = 0;
    r_sel  = -1;
    b_sel  = -1;
  endfunction

  function automatic void clear_stats();
    rd_max = 0;
    wr_max = 0;
    ar_count = 0;
    aw_count = 0;
    r_beats = 0;
    w_beats = 0;
    rec_writes = 0;
  endfunction

  initial begin
    reset_model();
    clear_stats();
    cycle = 0;
    reset_cycles = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      reset_model();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      arready <= 1'b0;
      rvalid  <= 1'b0;
      if (reset_cycles != 0 && (rready || bready))
        fail($sformatf("m%0d ready during reset", INDEX));
      if (reset_cycles != 0 && (arvalid || awvalid || wvalid))
        fail($sformatf("m%0d valid during reset", INDEX));
      reset_cycles++;
    end else begin
      reset_cycles = 0;
      if (wvalid && aw_q.size() == 0 && !awvalid) fail($sformatf("m%0d W before AW", INDEX));

      // read address
      if (arvalid && arready) begin
        burst_t b;
        check_addr("read", araddr, arlen, arsize, arburst, arcache, arprot);
        if (rd_busy[arid]) fail($sformatf("m%0d ARID %0d reused while outstanding", INDEX, arid));
        rd_busy[arid] = 1;
        rd_out++;
        ar_count++;
        if (rd_out > rd_max) rd_max = rd_out;
        if (rd_out > SMP_RD_TAGS) fail($sformatf("m%0d %0d reads outstanding", INDEX, rd_out));
        b.id   = arid;
        b.addr = araddr;
        b.len  = int'(arlen) + 1;
        b.beat = 0;
        b.due  = cycle + longint'($urandom_range(max_lat, min_lat));
        b.resp = AXI_RESP_OKAY;
        rd_q.push_back(b);
        read_bursts[araddr] = araddr;
      end
      arready <= ($urandom_range(99) < ar_pct);

      // read data, any due burst, one beat at a time
      if (rvalid && rready) begin
        if (rd_q[r_sel].beat == rd_q[r_sel].len) begin
          rd_busy[rd_q[r_sel].id] = 0;
          rd_out--;
          rd_q.delete(r_sel);
        end
        r_sel = -1;
        r_beats++;
      end
      if (r_sel < 0 || !rvalid) begin
        int due[$];
        due = {};
        foreach (rd_q[i]) if (rd_q[i].due <= cycle) due.push_back(i);
        if (r_sel < 0 && due.size() != 0 && $urandom_range(99) < r_pct) begin
          addr_t a;
          r_sel = due[$urandom_range(due.size()-1)];
          a = rd_q[r_sel].addr + addr_t'(64 * rd_q[r_sel].beat);
          rid   <= rd_q[r_sel].id;
          rdata <= beat_data(a);
          rresp <= resp_at(a);
          if (resp_at(a) != AXI_RESP_OKAY) read_err_beats++;
          rlast <= (rd_q[r_sel].beat + 1 == rd_q[r_sel].len);
          rd_q[r_sel].beat++;
          rvalid <= 1'b1;
        end else begin
          rvalid <= 1'b0;
        end
      end

      // write address
      if (awvalid && awready) begin
        burst_t b;
        check_addr("write", awaddr, awlen, awsize, awburst, awcache, awprot);
        if (wr_busy[awid]) fail($sformatf("m%0d AWID %0d reused while outstanding", INDEX, awid));
        if (INDEX == 0 && in_rec(awaddr)) fail("record written on manager 0");
        if (in_rec(awaddr)) rec_writes++;
        wr_busy[awid] = 1;
        wr_out++;
        aw_count++;
        if (wr_out > wr_max) wr_max = wr_out;
        if (wr_out > SMP_WR_TAGS) fail($sformatf("m%0d %0d writes outstanding", INDEX, wr_out));
        b.id   = awid;
        b.addr = awaddr;
        b.len  = int'(awlen) + 1;
        b.beat = 0;
        b.due  = 0;
        b.resp = AXI_RESP_OKAY;
        aw_q.push_back(b);
        write_bursts[awaddr] = awaddr;
      end

      // write data in address order
      if (wvalid && wready) begin
        addr_t a;
        a = aw_q[0].addr + addr_t'(64 * aw_q[0].beat);
        for (int j = 0; j < 64; j++) begin
          if (wstrb[j]) wmem[a+addr_t'(j)] = wdata[j*8+:8];
        end
        if (resp_at(a) != AXI_RESP_OKAY) aw_q[0].resp = resp_at(a);
        aw_q[0].beat++;
        w_beats++;
        if (wlast != (aw_q[0].beat == aw_q[0].len))
          fail($sformatf("m%0d WLAST wrong at beat %0d of %0d", INDEX, aw_q[0].beat, aw_q[0].len));
        if (aw_q[0].beat == aw_q[0].len) begin
          burst_t b;
          b = aw_q.pop_front();
          b.due = cycle + longint'($urandom_range(b_lat, b_min));
          b_q.push_back(b);
        end
      end
      awready <= ($urandom_range(99) < aw_pct);
      wready  <= (aw_q.size() != 0 || (awvalid && awready)) && ($urandom_range(99) < w_pct);

      // write response, any due burst
      if (bvalid && bready) begin
        for (int j = 0; j < 64 * b_q[b_sel].len; j++) wdone[b_q[b_sel].addr+addr_t'(j)] = 1;
        if (b_q[b_sel].resp != AXI_RESP_OKAY) begin
          write_err_bursts[in_rec(b_q[b_sel].addr)]++;
        end
        wr_busy[b_q[b_sel].id] = 0;
        wr_out--;
        b_q.delete(b_sel);
        b_sel = -1;
      end
      if (b_sel < 0) begin
        int due[$];
        due = {};
        foreach (b_q[i]) if (b_q[i].due <= cycle) due.push_back(i);
        if (due.size() != 0 && $urandom_range(99) < b_pct) begin
          b_sel = due[$urandom_range(due.size()-1)];
          bid <= b_q[b_sel].id;
          bresp <= b_q[b_sel].resp;
          bvalid <= 1'b1;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
