// Memory-port fault tests (interface specification, memory ports and errors): RLAST early and
// late, R and B with IDs that have no outstanding burst, and a BRESP error under a maintenance
// command; the fault knobs the memory models (tb_axi_mem) read are declared here.

localparam int MF_EARLY = 1, MF_LATE = 2, MF_STRAY_R = 3, MF_STRAY_B = 4;
localparam logic MF_EXPECT = 1'b1;  // expect the specified answers to the faults (0: those of a clean run)

// Knobs, all off by default. An early-RLAST line stays faulty until it is written whole, as an
// RRESP error does, so every refill of it meets the same missing beats.
static int mf_early_at[u64];  // line -> beat that carries RLAST on every read of the line
static int mf_late_by[u64];  // line -> beats past the line on its next read
static int mf_early_pct = 0;  // chance per read burst of an early RLAST (random beat)
static int mf_late_pct = 0;  // chance per read burst of a late RLAST (1 to 3 beats past the line)
static int mf_stray_r[2] = '{default: 0};  // R beats still to send per port with an ID nothing owns
static int mf_stray_b[2] = '{default: 0};  // B responses likewise
static int mf_stray_r_pct = 0;  // chance per finished read burst of one stray R beat
static int mf_stray_b_pct = 0;  // chance per B of one stray B

typedef struct packed {
  int kind;
  int port;
  u64 line;
  int id;
  int beat;  // RLAST beat of an RLAST fault; bursts outstanding on the port for a stray
  longint at;
} mf_rec_t;
static mf_rec_t mf_made[$];  // faults the memory models sent

// Called by the memory models for each fault sent. The missing beats of an early RLAST are
// stored poisoned (taken as RRESP errors), so the golden line is poisoned from that fill on.
static function void mf_note(input int kind, input int port, input u64 line, input int id, input int beat);
  mf_rec_t f;
  f.kind = kind;
  f.port = port;
  f.line = line;
  f.id = id;
  f.beat = beat;
  f.at = cycle;
  mf_made.push_back(f);
  if (kind == MF_EARLY && MF_EXPECT) begin
    gline_t g = gold_get(line);
    for (int b = beat + 1; b < NBEATS; b++) g.poison |= beat_words(b);
    gold_put(line, g);
  end
endfunction

// Two faults on one port reach the log in different cycles, so MORE is set for sure
function void mf_spread(input int from);
  int per_port[2] = '{default: 0};
  for (int i = from; i < mf_made.size(); i++) per_port[mf_made[i].port]++;
  if (per_port[0] > 1 || per_port[1] > 1) elog_spread(ELOG_UE);
endfunction

function int mf_count(input int kind, input int from);
  int n = 0;
  for (int i = from; i < mf_made.size(); i++) if (mf_made[i].kind == kind) n++;
  return n;
endfunction

// A memory-port protocol error; a stray beat has no request, so its other fields read 0
function err_rec_t mf_protocol_rec(input logic stray);
  err_rec_t r = err_rec(ERRK_PROTOCOL, stray ? 0 : -1, stray ? 0 : -1, -1, 1'b0, 0);
  r.source = 2;
  r.no_addr = stray;
  return r;
endfunction

// Log entries the faults made since record 'from' must leave; client -1: not checked
function void mf_expect_logs(input int from, input int client);
  if (!MF_EXPECT) return;
  for (int i = from; i < mf_made.size(); i++) begin
    mf_rec_t f = mf_made[i];
    case (f.kind)
      MF_EARLY: begin
        // missing beats as RRESP errors: one MEM_READ at least (more than one beat may each count)
        elog_add(err_rec(ERRK_MEM_READ, client, bank_of(f.line), set_of(f.line), 1'b1, f.line));
        for (int b = f.beat + 2; b < NBEATS; b++) elog_add_maybe(ERRK_MEM_READ);
        elog_add(mf_protocol_rec(1'b0));
      end
      MF_LATE: elog_add(mf_protocol_rec(1'b0));
      default: elog_add(mf_protocol_rec(1'b1));
    endcase
  end
endfunction

// Logs and IRQ_STATUS as the model has them, irq_o high with UE and PROTOCOL enabled if an
// error is pending; then everything cleared and irq_o low again
task mf_check_and_clear(input string what);
  elog_wait();
  elog_check(what);
  tick(2);
  if (irq_level != (|(irq_sure & 5'b00110))) tb_error($sformatf("%s: irq_o %0d with IRQ_STATUS bits %b expected", what, irq_level, irq_sure));
  elog_clear_all();
  tick(2);
  if (irq_level) tb_error($sformatf("%s: irq_o high after IRQ_STATUS was cleared", what));
endtask

// A line of the bank on the given memory port
function u64 mf_line(input int bank, input int set, input int port);
  for (int k = 0; k < 32; k++) if (port_of(line_in_set(bank, set, k)) == port) return line_in_set(bank, set, k);
  tb_error($sformatf("no line of bank %0d set %0d on port %0d", bank, set, port));
  return line_in_set(bank, set, 0);
endfunction

task mf_wait_strays(input string what, input int timeout = 5000);
  int n = 0;
  while ((mf_stray_r[0] + mf_stray_r[1] + mf_stray_b[0] + mf_stray_b[1]) != 0 && n < timeout) begin
    tick(1);
    n++;
  end
  if (n >= timeout) tb_error($sformatf("%s: stray beats not sent in %0d cycles", what, timeout));
endtask

// A fill that met an RLAST fault: granted, not denied, corrupt only where beats were missing
function void mf_expect_grant(input string what, input op_result_t r, input logic corrupt);
  if (!r.done) return;
  if (r.denied) tb_error($sformatf("%s: fill denied", what));
  if (r.d_opcode != D_GRANT_DATA) tb_error($sformatf("%s: D opcode %0d, expected GrantData", what, r.d_opcode));
  if (r.corrupt != corrupt) tb_error($sformatf("%s: GrantData corrupt %0d, expected %0d", what, r.corrupt, corrupt));
endfunction

// Random traffic on a few sets, more lines than ways, with faults at a rate, then the logs those faults
// made; 'kind' is the fault the rate knob makes
task mf_rate_phase(input int kind, input string what);
  int from = mf_made.size();
  int ops = (len > 0) ? len : 300;
  rand_common();
  footprint_sets(2, NWAYS + 4);  // more lines than ways: refills, and dirty victims for stray B to meet
  pct_store = 40;
  if (kind == MF_EARLY) loads_only = 1'b1;  // no C data: each error logged is the fault's own
  run_random(ops, int'(max_cycles));
  loads_only = 1'b0;
  mf_early_pct = 0;
  mf_late_pct = 0;
  mf_stray_r_pct = 0;
  mf_stray_b_pct = 0;
  mf_wait_strays(what);
  if (mf_count(kind, from) == 0) tb_error($sformatf("%s: case not formed, no fault sent", what));
  mf_expect_logs(from, -1);
  if (kind == MF_EARLY && MF_EXPECT) begin
    // hits on the poisoned lines read double-bit errors, as many as GrantData beats at most,
    // each after the fill that poisoned its line, though one may reach the log first
    for (int i = 0; i < NCL * ops * (NBEATS - 1); i++) elog_add_maybe(ERRK_DATA_UE);
    elog_cands[ELOG_UE].push_back(err_rec(ERRK_DATA_UE, -1, -1, -1, 1'b0, 0));
  end
  mf_spread(from);
  mf_check_and_clear(what);
  details = {details, $sformatf("%s_faults=%0d ", what, mf_count(kind, from))};
endtask

// Fault-free traffic afterwards: the cache keeps working and logs nothing
task mf_clean_phase();
  int from = mf_made.size();
  int ops = (len > 0) ? len : 300;
  rand_common();
  footprint_lines(48, 64'h38_0000);
  run_random(ops / 2, int'(max_cycles));
  if (mf_made.size() != from) tb_error("fault sent in the fault-free phase");
  mf_check_and_clear("fault-free traffic after the faults");
endtask

// ---------------------------------------------------------------------------------------
// mem_rlast_early: RLAST on beat k < BEATS-1 of chosen fills (every bank, both ports, loads
// and stores): GrantData not denied, the missing beats corrupt (golden poison rule), the
// line stored poisoned (a hit of another client sees the same beats corrupt, no new memory
// read); UE log MEM_READ of the line and a memory-port PROTOCOL error, IRQ UE and PROTOCOL,
// irq_o. Then faults at a rate under random traffic with backpressure, then clean traffic.
// ---------------------------------------------------------------------------------------
task t_mem_rlast_early();
  int rounds = 2 * NBANKS * (NBEATS - 1);
  logic [63:0] v;
  op_result_t r;
  if (rounds < 4) rounds = 4;
  l1_capacity = 64;
  elog_clear_all();
  apb_write_ok(OFF_IRQ_ENABLE, 32'h06, "IRQ_ENABLE UE and PROTOCOL");
  for (int i = 0; i < rounds; i++) begin
    int bank = i % NBANKS;
    int beat = (i / NBANKS) % (NBEATS - 1);
    int client = i % NCL;
    int reader = (i + 1) % NCL;
    logic store_op = (i / 2) % 2 == 1;
    u64 line = mf_line(bank, (60 + i) % NSETS, i % 2);
    int from = mf_made.size();
    int id;
    longint t0;
    string what = $sformatf("round %0d (bank %0d port %0d, RLAST on beat %0d, %s)", i, bank, i % 2, beat,
                            store_op ? "store" : "load");
    mf_early_at[line] = beat;
    // a load reads a word of the last beat, which is always among the missing ones
    if (store_op) id = push(client, OP_STORE, line, 0, 8, 64'hEA21_0000_0000_0000 | 64'(i));
    else id = push(client, OP_LOAD, line, (NBEATS - 1) * BEAT_BYTES, 8);
    wait_op(id);
    mf_expect_grant(what, results[id], MF_EXPECT);
    if (mf_count(MF_EARLY, from) != 1) tb_error($sformatf("%s: case not formed, %0d early RLAST faults sent", what, mf_count(MF_EARLY, from)));
    mf_expect_logs(from, client);
    mf_check_and_clear(what);
    // stored poisoned: a second client's read is served from the array with the same beats
    // corrupt, read as a double-bit error (after a load, whose E copy is clean, so no C data
    // brings the poison back)
    if (reader != client && !store_op) begin
      t0 = cycle;
      load(reader, line, (NBEATS - 1) * BEAT_BYTES, v, r);
      if (r.corrupt != MF_EXPECT) tb_error($sformatf("%s: later read corrupt %0d, expected %0d", what, r.corrupt, MF_EXPECT));
      if (mem_count(MEV_AR, line, t0) != 0) tb_error($sformatf("%s: later read went to memory", what));
      if (MF_EXPECT) begin
        // one or more DATA_UE: each poisoned beat may count, and then MORE is set
        elog_add(err_at_line(ERRK_DATA_UE, reader, line));
        for (int b = beat + 2; b < NBEATS; b++) elog_add_maybe_more(ERRK_DATA_UE);
      end
      mf_check_and_clear({what, ", later read"});
    end
    // the storer's ReleaseData carries the poisoned beats corrupt: poison in
    if (store_op) begin
      do_op(client, OP_RELEASE, line, r);
      if (MF_EXPECT) begin
        elog_add(err_at_line(ERRK_POISON_IN, client, line));
        for (int b = beat + 2; b < NBEATS; b++) elog_add_maybe_more(ERRK_POISON_IN);
      end
      mf_check_and_clear({what, ", ReleaseData"});
    end
  end
  mf_early_pct = 20;
  mf_rate_phase(MF_EARLY, "rate");
  mf_clean_phase();
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// mem_rlast_late: no RLAST on beat BEATS-1 of chosen fills, RLAST 1 to 3 beats later; the
// beats past the line carry SLVERR and RUSER, so one taken would show as poison or a log
// entry. GrantData clean, the line's data golden, one memory-port PROTOCOL error and nothing
// else; a second read on the same port right behind it (ID reuse is checked by the master
// rules' ar_id_not_outstanding). Then faults at a rate, then clean traffic.
// ---------------------------------------------------------------------------------------
task t_mem_rlast_late();
  int rounds = 3 * NBANKS;
  op_result_t r;
  if (rounds < 6) rounds = 6;
  l1_capacity = 64;
  elog_clear_all();
  apb_write_ok(OFF_IRQ_ENABLE, 32'h06, "IRQ_ENABLE UE and PROTOCOL");
  for (int i = 0; i < rounds; i++) begin
    int bank = i % NBANKS;
    int extra = 1 + i % 3;
    int client = i % NCL;
    u64 line = mf_line(bank, (80 + i) % NSETS, i % 2);
    u64 next = mf_line((bank + 1) % NBANKS, (120 + i) % NSETS, i % 2);
    int from = mf_made.size();
    int id, id_next;
    string what = $sformatf("round %0d (bank %0d port %0d, %0d beats past the line)", i, bank, i % 2, extra);
    mf_late_by[line] = extra;
    id = push(client, (i % 2) ? OP_STORE : OP_LOAD, line, 8 * (i % 8), 8, 64'h1A7E_0000_0000_0000 | 64'(i));
    id_next = push((client + 1) % NCL, OP_LOAD, next, 0, 8);
    wait_op(id);
    wait_op(id_next);
    mf_expect_grant(what, results[id], 1'b0);
    mf_expect_grant({what, ", read behind it"}, results[id_next], 1'b0);
    if (mf_count(MF_LATE, from) != 1) tb_error($sformatf("%s: case not formed, %0d late RLAST faults sent", what, mf_count(MF_LATE, from)));
    mf_expect_logs(from, client);
    mf_check_and_clear(what);
  end
  mf_late_pct = 20;
  mf_rate_phase(MF_LATE, "rate");
  mf_clean_phase();
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// mem_stray_rid: one-beat R bursts with an ID that has no read outstanding (half of them
// SLVERR and RUSER), idle and between the beats of fills in flight on the same port: dropped
// (fills golden, not corrupt), one memory-port PROTOCOL error each with CLIENT, BANK, SET and
// address 0. Then at a rate under random traffic, then clean traffic. Runs with the checker's
// r_id_outstanding slave rule off (+sva_mem_stray_r).
// ---------------------------------------------------------------------------------------
task t_mem_stray_rid();
  l1_capacity = 64;
  elog_clear_all();
  apb_write_ok(OFF_IRQ_ENABLE, 32'h06, "IRQ_ENABLE UE and PROTOCOL");
  for (int p = 0; p < 2; p++) begin
    int from = mf_made.size();
    int ids[$];
    string what = $sformatf("port %0d idle", p);
    mf_stray_r[p] = 2;
    mf_wait_strays(what);
    if (mf_count(MF_STRAY_R, from) != 2) tb_error($sformatf("%s: case not formed", what));
    mf_expect_logs(from, -1);
    mf_spread(from);
    mf_check_and_clear(what);
    // under fills: misses on the port, stray beats sent while their bursts are outstanding
    from = mf_made.size();
    what = $sformatf("port %0d under fills", p);
    mem_lat_min = 40;
    mem_lat_max = 80;
    for (int k = 0; k < 8; k++) ids.push_back(push(k % NCL, (k % 3 == 0) ? OP_STORE : OP_LOAD, mf_line(k % NBANKS, (160 + 8 * p + k) % NSETS, p), 8 * k, 8, 64'h57A7_0000_0000_0000 | 64'(k)));
    tick(20);
    mf_stray_r[p] = 3;
    foreach (ids[i]) begin
      wait_op(ids[i]);
      mf_expect_grant($sformatf("%s, fill %0d", what, i), results[ids[i]], 1'b0);
    end
    mf_wait_strays(what);
    if (mf_count(MF_STRAY_R, from) != 3) tb_error($sformatf("%s: case not formed", what));
    begin
      int busy = 0;
      for (int i = from; i < mf_made.size(); i++) if (mf_made[i].kind == MF_STRAY_R && mf_made[i].beat > busy) busy = mf_made[i].beat;
      if (busy == 0) tb_error($sformatf("%s: case not formed, no read burst outstanding at a stray beat", what));
    end
    mf_expect_logs(from, -1);
    mf_spread(from);
    mf_check_and_clear(what);
    mem_lat_min = 10;
    mem_lat_max = 60;
  end
  mf_stray_r_pct = 10;
  mf_rate_phase(MF_STRAY_R, "rate");
  mf_clean_phase();
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// mem_stray_bid: B responses with an ID that has no write outstanding (half of them SLVERR),
// idle, and while a flush's writeback waits 300 cycles for its B: dropped, one memory-port
// PROTOCOL error each with CLIENT, BANK, SET and address 0, no MEM_WRITE error, and the flush
// reports DONE only after its own B. Then at a rate beside dirty evictions, then clean
// traffic. Runs with the checker's b_id_outstanding slave rule off (+sva_mem_stray_b).
// ---------------------------------------------------------------------------------------
task t_mem_stray_bid();
  l1_capacity = 64;
  elog_clear_all();
  apb_write_ok(OFF_IRQ_ENABLE, 32'h06, "IRQ_ENABLE UE and PROTOCOL");
  for (int p = 0; p < 2; p++) begin
    int from = mf_made.size();
    u64 line = mf_line(p % NBANKS, (200 + p) % NSETS, p);
    logic [31:0] status;
    logic err;
    string what = $sformatf("port %0d idle", p);
    int n = 0;
    mf_stray_b[p] = 2;
    mf_wait_strays(what);
    if (mf_count(MF_STRAY_B, from) != 2) tb_error($sformatf("%s: case not formed", what));
    mf_expect_logs(from, -1);
    mf_spread(from);
    mf_check_and_clear(what);
    // a flush whose writeback B is late; stray B meanwhile
    from = mf_made.size();
    what = $sformatf("port %0d beside a flush's writeback", p);
    store(0, line, 0, 64'hB0B0_0000_0000_0000 | 64'(p));
    wait_all_idle();
    mem_b_extra = 300;
    cmo_start(CMO_FLUSH, SCOPE_ADDR, line, 0, err);
    if (err) tb_error($sformatf("%s: CMO_CMD write got PSLVERR", what));
    while (!mem_writes_open.exists(line) && n < 5000) begin
      tick(1);
      n++;
    end
    if (!mem_writes_open.exists(line)) tb_error($sformatf("%s: case not formed, no writeback of the line", what));
    mf_stray_b[p] = 2;
    mf_wait_strays(what);
    if (!mem_writes_open.exists(line)) tb_error($sformatf("%s: case not formed, the writeback's B came before the strays", what));
    cmo_wait(status, 5000);
    if (status[2:1] != 2'b01) tb_error($sformatf("%s: CMO_STATUS %h, expected DONE", what, status));
    expect_no_open_writes(what);
    expect_mem_latest(line, what);
    mem_b_extra = 0;
    if (mf_count(MF_STRAY_B, from) != 2) tb_error($sformatf("%s: case not formed", what));
    mf_expect_logs(from, -1);
    mf_spread(from);
    apb_write_ok(OFF_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear CMO bits");
    apb_write_ok(REG_CMO_STATUS, CMO_DONE | CMO_ERROR, "CMO_STATUS clear");
    mf_check_and_clear(what);
  end
  mf_stray_b_pct = 10;
  mf_rate_phase(MF_STRAY_B, "rate");
  mf_clean_phase();
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// cmo_bresp_error: a clean or flush whose writeback gets BRESP SLVERR ends with ERROR and IRQ
// CMO_ERR, not DONE (interface, maintenance commands), with a UE log MEM_WRITE of the line:
// clean by address of an L2-Dirty line and of a line Modified in an L1, flush by address of a
// Modified line, flush by set/way, and a whole-cache clean with one of two dirty lines failing.
// The same commands then end DONE, and traffic runs on.
// ---------------------------------------------------------------------------------------
task mf_cmo_case(input int op, input int scope, input u64 line, input logic [31:0] setway, input u64 failing,
                 input string what, input int timeout = 50000);
  longint t0;
  elog_clear_all();
  mem_berr[failing] = 1'b1;
  t0 = cycle;
  cmo_run(op, scope, line, setway, MF_EXPECT, what, timeout);
  expect_writes(failing, t0, 1, what);
  if (!mem_b_error_since(failing, t0)) tb_error($sformatf("%s: case not formed, no errored B", what));
  expect_no_open_writes(what);
  mem_berr.delete(failing);
  if (MF_EXPECT) elog_add(err_rec(ERRK_MEM_WRITE, -1, bank_of(failing), set_of(failing), 1'b1, failing));
  apb_write_ok(OFF_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear CMO bits");
  mf_check_and_clear(what);
endtask

task t_cmo_bresp_error();
  u64 l_dirty = any_line(3001), l_m = any_line(3002), f_m = any_line(3003), l_other = any_line(3005);
  int bank = NBANKS - 1, set = 33 % NSETS, way = 1;
  u64 sw_line = line_in_set(bank, set, 0);
  op_result_t r;
  l1_capacity = 64;
  apb_write_ok(OFF_IRQ_ENABLE, 32'h06, "IRQ_ENABLE UE and PROTOCOL");
  // clean by address, L2 Dirty, no L1 copy
  store(0, l_dirty, 0, 64'hCB0E_0000_0000_0001);
  do_op(0, OP_RELEASE, l_dirty, r);
  wait_all_idle();
  mf_cmo_case(CMO_CLEAN, SCOPE_ADDR, l_dirty, 0, l_dirty, "clean_l2_dirty");
  // clean by address, Modified in an L1: ProbeS takes the data, the writeback fails
  store(0, l_m, 0, 64'hCB0E_0000_0000_0002);
  wait_all_idle();
  mf_cmo_case(CMO_CLEAN, SCOPE_ADDR, l_m, 0, l_m, "clean_l1_m");
  // flush by address, Modified in an L1
  store(NCL - 1, f_m, 8, 64'hCB0E_0000_0000_0003);
  wait_all_idle();
  mf_cmo_case(CMO_FLUSH, SCOPE_ADDR, f_m, 0, f_m, "flush_l1_m");
  expect_state(f_m, NCL - 1, ST_I, "flush_l1_m");
  // flush by set/way, L2 Dirty in a known way
  place_in_way(0, sw_line, way, 1'b1, 64'hCB0E_0000_0000_0004);
  do_op(0, OP_RELEASE, sw_line, r);
  wait_all_idle();
  mf_cmo_case(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(bank, set, way), sw_line, "flush_setway");
  // whole-cache clean: two dirty lines, one fails
  store(0, l_other, 0, 64'hCB0E_0000_0000_0005);
  store(0, l_dirty, 8, 64'hCB0E_0000_0000_0006);
  wait_all_idle();
  mf_cmo_case(CMO_CLEAN, SCOPE_ALL, 0, 0, l_dirty, "clean_all", 200000);
  expect_mem_latest(l_other, "clean_all, the line whose writeback passed");
  // the same kinds of command without the error, then traffic
  store(0, l_m, 16, 64'hCB0E_0000_0000_0007);
  wait_all_idle();
  cmo_run(CMO_CLEAN, SCOPE_ADDR, l_m, 0, 1'b0, "clean_after");
  expect_mem_latest(l_m, "clean_after");
  cmo_run(CMO_FLUSH, SCOPE_ALL, 0, 0, 1'b0, "flush_all_after", 200000);
  expect_no_open_writes("flush_all_after");
  apb_write_ok(OFF_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear CMO bits");
  mf_check_and_clear("commands after the errors");
  mf_clean_phase();
  end_check();
endtask

task run_memfault_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "mem_rlast_early": t_mem_rlast_early();
    "mem_rlast_late": t_mem_rlast_late();
    "mem_stray_rid": t_mem_stray_rid();
    "mem_stray_bid": t_mem_stray_bid();
    "cmo_bresp_error": t_cmo_bresp_error();
    default: found = 1'b0;
  endcase
endtask
