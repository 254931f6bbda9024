// Bound checker for pyl2_cmo: the per-bank request handshake, the in-flight count (bounded,
// never ending more operations than were taken), a queue place for every walk row answer,
// commands starting only when idle and finishing with nothing in flight, and completion bounds.

module pyl2_cmo_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned LIMIT   = 1,
    parameter int unsigned COUNT_W = 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              start_i,
    input cmo_cmd_t                          cmd_i,
    input logic                              finish_o,
    input logic     [      1:0]              phase_q,
    input logic     [BANKS-1:0]              req_valid,
    input req_t     [BANKS-1:0]              req_q,
    input logic     [BANKS-1:0]              take,
    input logic     [BANKS-1:0][        1:0] done_q,
    input logic     [BANKS-1:0]              row_valid_q,
    input cmo_row_t [BANKS-1:0]              row_q,
    input logic     [BANKS-1:0]              push_ready,
    input logic     [BANKS-1:0][COUNT_W-1:0] inflight_q
);
  localparam logic [1:0] PH_IDLE = 2'd0;
  localparam logic [1:0] PH_DRAIN = 2'd2;
  localparam int unsigned AGE_W = 32;

  // Hang bounds, as acquire_done_in_bound's: an operation taken ends within op_bound cycles
  // (its MSHR frees as an acquire's does), an operation the engine offers is taken within
  // offer_bound (S0 takes it once an MSHR is free), the drain's writebacks get their B within
  // drain_bound (memory). +sva_cmo_op_bound=N and the others set smaller ones (selftests).
  int unsigned op_bound;
  int unsigned offer_bound;
  int unsigned drain_bound;
  initial begin
    if (!$value$plusargs("sva_cmo_op_bound=%d", op_bound)) op_bound = 20000;
    if (!$value$plusargs("sva_cmo_offer_bound=%d", offer_bound)) offer_bound = 20000;
    if (!$value$plusargs("sva_cmo_drain_bound=%d", drain_bound)) drain_bound = 20000;
  end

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

    // Ends carry no operation id, so the k-th end is matched to the k-th take: age_q[i] is
    // the age of the i-th oldest operation in flight. An operation that never ends is either
    // seen here or, overtaken by younger ends, keeps inflight above 0 and so holds BUSY.
    logic [LIMIT-1:0][AGE_W-1:0] age_q;
    logic [LIMIT-1:0][AGE_W-1:0] age_next;
    logic [COUNT_W-1:0] ops_q;  // the checker's own in-flight count
    logic [1:0] ends;
    logic [AGE_W-1:0] offer_wait_q;
    assign ends = 2'(done_q[b][0]) + 2'(done_q[b][1]) + 2'(row_valid_q[b]);

    always_comb begin
      int unsigned kept;
      kept = (32'(ops_q) > 32'(ends)) ? 32'(ops_q) - 32'(ends) : 0;
      age_next = '0;
      for (int i = 0; i < LIMIT; i++) begin
        if (32'(i) < kept) age_next[i] = age_q[32'(i)+32'(ends)] + AGE_W'(1);
        else if (take[b] && (32'(i) == kept)) age_next[i] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        age_q <= '0;
        ops_q <= '0;
        offer_wait_q <= '0;
      end else begin
        age_q <= age_next;
        ops_q <= COUNT_W'(32'(ops_q) + 32'(take[b]) - 32'(ends));
        offer_wait_q <= (req_valid[b] && !take[b]) ? offer_wait_q + AGE_W'(1) : '0;
      end
    end

    op_ends_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (ops_q != '0) |-> (32'(age_q[0]) < op_bound));
    offer_taken_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_valid[b] |-> (32'(offer_wait_q) < offer_bound));
  end

  // BUSY (phase not idle) bound. Per bank the engine offers its operations one at a time
  // (N: 1, or a walk's SETS row ops and at most WAYS set/way ops per row); each waits at most
  // op_bound for a place below LIMIT (the oldest in flight ends), offer_bound to be taken and,
  // before the next offer, op_bound for the row answer it expands, plus 4 cycles of registers
  // (end, queue, row pop, load); then the last end (op_bound), the drain (drain_bound) and
  // the two phase steps.
  localparam longint unsigned WALK_OPS = longint'(SETS) * longint'(WAYS + 1);
  longint unsigned busy_age_q;
  longint unsigned busy_bound_q;
  logic [AGE_W-1:0] drain_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_age_q   <= '0;
      busy_bound_q <= '0;
      drain_wait_q <= '0;
    end else begin
      busy_age_q   <= (phase_q == PH_IDLE) ? '0 : busy_age_q + 1;
      drain_wait_q <= (phase_q == PH_DRAIN) ? drain_wait_q + AGE_W'(1) : '0;
      if (start_i && (phase_q == PH_IDLE)) begin
        busy_bound_q <= ((cmd_i.scope == CMO_SCOPE_ALL) ? WALK_OPS : 1) *
            (longint'(offer_bound) + 2 * longint'(op_bound) + 4) +
            longint'(op_bound) + longint'(drain_bound) + 2;
      end
    end
  end

  drain_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (phase_q == PH_DRAIN) |-> (32'(drain_wait_q) < drain_bound));
  busy_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (phase_q != PH_IDLE) |-> (busy_age_q < busy_bound_q));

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
    .cmd_i(cmd_i),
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
