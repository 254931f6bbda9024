// Bound checker for the grant-ack table's retry waiters: the free entry kept for the woken
// waiter's replay, its S2, and the waiters' share of freed entries against fill entries.

module pyl2_gack_turn_sva
  import pyl2_pkg::*;
#(
    parameter  int unsigned HOLD_BOUND = 20000,  // hang bound: +sva_gack_hold_bound=N
    localparam int unsigned STATE_W    = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic avail,  // the table has a free entry
    input logic spare,  // it has two
    input logic pipe_avail,  // the S2 op may take one
    input logic take,
    input logic pipe_take,
    input logic fill_take,
    input logic fill_grant,
    input logic fill_turn,
    input logic fill_hold,
    input logic kept,  // a free entry is kept for a retry waiter
    input logic retry_wake,
    input logic retry_wait,
    input logic cam_due,
    input logic [GACK_CNT_W-1:0] free_cnt,
    input logic [GACK_ENTRIES-1:0] live,
    input logic out_valid,
    input outcome_t outcome,
    input logic [MSHRS-1:0] retry_woken,
    input logic [MSHRS-1:0][STATE_W-1:0] mshr_state
);
  // encodings of pyl2_mshr_file
  localparam logic [STATE_W-1:0] M_PIPE = 4'd1;
  localparam logic [STATE_W-1:0] M_READY = 4'd5;

  int unsigned hold_bound;
  initial if (!$value$plusargs("sva_gack_hold_bound=%d", hold_bound)) hold_bound = HOLD_BOUND;

  logic s2_due_q;  // the op in S2 is the woken retry waiter's replay
  // fill grants while retry waiters wait with nothing kept, since the last wake
  logic fill_took_q;
  // cycles a free entry has been held from an asking fill entry, since its last take
  logic [31:0] held_q;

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
  )) && (avail == (free_cnt != '0)) && (spare == (free_cnt >= GACK_CNT_W'(2))));

  one_retry_replay_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(retry_woken));

  // the entry kept for the woken waiter stays free until its replay's S2
  kept_entry_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept |-> avail);

  due_replay_finds_its_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_due_q |-> pipe_avail);

  due_replay_never_retries :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid && retry_woken[outcome.mshr] |-> (outcome.kind != OUT_RETRY));

  // any other op at S2 takes only an entry beyond the kept one, off the fill side's turn
  other_op_takes_beyond_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pipe_avail && !s2_due_q |-> avail && !fill_turn && (!kept || spare));

  pipe_avail_only_with_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_avail |-> avail);

  fill_held_only_for_kept_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_hold == (kept && !spare));

  // a free entry and an asking fill entry: it is taken unless it is the kept one
  free_entry_idle_only_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   avail && fill_take && !pipe_take && !fill_grant |-> fill_hold);

  // a retry waiter is never left beside a free entry that nobody takes and no fill entry is owed
  retry_waiter_woken_for_free_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_wait && !kept && avail && !fill_turn && !take |=> kept);

  // The retry waiters' share: with nothing kept, at most one fill grant comes between two wakes,
  // as a fill grant ends the fill side's turn and the next free entry wakes a waiter
  one_fill_grant_per_retry_wake :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_wait && !kept && fill_grant |-> !fill_took_q);

  // a hold ends with the replay's S2 outcome: a hang bound, as the replay's path through the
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
    .spare(u_gack.spare_q),
    .pipe_avail(u_gack.avail_o),
    .take(u_gack.take),
    .pipe_take(u_gack.pipe_take_i),
    .fill_take(u_gack.fill_take_i),
    .fill_grant(u_gack.fill_grant_o),
    .fill_turn(u_gack.fill_turn_q),
    .fill_hold(u_gack.fill_hold),
    .kept(u_gack.kept),
    .retry_wake(u_gack.retry_wake_q),
    .retry_wait(u_gack.retry_wait_i),
    .cam_due(u_gack.cam_due_i),
    .free_cnt(u_gack.free_cnt_q),
    .live(u_gack.live_q),
    .out_valid(u_file.out_valid_i),
    .outcome(u_file.outcome_i),
    .retry_woken(u_file.retry_woken_q),
    .mshr_state(u_file.state_q)
);
