module tb_gj_rdout_dl;

  import sq_pkg::*;
  import sq_gj_pkg::*;

  parameter int unsigned LANES = 4;
  parameter int unsigned SEED = 9;

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned ADDR_W = $clog2(GJ_MAX_N * GJ_MAX_N / LANES);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic term;
  logic start;
  logic [MAT_SLOT_W-1:0] slot;
  gj_mat_t hdr;
  logic zero;
  logic dl;
  logic busy;
  logic [MAT_SLOT_W-1:0] busy_slot;
  logic done;
  logic [GJ_MAX_N-1:0][MAT_IDX_W-1:0] perm;
  logic [GJ_MAX_N-1:0][MAT_IDX_W-1:0] invperm;
  logic re;
  logic [LANE_W-1:0] bank;
  logic [ADDR_W-1:0] addr;
  logic [CPLX_FP_W-1:0] rdata;
  gj_rd_t rd;
  logic post_valid;
  logic cvt_valid;
  logic post_ready;
  logic cvt_ready;

  sq_gj_rdout #(
      .LANES(LANES)
  ) u_rdout (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_term(term),
      .i_start(start),
      .i_slot(slot),
      .i_hdr(hdr),
      .i_zero(zero),
      .i_dl(dl),
      .o_busy(busy),
      .o_slot(busy_slot),
      .o_done(done),
      .i_perm(perm),
      .i_invperm(invperm),
      .o_re(re),
      .o_bank(bank),
      .o_addr(addr),
      .i_rdata(rdata),
      .o_rd(rd),
      .o_post_valid(post_valid),
      .o_cvt_valid(cvt_valid),
      .i_post_ready(post_ready),
      .i_cvt_ready(cvt_ready)
  );

  int passed;
  int failed;
  int post_seen;
  int cvt_seen;
  int post_pct;
  int cvt_pct;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %s", what);
    end
  endtask

  // storage element (row, col) of the slot reads back as its own coordinates
  function automatic logic [CPLX_FP_W-1:0] stored(int row, int col);
    return CPLX_FP_W'({slot, 4'(row), 4'(col)});
  endfunction

  always_ff @(posedge clk) begin
    if (re) begin
      int row;
      int col;
      row = int'(addr) / (int'(GJ_MAX_N) / int'(LANES));
      col = (int'(addr) % (int'(GJ_MAX_N) / int'(LANES))) * int'(LANES) + int'(bank);
      rdata <= stored(row, col);
    end
  end

  // consumers with random ready, each element checked in row-major order of its pass
  always @(posedge clk) begin
    if (rst_n && !term) begin
      if (post_valid && post_ready) begin
        int n;
        int row;
        int col;
        n   = post_seen % (int'(hdr.dim) * int'(hdr.dim));
        row = int'(perm[n/int'(hdr.dim)]);
        col = int'(invperm[n%int'(hdr.dim)]);
        check(
            int'(rd.row) == n / int'(hdr.dim) && int'(rd.col) == n % int'(hdr.dim) &&
                  rd.value == (zero ? '0 : stored(
            row, col)), $sformatf("post element %0d (row %0d col %0d)", n, rd.row, rd.col));
        post_seen++;
      end
      if (cvt_valid && cvt_ready) begin
        int n;
        int row;
        int col;
        n   = cvt_seen % (int'(hdr.dim) * int'(hdr.dim));
        row = int'(perm[n/int'(hdr.dim)]);
        col = int'(invperm[n%int'(hdr.dim)]);
        check(
            int'(rd.row) == n / int'(hdr.dim) && int'(rd.col) == n % int'(hdr.dim) &&
                  rd.value == (zero ? '0 : stored(
            row, col)), $sformatf("conversion element %0d (row %0d col %0d)", n, rd.row, rd.col));
        cvt_seen++;
      end
    end
    post_ready <= ($urandom % 100) < post_pct;
    cvt_ready  <= ($urandom % 100) < cvt_pct;
  end

  // a consumer that has not taken the element keeps seeing it unchanged
  post_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n || term)
      post_valid && !post_ready |=> post_valid && rd == $past(
      rd
  ))
  else $error("post element withdrawn before its handshake");

  cvt_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n || term)
      cvt_valid && !cvt_ready |=> cvt_valid && rd == $past(
      rd
  ))
  else $error("conversion element withdrawn before its handshake");

  task automatic read_out(string name, bit down, int n, bit is_zero, int post_p, int cvt_p);
    int elems;
    int guard;
    elems = n * n;
    post_pct = post_p;
    cvt_pct = cvt_p;
    post_seen = 0;
    cvt_seen = 0;
    for (int i = 0; i < int'(GJ_MAX_N); i++) begin
      perm[i] = MAT_IDX_W'(i);
      invperm[i] = MAT_IDX_W'(i);
    end
    for (int i = 0; i < n; i++) begin
      int j;
      int t;
      j = i + int'($urandom % (n - i));
      t = int'(perm[i]);
      perm[i] = perm[j];
      perm[j] = MAT_IDX_W'(t);
    end
    for (int i = 0; i < n; i++) invperm[perm[i]] = MAT_IDX_W'(i);
    @(negedge clk);
    hdr = '0;
    hdr.dim = MAT_DIM_W'(n);
    hdr.group = GROUP_W'($urandom % 273);
    hdr.tag = GTAG_W'($urandom);
    slot = MAT_SLOT_W'($urandom);
    zero = is_zero;
    dl = down;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    dl = !down;
    guard = 0;
    while (!done && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    @(negedge clk);
    check(post_seen == elems, $sformatf(
          "%s: %0d of %0d pass-0 elements at the factor unit", name, post_seen, elems));
    check(cvt_seen == (down ? 2 * elems : elems), $sformatf(
          "%s: %0d elements at the conversion unit (expected %0d)",
          name,
          cvt_seen,
          down ? 2 * elems : elems
          ));
    check(!busy && !post_valid && !cvt_valid, $sformatf("%s: idle after the last element", name));
    $display("read-out %s: %0d x %0d, %0d cycles", name, n, n, guard);
  endtask

  initial begin
    void'($urandom(SEED));
    passed = 0;
    failed = 0;
    term = 1'b0;
    start = 1'b0;
    dl = 1'b0;
    zero = 1'b0;
    hdr = '0;
    slot = '0;
    post_pct = 100;
    cvt_pct = 100;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    read_out("uplink, both ready", 0, 8, 0, 100, 100);
    read_out("uplink, random ready", 0, 16, 0, 40, 60);
    read_out("downlink, both ready", 1, 8, 0, 100, 100);
    read_out("downlink, random ready", 1, 16, 0, 50, 50);
    read_out("downlink, factor unit slow", 1, 5, 0, 10, 90);
    read_out("downlink, conversion slow", 1, 12, 0, 90, 10);
    read_out("downlink, zero inverse", 1, 3, 1, 30, 70);
    read_out("downlink, one layer", 1, 1, 0, 20, 20);
    read_out("uplink after downlink", 0, 4, 0, 50, 50);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "read-out test failed");
    $finish;
  end

endmodule
