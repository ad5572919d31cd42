// 64-bit slices of wide bitwise cells, for the check pass of elab.sh only

(* techmap_celltype = "$mux" *)
module sq_elab_cut_mux #(
    parameter WIDTH = 1
) (
    input [WIDTH-1:0] A,
    input [WIDTH-1:0] B,
    input S,
    output [WIDTH-1:0] Y
);
  localparam PIECE = 64;

  genvar lsb;
  generate
    if (WIDTH <= PIECE) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      for (lsb = 0; lsb < WIDTH; lsb = lsb + PIECE) begin : g_piece
        localparam SIZE = WIDTH - lsb < PIECE ? WIDTH - lsb : PIECE;
        \$mux #(
            .WIDTH(SIZE)
        ) piece (
            .A(A[lsb+:SIZE]),
            .B(B[lsb+:SIZE]),
            .S(S),
            .Y(Y[lsb+:SIZE])
        );
      end
    end
  endgenerate
endmodule

(* techmap_celltype = "$not" *)
module sq_elab_cut_not #(
    parameter A_SIGNED = 0,
    parameter A_WIDTH  = 1,
    parameter Y_WIDTH  = 1
) (
    input  [A_WIDTH-1:0] A,
    output [Y_WIDTH-1:0] Y
);
  localparam PIECE = 64;

  genvar lsb;
  generate
    if (Y_WIDTH <= PIECE || A_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      for (lsb = 0; lsb < Y_WIDTH; lsb = lsb + PIECE) begin : g_piece
        localparam SIZE = Y_WIDTH - lsb < PIECE ? Y_WIDTH - lsb : PIECE;
        \$not #(
            .A_SIGNED(A_SIGNED),
            .A_WIDTH (SIZE),
            .Y_WIDTH (SIZE)
        ) piece (
            .A(A[lsb+:SIZE]),
            .Y(Y[lsb+:SIZE])
        );
      end
    end
  endgenerate
endmodule

(* techmap_celltype = "$and" *)
module sq_elab_cut_and #(
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0,
    parameter A_WIDTH  = 1,
    parameter B_WIDTH  = 1,
    parameter Y_WIDTH  = 1
) (
    input  [A_WIDTH-1:0] A,
    input  [B_WIDTH-1:0] B,
    output [Y_WIDTH-1:0] Y
);
  localparam PIECE = 64;

  genvar lsb;
  generate
    if (Y_WIDTH <= PIECE || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      for (lsb = 0; lsb < Y_WIDTH; lsb = lsb + PIECE) begin : g_piece
        localparam SIZE = Y_WIDTH - lsb < PIECE ? Y_WIDTH - lsb : PIECE;
        \$and #(
            .A_SIGNED(A_SIGNED),
            .B_SIGNED(B_SIGNED),
            .A_WIDTH (SIZE),
            .B_WIDTH (SIZE),
            .Y_WIDTH (SIZE)
        ) piece (
            .A(A[lsb+:SIZE]),
            .B(B[lsb+:SIZE]),
            .Y(Y[lsb+:SIZE])
        );
      end
    end
  endgenerate
endmodule

(* techmap_celltype = "$or" *)
module sq_elab_cut_or #(
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0,
    parameter A_WIDTH  = 1,
    parameter B_WIDTH  = 1,
    parameter Y_WIDTH  = 1
) (
    input  [A_WIDTH-1:0] A,
    input  [B_WIDTH-1:0] B,
    output [Y_WIDTH-1:0] Y
);
  localparam PIECE = 64;

  genvar lsb;
  generate
    if (Y_WIDTH <= PIECE || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      for (lsb = 0; lsb < Y_WIDTH; lsb = lsb + PIECE) begin : g_piece
        localparam SIZE = Y_WIDTH - lsb < PIECE ? Y_WIDTH - lsb : PIECE;
        \$or #(
            .A_SIGNED(A_SIGNED),
            .B_SIGNED(B_SIGNED),
            .A_WIDTH (SIZE),
            .B_WIDTH (SIZE),
            .Y_WIDTH (SIZE)
        ) piece (
            .A(A[lsb+:SIZE]),
            .B(B[lsb+:SIZE]),
            .Y(Y[lsb+:SIZE])
        );
      end
    end
  endgenerate
endmodule

(* techmap_celltype = "$xor" *)
module sq_elab_cut_xor #(
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0,
    parameter A_WIDTH  = 1,
    parameter B_WIDTH  = 1,
    parameter Y_WIDTH  = 1
) (
    input  [A_WIDTH-1:0] A,
    input  [B_WIDTH-1:0] B,
    output [Y_WIDTH-1:0] Y
);
  localparam PIECE = 64;

  genvar lsb;
  generate
    if (Y_WIDTH <= PIECE || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      for (lsb = 0; lsb < Y_WIDTH; lsb = lsb + PIECE) begin : g_piece
        localparam SIZE = Y_WIDTH - lsb < PIECE ? Y_WIDTH - lsb : PIECE;
        \$xor #(
            .A_SIGNED(A_SIGNED),
            .B_SIGNED(B_SIGNED),
            .A_WIDTH (SIZE),
            .B_WIDTH (SIZE),
            .Y_WIDTH (SIZE)
        ) piece (
            .A(A[lsb+:SIZE]),
            .B(B[lsb+:SIZE]),
            .Y(Y[lsb+:SIZE])
        );
      end
    end
  endgenerate
endmodule

(* techmap_celltype = "$xnor" *)
module sq_elab_cut_xnor #(
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0,
    parameter A_WIDTH  = 1,
    parameter B_WIDTH  = 1,
    parameter Y_WIDTH  = 1
) (
    input  [A_WIDTH-1:0] A,
    input  [B_WIDTH-1:0] B,
    output [Y_WIDTH-1:0] Y
);
  localparam PIECE = 64;

  genvar lsb;
  generate
    if (Y_WIDTH <= PIECE || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      for (lsb = 0; lsb < Y_WIDTH; lsb = lsb + PIECE) begin : g_piece
        localparam SIZE = Y_WIDTH - lsb < PIECE ? Y_WIDTH - lsb : PIECE;
        \$xnor #(
            .A_SIGNED(A_SIGNED),
            .B_SIGNED(B_SIGNED),
            .A_WIDTH (SIZE),
            .B_WIDTH (SIZE),
            .Y_WIDTH (SIZE)
        ) piece (
            .A(A[lsb+:SIZE]),
            .B(B[lsb+:SIZE]),
            .Y(Y[lsb+:SIZE])
        );
      end
    end
  endgenerate
endmodule
