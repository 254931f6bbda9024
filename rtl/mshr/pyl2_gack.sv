// Grant-ack table of one bank: an entry {line, way, client} per grant not yet
// acknowledged. Taken by the pipe (clean hits, S2) and by fill entries, the two sides
// in turn when both wait; a free entry is kept for each woken retry waiter, from every other
// taker, until its replay's S2. Freed only by E, which is always taken. A live entry locks
// its line. A fill entry may take several (one per merged grant); each remembers its taker.

module pyl2_gack
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // pipe, S2: the entry index is the grant's sink; avail_o answers for the op that was in S1
    output logic        avail_o,
    output gack_id_t    free_id_o,
    input  logic        pipe_take_i,
    input  gack_entry_t pipe_entry_i,

    // fill entries (round-robin in the fill queue): take free_id_o when the pipe does not
    input  logic        fill_take_i,
    input  gack_entry_t fill_entry_i,
    input  fill_id_t    fill_id_i,
    output logic        fill_grant_o,

    // retry waiters (MSHR file): the first is woken when a free entry can be kept for it
    input  logic retry_wait_i,  // some MSHR waits for an entry
    input  logic cam_due_i,     // the op in S1 is a woken waiter's replay
    output logic retry_wake_o,  // wake the first retry waiter now

    // E channel
    input logic     e_valid_i,
    input client_t  e_client_i,
    input gack_id_t e_entry_i,

    // table state for the lock cam and the checker
    output logic        [GACK_ENTRIES-1:0] live_o,
    output gack_entry_t [GACK_ENTRIES-1:0] entry_o,

    // a fill entry freed this cycle: its grant-ack entries are now the line's last holders
    input  logic     unchain_valid_i,
    input  fill_id_t unchain_fill_i,
    output logic     unchain_open_o,   // one of them still waits for its E

    // an entry freed by E this cycle (wakes its line)
    output logic  freed_o,
    output line_t freed_line_o,
    output logic  freed_chained_o, // taken by a fill entry that still lives

    // E for a free entry, an index past the table or from the wrong client
    output logic    err_valid_o,
    output client_t err_client_o
);
  logic [GACK_ENTRIES-1:0] live_q;
  logic [GACK_ENTRIES-1:0] chained_q;
  fill_id_t [GACK_ENTRIES-1:0] taker_q;
  logic [GACK_ENTRIES-1:0] unchain;
  logic [GACK_ENTRIES-1:0] live_d;
  gack_entry_t [GACK_ENTRIES-1:0] entry_q;
  logic avail_q;
  gack_id_t free_id_q;
  logic pipe_avail_q;  // the answer for the op now in S2, registered: gack_avail is early in S2

  // Free entries and kept entries, counted: a replay woken from retry (or being woken now)
  // keeps one free entry until its S2 outcome, so free_cnt_q >= kept_cnt_q always
  logic [GACK_CNT_W-1:0] free_cnt_q;
  logic [GACK_CNT_W-1:0] free_cnt_base;  // after this cycle's E, before its take
  logic [GACK_CNT_W-1:0] kept_cnt_q;
  logic kept;  // some entry is kept
  logic retry_wake_q;
  logic retry_wake_d;
  logic s2_due_q;  // the op in S2 is a woken replay: its entry was kept at its wake
  // free entries after this cycle beyond the kept ones (+0, +1): the take is late, so the
  // compares are made for both and the take selects
  logic beyond_kept;
  logic beyond_kept_and_one;
  logic [2:0] base_over_kept;  // [k]: free_cnt_base > kept_cnt_q + k
  logic fill_hold;  // every free entry is kept

  // set when another op took an entry, or a retry waiter was woken, while a fill entry waited:
  // the next free entry is the fill side's, so the two sides alternate
  logic fill_turn_q;
  logic fill_turn_d;
  logic fill_owed;  // fill_turn_d before this cycle's wake

  logic take;
  gack_entry_t take_entry;
  logic [GACK_ENTRIES-1:0] take_onehot;
  logic e_in_range;
  logic e_hit;
  logic [GACK_ENTRIES-1:0] e_onehot;
  logic any_free_next;
  gack_id_t pick_next;

  assign kept = (kept_cnt_q != '0);
  assign fill_hold = (free_cnt_q <= kept_cnt_q);
  assign fill_grant_o = fill_take_i && avail_q && !pipe_take_i && !fill_hold;
  assign take = (pipe_take_i && avail_q) || fill_grant_o;
  // a waiting fill entry keeps asking until granted, so a turn it holds is never idle
  assign fill_owed = !fill_grant_o && (fill_turn_q || (take && !s2_due_q && fill_take_i));
  assign fill_turn_d = fill_owed || (!fill_grant_o && retry_wake_d && fill_take_i);
  assign take_entry = pipe_take_i ? pipe_entry_i : fill_entry_i;

  always_comb begin
    take_onehot = '0;
    if (take) take_onehot[free_id_q] = 1'b1;
  end

  // E: the entry must be live and belong to the sender
  assign e_in_range = (32'(e_entry_i) < GACK_ENTRIES);
  assign e_hit = e_valid_i && e_in_range && live_q[e_entry_i] &&
      (entry_q[e_entry_i].client == e_client_i);

  always_comb begin
    e_onehot = '0;
    if (e_hit) e_onehot[e_entry_i] = 1'b1;
  end

  assign live_d = (live_q | take_onehot) & ~e_onehot;

  always_comb begin
    for (int g = 0; g < GACK_ENTRIES; g++) begin
      unchain[g] = unchain_valid_i && chained_q[g] && (taker_q[g] == unchain_fill_i);
    end
  end
  assign unchain_open_o = ((unchain & live_q & ~e_onehot) != '0);

  // Next free entry: gack_take comes late in S2, so both answers are prepared from
  // the mask after this cycle's E and the take only selects (free_id_q is free
  // whenever avail_q is set)
  logic [GACK_ENTRIES-1:0] free_base;
  logic [GACK_ENTRIES-1:0] free_other;
  gack_id_t pick_any;
  gack_id_t pick_other;

  always_comb begin
    free_base = ~(live_q & ~e_onehot);
    free_other = free_base;
    free_other[free_id_q] = 1'b0;
    pick_any = '0;
    pick_other = '0;
    for (int i = GACK_ENTRIES - 1; i >= 0; i--) begin
      if (free_base[i]) pick_any = gack_id_t'(i);
      if (free_other[i]) pick_other = gack_id_t'(i);
    end
    pick_next = take ? pick_other : pick_any;
  end

  assign free_cnt_base = free_cnt_q + GACK_CNT_W'(e_hit);
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      base_over_kept[k] = ({1'b0, free_cnt_base} > ({1'b0, kept_cnt_q} + (GACK_CNT_W + 1)'(k)));
    end
  end
  assign any_free_next = take ? (free_cnt_base >= GACK_CNT_W'(2)) : (free_cnt_base != '0);
  assign beyond_kept = take ? base_over_kept[1] : base_over_kept[0];
  assign beyond_kept_and_one = take ? base_over_kept[2] : base_over_kept[1];

  // Wake the first retry waiter when an entry beyond the kept ones is free after this cycle
  // and the fill side is not owed it; while a fill entry asks, only when nothing is kept (so
  // the two sides alternate). One wake every other cycle: the one woken now leaves M_RETRY
  // at this cycle's end.
  assign retry_wake_d = retry_wait_i && !retry_wake_q && beyond_kept && !fill_owed &&
      (!fill_take_i || !kept);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      chained_q <= '0;
      avail_q <= 1'b1;  // every entry free
      free_id_q <= '0;
      fill_turn_q <= 1'b0;
      pipe_avail_q <= 1'b0;
      free_cnt_q <= GACK_CNT_W'(GACK_ENTRIES);
      kept_cnt_q <= '0;
      retry_wake_q <= 1'b0;
      s2_due_q <= 1'b0;
    end else begin
      live_q <= live_d;
      chained_q <= chained_q & ~unchain;
      if (take) chained_q[free_id_q] <= fill_grant_o;
      avail_q <= any_free_next;
      free_id_q <= pick_next;
      fill_turn_q <= fill_turn_d;
      free_cnt_q <= take ? (free_cnt_base - 1'b1) : free_cnt_base;
      // a woken replay's S2 outcome, whatever it is, ends its keep
      kept_cnt_q <= kept_cnt_q + GACK_CNT_W'(retry_wake_d) - GACK_CNT_W'(s2_due_q);
      retry_wake_q <= retry_wake_d;
      s2_due_q <= cam_due_i;
      // A woken replay takes its kept entry. Any other op needs one beyond the kept ones and
      // this cycle's wake, off the fill side's turn; a replay at S2 now still counts as kept.
      pipe_avail_q <= cam_due_i ? any_free_next :
          ((retry_wake_d ? beyond_kept_and_one : beyond_kept) && !fill_turn_d);
    end
  end

  // Entry payload is meaningful only while live
  always_ff @(posedge clk_i) begin
    if (take) entry_q[free_id_q] <= take_entry;
    if (take) taker_q[free_id_q] <= fill_id_i;
  end

  assign avail_o = pipe_avail_q;
  assign retry_wake_o = retry_wake_q;
  assign free_id_o = free_id_q;
  assign live_o = live_q;
  assign entry_o = entry_q;
  assign freed_o = e_hit;
  assign freed_line_o = entry_q[e_entry_i].line;
  assign freed_chained_o = chained_q[e_entry_i] && !unchain[e_entry_i];
  assign err_valid_o = e_valid_i && !e_hit;
  assign err_client_o = e_client_i;

endmodule
