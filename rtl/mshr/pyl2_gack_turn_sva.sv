// Bound checker for the grant-ack table's retry waiters: the free entries kept for woken
// waiters' replays, their S2, and the waiters' share of freed entries against fill entries.

module pyl2_gack_turn_sva
  import pyl2_pkg::*;
#(
    parameter  int unsigned HOLD_BOUND = 20000,  // hang bound: +sva_gack_hold_bound=N
    localparam int unsigned STATE_W    = 4
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     avail,        // the table has a free entry
    input logic                                     pipe_avail,   // the S2 op may take one
    input logic                                     take,
    input logic                                     pipe_take,
    input logic                                     fill_take,
    input logic                                     fill_grant,
    input logic                                     fill_turn,
    input logic                                     fill_hold,
    input logic                                     retry_wake,
    input logic                                     retry_wait,
    input logic                                     cam_due,
    input logic     [  GACK_CNT_W-1:0]              free_cnt,
    input logic     [  GACK_CNT_W-1:0]              kept_cnt,
    input logic     [GACK_ENTRIES-1:0]              live,
    input logic                                     out_valid,
    input outcome_t                                 outcome,
    input logic     [       MSHRS-1:0]              retry_woken,
    input logic     [       MSHRS-1:0][STATE_W-1:0] mshr_state
);
  // encodings of pyl2_mshr_file
  localparam logic [STATE_W-1:0] M_PIPE = 4'd1;
  localparam logic [STATE_W-1:0] M_READY = 4'd5;

  int unsigned hold_bound;
  initial if (!$value$plusargs("sva_gack_hold_bound=%d", hold_bound)) hold_bound = HOLD_BOUND;

  logic kept;
  logic beyond_kept;  // a free entry that is not kept
  logic s2_due_q;  // the op in S2 is a woken retry waiter's replay
  // fill grants while retry waiters wait with nothing kept, since the last wake
  logic fill_took_q;
  // cycles a free entry has been held from an asking fill entry, since its last take
  logic [31:0] held_q;

  assign kept = (kept_cnt != '0);
  assign beyond_kept = (free_cnt > kept_cnt);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_due_q <= 1'b0;
      fill_took_q <= 1'b0;
      held_q <= '0;
    end else begin
      s2_due_q <= cam_due;
      if (!retry_wait || retry_wake) fill_took_q <= 1'b0;
      else if (fill_grant && !kept) fill_took_q <= 1'b1;
      if (!(avail && fill_take) || fill_grant || pipe_take) held_q <= '0;
      else if (held_q != '1) held_q <= held_q + 1'b1;
    end
  end

  free_count_matches_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (32'(free_cnt) == $countones(
      ~live
  )) && (avail == (free_cnt != '0)));

  // one kept entry per woken waiter, counted from the cycle it is woken
  kept_count_matches_woken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(kept_cnt) == $countones(
      retry_woken
  ) + 32'(retry_wake));

  // the entries kept for woken waiters stay free until their replays' S2
  kept_entries_are_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_cnt >= kept_cnt);

  due_replay_finds_its_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_due_q |-> pipe_avail);

  due_replay_never_retries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid && retry_woken[outcome.mshr] |-> (outcome.kind != OUT_RETRY));

  // any other op at S2 takes only an entry beyond the kept ones, off the fill side's turn
  other_op_takes_beyond_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pipe_avail && !s2_due_q |-> beyond_kept && !fill_turn);

  pipe_avail_only_with_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_avail |-> avail);

  fill_held_only_for_kept_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_hold == !beyond_kept);

  // a free entry and an asking fill entry: it is taken unless every free entry is kept
  free_entry_idle_only_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   avail && fill_take && !pipe_take && !fill_grant |-> fill_hold);

  // a retry waiter is never left beside a free entry that nobody takes, that is not kept for
  // another and that no fill entry is owed (while a fill entry asks, wakes wait for no keep)
  retry_waiter_woken_for_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_wait && !retry_wake && beyond_kept && !fill_turn && !take &&
                   (!fill_take || !kept) |=> retry_wake);

  // no wake while the fill side is owed the next free entry
  no_wake_on_fill_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_turn && !fill_grant |=> !retry_wake);

  // The retry waiters' share: with nothing kept, at most one fill grant comes between two wakes,
  // as a fill grant ends the fill side's turn and the next free entry wakes a waiter
  one_fill_grant_per_retry_wake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_wait && !kept && fill_grant |-> !fill_took_q);

  // a hold ends with the replays' S2 outcomes: a hang bound, as a replay's path through the
  // work register and S0 to S2 has none of its own here
  fill_hold_in_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q < hold_bound)
  else $error("grant-ack entry held %0d cycles from a waiting fill entry", held_q);

  for (genvar i = 0; i < MSHRS; i++) begin : g_woken
    // woken from M_RETRY: on its way to S2 until its outcome
    retry_woken_until_outcome :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     retry_woken[i] |-> (mshr_state[i] == M_READY) || (mshr_state[i] == M_PIPE));
  end

endmodule

bind pyl2_mshr pyl2_gack_turn_sva u_gack_turn_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .avail(u_gack.avail_q),
    .pipe_avail(u_gack.avail_o),
    .take(u_gack.take),
    .pipe_take(u_gack.pipe_take_i),
    .fill_take(u_gack.fill_take_i),
    .fill_grant(u_gack.fill_grant_o),
    .fill_turn(u_gack.fill_turn_q),
    .fill_hold(u_gack.fill_hold),
    .retry_wake(u_gack.retry_wake_q),
    .retry_wait(u_gack.retry_wait_i),
    .cam_due(u_gack.cam_due_i),
    .free_cnt(u_gack.free_cnt_q),
    .kept_cnt(u_gack.kept_cnt_q),
    .live(u_gack.live_q),
    .out_valid(u_file.out_valid_i),
    .outcome(u_file.outcome_i),
    .retry_woken(u_file.retry_woken_q),
    .mshr_state(u_file.state_q)
);
