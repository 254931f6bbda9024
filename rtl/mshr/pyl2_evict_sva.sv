// Bound checker for pyl2_evict: a reservation clears its entry's superseded mark, and at most
// one entry offers a line's dirty data to the writeback cam.

module pyl2_evict_sva
  import pyl2_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic  [WB_ENTRIES-1:0] rsv_onehot,
    input logic  [WB_ENTRIES-1:0] superseded_q,
    input logic  [WB_ENTRIES-1:0] match_ok,
    input line_t [WB_ENTRIES-1:0] line_q
);
  logic [WB_ENTRIES-1:0] rsv_onehot_q;
  logic                  same_line_twice;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) rsv_onehot_q <= '0;
    else rsv_onehot_q <= rsv_onehot;
  end

  always_comb begin
    same_line_twice = 1'b0;
    for (int a = 0; a < WB_ENTRIES; a++) begin
      for (int b = a + 1; b < WB_ENTRIES; b++) begin
        if (match_ok[a] && match_ok[b] && (line_q[a] == line_q[b])) same_line_twice = 1'b1;
      end
    end
  end

  // a mark left from the entry's previous line would hide the new line's data from the cam
  reserved_entry_not_superseded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rsv_onehot_q & superseded_q) == '0);

  one_matchable_entry_per_dirty_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !same_line_twice);

endmodule

bind pyl2_evict pyl2_evict_sva u_evict_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rsv_onehot(rsv_onehot),
    .superseded_q(superseded_q),
    .match_ok(match_ok_o),
    .line_q(line_q)
);
