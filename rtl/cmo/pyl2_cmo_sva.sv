// Bound checker for pyl2_cmo: the per-bank request handshake, the in-flight count
// (bounded, never ending more operations than were taken), a queue place for every
// walk row answer, and commands starting
// only when idle and finishing with nothing in flight.

module pyl2_cmo_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned LIMIT   = 1,
    parameter int unsigned COUNT_W = 1
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          start_i,
    input logic                          finish_o,
    input logic [      1:0]              phase_q,
    input logic [BANKS-1:0]              req_valid,
    input req_t [BANKS-1:0]              req_q,
    input logic [BANKS-1:0]              take,
    input logic [BANKS-1:0][        1:0] done_q,
    input logic [BANKS-1:0]              row_valid_q,
    input cmo_row_t [BANKS-1:0]          row_q,
    input logic [BANKS-1:0]              push_ready,
    input logic [BANKS-1:0][COUNT_W-1:0] inflight_q
);
  localparam logic [1:0] PH_IDLE = 2'd0;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    pyl2_handshake_sva #(
        .WIDTH($bits(req_t))
    ) u_req_handshake (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid  (req_valid[b]),
        .ready  (take[b]),
        .payload(req_q[b])
    );

    take_only_when_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take[b] |-> req_valid[b]);
    offered_ops_are_cmo :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid[b] |-> is_cmo(req_q[b].kind));
    inflight_within_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(inflight_q[b]) <= LIMIT);
    no_end_without_op :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(done_q[b][0]) + 32'(done_q[b][1]) + 32'(row_valid_q[b]) <=
                     32'(inflight_q[b]));
    // The row credit keeps a place in the queue for every row op in flight
    row_answer_has_a_place :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     row_valid_q[b] && (row_q[b].ways != '0) |-> push_ready[b]);
    row_ops_only_in_walks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_valid[b] && req_q[b].cmo_row |-> req_q[b].cmo_by_way);
    finish_with_nothing_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) finish_o |-> inflight_q[b] == '0);
  end

  start_only_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> phase_q == PH_IDLE);
  idle_offers_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_q == PH_IDLE |-> req_valid == '0);
endmodule

bind pyl2_cmo pyl2_cmo_sva #(
    .LIMIT  (LIMIT),
    .COUNT_W(COUNT_W)
) u_cmo_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .start_i(start_i),
    .finish_o(finish_o),
    .phase_q(phase_q),
    .req_valid(req_valid),
    .req_q(req_q),
    .take(take),
    .done_q(done_q),
    .row_valid_q(row_valid_q),
    .row_q(row_q),
    .push_ready(row_push_ready),
    .inflight_q(inflight_q)
);
