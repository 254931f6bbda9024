// Bound checker for pyl2_id_pool: the ID on offer is free, an ID is taken only
// when offered and returned only while outstanding.

module pyl2_id_pool_sva #(
    parameter int unsigned ID_BITS = 6
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    avail_o,
    input logic [     ID_BITS-1:0] id_o,
    input logic                    take_i,
    input logic                    free_i,
    input logic [     ID_BITS-1:0] free_id_i,
    input logic [(1<<ID_BITS)-1:0] busy_o
);
  offer_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_o |-> !busy_o[id_o]);
  take_only_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o);
  free_only_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> busy_o[free_id_i]);
  no_offer_while_ids_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !avail_o && (busy_o != '1) |=> avail_o || (busy_o == '1));
endmodule

bind pyl2_id_pool pyl2_id_pool_sva #(
    .ID_BITS(ID_BITS)
) u_id_pool_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .avail_o(avail_o),
    .id_o(id_o),
    .take_i(take_i),
    .free_i(free_i),
    .free_id_i(free_id_i),
    .busy_o(busy_o)
);
