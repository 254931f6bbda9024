// Bound checker for pyl2_pf: the request handshake to S0, requests only for this
// bank's lines inside the page of their stream's last miss, one stream per client.

module pyl2_pf_sva
  import pyl2_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input bank_t                                             bank_id_i,
    input logic                                              enable_i,
    input logic                                              pf_valid_o,
    input req_t                                              pf_req_o,
    input logic                                              pf_take_i,
    input logic                                              load,
    input logic                                              load_same_page,
    input logic    [PF_STREAMS-1:0]                          match,
    input logic    [PF_STREAMS-1:0]                          train_here,
    input logic                                              train_valid_q,
    input client_t                                           train_client_q,
    input logic    [PF_STREAMS-1:0][$clog2(PF_DEGREE+1)-1:0] budget_q
);
  // S0 may drop a waiting request only when PF_EN goes low
  pyl2_handshake_sva #(
      .WIDTH($bits(req_t))
  ) u_req_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni && enable_i),
      .valid  (pf_valid_o),
      .ready  (pf_take_i),
      .payload(pf_req_o)
  );

  take_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_take_i |-> pf_valid_o);
  nothing_while_disabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |-> !pf_valid_o);
  request_is_prefetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pf_valid_o |-> pf_req_o.kind == REQ_PREFETCH);
  request_in_this_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_valid_o |-> bank_of(
      pf_req_o.line
  ) == bank_id_i);
  loaded_inside_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> load_same_page);
  one_stream_per_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(match));

  logic budget_ok;
  always_comb begin
    budget_ok = 1'b1;
    for (int i = 0; i < PF_STREAMS; i++) begin
      if (32'(budget_q[i]) > PF_DEGREE) budget_ok = 1'b0;
    end
  end

  // Stream s is client s's and only its
  streams_keyed_by_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_here == (train_valid_q ? (PF_STREAMS'(1) << train_client_q) : '0));
  budget_within_degree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) budget_ok);

endmodule

bind pyl2_pf pyl2_pf_sva u_pf_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .bank_id_i(bank_id_i),
    .enable_i(enable_i),
    .pf_valid_o(pf_valid_o),
    .pf_req_o(pf_req_o),
    .pf_take_i(pf_take_i),
    .load(load),
    .load_same_page(same_page(next_q[grant_index], last_q[grant_index])),
    .match(match),
    .train_here(train_here),
    .train_valid_q(train_valid_q),
    .train_client_q(train_client_q),
    .budget_q(budget_q)
);
