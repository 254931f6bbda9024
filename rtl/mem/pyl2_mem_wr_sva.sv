// Bound checker for pyl2_mem_wr: W beats leave in AW order, one bank's write at a
// time, and the bank's w_last agrees with the beat count.

module pyl2_mem_wr_sva
  import pyl2_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              aw_push,
    input bank_t             grant_bank,
    input logic              w_push,
    input bank_t             order_bank,
    input logic              w_beat_last,
    input logic  [BANKS-1:0] w_last_i
);
  localparam int unsigned DEPTH = BANKS + 1;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  // Shadow of the AW order: banks in the order their AW entered the slice
  bank_t shadow[DEPTH];
  logic [PTR_W-1:0] head_q;
  logic [PTR_W-1:0] tail_q;
  logic [PTR_W:0] count_q;

  function automatic logic [PTR_W-1:0] advance(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (aw_push) begin
        shadow[tail_q] <= grant_bank;
        tail_q <= advance(tail_q);
      end
      if (w_push && w_beat_last) head_q <= advance(head_q);
      count_q <= count_q + (PTR_W + 1)'(aw_push) - (PTR_W + 1)'(w_push && w_beat_last);
    end
  end

  w_after_its_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> count_q != '0);
  w_in_aw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_push |-> order_bank == shadow[head_q]);
  bank_queued_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= (PTR_W + 1)'(BANKS));
  bank_w_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_push |-> w_last_i[order_bank] == w_beat_last);
endmodule

bind pyl2_mem_wr pyl2_mem_wr_sva u_mem_wr_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .aw_push(aw_push),
    .grant_bank(grant_bank),
    .w_push(w_push),
    .order_bank(order_bank),
    .w_beat_last(w_beat_last),
    .w_last_i(w_last_i)
);
