// Bound checker for pyl2_fifo: no push when full, no pop when empty, count in range.

module pyl2_fifo_sva #(
    parameter int unsigned DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input logic in_ready_o,
    input logic out_valid_o,
    input logic out_ready_i,
    input logic [$clog2(DEPTH+1)-1:0] count_o
);
  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= ($clog2(DEPTH + 1))'(DEPTH));
  full_means_not_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (count_o == ($clog2(DEPTH + 1))'(DEPTH)) |-> !in_ready_o);
  empty_means_not_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_o == '0) |-> !out_valid_o);
  count_moves_by_handshakes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   1'b1 |=> count_o == $past(count_o) + ($clog2(DEPTH + 1))'($past(in_valid_i && in_ready_o))
                                       - ($clog2(DEPTH + 1))'($past(out_valid_o && out_ready_i)));
endmodule

bind pyl2_fifo pyl2_fifo_sva #(
    .DEPTH(DEPTH)
) u_fifo_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .in_valid_i(in_valid_i),
    .in_ready_o(in_ready_o),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .count_o(count_o)
);
