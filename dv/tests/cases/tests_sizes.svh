// Tests of the parameter limits no corner build reaches (interface specification, build
// parameters; address split and hashes): both ends of the address space, set and tag range
// in every bank, and every source ID of a client in flight at once.

// First and last set with the lowest and highest tag, per bank: the space's first and last
// line group (idx 0 and all ones) covers every bank once
function void extreme_lines(ref u64 lines[$]);
  u64 top_tag = (u64'(1) << TAG_BITS) - 1;
  logic [NBANKS-1:0] low_banks = '0, high_banks = '0;
  lines = {};
  for (int b = 0; b < NBANKS; b++) begin
    lines.push_back(line_at(b, 0, 0));
    lines.push_back(line_at(b, NSETS - 1, top_tag));
    lines.push_back(line_at(b, 0, top_tag));
    lines.push_back(line_at(b, NSETS - 1, 0));
  end
  foreach (lines[i]) begin
    if (lines[i] < u64'(NBANKS)) low_banks[bank_of(lines[i])] = 1'b1;
    if (lines[i] > line_mask() - u64'(NBANKS)) high_banks[bank_of(lines[i])] = 1'b1;
    if (bank_of(lines[i]) != i / 4 || set_of(lines[i]) != ((i % 4 == 0 || i % 4 == 2) ? 0 : NSETS - 1))
      tb_error($sformatf("testbench: line %h is in bank %0d set %0d", lines[i], bank_of(lines[i]), set_of(lines[i])));
  end
  if (!(&low_banks) || !(&high_banks))
    tb_error($sformatf("testbench: the first and last line groups cover banks %b and %b", low_banks, high_banks));
endfunction

// Lines at address 0 and at the top of the space, at the set and tag limits, in every bank:
// stores and loads across clients (probes carry the address), flush and clean by address
// (CMO_ADDR_LO/HI), memory writebacks and refills, set/way flushes named by the
// specification's bank and set of the line, atomics on the first and last word, DMA writes
// and WRAP reads, and a fill error logged with the line's address
task t_sizes_addr_extremes();
  u64 lines[$];
  u64 top_tag = (u64'(1) << TAG_BITS) - 1;
  int other = NCL - 1;
  logic [63:0] v;
  op_result_t r;
  longint t0;
  l1_capacity = 8 * NBANKS + 8;
  silent_pct = 100;
  extreme_lines(lines);
  // stores by client 0 at the line's last word, loads by the last client (ProbeS to the owner)
  foreach (lines[i]) store(0, lines[i], 56, 64'h5A00_0000_0000_0000 | u64'(i));
  foreach (lines[i]) begin
    load(other, lines[i], 56, v, r);
    if (v != (64'h5A00_0000_0000_0000 | u64'(i)))
      tb_error($sformatf("line %h: last word read %h by client %0d", lines[i], v, other));
  end
  // flush by address: every line written back once at its own address, then reread from memory
  wait_all_idle();
  t0 = cycle;
  foreach (lines[i]) begin
    cmo_run(CMO_FLUSH, SCOPE_ADDR, lines[i], 0, 1'b0, "flush_addr");
    expect_mem_latest(lines[i], "flush by address");
    expect_writes(lines[i], t0, 1, "flush by address");
    for (int c = 0; c < NCL; c++) expect_state(lines[i], c, ST_I, "flush by address");
  end
  foreach (lines[i]) reread_expect(i % NCL, lines[i], 1'b0, "after flush by address");
  // atomics on the first word of the space's first line and the last word of its last line
  amo(0, 0, 0, 8, AMO_ADD, 64'h1111, r);
  amo(0, line_mask(), 56, 8, AMO_SWAP, 64'hFEED_FACE_0000_0001, r);
  amo(other, line_mask(), 60, 4, AMO_MAXU, 64'hFFFF_FFFF, r);
  load(other, line_mask(), 56, v, r);
  if (v != 64'hFFFF_FFFF_0000_0001) tb_error($sformatf("last word of the space after the atomics: %h", v));
  // set/way flush of each bank's top line and line 0's group, placed in a known way
  foreach (lines[i]) begin
    int way = (i % 2) ? NWAYS - 1 : 0;
    if (i % 4 > 1) continue;
    cmo_run(CMO_FLUSH, SCOPE_ADDR, lines[i], 0, 1'b0, "flush_addr");  // out of the L2, so the store misses
    place_in_way(0, lines[i], way, 1'b1, 64'h5E70_0000_0000_0000 | u64'(i));
    wait_all_idle();
    t0 = cycle;
    cmo_run(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(bank_of(lines[i]), set_of(lines[i]), way), 1'b0, "flush_setway");
    expect_mem_latest(lines[i], "set/way flush");
    expect_writes(lines[i], t0, 1, "set/way flush");
    expect_state(lines[i], 0, ST_I, "set/way flush");
  end
  // misses of the top tags of the top set in one bank: more lines than ways, dirty victims
  for (int k = 0; k < NWAYS + 2; k++) store(k % NCL, line_at(NBANKS - 1, NSETS - 1, top_tag - u64'(k)), 8, 64'hE0 + u64'(k));
  for (int k = 0; k < NWAYS + 2; k++) load(other, line_at(NBANKS - 1, NSETS - 1, top_tag - u64'(k)), 8, v, r);
  // clean by address of a line Modified at the top of the space
  store(0, line_mask(), 0, 64'hC1EA_0000_0000_0001);
  t0 = cycle;
  cmo_run(CMO_CLEAN, SCOPE_ADDR, line_mask(), 0, 1'b0, "clean_addr");
  expect_mem_latest(line_mask(), "clean by address");
  expect_writes(line_mask(), t0, 1, "clean by address");
  // DMA: a partial write hit and a partial write miss at the ends, WRAP reads around each line
  wait_all_idle();
  begin
    u64 dma_lines_used[$] = '{u64'(0), line_mask(), line_at(0, NSETS - 1, top_tag - 1), u64'(NBANKS)};
    line_data_t exp[u64];
    int ids[$];
    foreach (dma_lines_used[i]) begin
      ids.push_back(dma_push(1, i, (dma_lines_used[i] << 6) + 40, 2, 3, DMA_INCR, 77 + i));
      dma_wait(ids[i], "DMA write at an address limit");
      dma_expect_resp(ids[i], RESP_OKAY, "DMA write at an address limit");
    end
    gold_lines(dma_lines_used, exp);
    foreach (dma_lines_used[i]) begin
      int id = dma_push(0, i, (dma_lines_used[i] << 6) + 32, 4, 4, DMA_WRAP);
      dma_wait(id, "DMA WRAP read at an address limit");
      dma_expect_resp(id, RESP_OKAY, "DMA WRAP read at an address limit");
      dma_check_read(id, exp, "DMA WRAP read at an address limit");
    end
  end
  // a fill with an errored last beat at the top of the space: UE log MEM_READ with its address
  begin
    u64 line = line_at(NBANKS - 1, NSETS - 1, top_tag - u64'(NWAYS + 4));
    wait_all_idle();
    elog_clear_all();
    mem_rerr[line] = 8'(1 << (NBEATS - 1));
    load(0, line, 0, v, r);
    if (!r.corrupt) tb_error("fill with an errored beat granted without corrupt");
    elog_add(err_at_line(ERRK_MEM_READ, 0, line));
    elog_wait();
    elog_check("RRESP error at the top of the space");
  end
  details = $sformatf("lines=%0d ", lines.size());  // not the per-command cycles of cmo_run
  end_check();
endtask

// Line k of client cl in round c of t_sizes_all_sources: distinct over clients and rounds
function u64 source_line(input int c, input int cl, input int k);
  return any_line(8192 + 1024 * c + 4 * NSRC * cl + k);
endfunction

// Every client keeps all 2^SOURCE_BITS sources in flight at once (a client gives each
// outstanding A its own source): loads, stores and atomics of distinct lines against a slow
// memory, each client alone and then all together. The depth of overlapping A-to-last-D
// windows per client must reach NSRC wherever the first NSRC requests of the round's clients
// need no more MSHRs in a bank than it has (a bank takes an A only with an MSHR, rule H3).
task t_sizes_all_sources();
  int depth[NCL];
  l1_capacity = 4 * NSRC + 8;
  silent_pct = 100;
  mem_lat_min = 300;
  mem_lat_max = 400;
  for (int c = 0; c <= NCL; c++) begin
    int ids[NCL][$];
    int per_bank[NBANKS];
    logic must_fill = 1'b1;
    string bound;
    int first = (c < NCL) ? c : 0, last = (c < NCL) ? c : NCL - 1;
    foreach (per_bank[b]) per_bank[b] = 0;
    for (int cl = first; cl <= last; cl++)
      for (int k = 0; k < NSRC; k++) per_bank[bank_of(source_line(c, cl, k))]++;
    foreach (per_bank[b]) if (per_bank[b] > NMSHRS) must_fill = 1'b0;
    for (int cl = first; cl <= last; cl++)
      for (int k = 0; k < 2 * NSRC; k++) begin
        u64 line = source_line(c, cl, k);
        case (k % 4)
          1: ids[cl].push_back(push(cl, OP_STORE, line, 8 * (k % 8), 8, 64'h50C0_0000_0000_0000 | u64'(k)));
          3: begin
            op_t o = mk_op(OP_AMO, line, 16, 8, 64'(k));
            o.amo_op = AMO_ADD;
            ids[cl].push_back(op_push(cl, o));
          end
          default: ids[cl].push_back(push(cl, OP_LOAD, line, 0));
        endcase
      end
    for (int cl = first; cl <= last; cl++) foreach (ids[cl][i]) wait_op(ids[cl][i]);
    for (int cl = first; cl <= last; cl++) begin
      depth[cl] = 0;
      foreach (ids[cl][i]) begin
        op_result_t a = results[ids[cl][i]];
        int n = 0;
        if (a.issue_cycle <= 0) begin
          tb_error($sformatf("client %0d operation %0d has no accepted A", cl, i));
          continue;
        end
        foreach (ids[cl][j]) begin
          op_result_t b = results[ids[cl][j]];
          if (b.issue_cycle > 0 && b.issue_cycle <= a.issue_cycle && b.done_cycle > a.issue_cycle) n++;
        end
        if (n > depth[cl]) depth[cl] = n;
      end
      if (must_fill ? depth[cl] != NSRC : depth[cl] < 1)
        tb_error($sformatf("round %0d: client %0d had at most %0d requests in flight, expected %0d (every source)", c,
                           cl, depth[cl], must_fill ? NSRC : 1));
    end
    bound = must_fill ? "" : "(mshr_bound)";
    details = {details, $sformatf("round%0d_depth=%0d%s ", c, depth[first], bound)};
  end
  end_check();
endtask

task run_sizes_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "sizes_addr_extremes": t_sizes_addr_extremes();
    "sizes_all_sources": t_sizes_all_sources();
    default: found = 1'b0;
  endcase
endtask
