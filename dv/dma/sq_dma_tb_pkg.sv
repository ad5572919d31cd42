package sq_dma_tb_pkg;

  import sq_pkg::*;

  typedef longint unsigned addr_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
    logic [1:0] resp;
  } region_t;

  // shared by both subordinate models and the checkers
  int unsigned salt;
  region_t error_regions[$];
  addr_t rec_lo;
  addr_t rec_hi;
  byte unsigned wmem[addr_t];
  bit wdone[addr_t];
  int unsigned fail_count;
  int unsigned read_err_beats;
  int unsigned write_err_bursts[2];
  addr_t read_bursts[addr_t];
  addr_t write_bursts[addr_t];

  function automatic void fail(string msg);
    fail_count++;
    if (fail_count <= 20) begin
      $display("%0t ERROR %s", $time, msg);
    end
  endfunction

  function automatic logic [31:0] hash32(addr_t x);
    logic [63:0] h;
    h = x ^ {32'h0, salt};
    h = h * 64'h9e37_79b9_7f4a_7c15;
    h = h ^ (h >> 29);
    h = h * 64'hbf58_476d_1ce4_e5b9;
    return h[63:32] ^ h[31:0];
  endfunction

  function automatic logic [SMP_DATA_W-1:0] beat_data(addr_t addr);
    logic [SMP_DATA_W-1:0] d;
    for (int j = 0; j < 16; j++) begin
      d[j*32+:32] = hash32(addr + addr_t'(4 * j));
    end
    return d;
  endfunction

  function automatic logic [1:0] resp_at(addr_t addr);
    foreach (error_regions[i]) begin
      if (addr >= error_regions[i].lo && addr < error_regions[i].hi) begin
        return error_regions[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic bit in_rec(addr_t addr);
    return addr >= rec_lo && addr < rec_hi;
  endfunction

  function automatic void clear_shared();
    wmem.delete();
    wdone.delete();
    read_bursts.delete();
    write_bursts.delete();
    read_err_beats = 0;
    write_err_bursts[0] = 0;
    write_err_bursts[1] = 0;
  endfunction

endpackage
