module sq_gate_ram_sp_drv #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned CYCLES = 2000,
    parameter logic [63:0] SEED = 64'd1
) (
    input logic i_clk,
    input logic i_rst,
    input int i_fd,
    output logic o_done
);

  localparam int unsigned ADDR_W = $clog2(WORDS);

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [63:0] state;
  logic [(WIDTH+63)/64*64-1:0] random_bits;
  int unsigned cycle;
  bit read_seen;

  sq_ram_sp #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_en(en),
      .i_we(we),
      .i_addr(addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  function automatic logic [63:0] next(input logic [63:0] value);
    logic [63:0] x = value;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    return x;
  endfunction

  // Read data is sampled on the falling edge, away from the edge that updates it. Every word is
  // written once before the random traffic.
  always @(negedge i_clk) begin
    if (i_rst) begin
      state = SEED;
      cycle = 0;
      read_seen = 1'b0;
      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
    end else begin
      if (read_seen) $fdisplay(i_fd, "sp %0dx%0d %0d %h", WORDS, WIDTH, cycle, rdata);
      for (int part = 0; part < WIDTH; part += 64) begin
        state = next(state);
        random_bits[part+:64] = state;
      end
      wdata = random_bits[WIDTH-1:0];
      state = next(state);
      if (cycle < WORDS) begin
        en = 1'b1;
        we = 1'b1;
        addr = ADDR_W'(cycle);
      end else begin
        en = state[3:0] < 4'd11;
        we = state[4];
        addr = ADDR_W'(state[47:16] % WORDS);
      end
      if (en && !we) read_seen = 1'b1;
      cycle++;
    end
  end

  assign o_done = cycle >= WORDS + CYCLES;

`ifdef SQ_ASAP7_MACROS
  initial begin
    if (u_ram.MACRO == u_ram.KINDS) $display("sp %0dx%0d in flops", WORDS, WIDTH);
    else $display("sp %0dx%0d on macro kind %0d", WORDS, WIDTH, u_ram.MACRO);
  end
`endif

endmodule

module sq_gate_ram_1r1w_drv #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned CYCLES = 2000,
    parameter logic [63:0] SEED = 64'd1
) (
    input logic i_clk,
    input logic i_rst,
    input int i_fd,
    output logic o_done
);

  localparam int unsigned ADDR_W = $clog2(WORDS);

  logic re;
  logic we;
  logic [ADDR_W-1:0] raddr;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [63:0] state;
  logic [(WIDTH+63)/64*64-1:0] random_bits;
  int unsigned cycle;
  bit read_seen;

  sq_ram_1r1w #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_re(re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we(we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  function automatic logic [63:0] next(input logic [63:0] value);
    logic [63:0] x = value;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    return x;
  endfunction

  // sampled on the falling edge as above; a quarter of the reads are of the word being written
  always @(negedge i_clk) begin
    if (i_rst) begin
      state = SEED;
      cycle = 0;
      read_seen = 1'b0;
      re = 1'b0;
      we = 1'b0;
      raddr = '0;
      waddr = '0;
      wdata = '0;
    end else begin
      if (read_seen) $fdisplay(i_fd, "1r1w %0dx%0d %0d %h", WORDS, WIDTH, cycle, rdata);
      for (int part = 0; part < WIDTH; part += 64) begin
        state = next(state);
        random_bits[part+:64] = state;
      end
      wdata = random_bits[WIDTH-1:0];
      state = next(state);
      if (cycle < WORDS) begin
        re = 1'b0;
        we = 1'b1;
        waddr = ADDR_W'(cycle);
        raddr = '0;
      end else begin
        re = state[3:0] < 4'd10;
        we = state[7:4] < 4'd10;
        waddr = ADDR_W'(state[47:16] % WORDS);
        raddr = state[9:8] == 2'd0 ? waddr : ADDR_W'(state[63:48] % WORDS);
      end
      if (re) read_seen = 1'b1;
      cycle++;
    end
  end

  assign o_done = cycle >= WORDS + CYCLES;

`ifdef SQ_ASAP7_MACROS
  initial begin
    if (u_ram.MACRO == u_ram.KINDS) $display("1r1w %0dx%0d in flops", WORDS, WIDTH);
    else $display("1r1w %0dx%0d on macro kind %0d", WORDS, WIDTH, u_ram.MACRO);
  end
`endif

endmodule

module sq_gate_ram_tb;

  localparam int unsigned SHAPES = 17;

  // one shape for each macro and for the tilings of the design, with partial rows and columns
  localparam int unsigned SP_WORDS[9] = '{64, 128, 256, 256, 256, 256, 2048, 512, 100};
  localparam int unsigned SP_WIDTH[9] = '{256, 64, 32, 64, 128, 256, 39, 40, 300};
  localparam int unsigned RF_WORDS[8] = '{32, 64, 128, 64, 128, 128, 256, 100};
  localparam int unsigned RF_WIDTH[8] = '{138, 64, 64, 192, 32, 526, 64, 70};

  logic clk = 1'b0;
  logic rst = 1'b1;
  int fd;
  logic [SHAPES-1:0] done;

  always #1 clk = ~clk;

  for (genvar i = 0; i < 9; i++) begin : g_sp
    sq_gate_ram_sp_drv #(
        .WORDS(SP_WORDS[i]),
        .WIDTH(SP_WIDTH[i]),
        .SEED (64'h9e37_79b9_7f4a_7c15 + 64'(i))
    ) u_drv (
        .i_clk(clk),
        .i_rst(rst),
        .i_fd(fd),
        .o_done(done[i])
    );
  end

  for (genvar i = 0; i < 8; i++) begin : g_rf
    sq_gate_ram_1r1w_drv #(
        .WORDS(RF_WORDS[i]),
        .WIDTH(RF_WIDTH[i]),
        .SEED (64'hc2b2_ae3d_27d4_eb4f + 64'(i))
    ) u_drv (
        .i_clk(clk),
        .i_rst(rst),
        .i_fd(fd),
        .o_done(done[9+i])
    );
  end

  initial begin
    string path;
    if (!$value$plusargs("trace=%s", path)) path = "ram_trace.txt";
    fd = $fopen(path, "w");
    repeat (4) @(posedge clk);
    rst = 1'b0;
    wait (&done);
    $fclose(fd);
    $finish;
  end

endmodule
