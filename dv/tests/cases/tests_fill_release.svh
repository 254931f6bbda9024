// A request waiting for a miss's fill to be written while other clients keep one bank busy with
// clean Releases (interface specification, grants by directory state: secondary misses; rules H1
// and H4; why no wait cycle can form: memory R drains): it must be answered within a stated bound.

// The specification gives no bound for this wait. After client 0's grant of L has ended, L's data
// is in the bank and a later request of L waits for the line's fill to be written (line lock), then
// takes a lookup, a probe of client 0 with its answer, a pass after the answer and its GrantData:
// FR_PASSES pipe passes, a probe round trip (FR_PROBE) and its beats on the D lane. A pass waits at
// S0 at most for one C and one A head of every client, NBEATS cycles each, with S0 left free by the
// stream at least one cycle in FR_GAP_MAX, plus the pipe and fabric (FR_PIPE). fr_bound(): 192
// cycles on min, 480 on default, 1,640 on crowd, well below the 20,000-cycle hang checks.
// The stream: each client but 0 (client 0 too where there are fewer than three others) holds lines
// of the bank, acquired before, and the test releases one of them every 2 or 3 cycles in turn, a
// little below what the bank's D pool answers (hits and ReleaseAcks, about one in two cycles), so
// the ReleaseAcks leave pool slots for other answers. A loop of hit, Release and re-acquire gives
// only one Release in about four cycles, as each Release then needs two pool answers. The stream
// lasts past the bound, so a fill kept out by it makes the request go past the bound.
localparam int FR_PIPE = 12;
localparam int FR_PASSES = 4;  // the fill's write, the lookup, the pass after the probe answer, one retry
localparam int FR_PROBE = 40;
localparam int FR_GAP_MIN = 2, FR_GAP_MAX = 3;  // cycles between two Releases of the stream, in turn
localparam int FR_WARM = 50;  // cycles of stream before client 0's miss
localparam int FR_MISS = 150;  // client 0's miss to its request: memory read, grant, GrantAck, drop
localparam int FR_TAIL = 200;  // stream left at the bound
localparam int FR_E_WAIT = 20;  // client 0's GrantAck of L has gone by then (e_delay 0, E always sunk)
localparam int FR_TAG = 2000;  // tags of the missed lines, one fresh line per round

// C port monitor (fed each cycle by tb_top): Releases taken at the bank under test
static logic fr_mon_on = 1'b0;
static int fr_bank = 0;
static int fr_c_beat[NCL];
static longint fr_c_msgs;  // every C message to the bank
static longint fr_rel_at[$];  // cycle of each Release and ReleaseData handshake (first beat)

static function void fill_release_sample(input logic [NCL-1:0] valid, input logic [NCL-1:0] ready,
                                         input logic [NCL-1:0][1:0] opcode, input logic [NCL-1:0][ABITS-1:0] address);
  if (!fr_mon_on) return;
  for (int c = 0; c < NCL; c++) begin
    int beats;
    if (!(valid[c] && ready[c]) || bank_of(u64'(address[c]) >> 6) != fr_bank) continue;
    if (fr_c_beat[c] == 0) begin
      fr_c_msgs++;
      if (opcode[c] == C_RELEASE || opcode[c] == C_RELEASE_DATA) fr_rel_at.push_back(cycle);
    end
    beats = (opcode[c] == C_PROBE_ACK_DATA || opcode[c] == C_RELEASE_DATA) ? NBEATS : 1;
    if (++fr_c_beat[c] == beats) fr_c_beat[c] = 0;
  end
endfunction

// Releases taken in [from, to] and the longest run of cycles without one
function void fr_stream_in(input longint from, input longint to, output int n, output longint gap);
  longint last = from;
  n = 0;
  gap = 0;
  foreach (fr_rel_at[i]) begin
    if (fr_rel_at[i] < from) continue;
    if (fr_rel_at[i] > to) break;
    n++;
    if (fr_rel_at[i] - last > gap) gap = fr_rel_at[i] - last;
    last = fr_rel_at[i];
  end
  if (to - last > gap) gap = to - last;
endfunction

// The stream: lines each client holds, released in turn
u64 fr_held[NCL][$];
u64 fr_released[NCL][$];
logic fr_issuing;
longint fr_next_at;
int fr_next_client;
longint fr_ran_out;  // cycle the held lines ran out, -1 while some are left
logic fr_gap_long;

function logic fr_in_stream(input int c);
  return c != 0 || NCL < 4;
endfunction

function int fr_streamers();
  int n = 0;
  for (int c = 0; c < NCL; c++) if (fr_in_stream(c)) n++;
  return n;
endfunction

function int fr_bound();
  int pass = FR_PIPE + FR_GAP_MAX * 2 * NCL * NBEATS;
  return FR_PASSES * pass + FR_PROBE + 4 * NBEATS;
endfunction

// Lines per client: the stream lasts from its start past the bound by FR_TAIL
function int fr_lines_per_client();
  int cycles = FR_WARM + FR_MISS + fr_bound() + FR_TAIL;
  return (2 * cycles) / ((FR_GAP_MIN + FR_GAP_MAX) * fr_streamers()) + 1;
endfunction

function void fr_step();
  if (!fr_issuing || cycle < fr_next_at) return;
  for (int k = 0; k < NCL; k++) begin
    int c = (fr_next_client + k) % NCL;
    u64 line;
    if (!fr_in_stream(c) || fr_held[c].size() == 0) continue;
    line = fr_held[c].pop_front();
    void'(push(c, OP_RELEASE, line));
    fr_released[c].push_back(line);
    fr_next_client = (c + 1) % NCL;
    fr_next_at = cycle + (fr_gap_long ? FR_GAP_MAX : FR_GAP_MIN);
    fr_gap_long = !fr_gap_long;
    return;
  end
  if (fr_ran_out < 0) fr_ran_out = cycle;
endfunction

task fr_run(input int cycles);
  repeat (cycles) begin
    fr_step();
    tick(1);
  end
endtask

// Every released line acquired again (AcquireS hits after the first time), so each client holds
// all its lines
task fr_acquire_all();
  int ids[$];
  for (int c = 0; c < NCL; c++)
    while (fr_released[c].size() != 0) begin
      u64 line = fr_released[c].pop_front();
      ids.push_back(push(c, OP_LOAD, line, 0));
      fr_held[c].push_back(line);
    end
  foreach (ids[i]) wait_op(ids[i], 50000);
  wait_all_idle();
  tick(20);
endtask

// A handshake of client's acquire of line at or after since, -1 until then
function longint fr_accepted(input int client, input u64 line, input longint since);
  if (!macq.exists(line)) return -1;
  for (int i = macq[line].size() - 1; i >= 0; i--)
    if (macq[line][i].client == client && macq[line][i].accepted >= since) return macq[line][i].accepted;
  return -1;
endfunction

// ---------------------------------------------------------------------------------------
// fill_release_stream: each client of the stream acquires fr_lines_per_client() lines of bank 0
// (none in the sets of the missed lines, fewer than WAYS in a set, so nothing is evicted). Per
// round every client holds its lines, then the stream starts; after FR_WARM cycles client 0's
// AcquireS of a fresh line L of bank 0 misses (GrantData E from the fill); then, even rounds,
// client 0 drops L once its GrantAck has gone and sends AcquireM (ProbeI to client 0, GrantData
// M), odd rounds a client of the stream sends AcquireS (ProbeS to client 0, GrantData S). That
// request, A handshake to its last D beat, within fr_bound(); over it the stream stops and the
// request's end after that is reported. Formed: from client 0's miss to the answer, Releases
// reach the bank's C ports at least one per FR_GAP_MAX cycles and the stream has not run out;
// later rounds' acquires hit (no memory read of a stream line). Data: every grant checked against
// the golden memory by the client models; at the end a whole-cache flush and memory against the
// golden memory for every line of the test, then every line read back.
// ---------------------------------------------------------------------------------------
task t_fill_release_stream();
  int rounds = (len > 0) ? len : 2;
  int bound = fr_bound();
  int per_client = fr_lines_per_client();
  int free_sets = NSETS - rounds - 1;
  logic failed = 1'b0;
  longint worst = 0, worst_gap = 0, hits_from = -1;
  real sparsest = 0.0;
  int formed = 0;
  u64 stream_lines[$];
  u64 missed[$];
  if (NCL < 2) begin
    tb_error("needs two clients");
    return;
  end
  if (per_client * fr_streamers() > free_sets * (NWAYS - 1))
    tb_error("case not formed: the stream's lines do not fit in the bank with a way of each set free");
  fr_bank = 0;
  l1_capacity = per_client + 16;
  silent_pct = 0;
  begin
    int n = 0;
    for (int c = 0; c < NCL; c++) begin
      fr_held[c] = {};
      fr_released[c] = {};
      if (!fr_in_stream(c)) continue;
      for (int k = 0; k < per_client; k++) begin
        u64 line = line_in_set(fr_bank, rounds + 1 + n % free_sets, u64'(n / free_sets));
        n++;
        fr_released[c].push_back(line);
        stream_lines.push_back(line);
      end
    end
  end
  for (int c = 0; c < NCL; c++) fr_c_beat[c] = 0;
  fr_c_msgs = 0;
  fr_rel_at = {};
  fr_issuing = 1'b0;
  fr_next_client = 0;
  fr_gap_long = 1'b0;
  for (int r = 0; r < rounds && !failed; r++) begin
    u64 line = line_in_set(fr_bank, 1 + r, u64'(FR_TAG + r));
    logic acquire_m = (r % 2 == 0);
    int requester = acquire_m ? 0 : 1 + (r / 2) % (NCL - 1);
    int id0, id, n_rel;
    longint t_miss, t_push, acc = -1, t_end, waited, gap;
    string what;
    fr_acquire_all();
    if (r == 0) hits_from = cycle;
    missed.push_back(line);
    fr_mon_on = 1'b1;
    fr_ran_out = -1;
    fr_next_at = cycle;
    fr_issuing = 1'b1;
    fr_run(FR_WARM);
    // client 0's miss; its grant from the fill entry
    t_miss = cycle;
    id0 = push(0, OP_LOAD, line, 0);
    for (int n = 0; n < 20000 && !results[id0].done; n++) fr_run(1);
    if (!results[id0].done) begin
      tb_error($sformatf("round %0d: client 0's AcquireS of line %h not answered in 20000 cycles", r, line));
      failed = 1'b1;
      break;
    end
    if (mem_first(MEV_AR, line, t_miss) < 0)
      tb_error($sformatf("round %0d: case not formed: client 0's AcquireS of line %h read no memory", r, line));
    expect_cap($sformatf("round %0d: client 0's AcquireS of line %h", r, line), results[id0], D_GRANT_DATA, ST_E);
    if (acquire_m) begin
      // drop L once the GrantAck has gone (a drop before it is ignored by the model)
      fr_run(FR_E_WAIT);
      for (int n = 0; n < 10 && holder_state(line, 0) != ST_I; n++) begin
        int drop = push(0, OP_DROP, line);
        while (!results[drop].done) fr_run(1);
        fr_run(2);
      end
      if (holder_state(line, 0) != ST_I) tb_error($sformatf("round %0d: client 0 could not drop line %h", r, line));
      id = push(0, OP_STORE, line, 8 * (r % 8), 8, 64'hF111_0000_0000_0000 | u64'(r));
    end else id = push(requester, OP_LOAD, line, 8 * (r % 8));
    t_push = cycle;
    what = $sformatf("round %0d: client %0d %s of line %h (bank %0d), client 0's grant of it at cycle %0d", r,
                     requester, acquire_m ? "AcquireM" : "AcquireS", line, fr_bank, results[id0].done_cycle);
    while (!results[id].done) begin
      if (acc < 0) acc = fr_accepted(requester, line, t_push);
      if ((acc >= 0) ? cycle - acc > bound : cycle - t_push > bound) break;
      fr_run(1);
    end
    t_end = results[id].done ? results[id].done_cycle : cycle;
    fr_stream_in(t_miss, t_end, n_rel, gap);
    if (gap > worst_gap) worst_gap = gap;
    if (n_rel > 0 && real'(t_end - t_miss) / n_rel > sparsest) sparsest = real'(t_end - t_miss) / n_rel;
    if (n_rel * FR_GAP_MAX >= t_end - t_miss && (fr_ran_out < 0 || fr_ran_out >= t_end)) formed++;
    else
      tb_error($sformatf("%s: case not formed: %0d Releases reached bank %0d in the %0d cycles from the miss (%s %0d), %s %0d",
                         what, n_rel, fr_bank, t_end - t_miss, "fewer than one per", FR_GAP_MAX,
                         "the held lines ran out at cycle", fr_ran_out));
    if (!results[id].done) begin
      longint stopped = cycle;
      tb_error($sformatf("%s: A accepted at cycle %0d, no answer after %0d cycles, bound %0d; %s %0d, longest gap %0d",
                         what, acc, cycle - ((acc >= 0) ? acc : t_push), bound, "Releases at the bank since the miss",
                         n_rel, gap));
      failed = 1'b1;
      fr_issuing = 1'b0;
      for (int n = 0; n < 20000 && !results[id].done; n++) tick(1);
      details = {details, $sformatf("r%0d_answered_after_stream_stop=%0d ", r,
                                    results[id].done ? results[id].done_cycle - stopped : -1)};
      waited = cycle - ((acc >= 0) ? acc : t_push);
    end else begin
      waited = results[id].done_cycle - results[id].issue_cycle;
      fr_issuing = 1'b0;
      if (results[id].issue_cycle == 0)
        tb_error($sformatf("%s: case not formed: no acquire sent (the line still held)", what));
      else if (waited > bound) tb_error($sformatf("%s: answered after %0d cycles, bound %0d", what, waited, bound));
      expect_cap(what, results[id], D_GRANT_DATA, acquire_m ? ST_M : ST_S);
    end
    if (waited > worst) worst = waited;
    details = {details, $sformatf("r%0d_wait=%0d_releases=%0d_in=%0d_gap=%0d ", r, waited, n_rel, t_end - t_miss, gap)};
    wait_all_idle();
    tick(20);
    fr_mon_on = 1'b0;
  end
  // after the first round's acquires brought them in, the stream's lines were never read again
  foreach (stream_lines[i])
    if (hits_from >= 0 && mem_count(MEV_AR, stream_lines[i], hits_from) != 0)
      tb_error($sformatf("case not formed: stream line %h read from memory again (it missed)", stream_lines[i]));
  details = {details, $sformatf("bound=%0d worst=%0d rounds=%0d formed=%0d c_msgs=%0d streamers=%0d lines=%0d ", bound,
                                worst, rounds, formed, fr_c_msgs, fr_streamers(), stream_lines.size()),
             $sformatf("sparsest=%.2f cycles/release worst_gap=%0d ", sparsest, worst_gap)};
  // memory holds the golden data of every line after a whole-cache flush
  begin
    int ids[$];
    for (int c = 0; c < NCL; c++) ids.push_back(push(c, OP_FLUSH, 0));
    foreach (ids[i]) wait_op(ids[i], 50000);
    wait_all_idle();
    cmo_run(CMO_FLUSH, SCOPE_ALL, 0, 32'h0, 1'b0, "flush_all", 200000);
    foreach (missed[i]) expect_mem_latest(missed[i], "after the whole-cache flush");
    foreach (stream_lines[i]) expect_mem_latest(stream_lines[i], "after the whole-cache flush");
  end
  end_check();
endtask

task run_fill_release_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "fill_release_stream": t_fill_release_stream();
    default: found = 1'b0;
  endcase
endtask
