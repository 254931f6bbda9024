// Techmap that make elab runs before check: each bitwise cell wider than 64 bits becomes slices of
// at most 64 bits with the same bit-to-bit connections (check's loop search costs the square of a
// cell's width). Cells whose operands differ in width are left as they are.

(* techmap_celltype = "$mux" *)
module split_mux #(
    parameter WIDTH = 1
) (
    input [WIDTH-1:0] A,
    input [WIDTH-1:0] B,
    input [0:0] S,
    output [WIDTH-1:0] Y
);
  wire _TECHMAP_FAIL_ = WIDTH <= 64;
  genvar i;
  for (i = 0; i < WIDTH; i = i + 64) begin : slice
    localparam W = WIDTH - i < 64 ? WIDTH - i : 64;
    \$mux #(
        .WIDTH(W)
    ) part (
        .A(A[i+W-1:i]),
        .B(B[i+W-1:i]),
        .S(S),
        .Y(Y[i+W-1:i])
    );
  end
endmodule

(* techmap_celltype = "$bwmux" *)
module split_bwmux #(
    parameter WIDTH = 1
) (
    input  [WIDTH-1:0] A,
    input  [WIDTH-1:0] B,
    input  [WIDTH-1:0] S,
    output [WIDTH-1:0] Y
);
  wire _TECHMAP_FAIL_ = WIDTH <= 64;
  genvar i;
  for (i = 0; i < WIDTH; i = i + 64) begin : slice
    localparam W = WIDTH - i < 64 ? WIDTH - i : 64;
    \$bwmux #(
        .WIDTH(W)
    ) part (
        .A(A[i+W-1:i]),
        .B(B[i+W-1:i]),
        .S(S[i+W-1:i]),
        .Y(Y[i+W-1:i])
    );
  end
endmodule

(* techmap_celltype = "$buf" *)
module split_buf #(
    parameter WIDTH = 1
) (
    input  [WIDTH-1:0] A,
    output [WIDTH-1:0] Y
);
  wire _TECHMAP_FAIL_ = WIDTH <= 64;
  genvar i;
  for (i = 0; i < WIDTH; i = i + 64) begin : slice
    localparam W = WIDTH - i < 64 ? WIDTH - i : 64;
    \$buf #(
        .WIDTH(W)
    ) part (
        .A(A[i+W-1:i]),
        .Y(Y[i+W-1:i])
    );
  end
endmodule

(* techmap_celltype = "$not" *)
module split_not #(
    parameter A_SIGNED = 0,
    parameter A_WIDTH  = 1,
    parameter Y_WIDTH  = 1
) (
    input  [A_WIDTH-1:0] A,
    output [Y_WIDTH-1:0] Y
);
  localparam SPLIT = Y_WIDTH > 64 && A_WIDTH == Y_WIDTH;
  wire _TECHMAP_FAIL_ = !SPLIT;
  genvar i;
  for (i = 0; SPLIT && i < Y_WIDTH; i = i + 64) begin : slice
    localparam W = Y_WIDTH - i < 64 ? Y_WIDTH - i : 64;
    \$not #(
        .A_SIGNED(0),
        .A_WIDTH (W),
        .Y_WIDTH (W)
    ) part (
        .A(A[i+W-1:i]),
        .Y(Y[i+W-1:i])
    );
  end
endmodule

(* techmap_celltype = "$and" *)
module split_and #(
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
  localparam SPLIT = Y_WIDTH > 64 && A_WIDTH == Y_WIDTH && B_WIDTH == Y_WIDTH;
  wire _TECHMAP_FAIL_ = !SPLIT;
  genvar i;
  for (i = 0; SPLIT && i < Y_WIDTH; i = i + 64) begin : slice
    localparam W = Y_WIDTH - i < 64 ? Y_WIDTH - i : 64;
    \$and #(
        .A_SIGNED(0),
        .B_SIGNED(0),
        .A_WIDTH (W),
        .B_WIDTH (W),
        .Y_WIDTH (W)
    ) part (
        .A(A[i+W-1:i]),
        .B(B[i+W-1:i]),
        .Y(Y[i+W-1:i])
    );
  end
endmodule

(* techmap_celltype = "$or" *)
module split_or #(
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
  localparam SPLIT = Y_WIDTH > 64 && A_WIDTH == Y_WIDTH && B_WIDTH == Y_WIDTH;
  wire _TECHMAP_FAIL_ = !SPLIT;
  genvar i;
  for (i = 0; SPLIT && i < Y_WIDTH; i = i + 64) begin : slice
    localparam W = Y_WIDTH - i < 64 ? Y_WIDTH - i : 64;
    \$or #(
        .A_SIGNED(0),
        .B_SIGNED(0),
        .A_WIDTH (W),
        .B_WIDTH (W),
        .Y_WIDTH (W)
    ) part (
        .A(A[i+W-1:i]),
        .B(B[i+W-1:i]),
        .Y(Y[i+W-1:i])
    );
  end
endmodule

(* techmap_celltype = "$xor" *)
module split_xor #(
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
  localparam SPLIT = Y_WIDTH > 64 && A_WIDTH == Y_WIDTH && B_WIDTH == Y_WIDTH;
  wire _TECHMAP_FAIL_ = !SPLIT;
  genvar i;
  for (i = 0; SPLIT && i < Y_WIDTH; i = i + 64) begin : slice
    localparam W = Y_WIDTH - i < 64 ? Y_WIDTH - i : 64;
    \$xor #(
        .A_SIGNED(0),
        .B_SIGNED(0),
        .A_WIDTH (W),
        .B_WIDTH (W),
        .Y_WIDTH (W)
    ) part (
        .A(A[i+W-1:i]),
        .B(B[i+W-1:i]),
        .Y(Y[i+W-1:i])
    );
  end
endmodule

(* techmap_celltype = "$xnor" *)
module split_xnor #(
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
  localparam SPLIT = Y_WIDTH > 64 && A_WIDTH == Y_WIDTH && B_WIDTH == Y_WIDTH;
  wire _TECHMAP_FAIL_ = !SPLIT;
  genvar i;
  for (i = 0; SPLIT && i < Y_WIDTH; i = i + 64) begin : slice
    localparam W = Y_WIDTH - i < 64 ? Y_WIDTH - i : 64;
    \$xnor #(
        .A_SIGNED(0),
        .B_SIGNED(0),
        .A_WIDTH (W),
        .B_WIDTH (W),
        .Y_WIDTH (W)
    ) part (
        .A(A[i+W-1:i]),
        .B(B[i+W-1:i]),
        .Y(Y[i+W-1:i])
    );
  end
endmodule
