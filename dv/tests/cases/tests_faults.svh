// Top-level tests for the deliberate checker bugs of dv/faults that no other test reached:
// misses of one set back to back (also behind prefetches), and ReleaseAcks of one client
// waiting in one bank.

// ---------------------------------------------------------------------------------------
// Misses of one set back to back: the set is filled with Dirty lines (or lines Modified in
// an L1), then every client misses several new tags of that set in the same cycles (stores,
// loads, and in one-way rounds one atomic), so the misses reach the bank one after another
// and each must evict a way of its own. Partition masks of one or two ways (the same for every
// client) leave the PLRU no other way to point at, so a second miss in the pipe must see the
// way taken by the one ahead and wait. Checked: golden data of every grant, atomic old value and reread, one
// grant and one E per acquire, one memory read per missed line, inclusion, no tag in two
// ways of a row (directory monitor).
// ---------------------------------------------------------------------------------------
task t_miss_same_set_b2b();
  int rounds = (len > 0) ? len : 12;
  int per_client = (2 * NWAYS + NCL - 1) / NCL;
  int close_ars = 0;
  int amo_reads = 0;
  l1_capacity = 64;
  silent_pct = 0;
  if (per_client < 2) per_client = 2;
  if (per_client > 8) per_client = 8;
  for (int round = 0; round < rounds; round++) begin
    int bank = round % NBANKS, set = (90 + 7 * round) % NSETS;
    int filler = round % NCL;
    logic victims_in_l1 = round % 2 == 1;  // victims Modified in an L1: ProbeI and ProbeAckData
    int mask_ways = (round % 3 == 0) ? 1 : (round % 3 == 1) ? 2 : NWAYS;
    logic [31:0] mask = 32'((1 << NWAYS) - 1);
    u64 fill[$], burst[$];
    logic burst_atomic[$];
    int ids[$];
    longint ar_at[$];
    longint t0, grants0 = 0, acks0 = 0, grants1 = 0, acks1 = 0;
    int atomics = 0;
    string what = $sformatf("round %0d (bank %0d set %0d, victims %s, %0d ways allowed)", round, bank, set,
                            victims_in_l1 ? "M in an L1" : "Dirty in L2", mask_ways);
    if (mask_ways < NWAYS) begin
      mask = '0;
      for (int k = 0; k < mask_ways; k++) mask[(round + 3 * k) % NWAYS] = 1'b1;
    end
    // fill the set with Dirty lines
    for (int w = 0; w < NWAYS; w++) begin
      fill.push_back(line_in_set(bank, set, 64 * round + w));
      store(filler, fill[w], 8 * (w % 8), 64'hB2B0_0000_0000_0000 + u64'(round << 8) + u64'(w));
    end
    if (!victims_in_l1) foreach (fill[w]) begin
      op_result_t r;
      do_op(filler, OP_RELEASE, fill[w], r);
    end
    wait_all_idle();
    tick(50);
    for (int c = 0; c < NCL; c++) write_mask(c, mask);
    // every client misses per_client new tags of the set at once, stores and loads mixed
    for (int c = 0; c < NCL; c++) begin
      grants0 += mon_grants[c];
      acks0 += mon_e_count[c];
    end
    t0 = cycle;
    for (int i = 0; i < per_client; i++)
      for (int c = 0; c < NCL; c++) begin
        u64 line = line_in_set(bank, set, 64 * round + NWAYS + i * NCL + c);
        burst.push_back(line);
        // one atomic right behind the first acquire in one-way rounds: it runs in its MSHR from
        // the start, so it can follow an acquire of the set by one cycle (several atomics at
        // once: amo_miss_one_way)
        if (mask_ways == 1 && ((NCL > 1) ? (i == 0 && c == 1) : (i == 1))) begin
          op_t o = mk_op(OP_AMO, line, 8 * (i % 8), 8, u64'(line));
          o.amo_op = AMO_ADD;
          ids.push_back(op_push(c, o));
          atomics++;
          burst_atomic.push_back(1'b1);
        end else begin
          burst_atomic.push_back(1'b0);
          if ((i + c + round) % 2 == 0) ids.push_back(push(c, OP_STORE, line, 8 * (i % 8), 8, ~u64'(line)));
          else ids.push_back(push(c, OP_LOAD, line, 8 * (i % 8)));
        end
      end
    foreach (ids[i]) begin
      wait_op(ids[i], 50000);
      if (results[ids[i]].denied) tb_error($sformatf("%s: miss of line %h denied", what, burst[i]));
    end
    wait_all_idle();
    tick(50);
    for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
    for (int c = 0; c < NCL; c++) begin
      grants1 += mon_grants[c];
      acks1 += mon_e_count[c];
    end
    if (grants1 - grants0 != longint'(burst.size() - atomics))
      tb_error($sformatf("%s: %0d grants for %0d acquires", what, grants1 - grants0, burst.size() - atomics));
    if (acks1 - acks0 != longint'(burst.size() - atomics))
      tb_error($sformatf("%s: %0d GrantAcks sunk for %0d grants", what, acks1 - acks0, burst.size() - atomics));
    foreach (burst[i]) begin
      // an atomic's filled way stays locked until its read-modify-write: read once as well
      if (burst_atomic[i]) amo_reads += mem_count(MEV_AR, burst[i], t0);
      if (mem_count(MEV_AR, burst[i], t0) != 1)
        tb_error($sformatf("%s: line %h read from memory %0d times, expected once", what, burst[i],
                           mem_count(MEV_AR, burst[i], t0)));
      if (mem_first(MEV_AR, burst[i], t0) >= 0) ar_at.push_back(mem_first(MEV_AR, burst[i], t0));
    end
    // the misses reached the pipe close together: their memory reads leave close together
    ar_at.sort();
    for (int i = 1; i < ar_at.size(); i++) if (ar_at[i] - ar_at[i-1] <= 2) close_ars++;
    ref_check_inclusion(1'b1, 0);
    // every line of the round reads back golden (a held copy, or a fresh AcquireS)
    ids = {};
    foreach (fill[i]) ids.push_back(push((filler + 1) % NCL, OP_CHECK, fill[i]));
    foreach (burst[i]) ids.push_back(push(i % NCL, OP_CHECK, burst[i]));
    foreach (ids[i]) wait_op(ids[i], 50000);
    wait_all_idle();
    ref_check_inclusion(1'b1, 0);
  end
  if (close_ars == 0) tb_error("case not formed: no two memory reads of a burst within 2 cycles");
  details = {details, $sformatf("per_client=%0d close_ars=%0d atomic_reads=%0d ", per_client, close_ars, amo_reads)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// ReleaseAck order (interface specification, source and sink): one client holds d_ready low
// while it sends several Releases and ReleaseDatas to one bank (in some rounds to two banks,
// or with an acquire hit of that bank among them), so their ReleaseAcks wait in the bank
// together; after the hold every ReleaseAck arrives, one per Release, with sink {bank, 0},
// matched per bank in release order by the client model; released data reads back golden.
// ---------------------------------------------------------------------------------------
task t_release_ack_order();
  int rounds = (len > 0) ? len : 6 * NBANKS;
  int formed = 0;
  if (rounds < 6) rounds = 6;
  l1_capacity = 64;
  for (int round = 0; round < rounds; round++) begin
    int client = round % NCL;
    int bank = round % NBANKS;
    int other_bank = (bank + 1) % NBANKS;
    int n = 2 + round % 2;
    logic two_banks = NBANKS > 1 && round % 3 == 2;
    logic with_hit = round % 3 == 1;
    u64 lines[$];
    int ids[$];
    int hit_id = 0;
    u64 hit_line = line_in_set(bank, (200 + round) % NSETS, 600 + round);
    longint t_free;
    string what = $sformatf("round %0d (client %0d bank %0d, %0d releases%s%s)", round, client, bank, n,
                            two_banks ? ", two banks" : "", with_hit ? ", a hit among them" : "");
    for (int i = 0; i < n; i++)
      lines.push_back(line_in_set((two_banks && i % 2 == 1) ? other_bank : bank, (100 + 3 * round + i) % NSETS,
                                  500 + round));
    // dirty and clean lines, so both Release and ReleaseData are sent
    foreach (lines[i]) begin
      if (i % 2 == 0) store(client, lines[i], 8 * (i % 8), 64'hAC00_0000_0000_0000 + u64'(round << 8) + u64'(i));
      else begin
        logic [63:0] v;
        op_result_t r;
        load(client, lines[i], 0, v, r);
      end
    end
    if (with_hit) begin
      logic [63:0] v;
      op_result_t r;
      load(client, hit_line, 0, v, r);  // present in L2, not in the L1: the next load is an L2 hit
      do_op(client, OP_DROP, hit_line, r);
    end
    wait_all_idle();
    tick(20);
    tb_runner::d_hold[client] = 1'b1;
    foreach (lines[i]) begin
      ids.push_back(push(client, OP_RELEASE, lines[i]));
      if (with_hit && i == 0) hit_id = push(client, OP_LOAD, hit_line, 8);
    end
    tick(200);  // C is always sunk: every Release is in the bank by now, its ReleaseAck waiting
    foreach (ids[i]) if (results[ids[i]].done) tb_error($sformatf("%s: ReleaseAck %0d taken while d_ready was low", what, i));
    t_free = cycle;
    tb_runner::d_hold[client] = 1'b0;
    foreach (ids[i]) wait_op(ids[i], 5000);
    if (with_hit) wait_op(hit_id, 5000);
    // the acks were all waiting: they leave back to back once D is free
    begin
      logic all_waiting = 1'b1;
      foreach (ids[i]) if (results[ids[i]].done_cycle - t_free > longint'(4 * (n + 1) + 8)) all_waiting = 1'b0;
      if (all_waiting) formed++;
    end
    wait_all_idle();
    // released data reads back golden (from another client where there is one)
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
// Atomics that miss in a set where their clients may allocate into one way only (partition
// masks, interface specification, registers): each needs that way for its fill and then its
// read-modify-write; they must complete one after another, each with one memory read of its
// line and one AtomicAck with the old value. A single-way mask is legal and takes effect for
// later victim choices.
// ---------------------------------------------------------------------------------------
task t_amo_miss_one_way();
  int n = 3;
  int way = 1;
  int bank = NBANKS - 1, set = 150 % NSETS;
  u64 lines[$];
  int ids[$];
  longint t0;
  for (int c = 0; c < NCL; c++) write_mask(c, 32'(1) << way);
  t0 = cycle;
  for (int k = 0; k < n; k++) begin
    op_t o;
    lines.push_back(line_in_set(bank, set, 700 + k));
    o = mk_op(OP_AMO, lines[k], 8 * k, 8, 64'h1000 + u64'(k));
    o.amo_op = AMO_ADD;
    ids.push_back(op_push(k % NCL, o));
  end
  foreach (ids[i]) wait_op(ids[i], 10000);
  foreach (lines[i])
    if (mem_count(MEV_AR, lines[i], t0) != 1)
      tb_error($sformatf("atomic %0d: line %h read from memory %0d times", i, lines[i], mem_count(MEV_AR, lines[i], t0)));
  for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  details = {details, $sformatf("reads=%0d,%0d,%0d ", mem_count(MEV_AR, lines[0], t0), mem_count(MEV_AR, lines[1], t0),
                                mem_count(MEV_AR, lines[2], t0))};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Victim choice with same-set ops one and two stages ahead. A prefetch books no data cycles
// (architecture, prefetcher: S0 takes it in a cycle no A candidate goes), so it can enter the
// pipe between two acquires of one set that wait on their data sub-bank; acquires of one set
// follow each other BEATS cycles apart. Client 0 streams reads through one bank (stride 1,
// PF_EN, PF_THRESHOLD 0), so each of its demands asks for a prefetch a few sets ahead; the
// other clients (client 0 itself in a one-client build) then miss new tags of that set back
// to back, A on consecutive cycles. Every set is full of valid lines and every client's
// partition mask has one or two ways, so a miss or prefetch behind another has its victim
// way already taken. Checked: golden data and single writer (client models), one grant and
// one E per acquire, inclusion every round, no tag in two ways (directory monitor). Formed:
// memory reads of two lines of one set within one and two cycles (two-way rounds).
// ---------------------------------------------------------------------------------------
task t_victim_choice_ahead();
  int bank = NBANKS - 1;
  // 20 rounds meet every (ahead, gap) pair once; the 16-client, 8-bank build runs only those:
  // with 48 its run cost eight times the default build's
  int rounds = (len > 0) ? len : (NCL * NBANKS >= 64) ? 20 : 48;
  int first = (NCL > 1) ? 1 : 0;  // clients that burst: 1.., or client 0 alone
  u64 stream[$];
  int close1 = 0, close2 = 0, close1_pf = 0;
  longint grants0 = 0, acks0 = 0, grants1 = 0, acks1 = 0;
  int acquires = 0;
  logic [31:0] pf_issued;
  if (rounds > NSETS - 12) rounds = NSETS - 12;
  l1_capacity = 8;
  silent_pct = 100;
  // the stream: consecutive bank-local indices from set 0, so each demand is one set further
  for (int k = 0; k < rounds + 12; k++) begin
    u64 idx = (u64'(16'h100) << SET_BITS) + u64'(k);
    stream.push_back(line_at(bank, int'(idx & u64'(NSETS - 1)), idx >> SET_BITS));
  end
  // every set the rounds meet holds NWAYS valid lines (invalid ways would be taken first)
  begin
    int ids[$];
    for (int s = 0; s < rounds + 12; s++)
      for (int w = 0; w < NWAYS; w++) ids.push_back(push((s + w) % NCL, OP_LOAD, line_at(bank, s, u64'(16'h200 + w))));
    foreach (ids[i]) wait_op(ids[i], 50000);
    wait_all_idle();
    tick(100);
  end
  apb_write_ok(12'h014, 32'd0, "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  for (int c = 0; c < NCL; c++) begin
    grants0 += mon_grants[c];
    acks0 += mon_e_count[c];
  end
  // three demands at stride 1 confirm the stream and send its first prefetches
  for (int k = 0; k < 3; k++) begin
    int id = push(0, OP_LOAD, stream[k]);
    wait_op(id);
    acquires++;
  end
  tick(200);
  for (int r = 0; r < rounds; r++) begin
    int k = r + 3;
    int ahead = 3 + r % 4;  // how far ahead of the demand the prefetch is asked: not fixed at the ports
    int gap = (r / 4) % 5;  // cycles between the demand and the burst
    int set = set_of(stream[k + ahead]);
    int mask_ways = (r % 2 == 0) ? 1 : 2;
    logic [31:0] mask = '0;
    u64 lines[$];
    int ids[$];
    longint t0;
    longint ar_at[$];
    logic ar_pf[$];
    for (int j = 0; j < mask_ways; j++) mask[(r + 5 * j) % NWAYS] = 1'b1;
    for (int c = 0; c < NCL; c++) write_mask(c, mask);
    wait_all_idle();
    t0 = cycle;
    ids.push_back(push(0, OP_LOAD, stream[k], 8 * (r % 8)));
    tick(gap);
    for (int i = 0; i < 3; i++)
      for (int c = first; c < NCL; c++) begin
        u64 line = line_at(bank, set, u64'(16'h400 + 64 * r + NCL * i + c));
        lines.push_back(line);
        if ((i + c + r) % 3 == 0) ids.push_back(push(c, OP_STORE, line, 8 * (i % 8), 8, ~u64'(line)));
        else ids.push_back(push(c, OP_LOAD, line, 8 * (i % 8)));
      end
    acquires += ids.size();
    foreach (ids[i]) begin
      wait_op(ids[i], 50000);
      if (results[ids[i]].denied) tb_error($sformatf("round %0d: acquire %0d denied", r, i));
    end
    wait_all_idle();
    tick(150);  // prefetches still in flight land
    ref_check_inclusion(1'b1, 0);
    // memory reads of the set's lines since the demand: the burst's and the prefetch's
    foreach (lines[i]) if (mem_first(MEV_AR, lines[i], t0) >= 0) begin
      ar_at.push_back(mem_first(MEV_AR, lines[i], t0));
      ar_pf.push_back(1'b0);
    end
    for (int j = k + 1; j < stream.size(); j++)
      if (set_of(stream[j]) == set && mem_first(MEV_AR, stream[j], t0) >= 0) begin
        ar_at.push_back(mem_first(MEV_AR, stream[j], t0));
        ar_pf.push_back(1'b1);
      end
    foreach (ar_at[i])
      for (int j = i + 1; j < ar_at.size(); j++) begin
        longint d = (ar_at[i] > ar_at[j]) ? ar_at[i] - ar_at[j] : ar_at[j] - ar_at[i];
        if (d <= 1) close1++;
        if (d <= 1 && (ar_pf[i] || ar_pf[j])) close1_pf++;
        if (d <= 2) close2++;
      end
  end
  for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  counter_read(CNT_PF_ISSUED, pf_issued);
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  for (int c = 0; c < NCL; c++) begin
    grants1 += mon_grants[c];
    acks1 += mon_e_count[c];
  end
  if (grants1 - grants0 != longint'(acquires))
    tb_error($sformatf("%0d grants for %0d acquires", grants1 - grants0, acquires));
  if (acks1 - acks0 != longint'(acquires)) tb_error($sformatf("%0d GrantAcks sunk for %0d grants", acks1 - acks0, acquires));
  if (pf_issued == 0) tb_error("case not formed: PF_ISSUED is 0");
  if (close2 == 0) tb_error("case not formed: no two memory reads of one set within 2 cycles");
  details = {details, $sformatf("rounds=%0d pf_issued=%0d close_reads_1=%0d (with a prefetch %0d) close_reads_2=%0d ",
                                rounds, pf_issued, close1, close1_pf, close2)};
  end_check();
endtask

task run_fault_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "miss_same_set_b2b": t_miss_same_set_b2b();
    "release_ack_order": t_release_ack_order();
    "amo_miss_one_way": t_amo_miss_one_way();
    "victim_choice_ahead": t_victim_choice_ahead();
    default: found = 1'b0;
  endcase
endtask
