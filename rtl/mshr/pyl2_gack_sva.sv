// Bound checker for the grant-ack table: the pipe's view of a free entry, the fill side's turn,
// a bound on a fill entry's wait counted in cycles with a free entry, and a hang bound on the
// life of an entry.

module pyl2_gack_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned FILL_ENTRIES = FILLQ,
    parameter int unsigned LIFE_BOUND   = 20000
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic     [FILL_ENTRIES-1:0] fill_want,   // fill queue: entries asking for an entry
    input fill_id_t                    fill_pick,   // the one offered to the table
    input logic                        fill_take,
    input logic                        fill_grant,
    input logic                        avail,       // the table has a free entry this cycle
    input logic                        fill_hold,   // every free entry is kept for a retry
    input logic                        fill_turn,
    input logic                        s2_due,      // the S2 op is the woken retry replay
    input logic     [GACK_ENTRIES-1:0] live
);
  // A waiting fill entry keeps asking until granted; each cycle with a free entry beyond those
  // kept for retry replays takes one (the pipe or a fill entry). Round-robin puts at most
  // FILL_ENTRIES-1 fill grants before it. Pipe takes before each fill grant: at most one by an
  // op that is not a woken replay (it gives the fill side its turn, which stops such ops and new
  // wakes) and one woken replay (a wake while a fill entry asks needs nothing kept), plus once
  // the replays woken before the fill entry asked, at most MSHRS. So at most
  // 3*FILL_ENTRIES-1+MSHRS such cycles pass it by, and it is granted in the next. A hold lasts
  // until the replays' S2 (pyl2_gack_turn_sva).
  localparam int unsigned WAIT_BOUND = 3 * FILL_ENTRIES - 1 + MSHRS;
  localparam int unsigned COUNT_W = $clog2(WAIT_BOUND + 2);

  logic [FILL_ENTRIES-1:0][COUNT_W-1:0] passed_q;  // free-entry cycles that passed it by
  logic [FILL_ENTRIES-1:0] granted;

  always_comb begin
    for (int f = 0; f < FILL_ENTRIES; f++) granted[f] = fill_grant && (fill_pick == fill_id_t'(f));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int f = 0; f < FILL_ENTRIES; f++) begin
        if (!fill_want[f] || granted[f]) passed_q[f] <= '0;
        else if (avail && !fill_hold && (passed_q[f] != '1)) passed_q[f] <= passed_q[f] + 1'b1;
      end
    end
  end

  for (genvar f = 0; f < FILL_ENTRIES; f++) begin : g_wait
    fill_gack_wait_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     fill_want[f] |-> (32'(passed_q[f]) <= WAIT_BOUND));
  end

  // the turn is only held while a fill entry asks, so it never leaves a free entry idle
  fill_turn_only_while_fill_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_turn |-> fill_take);

  fill_take_names_a_waiting_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_take |-> (32'(fill_pick) < FILL_ENTRIES) && fill_want[fill_pick]);

  // with a free entry and a fill entry asking, someone takes it; any taker but the woken
  // replay (whose entry its wake gave it) gives the fill side its turn
  free_entry_taken_while_fill_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   avail && fill_take && !fill_grant && !fill_hold && !s2_due |=> fill_turn);

  // Entry life, a hang bound as acquire_done_in_bound's: an entry frees only on its client's E,
  // which the protocol does not bound (the grant's beats wait on the client's d_ready, then the
  // E is sent). Tests hold D up to 10,000 cycles (d_lane_hold) and E up to 2,000
  // (err_bad_inputs). +sva_gack_life_bound=N sets another.
  int unsigned life_bound;
  initial if (!$value$plusargs("sva_gack_life_bound=%d", life_bound)) life_bound = LIFE_BOUND;

  logic [GACK_ENTRIES-1:0][31:0] life_q;  // cycles live before this one

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      life_q <= '0;
    end else begin
      for (int g = 0; g < GACK_ENTRIES; g++) begin
        if (!live[g]) life_q[g] <= '0;
        else if (life_q[g] != '1) life_q[g] <= life_q[g] + 1'b1;
      end
    end
  end

  for (genvar g = 0; g < GACK_ENTRIES; g++) begin : g_life
    gack_entry_freed_in_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) live[g] |-> (life_q[g] < life_bound))
    else $error("grant-ack entry %0d live %0d cycles without its E", g, life_q[g]);
  end

endmodule

bind pyl2_mshr pyl2_gack_sva u_gack_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .fill_want(u_fillq.gack_want),
    .fill_pick(u_fillq.gack_pick),
    .fill_take(u_gack.fill_take_i),
    .fill_grant(u_gack.fill_grant_o),
    .avail(u_gack.avail_q),
    .fill_hold(u_gack.fill_hold),
    .fill_turn(u_gack.fill_turn_q),
    .s2_due(u_gack.s2_due_q),
    .live(u_gack.live_q)
);
