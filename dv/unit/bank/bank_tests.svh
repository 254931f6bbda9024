// Bank tests, included into bank_tb: directed cases of the interface specification's grant
// table, races and errors, and random traffic on fixed seeds.

task automatic expect_true(input bit cond, input string msg);
  if (!cond) fail({"expected: ", msg});
endtask

function automatic int reads_of(input int i);
  return u_mem.reads_of.exists(line_addr[i]) ? u_mem.reads_of[line_addr[i]] : 0;
endfunction

function automatic int writes_of(input int i);
  return u_mem.writes_of.exists(line_addr[i]) ? u_mem.writes_of[line_addr[i]] : 0;
endfunction

task automatic t_smoke();
  make_pool(WAYS + 3);
  push_op(0, OP_LOAD, line_at(0, 0));
  push_op(0, OP_STORE, line_at(0, 1));
  push_op(0, OP_LOAD, line_at(1, 0));
  wait_quiet();
  expect_true(l1_state[0][line_at(0, 0)] == MESI_E, "load miss granted E");
  expect_true(l1_state[0][line_at(0, 1)] == MESI_M, "store miss granted M");
endtask

// Miss, then hits on the same line: one memory read
task automatic t_hit_after_miss();
  int line, line2;
  make_pool(WAYS + 3);
  line = line_at(0, 0);
  line2 = line_at(1, 0);
  push_op(0, OP_LOAD, line);
  wait_quiet();
  expect_true(reads_of(line) == 1 && l1_state[0][line] == MESI_E, "miss: one read, E");
  push_op(0, OP_DROP, line);
  push_op(0, OP_LOAD, line);
  wait_quiet();
  expect_true(reads_of(line) == 1 && l1_state[0][line] == MESI_E, "hit after a silent drop: E, no read");
  push_op(0, OP_RELEASE, line);
  push_op(0, OP_STORE, line);
  wait_quiet();
  expect_true(reads_of(line) == 1 && l1_state[0][line] == MESI_M, "AcquireM hit after Release: M, no read");
  push_op(0, OP_RELEASE, line);
  if (CLIENTS > 1) push_op(1, OP_LOAD, line);
  else push_op(0, OP_LOAD, line);
  push_op(0, OP_STORE, line2);
  wait_quiet();
  expect_true(reads_of(line) == 1, "hit of released dirty data, no read");
  expect_true(reads_of(line2) == 1 && l1_state[0][line2] == MESI_M, "store miss: one read, M");
endtask

// Read shared by two; an owner is probed with ProbeS; a silently dropped owner answers I
task automatic t_read_shared();
  int line, line2, probes;
  make_pool(WAYS + 3);
  if (CLIENTS < 2) return;
  line = line_at(0, 0);
  line2 = line_at(0, 1);
  push_op(0, OP_LOAD, line);
  wait_quiet();
  probes = n_probe_s;
  push_op(1, OP_LOAD, line);
  wait_quiet();
  expect_true(n_probe_s == probes + 1, "one ProbeS to the E owner");
  expect_true(l1_state[0][line] == MESI_S && l1_state[1][line] == MESI_S, "both S");
  push_op(0, OP_LOAD, line);
  push_op(1, OP_LOAD, line);
  if (CLIENTS > 2) push_op(2, OP_LOAD, line);
  wait_quiet();
  expect_true(n_probe_s == probes + 1, "a third reader needs no probe");
  expect_true(reads_of(line) == 1, "one memory read");
  // owner dropped E silently: ProbeS answered I, the reader gets E
  push_op(0, OP_LOAD, line2);
  wait_quiet();
  push_op(0, OP_DROP, line2);
  push_op(1, OP_LOAD, line2);
  wait_quiet();
  expect_true(l1_state[1][line2] == MESI_E,
              "GrantData E after the only owner answered ProbeS with I (grants by directory state)");
endtask

// Read of a Modified line: ProbeS, ProbeAckData, the reader gets the stored data
task automatic t_read_owned();
  int line, data_acks;
  make_pool(WAYS + 3);
  if (CLIENTS < 2) return;
  line = line_at(1, 2);
  push_op(0, OP_STORE, line);
  push_op(0, OP_STORE, line);
  wait_quiet();
  data_acks = n_probe_data;
  push_op(1, OP_LOAD, line);
  wait_quiet();
  expect_true(n_probe_data == data_acks + 1, "ProbeAckData from the M owner");
  expect_true(l1_state[0][line] == MESI_S && l1_state[1][line] == MESI_S, "owner and reader S");
  push_op(1, OP_STORE, line);
  push_op(0, OP_LOAD, line);
  wait_quiet();
endtask

// Write to a shared line: ProbeI to every other sharer
task automatic t_write_shared();
  int line, writer, probes, nodata;
  make_pool(WAYS + 3);
  if (CLIENTS < 2) return;
  line = line_at(2, 0);
  writer = CLIENTS - 1;
  for (int c = 0; c < CLIENTS - 1; c++) push_op(c, OP_LOAD, line);
  wait_quiet();
  probes = n_probe_i;
  push_op(writer, OP_STORE, line);
  wait_quiet();
  expect_true(n_probe_i == probes + CLIENTS - 1, $sformatf("ProbeI to all %0d sharers", CLIENTS - 1));
  for (int c = 0; c < CLIENTS - 1; c++) expect_true(l1_state[c][line] == MESI_I, "sharer invalidated");
  expect_true(l1_state[writer][line] == MESI_M, "writer M");
  // again with the writer among the sharers: dataless Grant
  for (int c = 0; c < CLIENTS; c++) push_op(c, OP_LOAD, line);
  wait_quiet();
  nodata = n_grant_nodata;
  push_op(0, OP_STORE, line);
  wait_quiet();
  expect_true(n_grant_nodata == nodata + 1, "upgrade of a sharer answered Grant");
  for (int c = 1; c < CLIENTS; c++) expect_true(l1_state[c][line] == MESI_I, "other sharers invalidated");
endtask

// Upgrade alone, and two upgrades racing: the loser is probed and gets GrantData (H5)
task automatic t_upgrade();
  int line, nodata, lost;
  make_pool(WAYS + 3);
  if (CLIENTS < 2) return;
  line = line_at(0, 3);
  push_op(0, OP_LOAD, line);
  push_op(1, OP_LOAD, line);
  wait_quiet();
  nodata = n_grant_nodata;
  push_op(0, OP_STORE, line);
  wait_quiet();
  expect_true(n_grant_nodata == nodata + 1 && l1_state[0][line] == MESI_M, "Grant M for the upgrade");
  for (int k = 0; k < 4; k++) begin
    line = line_at(k % USED_SETS, 4 + k);
    push_op(0, OP_LOAD, line);
    push_op(1, OP_LOAD, line);
    wait_quiet();
    nodata = n_grant_nodata;
    lost = n_upgrade_lost;
    push_op(0, OP_STORE, line);
    push_op(1, OP_STORE, line);
    wait_quiet();
    expect_true(n_grant_nodata == nodata + 1, "one of two racing upgrades answered Grant");
    expect_true(n_upgrade_lost == lost + 1, "the other lost its S copy to ProbeI");
  end
endtask

// Release (clean) and ReleaseData; the directory forgets the releaser
task automatic t_release();
  int line, line2, line3, probes, reads;
  make_pool(WAYS + 3);
  line = line_at(0, 0);
  line2 = line_at(0, 1);
  line3 = line_at(1, 1);
  push_op(0, OP_LOAD, line);
  push_op(0, OP_RELEASE, line);
  push_op(0, OP_STORE, line2);
  push_op(0, OP_RELEASE, line2);
  wait_quiet();
  expect_true(n_release_acks == 2, "two ReleaseAcks");
  if (CLIENTS < 2) return;
  probes = n_probes;
  reads = reads_of(line2);
  push_op(1, OP_LOAD, line2);
  push_op(1, OP_LOAD, line);
  wait_quiet();
  expect_true(n_probes == probes, "no probe after the owner released");
  expect_true(reads_of(line2) == reads, "released dirty data served from the bank");
  expect_true(l1_state[1][line2] == MESI_E && l1_state[1][line] == MESI_E, "reader gets E");
  push_op(0, OP_LOAD, line3);
  push_op(1, OP_LOAD, line3);
  wait_quiet();
  push_op(0, OP_RELEASE, line3);
  wait_quiet();
  probes = n_probes;
  push_op(1, OP_STORE, line3);
  wait_quiet();
  expect_true(n_probes == probes, "no ProbeI to a sharer that released");
  expect_true(l1_state[1][line3] == MESI_M, "upgrade after the other sharer released");
  // several Releases in flight: ReleaseAcks in order
  for (int t = 1; t < WAYS + 3; t++) push_op(0, OP_STORE, line_at(2, t));
  wait_quiet();
  for (int t = 1; t < WAYS + 3; t++) push_op(0, OP_RELEASE, line_at(2, t));
  wait_quiet();
endtask

// Probe crossing a voluntary release of the same line: client 0 holds the probe until its
// Release(Data) is queued, then answers ProbeAck I
task automatic t_release_cross();
  int line, crossings, waited;
  make_pool(WAYS + 3);
  if (CLIENTS < 2) return;
  for (int k = 0; k < 4; k++) begin
    line = line_at(k % USED_SETS, k);
    if (k % 2 == 0) push_op(0, OP_STORE, line);  // M: ReleaseData crossing ProbeS
    else push_op(0, OP_LOAD, line);  // E: Release crossing ProbeI
    wait_quiet();
    crossings = n_crossings;
    probe_hold[0] = 1;
    if (k % 2 == 0) push_op(1, OP_LOAD, line);
    else push_op(1, OP_STORE, line);
    waited = 0;
    while (probe_q[0].size() == 0 && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(probe_q[0].size() != 0, "client 0 probed");
    push_op(0, OP_RELEASE, line);
    while (op_q[0].size() != 0) @(posedge clk);
    wait_cycles(rand_range(0, 4));
    probe_hold[0] = 0;
    wait_quiet();
    expect_true(n_crossings == crossings + 1, "probe answered I after the release");
    if (k % 2 == 0)
      expect_true(l1_state[1][line] == MESI_E,
                  "reader gets E: the owner released and answered ProbeS with I");
    else expect_true(l1_state[1][line] == MESI_M, "writer gets M");
  end
endtask

// Every way of a set Modified in client 0, then more misses on the set than ways:
// back-invalidation, writebacks, and misses waiting on the set
task automatic t_evict_dirty();
  int wbs, lost;
  make_pool(2 * WAYS + 2);
  u_mem.lat_min = 80;
  u_mem.lat_max = 160;
  for (int t = 0; t < WAYS; t++) push_op(0, OP_STORE, line_at(0, t));
  wait_quiet();
  wbs = n_writebacks;
  for (int t = WAYS; t < 2 * WAYS + 2; t++) push_op((CLIENTS > 1) ? 1 + (t % (CLIENTS - 1)) : 0, OP_LOAD, line_at(0, t));
  wait_quiet();
  lost = 0;
  for (int t = 0; t < WAYS; t++) if (l1_state[0][line_at(0, t)] == MESI_I) lost++;
  expect_true(lost >= 2, $sformatf("client 0 lost its Modified lines to back-invalidation (%0d)", lost));
  expect_true(n_writebacks >= wbs + lost, $sformatf("a writeback per evicted dirty line (%0d for %0d)",
                                                    n_writebacks - wbs, lost));
  // read back the evicted lines
  for (int t = 0; t < WAYS; t++) push_op(0, OP_LOAD, line_at(0, t));
  wait_quiet();
endtask

// A dirty victim read again while its writeback waits for the memory
task automatic t_read_after_evict();
  int line, tag, reads;
  make_pool(2 * WAYS + 2);
  line = line_at(1, 0);
  push_op(0, OP_STORE, line);
  wait_quiet();
  u_mem.wr_ready_pct = 3;
  u_mem.w_ready_pct = 20;
  u_mem.b_lat_min = 200;
  u_mem.b_lat_max = 300;
  // misses on the set, one at a time, until the dirty line is evicted
  tag = 1;
  while (l1_state[0][line] != MESI_I && tag < 2 * WAYS + 2) begin
    push_op((CLIENTS > 1) ? 1 : 0, OP_LOAD, line_at(1, tag));
    while (op_q[(CLIENTS > 1) ? 1 : 0].size() != 0 ||
           acq_busy[(CLIENTS > 1) ? 1 : 0][line_at(1, tag)])
      @(posedge clk);
    tag++;
  end
  expect_true(l1_state[0][line] == MESI_I, "dirty line back-invalidated");
  reads = reads_of(line);
  push_op(0, OP_LOAD, line);
  wait_quiet();
  expect_true(l1_state[0][line] != MESI_I, "line read again");
  $display("bank_tb: read-after-evict: %0d memory reads of the line for the re-read, %0d writes",
           reads_of(line) - reads, writes_of(line));
  u_mem.wr_ready_pct = 80;
  u_mem.w_ready_pct = 80;
  u_mem.b_lat_min = 10;
  u_mem.b_lat_max = 40;
endtask

// A line re-acquired from the writeback buffer, then requested by another client while the
// writeback still waits for its memory B
task automatic t_wb_forward();
  int line, tag, other;
  make_pool(2 * WAYS + 2);
  if (CLIENTS < 2) return;
  other = 1;
  for (int k = 0; k < 8; k++) begin
    line = line_at(k % USED_SETS, k / USED_SETS);
    push_op(0, OP_STORE, line);
    wait_quiet(10);
    u_mem.b_lat_min = 300;
    u_mem.b_lat_max = 300;
    // fresh lines of the set, one miss at a time, until the dirty line is evicted
    tag = 0;
    while (l1_state[0][line] != MESI_I && tag < 2 * WAYS + 2) begin
      int fresh;
      fresh = add_line(line_set[line], flush_tag_next++);
      push_op(other, OP_LOAD, fresh);
      while (op_q[other].size() != 0 || acq_busy[other][fresh]) @(posedge clk);
      tag++;
    end
    expect_true(l1_state[0][line] == MESI_I, "dirty line back-invalidated");
    if (k % 4 < 2) push_op(0, OP_STORE, line);
    else push_op(0, OP_LOAD, line);
    if (k >= 4) begin
      release_gap = 20;  // the holder releases while the second requester waits
      push_op(0, OP_RELEASE, line);
    end
    push_wait(other, 10 + 5 * k);
    push_op(other, OP_LOAD, line);
    wait_quiet(10);
    expect_true(l1_state[other][line] != MESI_I, "second requester served");
    release_gap = 0;
    u_mem.b_lat_min = 10;
    u_mem.b_lat_max = 40;
  end
endtask

// RRESP error on a non-first beat, and RUSER poison on the first
task automatic t_mem_error();
  int line, line2;
  beat_mask_t last_beat;
  make_pool(WAYS + 3);
  err_allowed[ERR_MEM_READ] = 1;
  err_allowed[ERR_DATA_UE] = 1;
  err_allowed[ERR_POISON_IN] = 1;
  line = line_at(0, 0);
  line2 = line_at(1, 0);
  last_beat = beat_mask_t'(1) << (BEATS - 1);
  u_mem.inject_error[line_addr[line]] = last_beat;
  push_op(0, OP_LOAD, line);
  wait_quiet();
  expect_true(l1_state[0][line] == MESI_E, "fill with an RRESP error still granted");
  expect_true(n_err_kind[ERR_MEM_READ] >= 1, "memory read error reported");
  if (CLIENTS > 1) begin
    push_op(0, OP_DROP, line);
    push_op(1, OP_LOAD, line);  // hit: the beat stays poisoned
    push_op(1, OP_STORE, line);  // a whole-line store clears it
    push_op(1, OP_RELEASE, line);
    push_op(0, OP_LOAD, line);
  end
  u_mem.inject_poison[line_addr[line2]] = beat_mask_t'(1);
  push_op(0, OP_LOAD, line2);
  wait_quiet();
  expect_true(n_err_kind[ERR_POISON_IN] >= 1, "poison-in reported");
  push_op(0, OP_STORE, line2);
  push_op(0, OP_RELEASE, line2);
  wait_quiet();
endtask

// Requests parked on the line lock behind a fill: the second writer must be served once the
// first has its grant and acknowledged it
task automatic t_park_behind_fill();
  int line;
  make_pool(WAYS + 3);
  if (CLIENTS < 2) return;
  u_mem.lat_min = 100;
  u_mem.lat_max = 100;
  for (int k = 0; k < 3; k++) begin
    line = line_at(k, 1);
    push_op(1, OP_STORE, line);
    push_wait(0, 20);
    if (k == 2) push_op(0, OP_LOAD, line);
    else push_op(0, OP_STORE, line);
    wait_quiet();
    expect_true(l1_state[0][line] != MESI_I, "parked request served");
  end
endtask

// Loads of one line from several clients within the memory latency: the later ones join the
// first one's fill (one read, every client S, no ProbeS); a store among them parks, and a load
// behind the parked store parks too (its grant then follows a ProbeS, not the fill)
task automatic t_merge_join();
  int line, line2, probes, readers;
  make_pool(WAYS + 3);
  if (CLIENTS < 2) return;
  u_mem.lat_min = 100;
  u_mem.lat_max = 100;
  readers = (CLIENTS < 4) ? CLIENTS : 4;
  line = line_at(0, 2);
  probes = n_probes;
  for (int c = 0; c < readers; c++) begin
    push_wait(c, 4 * c);
    push_op(c, OP_LOAD, line);
  end
  wait_quiet();
  expect_true(reads_of(line) == 1, "joined loads: one memory read");
  for (int c = 0; c < readers; c++)
    expect_true(l1_state[c][line] == MESI_S, $sformatf("joined load of client %0d granted S", c));
  expect_true(n_probes == probes, "joined loads: no probe");
  if (CLIENTS < 3) return;
  line2 = line_at(1, 2);
  push_op(0, OP_LOAD, line2);
  push_wait(1, 4);
  push_op(1, OP_STORE, line2);
  push_wait(2, 8);
  push_op(2, OP_LOAD, line2);
  wait_quiet();
  expect_true(reads_of(line2) == 1, "load behind a parked store: one memory read");
  expect_true(l1_state[2][line2] != MESI_I && l1_state[1][line2] != MESI_M,
              "load behind a parked store served after it (ProbeS to the writer)");
endtask

// A reader arriving while a writer's probes are in progress parks behind the writer; sweep its
// arrival over the probe window
task automatic t_park_race();
  int line;
  make_pool(WAYS + 3);
  if (CLIENTS < 2) return;
  max_wait = 3000;
  for (int d = 0; d < 40; d++) begin
    line = line_at(d % USED_SETS, d % 5);
    push_op(1, OP_STORE, line);
    wait_quiet(10);
    push_op(0, OP_STORE, line);
    push_wait(1, d);
    push_op(1, OP_LOAD, line);
    wait_quiet(10);
  end
endtask

// Release(Data) sent as soon as a fill's grant arrives, while the fill still waits for its
// victim (Modified in another client) and is not yet in the array: absorbed, acknowledged,
// no error, data kept
task automatic t_release_after_fill();
  int line, other;
  make_pool(2 * WAYS + 14);
  other = (CLIENTS > 1) ? 1 : 0;
  for (int t = 0; t < WAYS; t++) begin
    push_op(other, OP_STORE, line_at(0, t));
    push_op(other, OP_STORE, line_at(1, t));
  end
  wait_quiet(10);
  for (int k = 0; k < 24; k++) begin
    line = line_at(k % 2, WAYS + k / 2);
    e_delay_max = k % 4;
    probe_delay_max = (k % 3) * 10;
    u_mem.lat_min = 2 + (k * 7) % 30;
    u_mem.lat_max = u_mem.lat_min;
    d_ready_pct = (k % 2) ? 100 : 60;
    if (k % 2 == 0) push_op(0, OP_STORE, line);
    else push_op(0, OP_LOAD, line);
    push_op(0, OP_RELEASE, line);
    if (k % 4 < 2) push_op(other, OP_STORE, line_at(k % 2, (k / 2) % WAYS));  // dirty victims
    wait_quiet(10);
    push_op(other, OP_LOAD, line);
    wait_quiet(10);
  end
endtask

// More read misses of one client in flight than fill-queue entries, all returning at once with the memory
// interleaving beats of different bursts on each port (allowed by the memory interface)
task automatic t_miss_burst();
  make_pool(WAYS + 3);
  u_mem.lat_min = 40;
  u_mem.lat_max = 40;
  u_mem.interleave = !$test$plusargs("no_interleave");
  d_ready_pct = 50;  // one client's D port drains the fill queue slowly
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < pool_lines; i++) push_op(round, round == 0 ? OP_LOAD : OP_STORE, i);
    wait_quiet(10);
  end
endtask

// Malformed A: denied answer, no state change
task automatic t_bad();
  int line;
  make_pool(WAYS + 3);
  err_allowed[ERR_PROTOCOL] = 1;
  line = line_at(0, 0);
  push_bad(0, line, 3'd5);
  push_bad(0, line, 3'(A_ATOMIC));
  push_bad(0, line, 3'(A_ACQUIRE_M));
  push_bad(0, line, 3'd7);
  wait_quiet();
  expect_true(n_denied == 4, "four denied answers");
  // the client port that found them logs malformed A messages, not the bank
  expect_true(n_err_kind[ERR_PROTOCOL] == 0, $sformatf("no protocol error from the bank (%0d)",
                                                       n_err_kind[ERR_PROTOCOL]));
  expect_true(reads_of(line) == 0, "no memory read for a malformed A");
  push_op(0, OP_LOAD, line);
  wait_quiet();
  expect_true(reads_of(line) == 1 && l1_state[0][line] == MESI_E, "line untouched by the bad A");
endtask

// Random traffic; variant picks the line set and the backpressure
task automatic t_random(input string variant);
  int ops;
  make_pool(WAYS + 3);
  err_allowed[ERR_PROTOCOL] = 1;
  ops = 1200 * CLIENTS;
  if (ops > 6000) ops = 6000;
  rnd_lines = pool_lines;
  rnd_hot_lines = 4;
  if (variant == "hot") begin
    rnd_lines = 3;
    rnd_hot_lines = 0;
    rnd_pct_release = 8;
    rnd_pct_drop = 8;
  end else if (variant == "stress") begin
    b_ready_pct = 25;
    d_ready_pct = 30;
    probe_delay_max = 30;
    e_delay_max = 20;
    c_gap_pct = 30;
    u_mem.lat_min = 40;
    u_mem.lat_max = 250;
    u_mem.rd_ready_pct = 30;
    u_mem.wr_ready_pct = 20;
    u_mem.w_ready_pct = 40;
    u_mem.r_valid_pct = 50;
    u_mem.b_lat_max = 150;
  end else if (variant == "errors") begin
    err_allowed[ERR_MEM_READ] = 1;
    err_allowed[ERR_POISON_IN] = 1;
    err_allowed[ERR_DATA_UE] = 1;
    u_mem.inject_pct = 10;
  end else if (variant == "fast") begin
    b_ready_pct = 100;
    d_ready_pct = 100;
    probe_delay_max = 1;
    e_delay_max = 1;
    a_hold_max = 0;
    c_gap_pct = 0;
    u_mem.lat_min = 2;
    u_mem.lat_max = 6;
    u_mem.rd_ready_pct = 100;
    u_mem.wr_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    u_mem.r_valid_pct = 100;
    u_mem.b_lat_min = 1;
    u_mem.b_lat_max = 4;
    rnd_pct_wait = 0;
  end
  rnd_pct_bad = 1;
  rnd_ops_left = ops;
  rnd_on = 1;
  while (rnd_ops_left > 0) @(posedge clk);
  wait_quiet();
  rnd_on = 0;
  // malformed A messages are logged by the client port, so none come from the bank
  expect_true(n_err_kind[ERR_PROTOCOL] == 0,
              $sformatf("no bank protocol error for %0d malformed A (%0d)", n_bad,
                        n_err_kind[ERR_PROTOCOL]));
endtask

// A prefetch miss evicts V (Clean in L2, Modified in client 1) while client 1's ReleaseData
// of V follows 0 to 19 cycles after client 0's third training load: one cycle behind the
// miss the release crosses the victim probe, and V's data must reach memory (design review PA1)
task automatic t_pf_victim_release();
  int a, b, c, v, tag;
  make_pool(4);
  a_hold_max = 0;
  c_gap_pct = 0;
  cfg.pf_threshold = 6'd0;
  for (int n = 0; n < 40; n++) begin
    int j = n % 20;
    tag = 200 + n;
    a = add_line(8, tag);
    b = add_line(9, tag);
    c = add_line(10, tag);
    v = add_line(11, tag + 1000);
    cfg.pf_enable = 1'b0;
    cfg.part_mask[1] = 'b1;
    push_op(1, OP_STORE, v);
    wait_quiet();
    cfg.part_mask[0] = 'b1;
    cfg.pf_enable = 1'b1;
    $display("[%0d] pf_victim_release j=%0d: client 0 loads %s %s %s, client 1 releases %s", cycle, j, lname(a), lname(b), lname(c), lname(v));
    push_op(0, OP_LOAD, a);
    push_op(0, OP_LOAD, b);
    push_op(0, OP_LOAD, c);
    push_wait(1, j);
    push_op(1, OP_RELEASE, v);
    wait_quiet();
    cfg.pf_enable = 1'b0;
    cfg.part_mask[0] = '1;
    push_op(0, OP_LOAD, v);
    wait_quiet();
    push_op(0, OP_RELEASE, v);
    push_op(0, OP_RELEASE, a);
    push_op(0, OP_RELEASE, b);
    push_op(0, OP_RELEASE, c);
    wait_quiet();
  end
endtask

task automatic run_test(input string name);
  case (name)
    "smoke": t_smoke();
    "hit_after_miss": t_hit_after_miss();
    "read_shared": t_read_shared();
    "read_owned": t_read_owned();
    "write_shared": t_write_shared();
    "upgrade": t_upgrade();
    "release": t_release();
    "release_cross": t_release_cross();
    "evict_dirty": t_evict_dirty();
    "read_after_evict": t_read_after_evict();
    "mem_error": t_mem_error();
    "bad": t_bad();
    "park_behind_fill": t_park_behind_fill();
    "park_race": t_park_race();
    "merge_join": t_merge_join();
    "release_after_fill": t_release_after_fill();
    "pf_victim_release": t_pf_victim_release();
    "miss_burst": t_miss_burst();
    "wb_forward": t_wb_forward();
    "random": t_random("mixed");
    "random_hot": t_random("hot");
    "random_stress": t_random("stress");
    "random_fast": t_random("fast");
    "random_errors": t_random("errors");
    default: begin
      fail($sformatf("unknown test %s", name));
      finish_test();
    end
  endcase
endtask
