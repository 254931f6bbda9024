// Bound checker for the grant-ack table's pipe turn: a free entry kept for a woken retry
// waiter's replay, and the retry waiters' share of freed entries against waiting fill entries.

module pyl2_gack_turn_sva
  import pyl2_pkg::*;
#(
    parameter  int unsigned HOLD_BOUND = 20000,  // hang bound: +sva_gack_hold_bound=N
    localparam int unsigned STATE_W    = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          avail,         // the table has a free entry
    input logic                          pipe_take,
    input logic                          fill_take,
    input logic                          fill_grant,
    input logic                          fill_turn,
    input logic                          fill_hold,
    input logic                          retry_replay,  // a woken retry waiter not yet at S2
    input logic [MSHRS-1:0]              retry_woken,
    input logic [MSHRS-1:0][STATE_W-1:0] mshr_state
);
  // encodings of pyl2_mshr_file
  localparam logic [STATE_W-1:0] M_PIPE = 4'd1;
  localparam logic [STATE_W-1:0] M_READY = 4'd5;

  int unsigned hold_bound;
  initial if (!$value$plusargs("sva_gack_hold_bound=%d", hold_bound)) hold_bound = HOLD_BOUND;

  // fill grants since the last pipe take while a retry replay stays due
  logic fill_took_q;
  // cycles a free entry has been held from an asking fill entry, since its last take
  logic [31:0] held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_took_q <= 1'b0;
      held_q <= '0;
    end else begin
      if (!retry_replay || (pipe_take && avail)) fill_took_q <= 1'b0;
      else if (fill_grant) fill_took_q <= 1'b1;
      if (!(avail && fill_take) || fill_grant || pipe_take) held_q <= '0;
      else if (held_q != '1) held_q <= held_q + 1'b1;
    end
  end

  // the fill side is held only for a due replay and off its own turn
  fill_held_off_its_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_hold |-> retry_replay && !fill_turn);

  // a free entry and an asking fill entry: it is taken unless held for the replay
  free_entry_idle_only_when_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   avail && fill_take && !pipe_take && !fill_grant |-> fill_hold);

  // The retry waiters' bound: while a woken replay is due, fill grants and pipe takes
  // alternate (the fill side takes only on its turn, which a pipe take gives and its own
  // grant ends), so at most one fill grant comes before each pipe take. The replay finds an
  // entry unless that pipe take was another op's (a fresh clean hit, or another replay)
  one_fill_grant_per_pipe_take_while_replay_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retry_replay && fill_grant |-> !fill_took_q);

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
    .pipe_take(u_gack.pipe_take_i),
    .fill_take(u_gack.fill_take_i),
    .fill_grant(u_gack.fill_grant_o),
    .fill_turn(u_gack.fill_turn_q),
    .fill_hold(u_gack.fill_hold),
    .retry_replay(u_gack.retry_replay_i),
    .retry_woken(u_file.retry_woken_q),
    .mshr_state(u_file.state_q)
);
