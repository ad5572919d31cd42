// halves of wide bitwise cells, for the check pass of elab.sh only

(* techmap_celltype = "$mux" *)
module sq_elab_cut_mux #(
    parameter WIDTH = 1
) (
    input [WIDTH-1:0] A,
    input [WIDTH-1:0] B,
    input S,
    output [WIDTH-1:0] Y
);
  localparam LOW = WIDTH >> 1;

  generate
    if (WIDTH <= 64) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      \$mux #(
          .WIDTH(LOW)
      ) low (
          .A(A[LOW-1:0]),
          .B(B[LOW-1:0]),
          .S(S),
          .Y(Y[LOW-1:0])
      );
      \$mux #(
          .WIDTH(WIDTH - LOW)
      ) high (
          .A(A[WIDTH-1:LOW]),
          .B(B[WIDTH-1:LOW]),
          .S(S),
          .Y(Y[WIDTH-1:LOW])
      );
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
  localparam LOW = Y_WIDTH >> 1;

  generate
    if (Y_WIDTH <= 64 || A_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      \$not #(
          .A_SIGNED(A_SIGNED),
          .A_WIDTH (LOW),
          .Y_WIDTH (LOW)
      ) low (
          .A(A[LOW-1:0]),
          .Y(Y[LOW-1:0])
      );
      \$not #(
          .A_SIGNED(A_SIGNED),
          .A_WIDTH (Y_WIDTH - LOW),
          .Y_WIDTH (Y_WIDTH - LOW)
      ) high (
          .A(A[Y_WIDTH-1:LOW]),
          .Y(Y[Y_WIDTH-1:LOW])
      );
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
  localparam LOW = Y_WIDTH >> 1;

  generate
    if (Y_WIDTH <= 64 || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      \$and #(
          .A_SIGNED(A_SIGNED),
          .B_SIGNED(B_SIGNED),
          .A_WIDTH (LOW),
          .B_WIDTH (LOW),
          .Y_WIDTH (LOW)
      ) low (
          .A(A[LOW-1:0]),
          .B(B[LOW-1:0]),
          .Y(Y[LOW-1:0])
      );
      \$and #(
          .A_SIGNED(A_SIGNED),
          .B_SIGNED(B_SIGNED),
          .A_WIDTH (Y_WIDTH - LOW),
          .B_WIDTH (Y_WIDTH - LOW),
          .Y_WIDTH (Y_WIDTH - LOW)
      ) high (
          .A(A[Y_WIDTH-1:LOW]),
          .B(B[Y_WIDTH-1:LOW]),
          .Y(Y[Y_WIDTH-1:LOW])
      );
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
  localparam LOW = Y_WIDTH >> 1;

  generate
    if (Y_WIDTH <= 64 || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      \$or #(
          .A_SIGNED(A_SIGNED),
          .B_SIGNED(B_SIGNED),
          .A_WIDTH (LOW),
          .B_WIDTH (LOW),
          .Y_WIDTH (LOW)
      ) low (
          .A(A[LOW-1:0]),
          .B(B[LOW-1:0]),
          .Y(Y[LOW-1:0])
      );
      \$or #(
          .A_SIGNED(A_SIGNED),
          .B_SIGNED(B_SIGNED),
          .A_WIDTH (Y_WIDTH - LOW),
          .B_WIDTH (Y_WIDTH - LOW),
          .Y_WIDTH (Y_WIDTH - LOW)
      ) high (
          .A(A[Y_WIDTH-1:LOW]),
          .B(B[Y_WIDTH-1:LOW]),
          .Y(Y[Y_WIDTH-1:LOW])
      );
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
  localparam LOW = Y_WIDTH >> 1;

  generate
    if (Y_WIDTH <= 64 || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      \$xor #(
          .A_SIGNED(A_SIGNED),
          .B_SIGNED(B_SIGNED),
          .A_WIDTH (LOW),
          .B_WIDTH (LOW),
          .Y_WIDTH (LOW)
      ) low (
          .A(A[LOW-1:0]),
          .B(B[LOW-1:0]),
          .Y(Y[LOW-1:0])
      );
      \$xor #(
          .A_SIGNED(A_SIGNED),
          .B_SIGNED(B_SIGNED),
          .A_WIDTH (Y_WIDTH - LOW),
          .B_WIDTH (Y_WIDTH - LOW),
          .Y_WIDTH (Y_WIDTH - LOW)
      ) high (
          .A(A[Y_WIDTH-1:LOW]),
          .B(B[Y_WIDTH-1:LOW]),
          .Y(Y[Y_WIDTH-1:LOW])
      );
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
  localparam LOW = Y_WIDTH >> 1;

  generate
    if (Y_WIDTH <= 64 || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH) begin : g_keep
      wire _TECHMAP_FAIL_ = 1'b1;
    end else begin : g_cut
      \$xnor #(
          .A_SIGNED(A_SIGNED),
          .B_SIGNED(B_SIGNED),
          .A_WIDTH (LOW),
          .B_WIDTH (LOW),
          .Y_WIDTH (LOW)
      ) low (
          .A(A[LOW-1:0]),
          .B(B[LOW-1:0]),
          .Y(Y[LOW-1:0])
      );
      \$xnor #(
          .A_SIGNED(A_SIGNED),
          .B_SIGNED(B_SIGNED),
          .A_WIDTH (Y_WIDTH - LOW),
          .B_WIDTH (Y_WIDTH - LOW),
          .Y_WIDTH (Y_WIDTH - LOW)
      ) high (
          .A(A[Y_WIDTH-1:LOW]),
          .B(B[Y_WIDTH-1:LOW]),
          .Y(Y[Y_WIDTH-1:LOW])
      );
    end
  endgenerate
endmodule
