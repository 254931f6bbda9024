// Requests that find every way of their set they may use held, and set/way operations whose
// way is held, under traffic that keeps the set's ways held (interface specification, rules H3
// and H4; registers: partition masks, maintenance commands); each must end within a stated bound.

// The specification gives no bound for these waits (H4: a way that frees goes to the first
// waiter of the set that may use it, never first to a later request); the tests state one
// from their traffic. Every holder of a way is a request, DMA line operation or maintenance
// operation in flight in the bank (a miss, a probe, a fill, a grant awaiting its GrantAck).
// One keeps a way at most SW_HOLD cycles: pipe, victim probe and writeback entry (SW_PIPE),
// memory read (SW_MEM_MAX), GrantAck (SW_E_HOLD). A request accepted at its client port has
// ahead of it at most sw_cap - 1 others (sw_cap: the sources the traffic lets the clients
// use, plus SW_DMA_OPEN bursts, plus the maintenance command in flight); served in arrival
// order, even one after another, it is answered within sw_cap x SW_HOLD: 2,700 cycles on solo
// and default, 900 on min, 1,200 on odd, 1,500 on pnr (set/way commands and
// set_wait_bound_mask: see there), well below the 20,000-cycle hang checks. A longer wait is a
// request passed over.
localparam int SW_MEM_MIN = 20, SW_MEM_MAX = 60;  // memory read latency, no stalls
localparam int SW_E_HOLD = 30;  // every GrantAck this many cycles after its grant
localparam int SW_PIPE = 60;
localparam int SW_HOLD = SW_PIPE + SW_MEM_MAX + SW_E_HOLD;
localparam int SW_DMA_OPEN = 2;  // DMA bursts in flight at most, each within one line
localparam int SW_POOL_PER_WAY = 6;  // traffic lines per way the clients may use: most accesses miss
localparam int SW_FRESH_TAG = 400;  // tags of the burst lines, each used once (always a miss)
localparam int SW_CHECK_EVERY = 8;  // cycles between scans of the requests in flight
localparam int SW_LATE_READ = 30;  // A to memory read of a miss that waited (a few cycles when it does not)

typedef struct packed {
  int id;
  int client;
  u64 line;
  op_kind_e kind;
  longint pushed;
  logic burst;  // one of client 0's misses to fresh lines, issued in sequence
  logic flagged;  // reported over its bound already
} sw_op_t;

sw_op_t sw_open[$];  // operations of the traffic not yet ended
u64 sw_pool[NCL][$];  // lines each client's traffic uses
u64 sw_set_lines[$];  // every line of the set the test touches
int sw_out[NCL];  // sources each client's traffic may use
int sw_bound_of[NCL];  // each client's wait bound
logic [NCL-1:0] sw_on;  // clients whose traffic runs
logic sw_dma_on;
int sw_dma_open[$];  // DMA bursts in flight
longint sw_dma_pushed[int];
int sw_dma_bound;
longint sw_done_at[u64];  // (line, client) -> when its last acquire ended (a Release waits for its E)
int sw_bank, sw_set;
logic sw_failed;  // the traffic stops: a request went past its bound (with sw_stop_on_over) or past SW_GUARD
logic sw_stop_on_over;
localparam int SW_GUARD = 12000;  // a request waiting this long stops the traffic before the hang checks
// results
int sw_served, sw_burst_served, sw_burst_waited, sw_over, sw_dma_done;
longint sw_worst, sw_worst_burst, sw_worst_dma;
string sw_worst_what;

function void sw_reset(input int bank, input int set);
  sw_open = {};
  sw_set_lines = {};
  for (int c = 0; c < NCL; c++) begin
    sw_pool[c] = {};
    sw_out[c] = 0;
    sw_bound_of[c] = 0;
  end
  sw_on = '0;
  sw_dma_on = 1'b0;
  sw_dma_open = {};
  sw_dma_pushed.delete();
  sw_done_at.delete();
  sw_bank = bank;
  sw_set = set;
  sw_failed = 1'b0;
  sw_stop_on_over = 1'b1;
  sw_served = 0;
  sw_burst_served = 0;
  sw_burst_waited = 0;
  sw_over = 0;
  sw_dma_done = 0;
  sw_worst = 0;
  sw_worst_burst = 0;
  sw_worst_dma = 0;
  sw_worst_what = "";
endfunction

// Sources per client, min(16, MSHRS) in all (so that few requests queue at the port for an
// MSHR): client 0, which sends the bursts, the most, the others a quarter between them
function int sw_sources_of(input int c);
  int total = (NMSHRS < 16) ? NMSHRS : 16;
  int others = (NCL > 1) ? (total / 4) / (NCL - 1) : 0;
  int first;
  if (NCL > 1 && others < 1) others = 1;
  first = total - others * (NCL - 1);
  if (first < 2) first = 2;
  return (c == 0) ? first : others;
endfunction

function void sw_add_line(input u64 line);
  foreach (sw_set_lines[i]) if (sw_set_lines[i] == line) return;
  sw_set_lines.push_back(line);
endfunction

function string sw_kind_name(input op_kind_e kind);
  case (kind)
    OP_LOAD: return "AcquireS";
    OP_STORE: return "AcquireM";
    OP_AMO: return "Atomic";
    default: return kind.name();
  endcase
endfunction

function logic sw_needs_source(input op_kind_e kind);
  return kind == OP_LOAD || kind == OP_STORE || kind == OP_AMO;
endfunction

// A handshake of the acquire an operation sent, -1 while it has not been accepted
function longint sw_accepted(input sw_op_t o);
  if (!macq.exists(o.line)) return -1;
  for (int i = macq[o.line].size() - 1; i >= 0; i--)
    if (macq[o.line][i].client == o.client && macq[o.line][i].accepted >= o.pushed) return macq[o.line][i].accepted;
  return -1;
endfunction

// Misses of the set holding a way at cycle t that chose it after cycle `since`: an acquire
// (among each line's latest 16) that read memory in (since + 3, t] (its victim chosen a cycle
// or two before) and is not answered, or was answered within the last SW_E_HOLD cycles (its
// GrantAck not yet sent)
function int sw_misses_holding(input longint t, input longint since);
  int n = 0;
  foreach (sw_set_lines[i]) begin
    u64 line = sw_set_lines[i];
    logic held = 1'b0;
    if (macq.exists(line))
      for (int j = macq[line].size() - 1; j >= 0 && j >= macq[line].size() - 16; j--) begin
        macq_t a = macq[line][j];
        longint ar = mem_first(MEV_AR, line, a.accepted);
        if (a.accepted <= t && ar > since + 3 && ar <= t && (!a.granted || a.first_valid + SW_E_HOLD > t)) held = 1'b1;
      end
    if (held) n++;
  end
  return n;
endfunction

function void sw_report_over(input sw_op_t o, input longint accepted, input longint waited, input logic ended);
  string burst = "", how = "no answer after";
  string what;
  if (o.burst) burst = ", burst miss";
  if (ended) how = "answered after";
  what = $sformatf("client %0d %s of line %h (bank %0d set %0d%s), A accepted at cycle %0d", o.client,
                   sw_kind_name(o.kind), o.line, sw_bank, sw_set, burst, accepted);
  sw_over++;
  tb_error($sformatf("%s: %s %0d cycles, bound %0d; %0d requests of the set accepted after it answered meanwhile",
                     what, how, waited, sw_bound_of[o.client],
                     overtakers(sw_set_lines, accepted, cycle)));
  if (sw_stop_on_over) sw_failed = 1'b1;
endfunction

// Push one operation of client c's traffic, on a line of its pool with nothing of it in flight
function void sw_push_one(input int c);
  u64 line, key;
  int p, id;
  logic free_line = 1'b0;
  op_t o;
  sw_op_t rec;
  for (int tries = 0; tries < 8 && !free_line; tries++) begin
    line = sw_pool[c][$urandom_range(sw_pool[c].size() - 1)];
    free_line = 1'b1;
    foreach (sw_open[i]) if (sw_open[i].client == c && sw_open[i].line == line) free_line = 1'b0;
  end
  if (!free_line) return;
  key = (line << 4) | u64'(c);
  p = $urandom_range(99);
  // a Release right after a grant waits at the head of the client's queue for its GrantAck
  if (p >= 85 && sw_done_at.exists(key) && cycle - sw_done_at[key] < SW_E_HOLD + 8) p = 0;
  if (p < 40) o = mk_op(OP_LOAD, line, 8 * $urandom_range(7), 8);
  else if (p < 70) o = mk_op(OP_STORE, line, 8 * $urandom_range(7), 8, {$urandom(), $urandom()});
  else if (p < 85) begin
    logic dbl = $urandom_range(1);
    o = mk_op(OP_AMO, line, dbl ? 8 * $urandom_range(7) : 4 * $urandom_range(15), dbl ? 8 : 4,
              {$urandom(), $urandom()});
    o.amo_op = $urandom_range(8);
  end else if (p < 93) o = mk_op(OP_RELEASE, line);
  else o = mk_op(OP_DROP, line);
  id = op_push(c, o);
  rec = '0;
  rec.id = id;
  rec.client = c;
  rec.line = line;
  rec.kind = o.kind;
  rec.pushed = cycle;
  sw_open.push_back(rec);
endfunction

// Client 0's misses to fresh lines of the set, one after another into its queue, so that the
// later ones are allocated behind the earlier ones
function void sw_push_burst(input int n, inout int next_tag);
  for (int k = 0; k < n; k++) begin
    u64 line = line_in_set(sw_bank, sw_set, u64'(SW_FRESH_TAG + next_tag++));
    int p = $urandom_range(99);
    op_t o;
    sw_op_t rec;
    if (p < 40) o = mk_op(OP_LOAD, line, 0, 8);
    else if (p < 80) o = mk_op(OP_STORE, line, 8 * $urandom_range(7), 8, {$urandom(), $urandom()});
    else begin
      o = mk_op(OP_AMO, line, 8 * $urandom_range(7), 8, {$urandom(), $urandom()});
      o.amo_op = AMO_ADD;
    end
    sw_add_line(line);
    rec = '0;
    rec.id = op_push(0, o);
    rec.client = 0;
    rec.line = line;
    rec.kind = o.kind;
    rec.pushed = cycle;
    rec.burst = 1'b1;
    sw_open.push_back(rec);
  end
endfunction

function void sw_dma_step();
  u64 line;
  logic write;
  int start, beats, c;
  for (int i = sw_dma_open.size() - 1; i >= 0; i--) begin
    int id = sw_dma_open[i];
    if (!results[id].done) begin
      if (cycle - sw_dma_pushed[id] > sw_dma_bound && !sw_failed) begin
        tb_error($sformatf("DMA burst %0d (line %h, queued at cycle %0d): no response after %0d cycles, bound %0d", id,
                           dma_cmds[id].addr >> 6, sw_dma_pushed[id], cycle - sw_dma_pushed[id], sw_dma_bound));
        sw_over++;
        sw_failed = 1'b1;
      end
      continue;
    end
    if (results[id].done_cycle - sw_dma_pushed[id] > sw_worst_dma)
      sw_worst_dma = results[id].done_cycle - sw_dma_pushed[id];
    sw_dma_done++;
    sw_dma_open.delete(i);
  end
  if (!sw_dma_on || sw_failed || sw_dma_open.size() >= SW_DMA_OPEN || $urandom_range(7) != 0) return;
  c = $urandom_range(NCL - 1);
  line = sw_pool[c][$urandom_range(sw_pool[c].size() - 1)];
  write = $urandom_range(1);
  if (write)
    foreach (sw_dma_open[i]) if (dma_cmds[sw_dma_open[i]].write && (dma_cmds[sw_dma_open[i]].addr >> 6) == line) return;
  start = $urandom_range(3);
  beats = $urandom_range(4 - start, 1);
  begin
    int id = dma_push(write, $urandom_range(15), (line << 6) + u64'(16 * start), beats, 4, DMA_INCR, $urandom(), 1'b1);
    sw_dma_open.push_back(id);
    sw_dma_pushed[id] = cycle;
  end
endfunction

// One cycle of the test: retire ended operations, check the ones in flight, feed the traffic
function void sw_step();
  int need[NCL];
  for (int c = 0; c < NCL; c++) need[c] = 0;
  for (int i = sw_open.size() - 1; i >= 0; i--) begin
    sw_op_t o = sw_open[i];
    op_result_t r = results[o.id];
    if (!r.done) begin
      if (sw_needs_source(o.kind)) need[o.client]++;
      continue;
    end
    if (sw_needs_source(o.kind) && r.issue_cycle != 0) begin
      longint waited = r.done_cycle - r.issue_cycle;
      sw_served++;
      sw_done_at[(o.line << 4) | u64'(o.client)] = r.done_cycle;
      if (waited > sw_worst) begin
        sw_worst = waited;
        sw_worst_what = $sformatf("client %0d %s of line %h", o.client, sw_kind_name(o.kind), o.line);
      end
      if (o.burst) begin
        sw_burst_served++;
        if (waited > sw_worst_burst) sw_worst_burst = waited;
        // its memory read came late: it waited for a way (a fresh line has no other requester)
        if (mem_first(MEV_AR, o.line, r.issue_cycle) - r.issue_cycle >= SW_LATE_READ) sw_burst_waited++;
      end
      if (waited > sw_bound_of[o.client] && !o.flagged) sw_report_over(o, r.issue_cycle, waited, 1'b1);
    end
    sw_open.delete(i);
  end
  // acquires in flight, by their A handshake (an Atomic's is seen only at its AtomicAck)
  if (cycle % SW_CHECK_EVERY == 0)
    foreach (sw_open[i])
      if (!results[sw_open[i].id].done && (sw_open[i].kind == OP_LOAD || sw_open[i].kind == OP_STORE)) begin
        sw_op_t o = sw_open[i];
        longint acc = sw_accepted(o);
        if (acc < 0) continue;
        if (cycle - acc > SW_GUARD) sw_failed = 1'b1;
        if (!o.flagged && cycle - acc > sw_bound_of[o.client]) begin
          sw_report_over(o, acc, cycle - acc, 1'b0);
          o.flagged = 1'b1;
          sw_open[i] = o;
        end
      end
  sw_dma_step();
  if (sw_failed) return;
  for (int c = 0; c < NCL; c++) begin
    if (!sw_on[c]) continue;
    while (need[c] < sw_out[c] && dq[c].size() < 2) begin
      int pushed_before = sw_open.size();
      sw_push_one(c);
      if (sw_open.size() == pushed_before) break;
      if (sw_needs_source(sw_open[sw_open.size()-1].kind)) need[c]++;
    end
  end
endfunction

// Traffic time of a round: two bounds
function int sw_round_cycles();
  return 2 * sw_bound_of[0];
endfunction

task sw_run(input int cycles);
  for (int t = 0; t < cycles && !sw_failed; t++) begin
    sw_step();
    tick(1);
  end
endtask

// Traffic off; every operation in flight ends (requests passed over drain once new requests
// stop; those over their bound are reported as they end)
task sw_drain(input string what);
  int n = 0;
  sw_on = '0;
  sw_dma_on = 1'b0;
  while ((sw_open.size() != 0 || sw_dma_open.size() != 0) && n < 20000) begin
    sw_step();
    tick(1);
    n++;
  end
  if (sw_open.size() != 0 || sw_dma_open.size() != 0)
    tb_error($sformatf("%s: %0d operations and %0d DMA bursts still open 20000 cycles after the traffic stopped", what,
                       sw_open.size(), sw_dma_open.size()));
  wait_all_idle();
  tick(SW_E_HOLD + 20);
endtask

// Memory latency, backpressure and GrantAck timing of every test here; l1_capacity above the
// pools, so a victim in L2 is often still held in an L1 and must be probed
task sw_knobs();
  mem_lat_min = SW_MEM_MIN;
  mem_lat_max = SW_MEM_MAX;
  mem_stall_pct = 0;
  d_stall_pct = 5;
  b_stall_pct = 5;
  e_delay_min = SW_E_HOLD;
  e_delay_max = SW_E_HOLD;
  l1_capacity = 64;
  silent_pct = 50;
endtask

// Every client's bound, sw_cap x SW_HOLD (see the top)
function void sw_set_bounds();
  int cap = SW_DMA_OPEN;
  for (int c = 0; c < NCL; c++) cap += sw_out[c];
  for (int c = 0; c < NCL; c++) sw_bound_of[c] = cap * SW_HOLD;
endfunction

// ---------------------------------------------------------------------------------------
// set_wait_bound: every client's traffic on SW_POOL_PER_WAY x WAYS lines of one set
// (AcquireS, AcquireM, Atomics, Releases, drops; probes between clients and of L2 victims
// still in an L1), DMA reads and writes of them. Each round starts from an idle bank: every
// client's partition mask is set to one way, then two, then all of them, client 0 misses sw_out[0]
// fresh lines of the set issued in sequence, and the traffic runs on for two bounds. Every
// request and burst within its bound; formed: of each round's burst misses beyond the ways,
// half read memory SW_LATE_READ cycles or more after their A (they waited for a way).
// ---------------------------------------------------------------------------------------
function logic [31:0] sw_round_mask(input int r);
  int n = (r % 3 == 0) ? 1 : (r % 3 == 1) ? 2 : NWAYS;
  logic [31:0] m = '0;
  for (int k = 0; k < n; k++) m[(r + 1 + k) % NWAYS] = 1'b1;
  return m;
endfunction

task t_set_wait_bound();
  int rounds = (len > 0) ? len : 3;
  int next_tag = 0, burst_total = 0, formed_rounds = 0;
  sw_reset(NBANKS - 1, 13 % NSETS);
  sw_knobs();
  for (int c = 0; c < NCL; c++) begin
    sw_out[c] = sw_sources_of(c);
    for (int k = 0; k < SW_POOL_PER_WAY * NWAYS; k++) begin
      sw_pool[c].push_back(line_in_set(sw_bank, sw_set, u64'(k)));
      sw_add_line(line_in_set(sw_bank, sw_set, u64'(k)));
    end
  end
  sw_set_bounds();
  sw_dma_bound = sw_bound_of[0];
  for (int r = 0; r < rounds && !sw_failed; r++) begin
    int waited0 = sw_burst_waited;
    logic [31:0] mask = sw_round_mask(r);
    for (int c = 0; c < NCL; c++) write_mask(c, mask);
    sw_push_burst(sw_out[0], next_tag);
    burst_total += sw_out[0];
    sw_run(2 * sw_out[0] + 10);  // the burst is accepted before the other traffic starts
    sw_on = '1;
    sw_dma_on = 1'b1;
    sw_run(sw_round_cycles());
    sw_drain($sformatf("round %0d", r));
    if (2 * (sw_burst_waited - waited0) >= sw_out[0] - $countones(mask)) formed_rounds++;
    details = {details, $sformatf("r%0d_mask=%h_burst_waited=%0d ", r, mask, sw_burst_waited - waited0)};
  end
  for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  if (!sw_failed && formed_rounds < rounds)
    tb_error($sformatf("case not formed: %0d of %0d rounds had half their burst misses wait for a way", formed_rounds,
                       rounds));
  details = {details, $sformatf("bound=%0d served=%0d worst=%0d (%s) burst=%0d worst_burst=%0d ", sw_bound_of[0],
                                sw_served, sw_worst, sw_worst_what, burst_total, sw_worst_burst),
             $sformatf("dma=%0d worst_dma=%0d over=%0d ", sw_dma_done, sw_worst_dma, sw_over)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// set_wait_bound_mask: two partitions of the set's ways, for the first half of the clients
// (group A) way 0 in even rounds and ways 0, 1 in odd ones, for the rest (group B) way 2, or
// ways 2, 3 (so B's lines are never in a way A may use).
// Group B's traffic, on its own lines, runs first and on, so its partition is full and its
// waiters are the oldest; then group A's traffic and client 0's bursts on group A's lines. A
// way freed in A's partition can serve only A's waiters, so A's waits must stay bounded while
// B's partition is kept full. Where the bank has an MSHR for every source and burst, no
// request of B is ahead of one of A (B's lines never go into A's ways), and A's bound counts
// A's sources and the DMA's only (default); otherwise (min, odd, pnr) every request keeps the
// bound of all of them.
// ---------------------------------------------------------------------------------------
task t_set_wait_bound_mask();
  int rounds = (len > 0) ? len : 2;
  int group_a = NCL / 2;
  // an MSHR for every source and burst where the bank has 8 or more to spare, else 2 x MSHRS
  int total = (NMSHRS - SW_DMA_OPEN >= 8) ? ((NMSHRS - SW_DMA_OPEN > 16) ? 16 : NMSHRS - SW_DMA_OPEN) : 2 * NMSHRS;
  int sum_a = 0, sum_b = 0, bound_a, bound_b;
  int next_tag = 0, burst_total = 0, formed_rounds = 0, full_b = 0, checks_b = 0;
  logic [NCL-1:0] in_a = '0;
  sw_reset(NBANKS - 1, 29 % NSETS);
  sw_knobs();
  for (int c = 0; c < NCL; c++) begin
    logic a = c < group_a;
    in_a[c] = a;
    // half the sources to each group; in A client 0 the most, in B the same for each
    if (a) sw_out[c] = (c == 0) ? total / 2 - (group_a - 1) : 1;
    else sw_out[c] = (total - total / 2) / (NCL - group_a);
    if (sw_out[c] < 1) sw_out[c] = 1;
    if (a) sum_a += sw_out[c];
    else sum_b += sw_out[c];
    for (int k = 0; k < SW_POOL_PER_WAY * 2; k++) begin
      u64 line = line_in_set(sw_bank, sw_set, u64'(a ? k : 100 + k));
      sw_pool[c].push_back(line);
      sw_add_line(line);
    end
  end
  bound_b = (sum_a + sum_b + SW_DMA_OPEN) * SW_HOLD;
  bound_a = (NMSHRS >= sum_a + sum_b + SW_DMA_OPEN) ? (sum_a + SW_DMA_OPEN) * SW_HOLD : bound_b;
  for (int c = 0; c < NCL; c++) sw_bound_of[c] = in_a[c] ? bound_a : bound_b;
  sw_dma_bound = bound_b;
  for (int r = 0; r < rounds && !sw_failed; r++) begin
    int waited0 = sw_burst_waited;
    int part = (r % 2 == 0) ? 1 : 2;
    for (int c = 0; c < NCL; c++) write_mask(c, in_a[c] ? 32'((1 << part) - 1) : 32'((1 << part) - 1) << 2);
    sw_on = ~in_a;
    sw_dma_on = 1'b1;
    sw_run(300);
    // group A from an idle partition: its traffic drained, group B's running on
    sw_push_burst(sw_out[0], next_tag);
    burst_total += sw_out[0];
    sw_run(2 * sw_out[0] + 10);
    sw_on = '1;
    for (int t = 0; t < 2 * bound_a && !sw_failed; t++) begin
      sw_step();
      if (t % 32 == 0) begin  // B's partition full: more of B's lines in use than its ways
        int used = 0;
        checks_b++;
        foreach (sw_pool[group_a][k]) begin  // the pool every client of B uses
          u64 line = sw_pool[group_a][k];
          logic busy = 1'b0;
          if (macq.exists(line))  // the latest acquires of the line
            for (int j = macq[line].size() - 1; j >= 0 && j >= macq[line].size() - 16; j--)
              if (!macq[line][j].granted || macq[line][j].first_valid + SW_E_HOLD > cycle) busy = 1'b1;
          if (busy) used++;
        end
        if (used > part) full_b++;
      end
      tick(1);
    end
    sw_on = ~in_a;  // group A drains
    for (int t = 0; t < 20000 && !sw_failed && sw_open_of(in_a) != 0; t++) begin
      sw_step();
      tick(1);
    end
    if (sw_burst_waited > waited0) formed_rounds++;
    details = {details, $sformatf("r%0d_burst_waited=%0d ", r, sw_burst_waited - waited0)};
  end
  sw_drain("end");
  if (!sw_failed && (formed_rounds < rounds || 2 * full_b < checks_b))
    tb_error($sformatf({"case not formed: %0d of %0d rounds had a burst miss wait for a way; ",
                        "group B's partition oversubscribed at %0d of %0d checks"}, formed_rounds, rounds, full_b,
                       checks_b));
  for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  details = {details, $sformatf("sources_a=%0d sources_b=%0d bound_a=%0d bound_b=%0d served=%0d worst=%0d (%s) ", sum_a,
                                sum_b, bound_a, bound_b, sw_served, sw_worst, sw_worst_what),
             $sformatf("burst=%0d worst_burst=%0d b_full=%0d/%0d dma=%0d over=%0d ", burst_total, sw_worst_burst,
                       full_b, checks_b, sw_dma_done, sw_over)};
  end_check();
endtask

function int sw_open_of(input logic [NCL-1:0] clients);
  int n = 0;
  foreach (sw_open[i]) if (clients[sw_open[i].client]) n++;
  return n;
endfunction

// ---------------------------------------------------------------------------------------
// cmo_setway_wait_bound: a set/way flush, then a clean, of each way of the set in turn under
// the traffic of set_wait_bound, every client allocating into that way only (so their misses
// keep putting new lines there); formed: half the commands met their way held (a miss that
// chose its victim under that mask held it at CMO_CMD, or BUSY lasted half a holder's time
// longer than an idle flush of a Modified line).
// A set/way operation waits behind the holders of its way's line or its way (one wait in the
// interface's slot table) as a request does, and needs an MSHR, its probes and writeback, and
// the memory B of the writebacks in the buffer: BUSY within the request bound plus 3 x SW_HOLD
// (3,300 cycles on solo and default, 1,500 on min, 1,800 on odd, 2,100 on pnr). Requests keep
// set_wait_bound's bound with the command as one more holder. A request over its bound is
// reported and the commands go on. At the end every L1 line is released and every way of the
// set flushed: memory holds the golden data of every line.
// ---------------------------------------------------------------------------------------
task t_cmo_setway_wait_bound();
  int commands = (len > 0) ? len : 8;
  int formed = 0, next_tag = 0, cmo_bound, mask_id = 0;
  longint worst_busy = 0, idle_cmo, mask_at = 0;
  sw_reset(0, 45 % NSETS);
  sw_knobs();
  // an idle set/way flush of a line Modified in client 0's L1 (probe, writeback, B)
  begin
    u64 line = line_in_set(sw_bank, sw_set, 350);
    sw_add_line(line);
    write_mask(0, 32'h1);
    store(0, line, 0, 64'h5E7A_0000_0000_0001);
    write_mask(0, 32'((1 << NWAYS) - 1));
    wait_all_idle();
    tick(SW_E_HOLD + 20);
    cmo_run(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(sw_bank, sw_set, 0), 1'b0, "idle_flush");
    idle_cmo = cmo_done_at - cmo_started_at;
  end
  for (int c = 0; c < NCL; c++) begin
    sw_out[c] = sw_sources_of(c);
    for (int k = 0; k < SW_POOL_PER_WAY * NWAYS; k++) begin
      sw_pool[c].push_back(line_in_set(sw_bank, sw_set, u64'(k)));
      sw_add_line(line_in_set(sw_bank, sw_set, u64'(k)));
    end
  end
  sw_set_bounds();
  for (int c = 0; c < NCL; c++) sw_bound_of[c] += SW_HOLD;  // the command in flight is one more holder
  sw_dma_bound = sw_bound_of[0];
  cmo_bound = sw_bound_of[0] + 3 * SW_HOLD;
  sw_stop_on_over = 1'b0;  // a request over its bound is reported and the commands go on
  sw_push_burst(sw_out[0], next_tag);
  sw_on = '1;
  sw_dma_on = 1'b1;
  sw_run(200);
  for (int n = 0; n < commands && !sw_failed; n++) begin
    int op = (n % 2 == 0) ? CMO_FLUSH : CMO_CLEAN;
    int way = (n / 2) % NWAYS;
    int ids[4], poll_id = 0, holding;
    logic [31:0] status = CMO_BUSY;
    longint t_cmd, t_end = -1;
    string what;
    if (n % 2 == 0) begin  // every client allocates into that way only
      for (int c = 0; c < NCL; c++) mask_id = apb_push(1'b1, 12'(12'h100 + 4 * c), 32'(1) << way);
      mask_at = -1;
    end
    sw_run($urandom_range(250, 100));
    if (mask_at < 0) mask_at = results[mask_id].done ? results[mask_id].done_cycle : cycle;
    ids[0] = apb_push(1'b1, REG_CMO_STATUS, CMO_DONE | CMO_ERROR);
    ids[1] = apb_push(1'b1, REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR);
    ids[2] = apb_push(1'b1, REG_CMO_SETWAY, setway_of(sw_bank, sw_set, way));
    ids[3] = apb_push(1'b1, REG_CMO_CMD, 32'((SCOPE_SETWAY << 2) | op));
    while (!results[ids[3]].done) begin
      sw_step();
      tick(1);
    end
    t_cmd = results[ids[3]].done_cycle;
    foreach (ids[i]) if (results[ids[i]].value[32]) tb_error($sformatf("command %0d: APB write %0d got PSLVERR", n, i));
    holding = sw_misses_holding(t_cmd, mask_at);
    what = $sformatf("command %0d (%s of bank %0d set %0d way %0d, CMO_CMD at cycle %0d, %0d misses holding the way)",
                     n, (op == CMO_FLUSH) ? "flush" : "clean", sw_bank, sw_set, way, t_cmd, holding);
    while (t_end < 0 && cycle - t_cmd <= cmo_bound) begin
      sw_step();
      if (poll_id == 0) poll_id = apb_push(1'b0, REG_CMO_STATUS, 0);
      else if (results[poll_id].done) begin
        status = results[poll_id].value[31:0];
        poll_id = 0;
        if (!status[0]) t_end = cycle;
      end
      tick(1);
    end
    if (t_end < 0) begin
      tb_error($sformatf("%s: still BUSY after %0d cycles, bound %0d; %0d requests of the set answered meanwhile", what,
                         cycle - t_cmd, cmo_bound, overtakers(sw_set_lines, t_cmd, cycle)));
      sw_failed = 1'b1;
      sw_drain("after the command's bound");
      cmo_wait(status, 20000);
      details = {details, $sformatf("cmd%0d_busy_after_drain=%0d ", n, cmo_done_at - t_cmd)};
    end else begin
      if (t_end - t_cmd > worst_busy) worst_busy = t_end - t_cmd;
      if (holding > 0 || t_end - t_cmd >= idle_cmo + SW_HOLD / 2) formed++;
    end
    while (poll_id != 0 && !results[poll_id].done) tick(1);
    if (status[2:1] != 2'b01) tb_error($sformatf("%s: CMO_STATUS %h, expected DONE", what, status));
    if (debug) $display("%0d SET_WAIT %s: BUSY %0d cycles", cycle, what, (t_end < 0) ? -1 : t_end - t_cmd);
  end
  sw_drain("end of the commands");
  if (!sw_failed && 2 * formed < commands)
    tb_error($sformatf("case not formed: %0d of %0d commands met their way held", formed, commands));
  // every line out of the set: memory holds its golden data
  for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  begin
    int ids[$];
    for (int c = 0; c < NCL; c++) ids.push_back(push(c, OP_FLUSH, 0));
    foreach (ids[i]) wait_op(ids[i], 50000);
    wait_all_idle();
    for (int w = 0; w < NWAYS; w++)
      cmo_run(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(sw_bank, sw_set, w), 1'b0, $sformatf("final_flush_w%0d", w));
    foreach (sw_set_lines[i]) expect_mem_latest(sw_set_lines[i], "after the final flush of every way of the set");
    foreach (sw_set_lines[i])
      if (mem_writes_open.exists(sw_set_lines[i]))
        tb_error($sformatf("line %h: memory write without its B after the final flushes", sw_set_lines[i]));
  end
  details = {details, $sformatf("commands=%0d formed=%0d idle_busy=%0d worst_busy=%0d cmo_bound=%0d bound=%0d ",
                                commands, formed, idle_cmo, worst_busy, cmo_bound, sw_bound_of[0]),
             $sformatf("served=%0d worst=%0d (%s) ", sw_served, sw_worst, sw_worst_what),
             $sformatf("dma=%0d over=%0d ", sw_dma_done, sw_over)};
  end_check();
endtask

task run_set_wait_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "set_wait_bound": t_set_wait_bound();
    "set_wait_bound_mask": t_set_wait_bound_mask();
    "cmo_setway_wait_bound": t_cmo_setway_wait_bound();
    default: found = 1'b0;
  endcase
endtask
