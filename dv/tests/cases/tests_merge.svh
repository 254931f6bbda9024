// Secondary-miss tests (interface specification, client ports: secondary misses), their
// benchmarks, a client holding D low beside traffic in its banks, and a flush meeting a
// granted fill. Expected answers are the specification's tables; data goes through the model.

localparam int MERGE_SPACING = 20;  // cycles between the acquires of a group (above order_slack)

// Slow fixed memory: every acquire of a group reaches the bank before the fill's data
task merge_setup(input int mem_latency);
  mem_lat_min = mem_latency;
  mem_lat_max = mem_latency;
  mem_stall_pct = 0;
  order_check = 1'b1;
  order_slack = 16;
  fill_read_check = 1'b1;
  l1_capacity = 64;
endtask

function u64 merge_line(input int k);
  return u64'(64'h70_0000 + 64'(k) * 64'h41);
endfunction

// One operation per client on a line, MERGE_SPACING cycles apart; returns their ids
task issue_group(input int clients[$], input op_kind_e kinds[$], input u64 line, ref int ids[$]);
  ids = {};
  foreach (clients[i]) begin
    ids.push_back(push(clients[i], kinds[i], line, 8 * (i % 8), 8, 64'h3E00_0000_0000_0000 + 64'(i)));
    if (i + 1 < clients.size()) tick(MERGE_SPACING);
  end
endtask

task wait_all_ops(input int ids[$], input int timeout = 20000);
  foreach (ids[i]) wait_op(ids[i], timeout);
endtask

function void expect_reads(input u64 line, input longint since, input int n, input string what);
  if (mem_count(MEV_AR, line, since) != n)
    tb_error($sformatf("%s: %0d memory reads of line %h, expected %0d", what, mem_count(MEV_AR, line, since), line, n));
endfunction

function void expect_probes(input u64 line, input logic [1:0] opcode, input int client, input longint since,
                            input int n, input string what);
  int seen = probes_of(line, opcode, client, since);
  if (seen != n)
    tb_error($sformatf("%s: %0d %s of line %h to %s, expected %0d", what, seen, (opcode == B_PROBE_S) ? "ProbeS" : "ProbeI",
                       line, (client < 0) ? "any client" : $sformatf("client %0d", client), n));
endfunction

// Every grant was acknowledged once (the client models send E per grant; the port sees it)
function void expect_acks(input string what);
  for (int c = 0; c < NCL; c++)
    if (mon_e_count[c] != mon_grants[c])
      tb_error($sformatf("%s: client %0d sent %0d GrantAcks for %0d grants", what, c, mon_e_count[c], mon_grants[c]));
  if (sink_owner.size() != 0) tb_error($sformatf("%s: %0d grants still unacknowledged", what, sink_owner.size()));
endfunction

// ---------------------------------------------------------------------------------------
// n clients miss on one line within the memory latency: every one gets GrantData S (the
// primary too), from one memory read, with no probe, in arrival order (order_check)
// ---------------------------------------------------------------------------------------
task t_merge_n(input int n);
  merge_setup(400 + MERGE_SPACING * n);
  order_check = n <= NMSHRS;  // with fewer MSHRs some acquires wait outside the bank, in the fabric's order
  for (int round = 0; round < 2; round++) begin
    u64 line = merge_line(16 * n + round);
    int clients[$];
    op_kind_e kinds[$];
    int ids[$];
    longint t0 = cycle;
    string what = $sformatf("%0d readers, round %0d", n, round);
    d_stall_pct = (round == 1) ? 40 : 0;  // the second round with D backpressure and late E
    e_delay_max = (round == 1) ? 20 : 0;
    clients = {};
    kinds = {};
    for (int c = 0; c < n; c++) begin
      clients.push_back(c);
      kinds.push_back(OP_LOAD);
    end
    issue_group(clients, kinds, line, ids);
    wait_all_ops(ids);
    foreach (ids[i]) expect_cap($sformatf("%s: client %0d", what, i), results[ids[i]], D_GRANT_DATA, ST_S);
    expect_reads(line, t0, 1, what);
    expect_probes(line, B_PROBE_S, -1, t0, 0, what);
    expect_probes(line, B_PROBE_I, -1, t0, 0, what);
    wait_all_idle();
  end
  d_stall_pct = 0;
  e_delay_max = 0;
  expect_acks("merge");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A late AcquireS after the primary's E grant falls back: ProbeS to the E holder, GrantData
// S. Second round: the fill waits on a victim whose dirty holder answers 500 cycles late, so
// the late acquire meets the fill after its cap was fixed and before its FILL pass.
// ---------------------------------------------------------------------------------------
task t_merge_late_after_e();
  localparam int LATE = (NCL > 1) ? 1 : 0;  // client 1 (index kept in range on one-client builds)
  merge_setup(60);
  for (int round = 0; round < 2; round++) begin
    int bank = round % NBANKS, set = (90 + round) % NSETS, way = (round + 1) % NWAYS;
    u64 victim = line_in_set(bank, set, 0), line = line_in_set(bank, set, 1);
    string what = $sformatf("late AcquireS round %0d", round);
    longint t0;
    int id0, id1;
    if (round == 1) begin
      place_in_way(1, victim, way, 1'b1, 64'h1A7E_0000_0000_0001);
      wait_all_idle();
      tick(50);
      probe_delay[LATE] = 500;
      write_mask(0, 32'(1) << way);
    end
    t0 = cycle;
    id0 = push(0, OP_LOAD, line);
    wait_op(id0);
    id1 = push(1, OP_LOAD, line, 8);
    wait_op(id1, 5000);
    expect_cap({what, ": primary"}, results[id0], D_GRANT_DATA, ST_E);
    expect_cap({what, ": late reader"}, results[id1], D_GRANT_DATA, ST_S);
    expect_probes(line, B_PROBE_S, 0, t0, 1, what);
    expect_probes(line, B_PROBE_I, -1, t0, 0, what);
    expect_reads(line, t0, 1, what);
    if (round == 1 && probe_answer_cycle[LATE] > t0 && probe_answer_cycle[LATE] < results[id1].issue_cycle)
      tb_error($sformatf("%s: case not formed: the victim's answer (%0d) came before the late acquire", what,
                         probe_answer_cycle[LATE]));
    probe_delay[LATE] = 0;
    write_mask(0, 32'((1 << NWAYS) - 1));
    wait_all_idle();
  end
  expect_acks("late");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// An AcquireM after AcquireS on a pending fill waits: the readers get S from the fill, then
// ProbeI to each of them and GrantData M. An AcquireS after the AcquireM does not join: it
// waits behind it (ProbeS to the writer, GrantData S).
// ---------------------------------------------------------------------------------------
task t_merge_acquirem_parks();
  int joiner = (NCL >= 3) ? 1 : -1;
  int writer = (NCL >= 3) ? 2 : 1;
  int late = (NCL >= 4) ? 3 : -1;
  merge_setup(400);
  for (int round = 0; round < 2; round++) begin
    u64 line = merge_line(300 + round);
    int clients[$];
    op_kind_e kinds[$];
    int ids[$];
    longint t0 = cycle;
    string what = $sformatf("AcquireM parked, round %0d", round);
    d_stall_pct = (round == 1) ? 40 : 0;
    clients = {};
    kinds = {};
    clients.push_back(0);
    kinds.push_back(OP_LOAD);
    if (joiner >= 0) begin
      clients.push_back(joiner);
      kinds.push_back(OP_LOAD);
    end
    clients.push_back(writer);
    kinds.push_back(OP_STORE);
    if (late >= 0) begin
      clients.push_back(late);
      kinds.push_back(OP_LOAD);
    end
    issue_group(clients, kinds, line, ids);
    wait_all_ops(ids);
    expect_cap({what, ": primary"}, results[ids[0]], D_GRANT_DATA, (joiner >= 0) ? ST_S : ST_E);
    if (joiner >= 0) expect_cap({what, ": joiner"}, results[ids[1]], D_GRANT_DATA, ST_S);
    expect_cap({what, ": writer"}, results[ids[(joiner >= 0) ? 2 : 1]], D_GRANT_DATA, ST_M);
    if (late >= 0) expect_cap({what, ": reader after the writer"}, results[ids[3]], D_GRANT_DATA, ST_S);
    expect_probes(line, B_PROBE_I, 0, t0, 1, what);
    if (joiner >= 0) expect_probes(line, B_PROBE_I, joiner, t0, 1, what);
    expect_probes(line, B_PROBE_S, 0, t0, 0, what);
    if (joiner >= 0) expect_probes(line, B_PROBE_S, joiner, t0, 0, what);
    expect_probes(line, B_PROBE_S, writer, t0, (late >= 0) ? 1 : 0, what);
    expect_reads(line, t0, 1, what);
    wait_all_idle();
  end
  d_stall_pct = 0;
  expect_acks("AcquireM parked");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A demand meets a prefetch in flight (PF_EN, trained stream, slow memory for the prefetch):
// it adopts the fill: GrantData E for AcquireS, M for AcquireM, one memory read, PF_USEFUL
// counts it once; a later hit on the line counts nothing (the line is not marked prefetched)
// ---------------------------------------------------------------------------------------
task t_merge_adopt_prefetch();
  localparam int WALK_STEP = 40;  // cycles between the stream's demands after training
  int demander = (NCL > 1) ? 1 : 0;
  int formed = 0;
  apb_write_ok(REG_PF_THRESHOLD, 32'd0, "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  l1_capacity = 64;
  silent_pct = 100;
  fill_read_check = 1'b1;
  for (int round = 0; round < 4; round++) begin
    u64 base = 64'h5A_0000 + 64'(round) * 64'h1000;  // a fresh 4 KiB page (64 lines) each round
    logic demanded[u64];
    int train = 2 * NBANKS;  // two misses per bank set its stride; the next miss prefetches
    logic is_store = round % 2 == 1;
    string what = $sformatf("adopt round %0d (%s)", round, is_store ? "AcquireM" : "AcquireS");
    logic [31:0] useful0, useful1, useful2;
    longint t_slow, t_wait;
    int next_line, seen_events;
    u64 target = 0;
    logic found = 1'b0;
    int id;
    logic [63:0] v;
    op_result_t r;
    demanded.delete();
    mem_lat_min = 10;
    mem_lat_max = 20;
    for (int k = 0; k < train; k++) begin
      load(0, base + u64'(k), 0, v, r);
      demanded[base + u64'(k)] = 1'b1;
      tick(30);
    end
    wait_all_idle();
    tick(300);  // prefetches of the training land
    // the stream goes on against a slow memory, a line every WALK_STEP cycles to the end of
    // the page, until a prefetch read (a line no client asked for) leaves for memory
    mem_lat_min = 700;
    mem_lat_max = 700;
    t_slow = cycle;
    next_line = train;
    seen_events = mem_events.size();
    t_wait = cycle - longint'(WALK_STEP);
    while (!found && cycle - t_wait < 3000) begin
      if (next_line < 64 && cycle - t_wait >= longint'(WALK_STEP)) begin
        demanded[base + u64'(next_line)] = 1'b1;
        void'(push(0, OP_LOAD, base + u64'(next_line)));
        next_line++;
        t_wait = cycle;
      end
      tick(1);
      for (int i = seen_events; i < mem_events.size(); i++)
        if (mem_events[i].kind == MEV_AR && mem_events[i].at >= t_slow && !demanded.exists(mem_events[i].line)) begin
          target = mem_events[i].line;
          found = 1'b1;
          break;
        end
      seen_events = mem_events.size();
    end
    if (!found) begin
      tb_error($sformatf("%s: case not formed: no prefetch read while the stream walked lines %0d to %0d of its page",
                         what, train, next_line - 1));
      wait_all_idle();
      continue;
    end
    tick(100);  // walk demands that hit lines the training prefetched count PF_USEFUL first
    counter_read(CNT_PF_USEFUL, useful0);
    id = push(demander, is_store ? OP_STORE : OP_LOAD, target, 8, 8, 64'hAD09_0000_0000_0000 + 64'(round));
    wait_op(id, 5000);
    expect_cap(what, results[id], D_GRANT_DATA, is_store ? ST_M : ST_E);
    if (fill_r_at.exists(target) && fill_r_at[target] >= 0 && fill_r_at[target] <= results[id].issue_cycle)
      tb_error($sformatf("%s: case not formed: the prefetch's data (cycle %0d) came before the demand (%0d)", what,
                         fill_r_at[target], results[id].issue_cycle));
    else formed++;
    expect_reads(target, 0, 1, what);
    tick(30);
    counter_read(CNT_PF_USEFUL, useful1);
    if (useful1 != useful0 + 1)
      tb_error($sformatf("%s: PF_USEFUL went from %0d to %0d, expected one more", what, useful0, useful1));
    // another acquire of the line: served from L2, not counted again
    if (NCL > 1) load(0, target, 16, v, r);
    else begin
      do_op(0, OP_RELEASE, target, r);
      load(0, target, 16, v, r);
    end
    expect_reads(target, 0, 1, {what, ", reread"});
    tick(30);
    counter_read(CNT_PF_USEFUL, useful2);
    if (useful2 != useful1) tb_error($sformatf("%s: a second acquire of an adopted line counted PF_USEFUL (%0d to %0d)",
                                               what, useful1, useful2));
    wait_all_idle();
    mem_lat_min = 10;
    mem_lat_max = 20;
    tick(1500);  // the slow prefetches land before the next round
  end
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  details = {details, $sformatf("formed=%0d ", formed)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A merge while the fill's victim is evicted from a dirty L1 copy (answered at once and 300
// cycles late): the readers get S from one read, the victim is written back once with the
// holder's data
// ---------------------------------------------------------------------------------------
task t_merge_victim_dirty();
  int holder = NCL - 1;
  int readers = (NCL > 2) ? ((NCL - 1 < 4) ? NCL - 1 : 4) : 2;
  merge_setup(300);
  for (int round = 0; round < 2; round++) begin
    int bank = round % NBANKS, set = (100 + round) % NSETS, way = (round + 2) % NWAYS;
    u64 victim = line_in_set(bank, set, 0), line = line_in_set(bank, set, 1);
    string what = $sformatf("merge with dirty victim, round %0d", round);
    int clients[$];
    op_kind_e kinds[$];
    int ids[$];
    longint t0;
    place_in_way(holder, victim, way, 1'b1, 64'hD1E7_0000_0000_0000 + 64'(round));
    wait_all_idle();
    tick(50);
    probe_delay[holder] = (round == 1) ? 300 : 0;
    clients = {};
    kinds = {};
    for (int c = 0; c < readers; c++) begin
      clients.push_back(c);
      kinds.push_back(OP_LOAD);
      write_mask(c, 32'(1) << way);
    end
    t0 = cycle;
    issue_group(clients, kinds, line, ids);
    wait_all_ops(ids);
    foreach (ids[i]) expect_cap($sformatf("%s: client %0d", what, i), results[ids[i]], D_GRANT_DATA, ST_S);
    expect_reads(line, t0, 1, what);
    expect_probes(victim, B_PROBE_I, holder, t0, 1, what);
    wait_all_idle();
    // merged grants may leave before the held probe answer: wait for the victim's B
    while ((mem_count(MEV_B, victim, t0) == 0 || mem_writes_open.exists(victim)) && cycle - t0 < 20000) tick(1);
    expect_writes(victim, t0, 1, what);
    expect_mem_latest(victim, what);
    probe_delay[holder] = 0;
    for (int c = 0; c < readers; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  end
  expect_acks("dirty victim");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Design review R23: client 1 joins a fill whose FILL pass waits on a victim answered 600
// cycles late (the victim is dirty in client 0, the primary), releases the line into the fill
// and acquires it again (joins again). Inclusion after the fill is written, and a writer's
// AcquireM probes client 1.
// ---------------------------------------------------------------------------------------
task t_merge_release_rejoin();
  int writer = (NCL > 2) ? 2 : 0;
  int formed = 0;
  merge_setup(40);
  for (int round = 0; round < 3; round++) begin
    int bank = round % NBANKS, set = (110 + round) % NSETS, way = (round + 1) % NWAYS;
    u64 victim = line_in_set(bank, set, 0), line = line_in_set(bank, set, 1);
    string what = $sformatf("release and rejoin, round %0d", round);
    int id0, id1, rel, id2;
    longint t0, probes0;
    place_in_way(0, victim, way, 1'b1, 64'hBE10_0000_0000_0000 + 64'(round));
    wait_all_idle();
    tick(50);
    probe_delay[0] = 600;
    probes0 = mon_probes[0];
    write_mask(0, 32'(1) << way);
    t0 = cycle;
    id0 = push(0, OP_LOAD, line);
    tick(4);
    id1 = push(1, OP_LOAD, line, 8);
    wait_op(id1, 5000);
    wait_client_idle(1);  // its E is sent
    rel = push(1, OP_RELEASE, line);
    wait_op(rel, 5000);
    id2 = push(1, OP_LOAD, line, 16);
    wait_op(id2, 5000);
    if (probe_answer_cycle[0] > t0 && probe_answer_cycle[0] <= results[id2].done_cycle)
      tb_error($sformatf("%s: case not formed: the victim's answer (%0d) came before the rejoin's grant (%0d)", what,
                         probe_answer_cycle[0], results[id2].done_cycle));
    else formed++;
    if (mon_probes[0] == probes0) tb_error($sformatf("%s: the victim's probe never reached client 0", what));
    probe_delay[0] = 0;
    wait_op(id0, 5000);
    expect_cap({what, ": primary"}, results[id0], D_GRANT_DATA, ST_S);
    expect_cap({what, ": joiner"}, results[id1], D_GRANT_DATA, ST_S);
    expect_cap({what, ": rejoin"}, results[id2], D_GRANT_DATA, ST_S);
    expect_probes(line, B_PROBE_S, -1, t0, 0, what);
    expect_probes(line, B_PROBE_I, -1, t0, 0, what);
    expect_reads(line, t0, 1, what);
    wait_all_idle();
    tick(100);
    ref_check_inclusion(1'b1, 0);
    // the writer's AcquireM must reach client 1 (the model's single-writer check)
    store(writer, line, 24, 64'hBE1F_0000_0000_0000 + 64'(round));
    expect_probes(line, B_PROBE_I, 1, t0, 1, what);
    write_mask(0, 32'((1 << NWAYS) - 1));
    wait_all_idle();
  end
  details = {details, $sformatf("formed=%0d ", formed)};
  expect_acks("release and rejoin");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Design review R22: the second AcquireS reaches the bank one cycle before, at and after the
// fill is written (swept around the fill's data), with the grants held back by a held
// (d_hold) or stalled (70 % d_ready low) D return. Joined (both S, no probe) and parked
// (primary E, ProbeS, S) are both legal; single writer and inclusion are checked, and a
// writer's AcquireM afterwards must probe every holder.
// ---------------------------------------------------------------------------------------
task t_merge_join_fill_pass();
  int writer = (NCL > 2) ? 2 : 0;
  int joined = 0, parked = 0;
  merge_setup(40);
  order_check = 1'b0;  // the sweep puts the two acquires closer than the slack
  for (int round = 0; round < 40; round++) begin
    u64 line = merge_line(400 + round);
    int offset = 28 + round / 2;  // cycles after the AR handshake
    logic hold = round % 2 == 0;
    string what = $sformatf("join at AR+%0d (%s), round %0d", offset, hold ? "D held" : "D stalled", round);
    int id0, id1;
    longint t0 = cycle, t_ar;
    if (hold) d_hold[0] = 1'b1;
    else d_stall_pct = 70;
    id0 = push(0, OP_LOAD, line);
    while (mem_first(MEV_AR, line, t0) < 0 && cycle - t0 < 2000) tick(1);
    t_ar = mem_first(MEV_AR, line, t0);
    tick(offset - int'(cycle - t_ar));
    id1 = push(1, OP_LOAD, line, 8);
    tick(120);
    d_hold[0] = 1'b0;
    d_stall_pct = 0;
    wait_op(id0, 5000);
    wait_op(id1, 5000);
    wait_all_idle();
    if (results[id0].cap == ST_S && results[id1].cap == ST_S && probes_of(line, B_PROBE_S, 0, t0) == 0) joined++;
    else if (results[id0].cap == ST_E && results[id1].cap == ST_S && probes_of(line, B_PROBE_S, 0, t0) == 1) parked++;
    else
      tb_error($sformatf("%s: primary %s, second %s with %0d ProbeS: neither a join nor a parked reader", what,
                         st_name(results[id0].cap), st_name(results[id1].cap), probes_of(line, B_PROBE_S, 0, t0)));
    expect_reads(line, t0, 1, what);
    tick(40);
    ref_check_inclusion(1'b1, 0);
    store(writer, line, 32, 64'h2200_0000_0000_0000 + 64'(round));
    for (int c = 0; c < 2; c++) if (c != writer) expect_probes(line, B_PROBE_I, c, t0, 1, what);
    wait_all_idle();
  end
  details = {details, $sformatf("joined=%0d parked=%0d ", joined, parked)};
  expect_acks("join at the FILL pass");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Design review R24: while an AcquireM and a DMA write wait on the line, the readers of the
// fill drop it and acquire it again as fast as they can. Bound: the AcquireM's grant and the
// DMA write's B each come within the memory latency + 2,000 cycles (the requirements'
// worst-wait figure) of their issue.
// ---------------------------------------------------------------------------------------
task t_merge_joins_starve_parked();
  int writer = NCL - 1;
  int readers = (NCL - 2 < 5) ? NCL - 2 : 5;
  int reps = 20;
  int latency = 300;
  int bound = latency + 2000;
  merge_setup(latency);
  order_check = 1'b0;  // the readers' repeats come closer than the slack
  for (int round = 0; round < 2; round++) begin
    u64 line = merge_line(500 + round);
    string what = $sformatf("joins against a parked AcquireM and DMA write, round %0d", round);
    int first[$];
    int id_w, id_dma;
    longint t_w, t_dma;
    first = {};
    first.push_back(push(0, OP_LOAD, line));
    for (int c = 1; c <= readers; c++) begin
      tick(8);
      first.push_back(push(c, OP_LOAD, line, 8 * c));
    end
    tick(8);
    t_w = cycle;
    id_w = push(writer, OP_STORE, line, 0, 8, 64'h57A2_0000_0000_0000 + 64'(round));
    tick(8);
    t_dma = cycle;
    id_dma = dma_push(1'b1, round, (line << 6) + 32, 2, 4, DMA_INCR, 700 + round);
    // the readers drop and acquire again, back to back (after each grant and its E)
    for (int k = 0; k < reps; k++)
      for (int c = 0; c <= readers; c++) begin
        void'(push(c, OP_WAIT, 0));
        void'(push(c, OP_DROP, line));
        void'(push(c, OP_LOAD, line, 8 * ((c + k) % 8)));
      end
    wait_op(id_w, 4 * bound);
    dma_wait(id_dma, what, 4 * bound);
    if (results[id_w].done && results[id_w].done_cycle - t_w > bound)
      tb_error($sformatf("%s: AcquireM granted %0d cycles after its issue, bound %0d", what,
                         results[id_w].done_cycle - t_w, bound));
    if (results[id_dma].done && results[id_dma].done_cycle - t_dma > bound)
      tb_error($sformatf("%s: DMA write answered %0d cycles after its issue, bound %0d", what,
                         results[id_dma].done_cycle - t_dma, bound));
    dma_expect_resp(id_dma, RESP_OKAY, what);
    details = {details, $sformatf("r%0d_acquirem=%0d r%0d_dma=%0d ", round, results[id_w].done_cycle - t_w, round,
                                  results[id_dma].done_cycle - t_dma)};
    wait_all_idle(int'(max_cycles));
    foreach (first[i]) if (!results[first[i]].done) tb_error($sformatf("%s: reader %0d not answered", what, i));
  end
  expect_acks("joins against parked");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A fill with one RRESP-errored and one RUSER-poisoned beat, merged into several readers:
// each GrantData carries both beats corrupt (the model compares every beat's flag), none is
// denied; UE log MEM_READ or POISON_IN
// ---------------------------------------------------------------------------------------
task t_merge_fill_errors();
  int readers = (NCL < 4) ? NCL : 4;
  int err_beat = (NBEATS == 2) ? 0 : 1;
  int poison_beat = (NBEATS == 2) ? 1 : 2;
  logic [31:0] info;
  merge_setup(300);
  for (int round = 0; round < 2; round++) begin
    u64 line = merge_line(600 + round);
    string what = $sformatf("errored fill, round %0d", round);
    int clients[$];
    op_kind_e kinds[$];
    int ids[$];
    longint t0 = cycle;
    mem_rerr[line] = 8'(1 << err_beat);
    mem_poison[line] = 8'(1 << poison_beat);
    clients = {};
    kinds = {};
    for (int c = 0; c < readers; c++) begin
      clients.push_back(c);
      kinds.push_back(OP_LOAD);
    end
    d_stall_pct = (round == 1) ? 40 : 0;
    issue_group(clients, kinds, line, ids);
    wait_all_ops(ids);
    foreach (ids[i]) begin
      expect_cap($sformatf("%s: client %0d", what, i), results[ids[i]], D_GRANT_DATA, ST_S);
      if (!results[ids[i]].corrupt) tb_error($sformatf("%s: client %0d's grant has no corrupt beat", what, i));
      if (results[ids[i]].denied) tb_error($sformatf("%s: client %0d's grant denied", what, i));
    end
    expect_reads(line, t0, 1, what);
    wait_all_idle();
  end
  d_stall_pct = 0;
  tick(20);
  apb_read_ok(12'h0A0, info, "ERR_UE_INFO");
  if (!info[31] || (int'(info[3:0]) != ERRK_MEM_READ && int'(info[3:0]) != ERRK_POISON_IN))
    tb_error($sformatf("ERR_UE_INFO %h: expected VALID with kind MEM_READ or POISON_IN", info));
  expect_acks("errored fill");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Merges while grant-ack entries run out: E held back 600 to 900 cycles, many lines of one
// bank each acquired by several clients, more grants than the bank has entries. Every grant
// takes its own sink (model), one memory read per line; the first line's readers all join.
// The hold floor is above the spread of the first entries' grants: every entry is in use
// at the ports before the first E frees one.
// ---------------------------------------------------------------------------------------
task t_merge_gack_short();
  int ncl = (NCL < 8) ? NCL : 8;
  int nlines = (4 * NMSHRS + ncl - 1) / ncl + 1;
  u64 lines[$];
  int ids[$];
  int first_ids[$];
  longint t0;
  merge_setup(400);
  order_check = 1'b0;  // requests waiting for an MSHR enter the bank in the fabric's order
  if (nlines > 12) nlines = 12;
  e_delay_min = 600;
  e_delay_max = 900;
  for (int k = 0; k < nlines; k++) lines.push_back(line_in_set(0, (120 + k) % NSETS, 0));
  t0 = cycle;
  foreach (lines[k])
    for (int c = 0; c < ncl; c++) begin
      ids.push_back(push(c, OP_LOAD, lines[k], 8 * (c % 8)));
      if (k == 0) first_ids.push_back(ids[$]);
    end
  wait_all_ops(ids, 40000);
  wait_all_idle();
  foreach (lines[k]) expect_reads(lines[k], t0, 1, $sformatf("line %0d", k));
  foreach (first_ids[i]) expect_cap($sformatf("first line, client %0d", i), results[first_ids[i]], D_GRANT_DATA, ST_S);
  expect_probes(lines[0], B_PROBE_S, -1, t0, 0, "first line");
  if (sink_peak < NMSHRS)
    tb_error($sformatf("case not formed: at most %0d grants unacknowledged, the bank has %0d entries", sink_peak, NMSHRS));
  details = {details, $sformatf("grants=%0d peak_unacked=%0d ", ids.size(), sink_peak)};
  e_delay_min = 0;
  e_delay_max = 0;
  expect_acks("grant-ack entries short");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Random loads, stores, atomics, releases and drops by every client over six lines of one
// set that the clients may place in two ways only: constant misses on shared lines, golden
// memory checked, no second memory read while an acquire waits on a fill
// ---------------------------------------------------------------------------------------
task t_merge_rand_hot();
  int ops = (len > 0) ? len : 300;
  rand_common();
  mem_lat_min = 40;  // long enough for acquires to meet fills, short enough for one set's traffic
  mem_lat_max = 150;
  pct_store = 30;
  pct_amo = 10;
  pct_release = 15;
  pct_drop = 10;
  fill_read_check = 1'b1;
  footprint = {};
  for (int k = 0; k < 6; k++) footprint.push_back(line_in_set(0, 130 % NSETS, 40 + k));
  for (int c = 0; c < NCL; c++) write_mask(c, 32'h3);
  run_random(ops, int'(max_cycles));
  for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  details = {details, $sformatf("ops/client=%0d mem_reads=%0d ", ops, mem_events.size())};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Benchmarks (default build, reported with no target except reads per line)
// ---------------------------------------------------------------------------------------

// Eight clients read one stream at the same time: memory reads per distinct line (1.00 with
// merging), and mean A-to-first-D cycles of the first acquire of each line and of the
// others accepted before its grant (the merged secondaries)
task b_merge_stream();
  int window = 6000 + len;
  int reads = 0;
  int distinct = 0;
  longint first_at[u64];
  longint prim_sum = 0, prim_n = 0, sec_sum = 0, sec_n = 0;
  grant_rec_t by_line[u64][$];
  u64 base = 64'h200_0000;
  mem_fixed = 1'b1;
  stream_mode = 1'b1;
  l1_capacity = 16;
  silent_pct = 100;
  for (int c = 0; c < NCL; c++) begin
    stream_base[c] = base;
    rnd_issue_pct[c] = 100;
  end
  grant_log_on = 1'b1;
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 100000000;
  tick(window);
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle();
  grant_log_on = 1'b0;
  foreach (grant_log[i]) by_line[grant_log[i].line].push_back(grant_log[i]);
  foreach (by_line[l]) begin
    grant_rec_t prim = by_line[l][0];
    distinct++;
    reads += mem_count(MEV_AR, l, 0);
    foreach (by_line[l][i]) if (by_line[l][i].accepted < prim.accepted) prim = by_line[l][i];
    prim_sum += prim.first_valid - prim.accepted;
    prim_n++;
    foreach (by_line[l][i]) begin
      grant_rec_t g = by_line[l][i];
      if (g.client == prim.client && g.accepted == prim.accepted) continue;
      if (g.accepted <= prim.first_valid) begin
        sec_sum += g.first_valid - g.accepted;
        sec_n++;
      end
    end
  end
  if (distinct == 0 || prim_n == 0 || sec_n == 0)
    tb_error($sformatf("merge stream measured nothing: %0d lines, %0d primaries, %0d secondaries", distinct, prim_n, sec_n));
  else begin
    figure("merge_stream_reads_per_line", real'(reads) / real'(distinct), "1.00", reads == distinct);
    figure("merge_stream_primary_latency_cycles", real'(prim_sum) / real'(prim_n), "none", 1'b1);
    figure("merge_stream_secondary_latency_cycles", real'(sec_sum) / real'(sec_n), "none", 1'b1);
  end
  details = {details, $sformatf("lines=%0d reads=%0d secondaries=%0d ", distinct, reads, sec_n)};
endtask

// One client walks fresh 4 KiB pages a line at a time, PF_EN, 64-cycle memory: its misses
// train each bank's stride, and every prefetch read seen at the memory port (a read of a line
// no client asked for) is demanded by the same client at once, while the read is in flight.
// Mean A-to-first-D latency of demands that met their line's prefetch in flight (read before
// the demand, data after it) against demands that missed (read after the demand)
task b_adopt_latency();
  int pages = 6 + len / 64;
  longint adopt_sum = 0, adopt_n = 0, miss_sum = 0, miss_n = 0;
  logic asked[u64];
  int seen_events = 0;
  logic [31:0] useful0, useful1;
  mem_fixed = 1'b1;
  l1_capacity = 64;
  silent_pct = 100;
  fill_read_check = 1'b1;
  apb_write_ok(REG_PF_THRESHOLD, 32'd0, "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  counter_read(CNT_PF_USEFUL, useful0);
  grant_log_on = 1'b1;
  for (int p = 0; p < pages; p++)
    for (int k = 0; k < 64; k++) begin
      u64 line = 64'h240_0000 + 64'(p) * 64'h40 + u64'(k);
      int id;
      if (asked.exists(line)) continue;  // demanded already as a prefetch in flight
      asked[line] = 1'b1;
      id = push(0, OP_LOAD, line);
      while (!results[id].done) begin
        tick(1);
        for (int i = seen_events; i < mem_events.size(); i++)
          if (mem_events[i].kind == MEV_AR && !asked.exists(mem_events[i].line)) begin
            asked[mem_events[i].line] = 1'b1;
            void'(push(0, OP_LOAD, mem_events[i].line));
          end
        seen_events = mem_events.size();
      end
    end
  wait_all_idle();
  grant_log_on = 1'b0;
  tick(30);
  counter_read(CNT_PF_USEFUL, useful1);
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  foreach (grant_log[i]) begin
    grant_rec_t g = grant_log[i];
    longint ar = -1;
    foreach (mem_events[j])
      if (mem_events[j].kind == MEV_AR && mem_events[j].line == g.line) begin
        ar = mem_events[j].at;
        break;
      end
    if (ar < 0) continue;  // hit on a line of an earlier run
    if (ar >= g.accepted) begin
      miss_sum += g.first_valid - g.accepted;
      miss_n++;
    end else if (ar + MEM_FIXED_LATENCY > g.accepted) begin
      adopt_sum += g.first_valid - g.accepted;
      adopt_n++;
    end
  end
  // each adopting demand is the first served from its prefetched line (interface, counters)
  if (useful1 - useful0 < 32'(adopt_n))
    tb_error($sformatf("PF_USEFUL went up by %0d for %0d demands that met their prefetch in flight", useful1 - useful0,
                       adopt_n));
  if (adopt_n == 0 || miss_n == 0)
    tb_error($sformatf("adopt latency measured nothing: %0d demands met a prefetch in flight, %0d missed", adopt_n, miss_n));
  else begin
    figure("adopt_latency_cycles", real'(adopt_sum) / real'(adopt_n), "none", 1'b1);
    figure("plain_miss_latency_cycles", real'(miss_sum) / real'(miss_n), "none", 1'b1);
  end
  details = {details, $sformatf("adopts=%0d misses=%0d pf_useful=%0d ", adopt_n, miss_n, useful1 - useful0)};
endtask

// Streams with two acquires in flight per client, one client and then every client, PF_EN
// off and on: lines granted a cycle
task b_pf_gain();
  int window = 4000 + len;
  u64 next_base = 64'h300_0000;
  mem_fixed = 1'b1;
  stream_mode = 1'b1;
  max_outstanding = 2;
  l1_capacity = 16;
  silent_pct = 100;
  apb_write_ok(REG_PF_THRESHOLD, 32'd0, "PF_THRESHOLD");
  for (int phase = 0; phase < 4; phase++) begin
    int active = (phase < 2) ? 1 : NCL;
    logic pf = phase % 2 == 1;
    real lines_per_cycle;
    string fname = (active > 1) ? "pf_gain_clients" : "pf_gain_1client";
    if (pf) fname = {fname, "_pf_on_lines_per_cycle"};
    else fname = {fname, "_pf_off_lines_per_cycle"};
    apb_write_ok(12'h010, pf ? 32'h1 : 32'h0, "CTRL");
    for (int c = 0; c < NCL; c++) begin
      stream_base[c] = next_base;
      next_base += 64'h10_0000;
      rnd_issue_pct[c] = 100;
      rnd_ops[c] = (c < active) ? 100000000 : 0;
    end
    tick(500);
    stats_reset();
    measure = 1'b1;
    tick(window);
    measure = 1'b0;
    for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
    wait_all_idle();
    lines_per_cycle = real'(grants) / real'(window);
    figure(fname, lines_per_cycle, "none", grants > 0);
  end
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  max_outstanding = NSRC;
endtask

// ---------------------------------------------------------------------------------------
// Client 0 holds d_ready low for 10,000 cycles with a hit, a miss and a Release answered
// while it holds; the others run loads and stores (misses and hits) in the same banks.
// Bound: no other client waits more than 2,000 cycles from A valid to its first D beat (the
// requirements' worst-wait figure; a blocked bank would make it the whole hold). Afterwards
// client 0's three answers arrive and are checked by the model.
// ---------------------------------------------------------------------------------------
task t_d_lane_hold();
  int hold = 10000;
  u64 hit_line = any_line(2000), miss_line = any_line(2001), rel_line = any_line(2002);
  int ids[$];
  logic [63:0] v;
  op_result_t r;
  longint worst = 0;
  int worst_client = -1;
  longint done_ops = 0;
  rand_common();
  mem_lat_min = 10;
  mem_lat_max = 60;
  d_stall_pct = 0;
  l1_capacity = 8;
  load(0, hit_line, 0, v, r);
  wait_client_idle(0);  // E sent: the drop is taken
  do_op(0, OP_DROP, hit_line, r);
  store(0, rel_line, 0, 64'hD1A2_0000_0000_0001);
  wait_all_idle();
  // the others' lines: every bank, none of client 0's
  footprint_lines(1024, 64'h48_0000);
  d_hold[0] = 1'b1;
  ids.push_back(push(0, OP_LOAD, hit_line, 8));
  ids.push_back(push(0, OP_LOAD, miss_line, 8));
  ids.push_back(push(0, OP_RELEASE, rel_line));
  tick(50);
  for (int c = 1; c < NCL; c++) begin
    lat_worst[c] = 0;
    lat_count[c] = 0;
    rnd_ops[c] = 100000000;
  end
  lat_on = 1'b1;
  tick(hold);
  lat_on = 1'b0;
  for (int c = 1; c < NCL; c++) begin
    rnd_ops[c] = 0;
    done_ops += lat_count[c];
    if (lat_worst[c] > worst) begin
      worst = lat_worst[c];
      worst_client = c;
    end
    if (lat_count[c] == 0) tb_error($sformatf("client %0d completed nothing while client 0 held D", c));
  end
  foreach (ids[i])
    if (results[ids[i]].done) tb_error($sformatf("operation %0d of client 0 finished while its D was held", i));
  if (worst > 2000)
    tb_error($sformatf("client %0d waited %0d cycles for D while client 0 held D, bound 2000", worst_client, worst));
  d_hold[0] = 1'b0;
  foreach (ids[i]) wait_op(ids[i], 5000);
  expect_cap("hit answered after the hold", results[ids[0]], D_GRANT_DATA, ST_E);
  expect_cap("miss answered after the hold", results[ids[1]], D_GRANT_DATA, ST_E);
  if (results[ids[2]].done && results[ids[2]].d_opcode != D_RELEASE_ACK)
    tb_error($sformatf("Release answered with D opcode %0d", results[ids[2]].d_opcode));
  details = {details, $sformatf("others_ops=%0d worst_wait=%0d ", done_ops, worst)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Design review R25: a whole-cache or set/way flush starts while lines granted M before the
// command still wait for their FILL pass (each fill's victim is dirty in the holder, which
// answers 500 cycles late) and are dirty in client 0 (stored twice). DONE only after each
// line's writeback B; memory then holds client 0's data and no L1 holds the lines.
// ---------------------------------------------------------------------------------------
task t_cmo_flush_granted_fill_pending();
  int holder = (NCL > 1) ? 1 : 0;
  int formed = 0;
  l1_capacity = 64;
  mem_lat_min = 4;  // the fills come back long before the victims' answers
  mem_lat_max = 8;
  for (int round = 0; round < 4; round++) begin
    int scope = (round % 2 == 0) ? SCOPE_ALL : SCOPE_SETWAY;
    int nlines = (scope == SCOPE_ALL) ? 2 : 1;
    int way = (round + 1) % NWAYS;
    u64 lines[$], victims[$];
    int banks[$], sets[$];
    string what = $sformatf("round %0d (scope %0d)", round, scope);
    logic [31:0] status;
    logic err;
    longint t0, probes0;
    lines = {};
    victims = {};
    banks = {};
    sets = {};
    for (int k = 0; k < nlines; k++) begin
      int bank = (round + k) % NBANKS, set = (140 + 2 * round + k) % NSETS;
      banks.push_back(bank);
      sets.push_back(set);
      victims.push_back(line_in_set(bank, set, 0));
      lines.push_back(line_in_set(bank, set, 1));
      place_in_way(holder, victims[k], way, 1'b1, 64'hF1F0_0000_0000_0000 + 64'(16 * round + k));
    end
    wait_all_idle();
    tick(50);
    probe_delay[holder] = 500;
    probes0 = mon_probes[holder];
    write_mask(0, 32'(1) << way);
    t0 = cycle;
    foreach (lines[k]) begin
      store(0, lines[k], 8, 64'hF1F1_0000_0000_0000 + 64'(16 * round + k));
      store(0, lines[k], 40, 64'hF1F2_0000_0000_0000 + 64'(16 * round + k));  // L1 hit, M
    end
    while (mon_probes[holder] < probes0 + nlines && cycle - t0 < 2000) tick(1);
    probe_delay[holder] = 0;  // later probes are answered at once
    cmo_start(CMO_FLUSH, scope, lines[0], setway_of(banks[0], sets[0], way), err);
    if (err) tb_error($sformatf("%s: CMO_CMD write got PSLVERR", what));
    if (mon_probes[holder] < probes0 + nlines || probe_answer_cycle[holder] > t0)
      tb_error($sformatf("%s: case not formed: a victim's probe was answered (at %0d) before the command", what,
                         probe_answer_cycle[holder]));
    else formed++;
    cmo_wait(status, 50000);
    if (status[2:1] != 2'b01) tb_error($sformatf("%s: CMO_STATUS %h, expected DONE", what, status));
    foreach (lines[k]) begin
      if (mem_writes_open.exists(lines[k]) || !mem_last_b.exists(lines[k]) || mem_last_b[lines[k]] < t0)
        tb_error($sformatf("%s: DONE at %0d without the B of line %h's writeback", what, cmo_done_at, lines[k]));
      expect_mem_latest(lines[k], what);
      for (int c = 0; c < NCL; c++) expect_state(lines[k], c, ST_I, what);
    end
    write_mask(0, 32'((1 << NWAYS) - 1));
    wait_all_idle();
  end
  details = {details, $sformatf("formed=%0d ", formed)};
  end_check();
endtask

task run_merge_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "merge_two": t_merge_n(2);
    "merge_three": t_merge_n(3);
    "merge_all": t_merge_n(NCL);
    "merge_late_after_e": t_merge_late_after_e();
    "merge_acquirem_parks": t_merge_acquirem_parks();
    "merge_adopt_prefetch": t_merge_adopt_prefetch();
    "merge_victim_dirty": t_merge_victim_dirty();
    "merge_release_rejoin": t_merge_release_rejoin();
    "merge_join_fill_pass": t_merge_join_fill_pass();
    "merge_joins_starve_parked": t_merge_joins_starve_parked();
    "merge_fill_errors": t_merge_fill_errors();
    "merge_gack_short": t_merge_gack_short();
    "merge_rand_hot": t_merge_rand_hot();
    "bench_merge_stream": b_merge_stream();
    "bench_adopt_latency": b_adopt_latency();
    "bench_pf_gain": b_pf_gain();
    "d_lane_hold": t_d_lane_hold();
    "cmo_flush_granted_fill_pending": t_cmo_flush_granted_fill_pending();
    default: found = 1'b0;
  endcase
endtask
