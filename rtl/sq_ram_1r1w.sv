module sq_ram_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 64
) (
    input logic i_clk,
    input logic i_re,
    input logic [$clog2(WORDS)-1:0] i_raddr,
    output logic [WIDTH-1:0] o_rdata,
    input logic i_we,
    input logic [$clog2(WORDS)-1:0] i_waddr,
    input logic [WIDTH-1:0] i_wdata
);

  // asap7 one-read one-write macros
  localparam int unsigned KINDS = 3;

  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 46;
      1: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 83;
      1: return 230;
      default: return 276;
    endcase
  endfunction

  // arrays below this size stay in flops
  localparam int unsigned MACRO_MIN_BITS = 4096;

  // tiling with the fewest macros, then the least macro area; KINDS when none is used
  function automatic int unsigned pick_macro();
    int unsigned best = KINDS;
    int unsigned best_count = 0;
    int unsigned best_area = 0;
    if (WORDS * WIDTH < MACRO_MIN_BITS) return KINDS;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      int unsigned rows = (WORDS + macro_words(kind) - 1) / macro_words(kind);
      int unsigned cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
      int unsigned count = rows * cols;
      int unsigned area = count * macro_area(kind);
      if (best == KINDS || count < best_count || (count == best_count && area < best_area)) begin
        best = kind;
        best_count = count;
        best_area = area;
      end
    end
    return best;
  endfunction

  // only the layout flow defines SQ_ASAP7_MACROS, so simulation, lint and elaboration keep the flops
`ifdef SQ_ASAP7_MACROS
  localparam int unsigned MACRO = pick_macro();
`else
  localparam int unsigned MACRO = KINDS;
`endif

  if (MACRO == KINDS) begin : g_flops

    // behavioural model of a one-read one-write register file; a read of the address written in
    // the same cycle returns the old content, as the macro does
    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end
`ifdef SQ_ASAP7_MACROS
  else begin : g_macro

    localparam int unsigned MW = macro_width(MACRO);
    localparam int unsigned MD = macro_words(MACRO);
    localparam int unsigned MA = $clog2(MD);
    localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
    localparam int unsigned ROWS = (WORDS + MD - 1) / MD;
    localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

    logic [MA-1:0] macro_raddr;
    logic [MA-1:0] macro_waddr;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] wrow;
    logic [COLS*MW-1:0] wdata;
    logic [ROWS-1:0][COLS*MW-1:0] rdata;
    // pad bits of the last column are left open
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLS*MW-1:0] rdata_row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic read_q;
    logic [ROW_W-1:0] rrow_q;
    logic [WIDTH-1:0] hold_r;

    assign macro_raddr = MA'({{MA{1'b0}}, i_raddr});
    assign macro_waddr = MA'({{MA{1'b0}}, i_waddr});
    assign wdata = (COLS * MW)'(i_wdata);

    if (ROWS > 1) begin : g_row
      assign rrow = ROW_W'(i_raddr >> MA);
      assign wrow = ROW_W'(i_waddr >> MA);
    end else begin : g_one_row
      assign rrow = '0;
      assign wrow = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_r
      logic ren;
      logic wen;

      assign ren = i_re && (rrow == ROW_W'(r));
      assign wen = i_we && (wrow == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_c
        case (MACRO)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk(i_clk),
                .ren_in(ren),
                .raddr_in(macro_raddr),
                .rdata_out(rdata[r][c*MW+:MW]),
                .wclk(i_clk),
                .wen_in(wen),
                .waddr_in(macro_waddr),
                .wdata_in(wdata[c*MW+:MW]),
                .wmask_in({MW{1'b1}})
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk(i_clk),
                .ren_in(ren),
                .raddr_in(macro_raddr),
                .rdata_out(rdata[r][c*MW+:MW]),
                .wclk(i_clk),
                .wen_in(wen),
                .waddr_in(macro_waddr),
                .wdata_in(wdata[c*MW+:MW]),
                .wmask_in({MW{1'b1}})
            );
          end
          default: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk(i_clk),
                .ren_in(ren),
                .raddr_in(macro_raddr),
                .rdata_out(rdata[r][c*MW+:MW]),
                .wclk(i_clk),
                .wen_in(wen),
                .waddr_in(macro_waddr),
                .wdata_in(wdata[c*MW+:MW]),
                .wmask_in({MW{1'b1}})
            );
          end
        endcase
      end
    end

    // the macro output is not held after an idle cycle, so the last read is kept here
    always_ff @(posedge i_clk) begin
      read_q <= i_re;
      if (i_re) begin
        rrow_q <= rrow;
      end
      if (read_q) begin
        hold_r <= o_rdata;
      end
    end

    assign rdata_row = rdata[rrow_q];
    assign o_rdata = read_q ? rdata_row[WIDTH-1:0] : hold_r;

  end
`endif

`ifndef SYNTHESIS
  read_in_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < WORDS))
  else $error("sq_ram_1r1w read address out of range");
  write_in_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < WORDS))
  else $error("sq_ram_1r1w write address out of range");
`endif

endmodule
