// Top-level tests of writeback-buffer and maintenance races (design review 3): a forward that
// outlives its entry's B, two writeback entries of one line, and flushes meeting a fill.

// ---------------------------------------------------------------------------------------
// A reread of a dirty victim waits for a fill credit (random D backpressure, slow R keep them
// all taken) while the victim's write gets a fast B and its entry is reused by the next dirty
// victim (the next round's, or the background's). Catches a forward that reads the reused
// entry: the client's GrantData or the DMA R beats then carry another line's bytes (golden
// memory check in the client and DMA models).
// ---------------------------------------------------------------------------------------
task t_wb_forward_after_b();
  int rounds = (len > 0) ? len : 16;
  int reader = NCL - 1;
  int set = 50;  // outside the background's sets
  int read_ids[$];
  logic read_by_dma[$];
  longint asked_at[$];
  u64 lines[$];
  logic [63:0] values[$];
  line_data_t exp[u64];
  int after_b = 0;
  rand_common();
  d_stall_pct = 70;  // fill entries wait long on D and keep their credits
  mem_lat_min = 150;  // slow R
  mem_lat_max = 300;
  mem_b_lat_max = 3;  // fast B: the entry may free before the forward gets its credit
  mem_stall_pct = 0;
  pct_store = 50;
  footprint_sets(4, NWAYS + 4);  // misses and dirty L2 victims in every bank
  write_mask(0, 32'h1);  // client 0 allocates only into way 0
  for (int c = 1; c < NCL; c++) rnd_ops[c] = 1000000;  // until stopped below
  tick(300);  // the background takes the fill credits
  for (int k = 0; k < rounds; k++) begin
    int bank = k % NBANKS;
    u64 line = line_in_set(bank, set, 200 + 2 * k), evictor = line_in_set(bank, set, 201 + 2 * k);
    logic [63:0] value = 64'hFB00_0000_0000_0000 + u64'(k);
    longint t0;
    store(0, line, 8 * (k % 8), value);
    t0 = cycle;
    // way 0 again: the M line goes to the writeback buffer; the evictor is stored to, so the
    // next round's miss makes a dirty victim just after this victim's B
    void'(push(0, OP_STORE, evictor, 8 * ((k + 3) % 8), 8, ~value));
    while (!(mem_writes_open.exists(line) || mem_last_b.exists(line)) && cycle - t0 < 30000) tick(1);
    if (!(mem_writes_open.exists(line) || mem_last_b.exists(line))) begin
      tb_error($sformatf("round %0d: victim %h not written back in 30000 cycles", k, line));
      continue;
    end
    // writeback started: reread at once, by a client or by the DMA model; don't wait for it
    lines.push_back(line);
    values.push_back(value);
    asked_at.push_back(cycle);
    exp[line] = gold_get(line).data;
    read_by_dma.push_back((k % 2 == 1) || (NCL == 1));
    if (read_by_dma[$]) read_ids.push_back(dma_push(1'b0, k % 16, line << 6, 4, 4, DMA_INCR));
    else read_ids.push_back(push(reader, OP_LOAD, line, 8 * (k % 8)));
  end
  foreach (lines[i]) begin
    if (read_by_dma[i]) begin
      dma_wait(read_ids[i], $sformatf("reread %0d", i), 50000);
      dma_expect_resp(read_ids[i], RESP_OKAY, $sformatf("reread %0d", i));
      dma_check_read(read_ids[i], exp, $sformatf("DMA reread %0d of a victim", i));
    end else begin
      wait_op(read_ids[i], 50000);
      if (results[read_ids[i]].value !== values[i])
        tb_error($sformatf("reread %0d of victim %h: read %h, expected %h", i, lines[i], results[read_ids[i]].value,
                           values[i]));
    end
    // the case: the reread was asked while the write was open and answered after its B
    if (mem_last_b.exists(lines[i]) && mem_last_b[lines[i]] >= asked_at[i] &&
        mem_last_b[lines[i]] < results[read_ids[i]].done_cycle)
      after_b++;
  end
  if (after_b == 0) tb_error("case not formed: no reread was still waiting when its victim's B came");
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle(int'(max_cycles));
  write_mask(0, 32'((1 << NWAYS) - 1));
  details = {details, $sformatf("rereads=%0d after_b=%0d ", lines.size(), after_b)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Two writeback entries of one line: W1 (a clean by address, or an eviction) waits for a slow
// B; client 0 stores to the line again and it is evicted into W2, whose write waits behind
// W1's B. A read by another client or the DMA model must get W2's data. Catches a forward
// from the older entry (data from before the store) and a write order that leaves W1's data
// in memory.
// ---------------------------------------------------------------------------------------
task t_wb_two_entries_same_line();
  int reader = NCL - 1;
  logic err;
  logic [31:0] status;
  l1_capacity = 64;
  mem_b_extra = 3000;  // W1's B comes long after W2 is made
  for (int round = 0; round < 4; round++) begin
    int bank = round % NBANKS, set = (70 + round) % NSETS;
    u64 line = line_in_set(bank, set, 0), evictor1 = line_in_set(bank, set, 1), evictor2 = line_in_set(bank, set, 2);
    logic by_clean = round < 2;
    logic by_dma = round % 2 == 1;
    string what = $sformatf("round %0d (W1 by %s, read by %s)", round, by_clean ? "clean" : "eviction",
                            by_dma ? "DMA" : "client");
    line_data_t exp[u64];
    longint t0;
    place_in_way(0, line, 0, 1'b1, 64'h2E00_0000_0000_0000 + u64'(round));
    wait_all_idle();
    tick(50);
    t0 = cycle;
    // W1
    write_mask(0, 32'h1);
    if (by_clean) begin
      cmo_start(CMO_CLEAN, SCOPE_ADDR, line, 0, err);  // the line stays, Clean; client 0 keeps S
      if (err) tb_error($sformatf("%s: CMO_CMD write got PSLVERR", what));
    end else void'(push(0, OP_LOAD, evictor1));
    while (!mem_writes_open.exists(line) && cycle - t0 < 5000) tick(1);
    if (!mem_writes_open.exists(line)) begin
      tb_error($sformatf("%s: W1 never reached memory", what));
      continue;
    end
    // client 0 stores again (an upgrade after the clean, a miss served from W1 after the eviction)
    store(0, line, 16, 64'h2E11_0000_0000_0000 + u64'(round));
    // W2: evict the line again
    void'(push(0, OP_LOAD, by_clean ? evictor1 : evictor2));
    while (holder_state(line, 0) != ST_I && cycle - t0 < 5000) tick(1);
    wait_client_idle(0);
    tick(20);
    write_mask(0, 32'((1 << NWAYS) - 1));
    if (!mem_writes_open.exists(line) || mem_count(MEV_AW, line, t0) != 1)
      tb_error($sformatf("%s: case not formed: %0d memory writes of the line, %0s open", what,
                         mem_count(MEV_AW, line, t0), mem_writes_open.exists(line) ? "one" : "none"));
    exp[line] = gold_get(line).data;
    if (by_dma) begin
      int id = dma_push(1'b0, round, line << 6, 4, 4, DMA_INCR);
      dma_wait(id, what, 20000);
      dma_expect_resp(id, RESP_OKAY, what);
      dma_check_read(id, exp, what);
    end else load_line_expect(reader, line, exp[line], what);
    // spec, memory ports: a read of a line being written back is served from the buffer
    if (mem_count(MEV_AR, line, t0) != 0) tb_error($sformatf("%s: the read went to memory", what));
    if (mem_first(MEV_B, line, t0) >= 0)
      tb_error($sformatf("%s: case not formed: W1's B came at %0d, before the read ended", what,
                         mem_first(MEV_B, line, t0)));
    if (by_clean) begin
      cmo_wait(status, 20000);
      if (status[2:1] != 2'b01) tb_error($sformatf("%s: CMO_STATUS %h after the clean, expected DONE", what, status));
    end
    // both writes go to memory, W1's first
    while ((mem_writes_open.exists(line) || mem_count(MEV_AW, line, t0) < 2) && cycle - t0 < 30000) tick(1);
    if (mem_count(MEV_AW, line, t0) != 2)
      tb_error($sformatf("%s: %0d memory writes of the line, expected 2", what, mem_count(MEV_AW, line, t0)));
    expect_mem_latest(line, what);
    wait_all_idle();
  end
  mem_b_extra = 0;
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A flush meets a fill still waiting for its victim: client 0's store miss picks way `way`,
// whose line is Modified in the holder, who answers the probe 500 cycles late; the grant goes
// out first and client 0 stores (and, in the second half, releases the line). A whole-cache,
// set/way or by-address flush started in that window must take the store to memory before
// DONE. Catches an op that finds the victim gone, or the line absent, and ends without
// waiting for the fill (the line granted before the command counts as valid at its start).
// ---------------------------------------------------------------------------------------
task t_cmo_flush_pending_fill();
  int holder = (NCL > 1) ? 1 : 0;
  int other = NCL - 1;
  int formed = 0;
  l1_capacity = 64;
  mem_lat_min = 4;  // the fill comes back long before the victim's probe answer
  mem_lat_max = 8;
  for (int round = 0; round < 6; round++) begin
    int scope = (round % 3 == 0) ? SCOPE_ALL : (round % 3 == 1) ? SCOPE_SETWAY : SCOPE_ADDR;
    logic release_first = round >= 3;
    int bank = round % NBANKS, set = (80 + round) % NSETS, way = (round + 1) % NWAYS;
    u64 victim = line_in_set(bank, set, 0), line = line_in_set(bank, set, 1);
    logic [63:0] value = 64'hF1D0_0000_0000_0000 + u64'(round);
    string what = $sformatf("round %0d (scope %0d)", round, scope);
    logic [31:0] status;
    logic err;
    longint t0, probes0;
    int id;
    if (release_first) what = $sformatf("round %0d (scope %0d, released)", round, scope);
    // the holder's C channel is in order: its late probe answer would hold back client 0's release
    if (release_first && holder == 0) begin
      details = {details, $sformatf("round%0d=not_run_one_client ", round)};
      continue;
    end
    place_in_way(holder, victim, way, 1'b1, 64'hF1D0_5000_0000_0000 + u64'(round));
    wait_all_idle();
    tick(50);
    probe_delay[holder] = 500;
    probes0 = mon_probes[holder];
    write_mask(0, 32'(1) << way);
    t0 = cycle;
    id = push(0, OP_STORE, line, 8 * (round % 8), 8, value);
    wait_op(id);
    if (release_first) begin
      int rel = push(0, OP_RELEASE, line);
      wait_op(rel);
    end
    while (mon_probes[holder] == probes0 && cycle - t0 < 2000) tick(1);
    probe_delay[holder] = 0;  // the victim's probe is in: later probes are answered at once
    cmo_start(CMO_FLUSH, scope, line, setway_of(bank, set, way), err);
    if (err) tb_error($sformatf("%s: CMO_CMD write got PSLVERR", what));
    if (mon_probes[holder] == probes0 || probe_answer_cycle[holder] > t0)
      tb_error($sformatf("%s: case not formed: the victim's probe was answered (at %0d) before the command", what,
                         probe_answer_cycle[holder]));
    else formed++;
    cmo_wait(status, 50000);
    if (status[2:1] != 2'b01) tb_error($sformatf("%s: CMO_STATUS %h, expected DONE", what, status));
    expect_mem_latest(line, what);
    if (mem_writes_open.exists(line)) tb_error($sformatf("%s: DONE before the B of line %h", what, line));
    for (int c = 0; c < NCL; c++) expect_state(line, c, ST_I, what);
    write_mask(0, 32'((1 << NWAYS) - 1));
    wait_all_idle();
    reread_expect(other, line, 1'b0, $sformatf("%s: after the flush", what));
    wait_all_idle();
  end
  details = {details, $sformatf("formed=%0d ", formed)};
  end_check();
endtask

task run_race_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "wb_forward_after_b": t_wb_forward_after_b();
    "wb_two_entries_same_line": t_wb_two_entries_same_line();
    "cmo_flush_pending_fill": t_cmo_flush_pending_fill();
    default: found = 1'b0;
  endcase
endtask
