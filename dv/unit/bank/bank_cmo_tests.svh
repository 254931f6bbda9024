// CMO line operations into the bank (included into bank_tb): by address, a set/way flush of
// every way, and set/way walks under random traffic. The bench's golden versions check every
// grant and writeback; these tests add the CMO outcomes of the interface specification.

req_t cmo_q[$];
int cmo_open = 0;  // taken, not ended
int cmo_taken = 0;
int cmo_ended = 0;
int cmo_err_count = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (cmo_valid && cmo_take) begin
      void'(cmo_q.pop_front());
      cmo_open++;
      cmo_taken++;
    end
    if (cmo_take && !cmo_valid) fail("CMO take without valid");
    cmo_open  = cmo_open - int'(cmo_done[0]) - int'(cmo_done[1]);
    cmo_ended = cmo_ended + int'(cmo_done[0]) + int'(cmo_done[1]);
    if (cmo_open < 0) fail("CMO operation ended that was never taken");
    if (cmo_err) cmo_err_count++;
  end
  cmo_valid <= (cmo_q.size() != 0);
  cmo_req   <= (cmo_q.size() != 0) ? cmo_q[0] : '0;
end

final $display("bank_tb: CMO operations taken %0d, ended %0d, errors %0d", cmo_taken, cmo_ended,
               cmo_err_count);

function automatic req_t cmo_line_op(input req_kind_e kind, input int i);
  req_t r;
  r = '0;
  r.kind = kind;
  r.line = line_addr[i];
  return r;
endfunction

function automatic req_t cmo_way_op(input req_kind_e kind, input int set, input int way);
  req_t r;
  r = '0;
  r.kind = kind;
  r.cmo_by_way = 1'b1;
  r.line = line_of_tag(bank_id, '0, set_t'(set));
  r.way = way_t'(way);
  return r;
endfunction

task automatic cmo_wait(input int limit = 200000);
  int n;
  n = 0;
  while ((cmo_q.size() != 0 || cmo_open != 0 || cmo_valid) && n < limit) begin
    @(posedge clk);
    n++;
  end
  if (n >= limit) fail($sformatf("CMO operations not ended after %0d cycles", limit));
  wait_quiet();
endtask

// Memory holds the line's latest version
function automatic bit memory_current(input int i);
  int version;
  version = decode_version(line_addr[i], u_mem.read_line(line_addr[i]), u_mem.read_poison(line_addr[i]));
  return version == golden_ver[i] || (version == VERSION_NONE && golden_ver[i] == 0);
endfunction

// Flush, clean and invalidate by address, on lines dirty in an L1, dirty in L2, clean, absent
task automatic t_cmo_by_address();
  int m_line, l2_line, c_line, e_line, absent, reads, writes, other;
  make_pool(WAYS + 3);
  other = (CLIENTS > 1) ? 1 : 0;
  m_line = line_at(0, 0);
  l2_line = line_at(0, 1);
  c_line = line_at(1, 0);
  e_line = line_at(1, 1);
  absent = line_at(2, 0);
  push_op(0, OP_STORE, m_line);
  push_op(0, OP_STORE, l2_line);
  push_op(0, OP_RELEASE, l2_line);
  push_op(0, OP_STORE, c_line);
  push_op(0, OP_LOAD, e_line);
  wait_quiet();

  // flush of a line Modified in an L1: ProbeI, written back, gone from L2
  writes = writes_of(m_line);
  reads = reads_of(m_line);
  cmo_q.push_back(cmo_line_op(REQ_CMO_FLUSH, m_line));
  cmo_wait();
  expect_true(l1_state[0][m_line] == MESI_I, "flush: the L1 copy is invalidated");
  expect_true(writes_of(m_line) == writes + 1, "flush: one writeback of the dirty line");
  expect_true(memory_current(m_line), "flush: memory holds the latest data");
  push_op(other, OP_LOAD, m_line);
  wait_quiet();
  expect_true(reads_of(m_line) == reads + 1, "flush: the next load reads memory");

  // flush of a line dirty in L2 only: no probe, one writeback
  writes = writes_of(l2_line);
  cmo_q.push_back(cmo_line_op(REQ_CMO_FLUSH, l2_line));
  cmo_wait();
  expect_true(writes_of(l2_line) == writes + 1, "flush of an L2-dirty line: one writeback");
  expect_true(memory_current(l2_line), "flush of an L2-dirty line: memory holds the latest data");

  // clean of a line Modified in an L1: ProbeS, written back, stays present and shared
  writes = writes_of(c_line);
  reads = reads_of(c_line);
  cmo_q.push_back(cmo_line_op(REQ_CMO_CLEAN, c_line));
  cmo_wait();
  expect_true(l1_state[0][c_line] == MESI_S, "clean: the owner keeps the line Shared");
  expect_true(writes_of(c_line) == writes + 1, "clean: one writeback");
  expect_true(memory_current(c_line), "clean: memory holds the latest data");
  push_op(other, OP_LOAD, c_line);
  wait_quiet();
  expect_true(reads_of(c_line) == reads, "clean: the line stays in L2 (no memory read)");
  // a second clean finds it Clean: no writeback
  writes = writes_of(c_line);
  cmo_q.push_back(cmo_line_op(REQ_CMO_CLEAN, c_line));
  cmo_wait();
  expect_true(writes_of(c_line) == writes, "clean of a Clean line: no writeback");

  // invalidate of a clean line held E: ProbeI, no memory write, gone from L2
  writes = writes_of(e_line);
  reads = reads_of(e_line);
  cmo_q.push_back(cmo_line_op(REQ_CMO_INVAL, e_line));
  cmo_wait();
  expect_true(l1_state[0][e_line] == MESI_I, "invalidate: the L1 copy is invalidated");
  expect_true(writes_of(e_line) == writes, "invalidate: no memory write");
  push_op(0, OP_LOAD, e_line);
  wait_quiet();
  expect_true(reads_of(e_line) == reads + 1, "invalidate: the next load reads memory");

  // an absent line: nothing happens
  writes = writes_of(absent);
  cmo_q.push_back(cmo_line_op(REQ_CMO_FLUSH, absent));
  cmo_wait();
  expect_true(writes_of(absent) == writes && reads_of(absent) == 0, "flush of an absent line: no access");
  expect_true(cmo_ended == cmo_taken && cmo_taken == 6, "every CMO operation ended once");
  expect_true(cmo_err_count == 0, "no CMO error");
endtask

// Flush every (set, way) of the bank after mixed traffic: no L1 copy and no dirty data left
task automatic t_cmo_setway_all();
  int writes_before;
  make_pool(WAYS + 3);
  for (int i = 0; i < pool_lines; i++) begin
    int c;
    c = i % CLIENTS;
    case (i % 4)
      0: push_op(c, OP_STORE, i);
      1: begin
        push_op(c, OP_STORE, i);
        push_op(c, OP_RELEASE, i);
      end
      2: push_op(c, OP_LOAD, i);
      default: ;
    endcase
  end
  wait_quiet();
  writes_before = n_writebacks;
  for (int w = 0; w < WAYS; w++) begin
    for (int s = 0; s < SETS; s++) cmo_q.push_back(cmo_way_op(REQ_CMO_FLUSH, s, w));
  end
  cmo_wait(20 * SETS * WAYS);
  expect_true(cmo_ended == SETS * WAYS, $sformatf("one end per set/way op (%0d)", cmo_ended));
  for (int i = 0; i < pool_lines; i++) begin
    expect_true(holder_count(i) == 0, $sformatf("%s has no L1 copy after the flush", lname(i)));
    expect_true(memory_current(i), $sformatf("%s: memory holds the latest data", lname(i)));
  end
  expect_true(n_writebacks > writes_before, "the flush wrote dirty lines back");
  expect_true(cmo_err_count == 0, "no CMO error");
endtask

// Set/way clean and flush walks over the test's sets, and flushes by address, under random
// traffic; the golden versions check every grant and writeback, final_check the memory
task automatic t_cmo_random(input string variant);
  int ops;
  make_pool(WAYS + 3);
  err_allowed[ERR_PROTOCOL] = 1;
  ops = 800 * CLIENTS;
  if (ops > 4000) ops = 4000;
  rnd_lines = pool_lines;
  rnd_hot_lines = 4;
  if (variant == "stress") begin
    b_ready_pct = 25;
    d_ready_pct = 30;
    probe_delay_max = 30;
    u_mem.lat_min = 40;
    u_mem.lat_max = 250;
    u_mem.b_lat_max = 150;
  end
  rnd_pct_bad = 0;
  rnd_ops_left = ops;
  rnd_on = 1;
  while (rnd_ops_left > 0) begin
    if (cmo_q.size() < 4) begin
      int k;
      k = $urandom_range(9);
      if (k < 6) begin
        int set;
        req_kind_e kind;
        set = used_set[$urandom_range(USED_SETS - 1)];
        kind = (k < 3) ? REQ_CMO_CLEAN : REQ_CMO_FLUSH;
        for (int w = 0; w < WAYS; w++) cmo_q.push_back(cmo_way_op(kind, set, w));
      end else begin
        cmo_q.push_back(cmo_line_op((k < 8) ? REQ_CMO_FLUSH : REQ_CMO_CLEAN,
                                    $urandom_range(pool_lines - 1)));
      end
    end
    @(posedge clk);
  end
  cmo_wait();
  rnd_on = 0;
  expect_true(cmo_ended == cmo_taken, "every CMO operation ended once");
  expect_true(cmo_err_count == 0, "no CMO error");
endtask

task automatic run_cmo_test(input string name, output bit found);
  found = 1;
  case (name)
    "cmo_by_address": t_cmo_by_address();
    "cmo_setway_all": t_cmo_setway_all();
    "cmo_random": t_cmo_random("mixed");
    "cmo_random_stress": t_cmo_random("stress");
    default: found = 0;
  endcase
endtask
