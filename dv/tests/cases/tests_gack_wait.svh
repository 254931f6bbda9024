// AcquireS hits waiting for a grant-ack entry (sink) while one client keeps every sink of the
// bank (interface specification, client ports: rules H3 and C6, the wait-cycle argument);
// each waiting acquire must be granted within a bound stated from the traffic.

// Traffic, all in one bank, every line present in L2, Clean and in no L1: the keeper (client
// 1) sends one AcquireS hit every GW_ROUND cycles until it holds all N = MSHRS sinks of the
// bank, and sends each GrantAck GW_E_HOLD = N x GW_ROUND cycles after its grant. Then the
// waiters (client 0; in the mix every client but the keeper) send an AcquireS hit each. From
// then on the keeper sends each GrantAck in the same cycle as its next AcquireS hit, and
// releases the line once its GrantAck is gone, so every sink that frees meets a new hit.
// The specification gives no figure for this wait; the bound is the test's own. Every sink
// frees within GW_E_HOLD + GW_HIT of being taken (the GrantAck hold plus a hit's A to grant
// with a sink free), so the bank's sinks turn over at least once in that time. Served in
// arrival order, W waiters take the first W sinks that free after them; the test lets N more
// of the keeper's later hits pass as well: W + N frees, ceil(W / N) + 1 turnovers:
//   bound = (ceil(W / N) + 1) x (GW_E_HOLD + GW_HIT)
// One waiter: 208 cycles on min, 592 on default, 272 on odd, 336 on pnr and crowd, well below
// the 20,000-cycle hang checks. A waiter past its bound stops the keeper's traffic at once.
localparam int GW_ROUND = 16;
localparam int GW_E_HOLD = GW_ROUND * NMSHRS;
localparam int GW_HIT = 40;  // idle hit 10 cycles by design, plus D return behind other clients
localparam int GW_KEEPER = 1;
localparam int GW_DRAIN = 15000;  // wait for a waiter after the traffic stopped

typedef struct packed {
  int id;
  u64 line;
  longint pushed;
  longint due;  // cycle its GrantAck is driven: grant + GW_E_HOLD; -1 until granted
  logic paired;  // the keeper's next hit has been sent with this GrantAck
} gw_hit_t;

typedef struct packed {
  int client;
  int id;
  u64 line;
  longint a_valid;  // first cycle its A was valid at the port
  longint granted;  // first cycle its grant was valid, -1 until then
  logic flagged;
} gw_waiter_t;

typedef struct packed {
  longint due;
  int id;
  u64 line;
  logic on_time;
} gw_pair_t;

gw_hit_t gw_hits[$];
gw_waiter_t gw_waiters[$];
gw_pair_t gw_pairs[$];
u64 gw_pool[$];  // the keeper's lines, reused in turn
int gw_next;
int gw_bank;
int gw_offset;  // an operation pushed at cycle t is issued by its client model at t + gw_offset
int gw_bound;
logic gw_chain_on;
logic gw_stopped;  // a waiter went past its bound this round
longint gw_e_seen;
logic gw_e_at[longint];  // the keeper's GrantAck handshakes
int gw_acquires[NCL];  // acquires sent by each client this round
// results over the rounds
longint gw_worst;
string gw_worst_what;
int gw_over, gw_served, gw_pairs_total, gw_pairs_on_time, gw_e_on_time, gw_a_with_e, gw_overtakes;

// Issue timing of the client models relative to this code: a drop of a line not held ends in
// the step that issues it
task gw_calibrate();
  longint t = cycle;
  int id = push(GW_KEEPER, OP_DROP, line_at(gw_bank, 0, 64'h7FF));
  wait_op(id, 100);
  gw_offset = int'(results[id].done_cycle - t);
  if (gw_offset < 0 || gw_offset > 1) tb_error($sformatf("issue offset %0d, expected 0 or 1", gw_offset));
endtask

function int gw_sinks_held(input int client);
  int n = 0;
  foreach (sink_owner[s]) if ((BANK_BITS == 0 || (s >> GACK_BITS) == gw_bank) && sink_owner[s] == client) n++;
  return n;
endfunction

function void gw_push_hit();
  gw_hit_t h = '0;
  h.line = gw_pool[gw_next];
  gw_next = (gw_next + 1) % gw_pool.size();
  h.id = push(GW_KEEPER, OP_LOAD, h.line, 8 * $urandom_range(7));
  h.pushed = cycle;
  h.due = -1;
  gw_hits.push_back(h);
  gw_acquires[GW_KEEPER]++;
endfunction

// The granted hit whose GrantAck is due first and has no hit sent with it yet
function int gw_head();
  int k = -1;
  foreach (gw_hits[i])
    if (gw_hits[i].due >= 0 && !gw_hits[i].paired && (k < 0 || gw_hits[i].due < gw_hits[k].due)) k = i;
  return k;
endfunction

function void gw_report_over(input int i, input logic ended, input longint waited);
  gw_waiter_t w = gw_waiters[i];
  tb_error($sformatf("client %0d AcquireS of line %h (bank %0d), A valid at cycle %0d: %s at cycle %0d, waited %0d cycles, bound %0d; %0d keeper hits granted meanwhile",
                     w.client, w.line, gw_bank, w.a_valid, ended ? "granted" : "no grant", cycle, waited, gw_bound,
                     gw_granted_between(w.a_valid, cycle)));
  gw_over++;
  w.flagged = 1'b1;
  gw_waiters[i] = w;
endfunction

// The keeper's hits first offered a grant in (from, to]
function int gw_granted_between(input longint from, input longint to);
  macq_t a[$];
  int n = 0;
  foreach (gw_pool[i]) begin
    merge_acquires(gw_pool[i], from - 4 * GW_E_HOLD, a);
    foreach (a[j]) if (a[j].client == GW_KEEPER && a[j].granted && a[j].first_valid > from && a[j].first_valid <= to) n++;
  end
  return n;
endfunction

// One cycle: the keeper's GrantAcks and grants, its next hit with each GrantAck, the waiters
function void gw_step();
  if (mon_e_count[GW_KEEPER] != gw_e_seen) begin
    gw_e_seen = mon_e_count[GW_KEEPER];
    gw_e_at[mon_last_e_cycle[GW_KEEPER]] = 1'b1;
  end
  foreach (gw_hits[i])
    if (gw_hits[i].due < 0 && results[gw_hits[i].id].done) begin
      gw_hit_t h = gw_hits[i];
      h.due = results[h.id].done_cycle + longint'(GW_E_HOLD);
      gw_hits[i] = h;
    end
  if (gw_chain_on) begin
    int k = gw_head();
    if (k >= 0 && cycle >= gw_hits[k].due - longint'(gw_offset)) begin
      gw_hit_t h = gw_hits[k];
      gw_pair_t p;
      gw_push_hit();  // issued in the step that drives the GrantAck
      p.due = h.due;
      p.id = gw_hits[gw_hits.size() - 1].id;
      p.line = gw_hits[gw_hits.size() - 1].line;
      p.on_time = cycle == h.due - longint'(gw_offset);
      gw_pairs.push_back(p);
      void'(push(GW_KEEPER, OP_RELEASE, h.line));  // waits in the model for the GrantAck
      h.paired = 1'b1;
      gw_hits[k] = h;
    end
  end
  foreach (gw_waiters[i]) begin
    gw_waiter_t w = gw_waiters[i];
    if (w.granted >= 0) continue;
    if (results[w.id].done) begin
      macq_t a[$];
      merge_acquires(w.line, w.a_valid, a);
      w.granted = (a.size() > 0 && a[0].granted) ? a[0].first_valid : results[w.id].done_cycle;
      gw_waiters[i] = w;
      gw_served++;
      if (w.granted - w.a_valid > gw_worst) begin
        gw_worst = w.granted - w.a_valid;
        gw_worst_what = $sformatf("client %0d line %h", w.client, w.line);
      end
      if (w.granted - w.a_valid > gw_bound && !w.flagged) gw_report_over(i, 1'b1, w.granted - w.a_valid);
    end else if (!w.flagged && cycle - w.a_valid > gw_bound) begin
      gw_report_over(i, 1'b0, cycle - w.a_valid);
      gw_chain_on = 1'b0;  // stop before the design's own hang checks
      gw_stopped = 1'b1;
    end
  end
endfunction

task gw_run(input int cycles);
  repeat (cycles) begin
    gw_step();
    tick(1);
  end
endtask

function logic gw_waiters_granted();
  foreach (gw_waiters[i]) if (gw_waiters[i].granted < 0) return 1'b0;
  return 1'b1;
endfunction

// Lines present in L2, Clean, in no L1: client 0 reads each once and releases it
task gw_place(input u64 lines[$]);
  int ids[$];
  foreach (lines[i]) begin
    ids.push_back(push(0, OP_LOAD, lines[i], 0));
    ids.push_back(push(0, OP_RELEASE, lines[i]));
  end
  foreach (ids[i]) wait_op(ids[i]);
  tick(20);
endtask

// One round: the keeper takes every sink, the waiters arrive, the keeper's hits go on with its
// GrantAcks until every waiter is granted (or one is past its bound)
task gw_round(input int r, input int waiters[$], input u64 waiter_lines[$], inout int formed);
  longint g0[NCL];
  longint full_at, first_due = -1, latest_a;
  int full_held, push_at[$], pairs0 = gw_pairs.size(), n = 0, after = 0;
  logic round_ok = 1'b1;
  string what = $sformatf("round %0d", r);
  for (int c = 0; c < NCL; c++) begin
    g0[c] = mon_grants[c];
    gw_acquires[c] = 0;
  end
  gw_hits = {};
  gw_waiters = {};
  gw_stopped = 1'b0;
  gw_chain_on = 1'b0;
  for (int k = 0; k < NMSHRS; k++) begin
    gw_push_hit();
    gw_run(GW_ROUND);
  end
  while (gw_sinks_held(GW_KEEPER) < NMSHRS && n++ < 2000) gw_run(1);
  full_at = cycle;
  full_held = gw_sinks_held(GW_KEEPER);
  gw_chain_on = 1'b1;
  foreach (gw_hits[i]) if (gw_hits[i].due >= 0 && (first_due < 0 || gw_hits[i].due < first_due)) first_due = gw_hits[i].due;
  // each waiter's A valid before the first GrantAck can be taken (due + 1)
  foreach (waiters[i]) begin
    longint room = first_due - cycle - longint'(gw_offset) - 3;
    push_at.push_back((room > 0) ? $urandom_range(int'(room)) : 0);
  end
  for (int t = 0; ; t++) begin
    foreach (waiters[i])
      if (push_at[i] == t) begin
        gw_waiter_t w = '0;
        w.client = waiters[i];
        w.line = waiter_lines[i];
        w.id = push(w.client, OP_LOAD, w.line, 8 * $urandom_range(7));
        void'(push(w.client, OP_RELEASE, w.line));
        w.a_valid = cycle + longint'(gw_offset) + 1;
        w.granted = -1;
        gw_waiters.push_back(w);
        gw_acquires[w.client]++;
      end
    // on until every waiter is granted, and two rounds of the keeper's hits after that
    if (gw_waiters.size() == waiters.size() && gw_waiters_granted()) begin
      if (after++ >= 2 * GW_ROUND) break;
    end
    if (gw_stopped || t > GW_DRAIN) break;
    gw_step();
    tick(1);
  end
  gw_chain_on = 1'b0;
  foreach (gw_hits[i]) if (!gw_hits[i].paired) void'(push(GW_KEEPER, OP_RELEASE, gw_hits[i].line));
  n = 0;
  while (!gw_waiters_granted() && n++ < GW_DRAIN) gw_run(1);
  if (!gw_waiters_granted()) tb_error($sformatf("%s: a waiter still without a grant %0d cycles after the traffic stopped", what, GW_DRAIN));
  n = 0;
  while (!(&l1_idle) && n++ < 4 * GW_E_HOLD + 2000) gw_run(1);
  wait_all_idle();
  gw_run(20);
  // every acquire got exactly one grant (port monitor, at the last beat)
  if (port_monitors == 0) tb_error("no port monitor bound: grants cannot be counted");
  for (int c = 0; c < NCL; c++)
    if (mon_grants[c] - g0[c] != gw_acquires[c]) begin
      tb_error($sformatf("%s: client %0d got %0d grants for %0d acquires", what, c, mon_grants[c] - g0[c], gw_acquires[c]));
      round_ok = 1'b0;
    end
  foreach (gw_hits[i]) if (!results[gw_hits[i].id].done) tb_error($sformatf("%s: keeper hit of line %h not answered", what, gw_hits[i].line));
  // formed: every sink held by the keeper when the waiters came, no GrantAck before their A,
  // and most of the keeper's hits sent with a GrantAck on time
  latest_a = full_at;
  foreach (gw_waiters[i]) if (gw_waiters[i].a_valid > latest_a) latest_a = gw_waiters[i].a_valid;
  foreach (gw_e_at[t]) if (t >= full_at && t <= latest_a) round_ok = 1'b0;
  if (full_held < NMSHRS) round_ok = 1'b0;
  begin
    int on_time = 0, e_ok = 0;
    for (int i = pairs0; i < gw_pairs.size(); i++) begin
      gw_pair_t p = gw_pairs[i];
      macq_t a[$];
      gw_pairs_total++;
      if (p.on_time) begin
        on_time++;
        gw_pairs_on_time++;
      end
      if (gw_e_at.exists(p.due + 1)) begin
        e_ok++;
        gw_e_on_time++;
      end
      merge_acquires(p.line, p.due, a);
      if (a.size() > 0 && a[0].accepted == p.due + 1) gw_a_with_e++;
    end
    if (gw_pairs.size() == pairs0 || 2 * e_ok < gw_pairs.size() - pairs0 || on_time < e_ok) round_ok = 1'b0;
    foreach (gw_waiters[i]) gw_overtakes += gw_granted_between(gw_waiters[i].a_valid, gw_waiters[i].granted);
    if (round_ok) formed++;
    details = {details, $sformatf("r%0d:held=%0d/%0d,pairs=%0d/%0d,wait=", r, full_held, NMSHRS, e_ok,
                                  gw_pairs.size() - pairs0)};
    foreach (gw_waiters[i]) details = {details, $sformatf("%0d%s", gw_waiters[i].granted - gw_waiters[i].a_valid,
                                                          (i == gw_waiters.size() - 1) ? " " : "/")};
  end
endtask

task gw_test(input int waiter_count, input string name);
  int rounds = (len > 0) ? len : 4;
  int formed = 0, set = 3;
  int waiters[$];
  u64 lines[$];
  gw_bank = NBANKS - 1;
  gw_pool = {};
  gw_pairs = {};
  gw_e_at.delete();
  gw_next = 0;
  gw_worst = 0;
  gw_worst_what = "";
  gw_over = 0;
  gw_served = 0;
  gw_pairs_total = 0;
  gw_pairs_on_time = 0;
  gw_e_on_time = 0;
  gw_a_with_e = 0;
  gw_overtakes = 0;
  if (NCL < 2 || waiter_count < 1) begin
    tb_error($sformatf("%s needs the keeper and a waiter: %0d clients", name, NCL));
    return;
  end
  l1_capacity = 64;
  review_mem_latency(20);
  gw_calibrate();
  gw_e_seen = mon_e_count[GW_KEEPER];
  // the keeper's lines, then each round's waiter lines, each in its own set of the bank
  for (int k = 0; k < 2 * NMSHRS + 2; k++) begin
    gw_pool.push_back(line_in_set(gw_bank, set % NSETS, 0));
    set += 7;
  end
  lines = gw_pool;
  for (int k = 0; k < rounds * waiter_count; k++) begin
    lines.push_back(line_in_set(gw_bank, set % NSETS, 1));
    set += 7;
  end
  if (lines.size() > NSETS) tb_error($sformatf("%0d lines for %0d sets", lines.size(), NSETS));
  gw_place(lines);
  for (int c = 0; c < NCL && waiters.size() < waiter_count; c++) if (c != GW_KEEPER) waiters.push_back(c);
  gw_bound = (((waiters.size() + NMSHRS - 1) / NMSHRS) + 1) * (GW_E_HOLD + GW_HIT);
  e_delay_min = GW_E_HOLD;
  e_delay_max = GW_E_HOLD;
  for (int r = 0; r < rounds; r++) begin
    u64 wl[$];
    wl = {};
    waiters.shuffle();
    foreach (waiters[i]) wl.push_back(lines[gw_pool.size() + r * waiter_count + i]);
    gw_round(r, waiters, wl, formed);
  end
  e_delay_min = 0;
  e_delay_max = 0;
  if (formed < rounds)
    tb_error($sformatf("case not formed in %0d of %0d rounds: the keeper did not hold every sink when the waiters came, or its hits missed its GrantAcks",
                       rounds - formed, rounds));
  details = {details, $sformatf("waiters=%0d sinks=%0d e_hold=%0d bound=%0d served=%0d worst=%0d (%s) over=%0d ",
                                waiters.size(), NMSHRS, GW_E_HOLD, gw_bound, gw_served, gw_worst, gw_worst_what, gw_over),
             $sformatf("pairs=%0d on_time=%0d e_on_time=%0d a_with_e=%0d overtakes=%0d ", gw_pairs_total,
                       gw_pairs_on_time, gw_e_on_time, gw_a_with_e, gw_overtakes)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// gack_wait_bound: client 0 waits alone. gack_wait_bound_mix: every client but the keeper
// waits at once (three or more clients).
// ---------------------------------------------------------------------------------------
task run_gack_wait_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "gack_wait_bound": gw_test(1, name);
    "gack_wait_bound_mix": gw_test(NCL - 1, name);
    default: found = 1'b0;
  endcase
endtask
