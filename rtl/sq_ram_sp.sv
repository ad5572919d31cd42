module sq_ram_sp #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64
) (
    input logic i_clk,
    input logic i_en,
    input logic i_we,
    input logic [$clog2(WORDS)-1:0] i_addr,
    input logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // asap7 one-port macros
  localparam int unsigned KINDS = 7;

  function automatic int unsigned macro_words(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 128;
      2: return 256;
      3: return 256;
      4: return 256;
      5: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 64;
      2: return 32;
      3: return 64;
      4: return 128;
      5: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 1518;
      1: return 344;
      2: return 344;
      3: return 688;
      4: return 1376;
      5: return 2752;
      default: return 3354;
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

    // behavioural model of a one-port macro without write mask; read data is held until the next read
    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem[i_addr];
        end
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

    logic [MA-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [COLS*MW-1:0] wdata;
    logic [ROWS-1:0][COLS*MW-1:0] rdata;
    // pad bits of the last column are left open
    /* verilator lint_off UNUSEDSIGNAL */
    logic [COLS*MW-1:0] rdata_row;
    /* verilator lint_on UNUSEDSIGNAL */
    logic read_q;
    logic [ROW_W-1:0] row_q;
    logic [WIDTH-1:0] hold_r;

    assign macro_addr = MA'({{MA{1'b0}}, i_addr});
    assign wdata = (COLS * MW)'(i_wdata);

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(i_addr >> MA);
    end else begin : g_one_row
      assign row = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_r
      logic ce;

      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_c
        case (MACRO)
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata[c*MW+:MW]),
                .rd_out(rdata[r][c*MW+:MW])
            );
          end
          1: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata[c*MW+:MW]),
                .rd_out(rdata[r][c*MW+:MW])
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata[c*MW+:MW]),
                .rd_out(rdata[r][c*MW+:MW])
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata[c*MW+:MW]),
                .rd_out(rdata[r][c*MW+:MW])
            );
          end
          4: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata[c*MW+:MW]),
                .rd_out(rdata[r][c*MW+:MW])
            );
          end
          5: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata[c*MW+:MW]),
                .rd_out(rdata[r][c*MW+:MW])
            );
          end
          default: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(i_clk),
                .ce_in(ce),
                .we_in(i_we),
                .addr_in(macro_addr),
                .wd_in(wdata[c*MW+:MW]),
                .rd_out(rdata[r][c*MW+:MW])
            );
          end
        endcase
      end
    end

    // the macro output is not held after a write or an idle cycle, so the last read is kept here
    always_ff @(posedge i_clk) begin
      read_q <= i_en && !i_we;
      if (i_en && !i_we) begin
        row_q <= row;
      end
      if (read_q) begin
        hold_r <= o_rdata;
      end
    end

    assign rdata_row = rdata[row_q];
    assign o_rdata = read_q ? rdata_row[WIDTH-1:0] : hold_r;

  end
`endif

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < WORDS))
  else $error("sq_ram_sp address out of range");
`endif

endmodule
