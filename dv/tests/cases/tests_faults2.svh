// Top-level tests for deliberate checker bugs of dv/faults: same-set misses back to back
// (into free ways, behind a prefetch, a clean hit or a maintenance writeback), and ReleaseAcks
// waiting deep in a bank.

// ---------------------------------------------------------------------------------------
// Same-set misses into free ways: every client misses new tags of one set in the same
// cycles while the set has free ways: in even rounds a set no request has used since reset
// (every way invalid), in odd rounds a set of Clean lines with no sharers (filled, then
// released by their holder), whose victims are dropped without eviction. Invalid ways are
// taken first (architecture, victim choice), so two misses close together in the pipe want
// the same way unless the later one sees the way the earlier one took. The misses outnumber
// the ways, so later ones evict lines granted in the same burst. Checked: golden data of
// every grant, one grant and one E per acquire, one memory read per missed line, inclusion,
// no tag in two ways of a row (directory monitor), every line read back golden.
// ---------------------------------------------------------------------------------------
task t_victim_ahead_free_ways();
  int rounds = (len > 0) ? len : 16;
  int per_client = (NWAYS + 2 + NCL - 1) / NCL;
  int close_ars = 0;
  l1_capacity = 64;
  silent_pct = 0;
  if (per_client < 2) per_client = 2;
  if (per_client > 8) per_client = 8;
  for (int round = 0; round < rounds; round++) begin
    int bank = round % NBANKS, set = (200 + 9 * round) % NSETS;
    logic clean_set = round % 2 == 1;
    u64 fill[$], burst[$];
    int ids[$];
    longint ar_at[$];
    longint t0, grants0 = 0, acks0 = 0, grants1 = 0, acks1 = 0;
    string what = $sformatf("round %0d (bank %0d set %0d, %s)", round, bank, set,
                            clean_set ? "Clean lines, no sharers" : "no valid way");
    if (clean_set) begin
      op_result_t r;
      for (int w = 0; w < NWAYS; w++) begin
        logic [63:0] v;
        fill.push_back(line_in_set(bank, set, 64 * round + w));
        load(round % NCL, fill[w], 0, v, r);
      end
      foreach (fill[w]) do_op(round % NCL, OP_RELEASE, fill[w], r);
      wait_all_idle();
      tick(50);
    end
    for (int c = 0; c < NCL; c++) begin
      grants0 += mon_grants[c];
      acks0 += mon_e_count[c];
    end
    t0 = cycle;
    // all pushed in one cycle: each client's acquires leave back to back
    for (int i = 0; i < per_client; i++)
      for (int c = 0; c < NCL; c++) begin
        u64 line = line_in_set(bank, set, 64 * round + NWAYS + i * NCL + c);
        burst.push_back(line);
        if ((i + c + round) % 2 == 0) ids.push_back(push(c, OP_STORE, line, 8 * (i % 8), 8, ~u64'(line)));
        else ids.push_back(push(c, OP_LOAD, line, 8 * (i % 8)));
      end
    foreach (ids[i]) begin
      wait_op(ids[i], 50000);
      if (results[ids[i]].denied) tb_error($sformatf("%s: miss of line %h denied", what, burst[i]));
    end
    wait_all_idle();
    tick(50);
    for (int c = 0; c < NCL; c++) begin
      grants1 += mon_grants[c];
      acks1 += mon_e_count[c];
    end
    if (grants1 - grants0 != longint'(burst.size()))
      tb_error($sformatf("%s: %0d grants for %0d acquires", what, grants1 - grants0, burst.size()));
    if (acks1 - acks0 != longint'(burst.size()))
      tb_error($sformatf("%s: %0d GrantAcks sunk for %0d grants", what, acks1 - acks0, burst.size()));
    foreach (burst[i]) begin
      if (mem_count(MEV_AR, burst[i], t0) != 1)
        tb_error($sformatf("%s: line %h read from memory %0d times, expected once", what, burst[i],
                           mem_count(MEV_AR, burst[i], t0)));
      if (mem_first(MEV_AR, burst[i], t0) >= 0) ar_at.push_back(mem_first(MEV_AR, burst[i], t0));
    end
    ar_at.sort();
    for (int i = 1; i < ar_at.size(); i++) if (ar_at[i] - ar_at[i-1] <= 2) close_ars++;
    ref_check_inclusion(1'b1, 0);
    // every line of the round reads back golden from another client
    ids = {};
    foreach (fill[i]) ids.push_back(push((round + 1) % NCL, OP_CHECK, fill[i]));
    foreach (burst[i]) ids.push_back(push((i + 1) % NCL, OP_CHECK, burst[i]));
    foreach (ids[i]) wait_op(ids[i], 50000);
    wait_all_idle();
    ref_check_inclusion(1'b1, 0);
  end
  if (close_ars == 0) tb_error("case not formed: no two memory reads of a burst within 2 cycles");
  details = {details, $sformatf("per_client=%0d close_ars=%0d ", per_client, close_ars)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A prefetch between same-set acquires of a free set: client 0's demand misses at stride one
// (bank-local lines) confirm its stream on the third, which sends prefetches of the next lines
// (architecture, prefetcher); a few cycles after that third miss (0 to 9 over the rounds)
// another client misses new tags of the set of the first prefetched line. A prefetch takes
// S0 only when no A candidate goes and books no data cycles, so it can pass between two
// same-set acquires, which the data booking keeps apart; every way of the set is invalid, so
// prefetch and acquire want the same way unless each sees the other's. Every round uses sets
// of its own, in a page of its own stream. Checked: inclusion after every round (an acquire's
// line overwritten by the prefetch's fill loses its holder), one memory read per missed
// line, one grant and one E per acquire, every line read back golden at the end.
// ---------------------------------------------------------------------------------------
task t_victim_ahead_prefetch();
  int bank = NBANKS - 1;
  int rounds = (len > 0) ? len : 40;
  int burster = (NCL > 1) ? 1 : 0;
  int nburst = (NMSHRS >= 6) ? 3 : 2;  // the stream's miss, the burst and one prefetch fit the MSHRs
  int close1 = 0;
  int acquires = 0;
  longint grants0 = 0, acks0 = 0, grants1 = 0, acks1 = 0;
  logic [31:0] pf_issued;
  if (rounds > NSETS / 8 - 1) rounds = NSETS / 8 - 1;
  l1_capacity = 64;
  silent_pct = 0;
  apb_write_ok(12'h014, 32'd0, "PF_THRESHOLD");
  for (int c = 0; c < NCL; c++) begin
    grants0 += mon_grants[c];
    acks0 += mon_e_count[c];
  end
  for (int r = 0; r < rounds; r++) begin
    int gap = r % 10;
    u64 stream[$], burst[$];
    int ids[$];
    int set;
    longint t0, pf_ar;
    string what;
    // eight bank-local lines from 8r: one page, sets no other round uses
    for (int k = 0; k < 8; k++) begin
      u64 idx = (u64'(16'h100) << SET_BITS) + u64'(8 * r + k);
      stream.push_back(line_at(bank, int'(idx & u64'(NSETS - 1)), idx >> SET_BITS));
    end
    set = set_of(stream[3]);
    what = $sformatf("round %0d (set %0d, gap %0d)", r, set, gap);
    apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
    for (int k = 0; k < 2; k++) begin
      int id = push(0, OP_LOAD, stream[k]);
      wait_op(id);
    end
    t0 = cycle;
    ids.push_back(push(0, OP_LOAD, stream[2]));
    tick(gap);
    for (int j = 0; j < nburst; j++) begin
      u64 line = line_at(bank, set, u64'(16'h800 + 4 * r + j));
      burst.push_back(line);
      ids.push_back(push(burster, (j % 2 == 0) ? OP_LOAD : OP_STORE, line, 8 * j, 8, ~u64'(line)));
    end
    acquires += ids.size() + 2;  // with the two demands waited for above
    foreach (ids[i]) begin
      wait_op(ids[i], 50000);
      if (results[ids[i]].denied) tb_error($sformatf("%s: acquire %0d denied", what, i));
    end
    wait_all_idle();
    tick(150);  // prefetches still in flight land
    apb_write_ok(12'h010, 32'h0, "CTRL off");  // rereads below train no stream
    tick(20);
    foreach (burst[i])
      if (mem_count(MEV_AR, burst[i], t0) != 1)
        tb_error($sformatf("%s: line %h read from memory %0d times, expected once", what, burst[i],
                           mem_count(MEV_AR, burst[i], t0)));
    pf_ar = mem_first(MEV_AR, stream[3], t0);
    if (pf_ar >= 0)
      foreach (burst[i]) begin
        longint a = mem_first(MEV_AR, burst[i], t0);
        if (a >= 0 && ((a > pf_ar) ? a - pf_ar : pf_ar - a) <= 1) close1++;
      end
    ref_check_inclusion(1'b1, 0);
  end
  counter_read(CNT_PF_ISSUED, pf_issued);
  for (int c = 0; c < NCL; c++) begin
    grants1 += mon_grants[c];
    acks1 += mon_e_count[c];
  end
  if (grants1 - grants0 != longint'(acquires))
    tb_error($sformatf("%0d grants for %0d acquires", grants1 - grants0, acquires));
  if (acks1 - acks0 != longint'(acquires)) tb_error($sformatf("%0d GrantAcks sunk for %0d grants", acks1 - acks0, acquires));
  if (pf_issued == 0) tb_error("case not formed: PF_ISSUED is 0");
  if (close1 == 0) tb_error("case not formed: no acquire's memory read within 1 cycle of the prefetch's");
  details = {details, $sformatf("rounds=%0d pf_issued=%0d close_reads_1=%0d ", rounds, pf_issued, close1)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A miss right behind a clean hit of the same set: the misser's partition mask allows one way,
// so its first miss puts line L there; it releases L (Clean in L2, no holder); then another
// client acquires L (a clean hit, granted from the pipe, and no victim until its E:
// interface specification, grant acknowledgments) while the misser misses a new tag of the set
// 0 to 3 cycles later. Its only candidate way holds the unacknowledged grant, so it must wait
// on the set; taking L as its victim would probe the grantee before its E. The hitter alternates
// between AcquireS and AcquireM. Checked: golden data, one grant and one E per acquire, no
// probe against an open grant (client-port checker), inclusion each round, every line read back.
// ---------------------------------------------------------------------------------------
task t_victim_ahead_clean_hit();
  int rounds = (len > 0) ? len : 32;
  int misser = 0;
  int hitter = (NCL > 1) ? 1 : 0;
  int formed = 0;
  int acquires = 0;
  longint grants0 = 0, acks0 = 0, grants1 = 0, acks1 = 0;
  l1_capacity = 64;
  silent_pct = 0;
  if (rounds > NSETS) rounds = NSETS;  // sets of their own: (300 + r) mod NSETS
  for (int c = 0; c < NCL; c++) begin
    grants0 += mon_grants[c];
    acks0 += mon_e_count[c];
  end
  for (int r = 0; r < rounds; r++) begin
    int bank = r % NBANKS, set = (300 + r) % NSETS;
    int way = r % NWAYS;
    int gap = (r / 2) % 4;
    u64 line_l = line_in_set(bank, set, 8 * r);
    u64 line_m = line_in_set(bank, set, 8 * r + 1);
    int ids[$];
    longint t0;
    op_result_t res;
    logic [63:0] v;
    string what = $sformatf("round %0d (bank %0d set %0d way %0d, gap %0d)", r, bank, set, way, gap);
    write_mask(misser, 32'(1) << way);
    load(misser, line_l, 0, v, res);
    do_op(misser, OP_RELEASE, line_l, res);
    acquires++;
    wait_all_idle();
    tick(20);
    t0 = cycle;
    if (r % 2 == 0) ids.push_back(push(hitter, OP_LOAD, line_l, 8));
    else ids.push_back(push(hitter, OP_STORE, line_l, 8, 8, ~u64'(line_l)));
    tick(gap);
    ids.push_back(push(misser, OP_LOAD, line_m, 16));
    acquires += 2;
    foreach (ids[i]) begin
      wait_op(ids[i], 50000);
      if (results[ids[i]].denied) tb_error($sformatf("%s: acquire %0d denied", what, i));
    end
    wait_all_idle();
    tick(20);
    if (mem_count(MEV_AR, line_l, t0) == 0 && mem_count(MEV_AR, line_m, t0) == 1) formed++;
    ref_check_inclusion(1'b1, 0);
    write_mask(misser, 32'((1 << NWAYS) - 1));
  end
  for (int c = 0; c < NCL; c++) begin
    grants1 += mon_grants[c];
    acks1 += mon_e_count[c];
  end
  if (grants1 - grants0 != longint'(acquires))
    tb_error($sformatf("%0d grants for %0d acquires", grants1 - grants0, acquires));
  if (acks1 - acks0 != longint'(acquires)) tb_error($sformatf("%0d GrantAcks sunk for %0d grants", acks1 - acks0, acquires));
  if (formed == 0) tb_error("case not formed: no round served L as a hit and read M once");
  details = {details, $sformatf("rounds=%0d formed=%0d ", rounds, formed)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// ReleaseAcks of one client waiting deep in one bank (interface specification, source and
// sink): as release_ack_order, but with four to six Releases and ReleaseDatas to one bank
// while the client holds d_ready low, so more acks wait than the client's D return can hold
// and the bank must send the rest oldest first. Checked: no ack taken during the hold, every
// ack after it, one per Release, matched per bank in release order by the client model and
// the ReleaseAck-order checker; released data reads back golden.
// ---------------------------------------------------------------------------------------
task t_release_ack_order_deep();
  int rounds = (len > 0) ? len : 6;
  int formed = 0;
  l1_capacity = 64;
  for (int round = 0; round < rounds; round++) begin
    int client = round % NCL;
    int bank = round % NBANKS;
    int n = 4 + round % 3;
    u64 lines[$];
    int ids[$];
    longint t_free;
    string what = $sformatf("round %0d (client %0d bank %0d, %0d releases)", round, client, bank, n);
    for (int i = 0; i < n; i++) lines.push_back(line_in_set(bank, (120 + 7 * round + i) % NSETS, 700 + round));
    foreach (lines[i]) begin
      if (i % 2 == 0) store(client, lines[i], 8 * (i % 8), 64'hAD00_0000_0000_0000 + u64'(round << 8) + u64'(i));
      else begin
        logic [63:0] v;
        op_result_t r;
        load(client, lines[i], 0, v, r);
      end
    end
    wait_all_idle();
    tick(20);
    tb_runner::d_hold[client] = 1'b1;
    foreach (lines[i]) ids.push_back(push(client, OP_RELEASE, lines[i]));
    tick(300);  // C is always sunk: every Release is in the bank by now, its ReleaseAck waiting
    foreach (ids[i]) if (results[ids[i]].done) tb_error($sformatf("%s: ReleaseAck %0d taken while d_ready was low", what, i));
    t_free = cycle;
    tb_runner::d_hold[client] = 1'b0;
    foreach (ids[i]) wait_op(ids[i], 5000);
    begin
      logic all_waiting = 1'b1;
      foreach (ids[i]) if (results[ids[i]].done_cycle - t_free > longint'(4 * (n + 1) + 8)) all_waiting = 1'b0;
      if (all_waiting) formed++;
    end
    wait_all_idle();
    foreach (lines[i]) begin
      int id = push((client + 1) % NCL, OP_CHECK, lines[i]);
      wait_op(id);
    end
    wait_all_idle();
  end
  if (formed == 0) tb_error("case not formed: no round had all its ReleaseAcks waiting until D was free");
  details = {details, $sformatf("rounds=%0d formed=%0d ", rounds, formed)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A miss right behind a maintenance writeback of its set (interface specification,
// registers: maintenance commands): line X is Dirty in L2 with no L1 copy, in way W; client
// 0 may allocate into W alone (mask rounds), or into W and a way its own open grant of line Y
// holds, its GrantAck held back (held rounds). A flush by address of X starts through APB and
// client 0's AcquireS of Z, a new tag of the set, goes -4 to 20 cycles from queuing the CMO_CMD
// write, so that in some round its S0 is one cycle behind the flush's (not visible at the
// ports). Z may take W only once the flush is done with X: it waits on the set, or, when
// it comes first, evicts X itself. Z becomes the next round's X (silent E to M, ReleaseData).
// Checked: golden data of every grant, one grant and one E per acquire, X written to memory
// once with its latest data, Z read once, DONE with every write's B, inclusion each round,
// every line read back at the end. Reported: rounds whose acquire waited behind the flush
// (A to memory read longer than a plain miss's), and boundary rounds, whose acquire waited
// while the one sent a cycle earlier did not.
// ---------------------------------------------------------------------------------------
task csr_write_start(input logic [11:0] addr, input logic [31:0] v, output int opid);
  apb_req_t q;
  q.write = 1'b1;
  q.addr = addr;
  q.wdata = v;
  q.strb = 4'hF;
  q.opid = ++next_op_id;
  results[q.opid] = '0;
  apb_q.push_back(q);
  opid = q.opid;
endtask

// cycles from an acquire's A handshake (at or after since) to its line's memory read
function longint a_to_read(input u64 line, input longint since);
  macq_t acq[$];
  longint ar = mem_first(MEV_AR, line, since);
  merge_acquires(line, since, acq);
  if (acq.size() == 0 || ar < 0) return -1;
  return ar - acq[0].accepted;
endfunction

task t_victim_ahead_cmo();
  int span = 25;  // offsets of the acquire from the CMO_CMD write, per sweep
  int first_offset = -4;  // the acquire may also go before the command
  int rounds = (len > 0) ? len : 2 * span;
  int bank = NBANKS - 1, set = 260 % NSETS;
  int way = 1, held_way = NWAYS - 1;
  int hold = 200;  // GrantAck of Y held back: past the whole flush
  u64 line_x = line_in_set(bank, set, 0);
  u64 line_y = line_in_set(bank, set, 1);
  longint plain;
  int waited = 0, boundary = 0, acquires = 0;
  int boundary_at[2] = '{-99, -99};
  logic prev_waited = 1'b1;
  longint grants0 = 0, acks0 = 0, grants1 = 0, acks1 = 0;
  string profile = "";
  op_result_t res;
  logic [63:0] v;
  l1_capacity = 64;
  silent_pct = 0;
  // a plain miss into a free way, for the A-to-read time
  begin
    u64 line_c = line_in_set(bank, (set + 1) % NSETS, 0);
    longint t = cycle;
    load(0, line_c, 0, v, res);
    plain = a_to_read(line_c, t);
    if (plain < 0) tb_error("calibration miss: no A handshake or memory read seen");
  end
  // Y Clean in held_way, X Dirty in way, neither in the L1
  write_mask(0, 32'(1) << held_way);
  load(0, line_y, 0, v, res);
  do_op(0, OP_RELEASE, line_y, res);
  write_mask(0, 32'(1) << way);
  store(0, line_x, 0, 64'hCA0E_0000_0000_0000);
  do_op(0, OP_RELEASE, line_x, res);
  wait_all_idle();
  tick(20);
  for (int c = 0; c < NCL; c++) begin
    grants0 += mon_grants[c];
    acks0 += mon_e_count[c];
  end
  for (int r = 0; r < rounds; r++) begin
    int offset = first_offset + r % span;
    int held = (r / span) % 2;
    u64 line_z = line_in_set(bank, set, 10 + r);
    int cmd_id, z_id;
    longint t0, lat;
    logic [31:0] status;
    logic now_waited;
    string what = $sformatf("round %0d (%s, offset %0d)", r, held ? "held" : "mask", offset);
    if (r % span == 0) prev_waited = 1'b1;  // no boundary at a sweep's first offset
    if (held) begin
      write_mask(0, (32'(1) << way) | (32'(1) << held_way));
      e_delay_min = hold;
      e_delay_max = hold;
      load(0, line_y, 0, v, res);  // an L2 hit: its grant keeps held_way until the E
      e_delay_min = 0;
      e_delay_max = 0;
      acquires++;
    end else write_mask(0, 32'(1) << way);
    apb_write_ok(REG_CMO_STATUS, CMO_DONE | CMO_ERROR, "CMO_STATUS clear");
    apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
    apb_write_ok(REG_CMO_ADDR_LO, 32'(line_x << 6), "CMO_ADDR_LO");
    apb_write_ok(REG_CMO_ADDR_HI, 32'((line_x << 6) >> 32), "CMO_ADDR_HI");
    t0 = cycle;
    if (offset < 0) begin
      z_id = push(0, OP_LOAD, line_z, 8 * (r % 8));
      tick(-offset);
      csr_write_start(REG_CMO_CMD, 32'((SCOPE_ADDR << 2) | CMO_FLUSH), cmd_id);
    end else begin
      csr_write_start(REG_CMO_CMD, 32'((SCOPE_ADDR << 2) | CMO_FLUSH), cmd_id);
      tick(offset);
      z_id = push(0, OP_LOAD, line_z, 8 * (r % 8));
    end
    acquires++;
    wait_op(cmd_id, 1000);
    if (results[cmd_id].value[32]) tb_error($sformatf("%s: CMO_CMD write got PSLVERR", what));
    cmo_wait(status, 20000);
    if (status[2:1] != 2'b01) tb_error($sformatf("%s: CMO_STATUS %h, expected DONE", what, status));
    expect_no_open_writes(what);
    wait_op(z_id, 20000);
    if (results[z_id].denied) tb_error($sformatf("%s: AcquireS of Z denied", what));
    wait_all_idle();
    tick(20);
    // X leaves once, by the flush or as Z's victim, with its latest data
    expect_writes(line_x, t0, 1, what);
    expect_mem_latest(line_x, what);
    expect_reads(line_z, t0, 1, what);
    ref_check_inclusion(1'b1, 0);
    lat = a_to_read(line_z, t0);
    if (lat < 0) tb_error($sformatf("%s: no A handshake or memory read of Z seen", what));
    now_waited = lat > plain + 2;
    if (now_waited) waited++;
    if (now_waited && !prev_waited) begin
      boundary++;
      boundary_at[held] = offset;
    end
    prev_waited = now_waited;
    profile = {profile, now_waited ? "w" : "."};
    if (debug) $display("%0d %s: A to read %0d (plain %0d)", cycle, what, lat, plain);
    if (held) do_op(0, OP_RELEASE, line_y, res);
    // Z is the next round's X: Dirty in way, no L1 copy
    store(0, line_z, 0, 64'hCA0E_0000_0000_0000 + u64'(r));
    do_op(0, OP_RELEASE, line_z, res);
    wait_all_idle();
    line_x = line_z;
  end
  write_mask(0, 32'((1 << NWAYS) - 1));
  for (int c = 0; c < NCL; c++) begin
    grants1 += mon_grants[c];
    acks1 += mon_e_count[c];
  end
  if (grants1 - grants0 != longint'(acquires))
    tb_error($sformatf("%0d grants for %0d acquires", grants1 - grants0, acquires));
  if (acks1 - acks0 != longint'(acquires)) tb_error($sformatf("%0d GrantAcks sunk for %0d grants", acks1 - acks0, acquires));
  if (boundary == 0) tb_error("case not formed: no acquire waited behind the flush with the one a cycle earlier not waiting");
  details = {details, $sformatf("rounds=%0d plain=%0d waited=%0d boundary=%0d (mask at %0d, held at %0d) profile=%s ",
                                rounds, plain, waited, boundary, boundary_at[0], boundary_at[1], profile)};
  end_check();
endtask

task run_fault2_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "victim_ahead_free_ways": t_victim_ahead_free_ways();
    "victim_ahead_prefetch": t_victim_ahead_prefetch();
    "victim_ahead_clean_hit": t_victim_ahead_clean_hit();
    "release_ack_order_deep": t_release_ack_order_deep();
    "victim_ahead_cmo": t_victim_ahead_cmo();
    default: found = 1'b0;
  endcase
endtask
