// Bound checker for pyl2_tagdir, simulation side of the formal directory checks: every row
// written keeps a single writer (an owned line has exactly one sharer) and each tag in one way.

module pyl2_dir_sva
  import pyl2_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     wr_valid,
    input tag_row_t wr_row
);
  logic owned_not_single;
  logic tag_twice;

  always_comb begin
    owned_not_single = 1'b0;
    tag_twice = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (wr_row.ways[w].state != L2_INVALID) begin
        if (wr_row.ways[w].owned && !$onehot(wr_row.ways[w].sharers)) owned_not_single = 1'b1;
        for (int v = w + 1; v < WAYS; v++) begin
          if (wr_row.ways[v].state != L2_INVALID && wr_row.ways[v].tag == wr_row.ways[w].tag)
            tag_twice = 1'b1;
        end
      end
    end
  end

  dir_owned_single_sharer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> !owned_not_single);
  dir_tag_in_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid |-> !tag_twice);

endmodule

bind pyl2_tagdir pyl2_dir_sva u_dir_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .wr_valid(tagdir.wr_valid),
    .wr_row(tagdir.wr_row)
);
