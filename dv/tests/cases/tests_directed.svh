// Directed tests (included in tb_top). Each checks its expected messages here and every
// value through the reference model, then runs the common end-of-test check.

task need_clients(input int n, output logic ok);
  ok = NCL >= n;
  if (!ok) tb_error($sformatf("test needs %0d clients, build has %0d", n, NCL));
endtask

// Read a register and compare it with the specification's value
task expect_csr(input logic [11:0] addr, input logic [31:0] exp_v, input logic exp_err,
                          input string what);
  logic [31:0] v;
  logic err;
  csr_read(addr, v, err);
  if (err != exp_err || (!exp_err && v != exp_v))
    tb_error($sformatf("APB %s (%h): read %h pslverr %0d, expected %h pslverr %0d", what, addr, v, err, exp_v,
                       exp_err));
endtask

// An error of this kind reached the UE log and its IRQ_STATUS bit
task expect_ue_log(input int kind, input int irq_bit);
  logic [31:0] v;
  logic err;
  tick(20);
  csr_read(12'h020, v, err);
  if (err || !v[irq_bit]) tb_error($sformatf("IRQ_STATUS %h lacks bit %0d", v, irq_bit));
  csr_read(12'h0A0, v, err);
  if (err || !v[31] || int'(v[3:0]) != kind)
    tb_error($sformatf("ERR_UE_INFO %h: expected VALID with kind %0d", v, kind));
endtask

task t_smoke();
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(7);
  store(0, line, 16, 64'h1122_3344_5566_7788);
  load(0, line, 16, v, r);
  end_check();
endtask

task t_load_miss_hit();
  logic [63:0] v;
  op_result_t r;
  longint reads0, reads1;
  u64 line = any_line(11);
  measure = 1'b1;
  load(0, line, 0, v, r);
  expect_cap("first load (miss)", r, D_GRANT_DATA, ST_E);
  count_mem_reads(reads0);
  if (reads0 != NBEATS) tb_error($sformatf("load miss read %0d memory beats, expected %0d", reads0, NBEATS));
  do_op(0, OP_DROP, line, r);
  load(0, line, 8, v, r);
  expect_cap("second load (L2 hit)", r, D_GRANT_DATA, ST_E);
  count_mem_reads(reads1);
  if (reads1 != reads0) tb_error("second load of the line read memory again");
  load(0, line, 24, v, r);  // L1 hit
  if (r.d_opcode != 0 || r.cap != ST_E) tb_error("third load did not hit in the L1");
  end_check();
endtask

task t_store_miss();
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(21);
  int id = push(0, OP_STORE, line, 40, 8, 64'hDEAD_BEEF_0BAD_F00D);
  wait_op(id);
  expect_cap("store miss", results[id], D_GRANT_DATA, ST_M);
  load(0, line, 40, v, r);
  if (v != 64'hDEAD_BEEF_0BAD_F00D) tb_error($sformatf("store miss then load: %h", v));
  end_check();
endtask

task t_acquire_e();
  logic [63:0] v;
  op_result_t r;
  for (int k = 0; k < 4; k++) begin
    load(k % NCL, any_line(31 + k), 0, v, r);
    expect_cap("AcquireS with no other holder", r, D_GRANT_DATA, ST_E);
  end
  end_check();
endtask

task t_two_readers();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(41);
  need_clients(2, ok);
  if (!ok) return;
  load(0, line, 0, v, r);
  expect_cap("first reader", r, D_GRANT_DATA, ST_E);
  load(1, line, 8, v, r);
  expect_cap("second reader", r, D_GRANT_DATA, ST_S);
  if (holder_state(line, 0) != ST_S) tb_error("first reader not downgraded to S");
  load(0, line, 16, v, r);
  load(1, line, 16, v, r);
  end_check();
endtask

task t_probe_s_owned();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(51);
  need_clients(2, ok);
  if (!ok) return;
  store(0, line, 0, 64'hA5A5_0000_0000_0001);
  load(1, line, 0, v, r);
  expect_cap("read of a line Modified elsewhere", r, D_GRANT_DATA, ST_S);
  if (v != 64'hA5A5_0000_0000_0001) tb_error($sformatf("ProbeS data not forwarded: %h", v));
  if (holder_state(line, 0) != ST_S) tb_error("owner not downgraded to S");
  end_check();
endtask

task t_probe_i_fanout();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(61);
  int readers = (NCL >= 4) ? 3 : NCL - 1;
  int writer = readers;
  need_clients(2, ok);
  if (!ok) return;
  for (int c = 0; c < readers; c++) load(c, line, 0, v, r);
  store(writer, line, 8, 64'h0123_4567_89AB_CDEF);
  for (int c = 0; c < readers; c++)
    if (holder_state(line, c) != ST_I) tb_error($sformatf("reader %0d kept the line after a write", c));
  for (int c = 0; c < readers; c++) load(c, line, 8, v, r);
  end_check();
endtask

task t_upgrade();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(71);
  int id;
  need_clients(2, ok);
  if (!ok) return;
  load(0, line, 0, v, r);
  load(1, line, 0, v, r);
  id = push(0, OP_STORE, line, 0, 8, 64'h5555);
  wait_op(id);
  expect_cap("upgrade of a shared line", results[id], D_GRANT, ST_M);
  if (holder_state(line, 1) != ST_I) tb_error("other sharer kept the line after the upgrade");
  load(1, line, 0, v, r);
  end_check();
endtask

task t_upgrade_race();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  int grants_dataless;
  need_clients(2, ok);
  if (!ok) return;
  for (int k = 0; k < 8; k++) begin
    u64 line = any_line(81 + k);
    int id0, id1;
    load(0, line, 0, v, r);
    load(1, line, 0, v, r);
    id0 = push(0, OP_STORE, line, 0, 8, 64'h1000 + k);
    tick(k % 3);
    id1 = push(1, OP_STORE, line, 8, 8, 64'h2000 + k);
    wait_op(id0);
    wait_op(id1);
    grants_dataless = int'(results[id0].d_opcode == D_GRANT) + int'(results[id1].d_opcode == D_GRANT);
    if (grants_dataless != 1)
      tb_error($sformatf("racing upgrades of line %h got %0d dataless Grants, expected 1", line, grants_dataless));
    load(0, line, 0, v, r);
    load(1, line, 8, v, r);
  end
  end_check();
endtask

task t_release();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 dirty = any_line(91), clean = any_line(92);
  store(0, dirty, 0, 64'hFEED);
  do_op(0, OP_RELEASE, dirty, r);
  if (!r.done || r.d_opcode != D_RELEASE_ACK) tb_error("ReleaseData not acknowledged");
  load(0, clean, 0, v, r);
  do_op(0, OP_RELEASE, clean, r);
  if (!r.done || r.d_opcode != D_RELEASE_ACK) tb_error("Release not acknowledged");
  load(NCL - 1, dirty, 0, v, r);
  expect_cap("read after ReleaseData", r, D_GRANT_DATA, ST_E);
  load(NCL - 1, clean, 0, v, r);
  expect_cap("read after Release", r, D_GRANT_DATA, ST_E);
  end_check();
endtask

task t_probe_cross_release();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  need_clients(2, ok);
  if (!ok) return;
  for (int k = 0; k < 16; k++) begin
    u64 line = any_line(101 + k);
    int id0, id1;
    store(0, line, 8 * (k % 8), 64'hC0DE_0000 + k);
    if (k % 2) begin
      id1 = push(1, (k % 4 == 1) ? OP_STORE : OP_LOAD, line, 0, 8, 64'h77);
      tick(k % 5);
      id0 = push(0, OP_RELEASE, line);
    end else begin
      id0 = push(0, OP_RELEASE, line);
      tick(k % 3);
      id1 = push(1, (k % 4 == 0) ? OP_STORE : OP_LOAD, line, 0, 8, 64'h77);
    end
    wait_op(id0);
    wait_op(id1);
  end
  end_check();
endtask

// Fill one set beyond its ways while a line of it is Modified in client 0
task t_evict_modified();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 victim = line_in_set(0, 5, 0);
  int ids[$];
  need_clients(2, ok);
  if (!ok) return;
  l1_capacity = 4;
  silent_pct = 100;
  store(0, victim, 0, 64'hBADC_0FFE);
  for (int k = 1; k <= 3 * NWAYS && holder_state(victim, 0) != ST_I; k += 2) begin
    ids = {};
    ids.push_back(push(1, OP_LOAD, line_in_set(0, 5, k)));
    ids.push_back(push(1, OP_LOAD, line_in_set(0, 5, k + 1)));  // a second miss waits on the set
    foreach (ids[i]) wait_op(ids[i]);
  end
  if (holder_state(victim, 0) != ST_I) tb_error("the Modified line was never back-invalidated");
  load(1, victim, 0, v, r);
  if (v != 64'hBADC_0FFE) tb_error($sformatf("evicted Modified line reread as %h", v));
  end_check();
endtask

task t_writeback_reread();
  logic [63:0] v;
  op_result_t r;
  l1_capacity = 4;
  for (int k = 0; k < 3 * NWAYS; k++) store(0, line_in_set(0, 9, k), 8 * (k % 8), 64'hAB00 + k);
  for (int k = 0; k < 3 * NWAYS; k++) load(NCL - 1, line_in_set(0, 9, k), 8 * (k % 8), v, r);
  end_check();
endtask

// Reread lines while their writebacks wait for a slow memory B
task t_read_after_evict();
  int ids[$];
  l1_capacity = 2;
  silent_pct = 0;
  mem_lat_min = 150;
  mem_lat_max = 400;
  for (int round = 0; round < 3; round++) begin
    ids = {};
    for (int k = 0; k < NWAYS + 4; k++) ids.push_back(push(0, OP_STORE, line_in_set(0, 3, k), 0, 8, 64'hE000 + k));
    for (int k = 0; k < NWAYS + 4; k++) ids.push_back(push(NCL - 1, OP_LOAD, line_in_set(0, 3, k)));
    foreach (ids[i]) wait_op(ids[i], 60000);
  end
  end_check();
endtask

// A read of a line waiting in the writeback buffer takes the line from there: a dirty
// victim's memory write waits long for its B, and another client's AcquireS or AcquireM of it
// in that time must get the data with no memory read of the line
task t_wb_forward();
  int reader = NCL - 1;
  int rounds = (NBANKS > 2) ? 2 * NBANKS : 4;
  int formed = 0;
  l1_capacity = 64;
  mem_b_extra = 3000;
  csr_write_ok(12'h100, 32'h1);  // client 0 allocates only into way 0
  for (int k = 0; k < rounds; k++) begin
    int bank = k % NBANKS, set = (60 + k) % NSETS;  // solo has 64 sets
    u64 line = line_in_set(bank, set, 0), evictor = line_in_set(bank, set, 1);
    logic [63:0] value = 64'hF0E0_0000_0000_0000 + u64'(k);
    longint t0, t_aw;
    int id;
    store(0, line, 8 * (k % 8), value);
    wait_all_idle();
    t0 = cycle;
    id = push(0, OP_LOAD, evictor);  // way 0 again: the M line is back-invalidated and written back
    while (mem_first(MEV_AW, line, t0) < 0 && cycle - t0 < 3000) tick(1);
    t_aw = mem_first(MEV_AW, line, t0);
    if (t_aw < 0) begin
      tb_error($sformatf("round %0d: the victim's writeback never started", k));
      continue;
    end
    if (k % 2 == 0) id = push(reader, OP_LOAD, line, 8 * (k % 8));
    else id = push(reader, OP_STORE, line, 8 * ((k + 1) % 8), 8, value + 1);
    wait_op(id);
    if (mem_count(MEV_AR, line, t0) != 0)
      tb_error($sformatf("round %0d: line %h read from memory while its writeback was buffered", k, line));
    if (k % 2 == 0 && results[id].value != value)
      tb_error($sformatf("round %0d: read %h from the writeback buffer, expected %h", k, results[id].value, value));
    if (mem_writes_open.exists(line)) formed++;
    else tb_error($sformatf("round %0d: case not formed: the writeback's B came before the grant", k));
    wait_all_idle();
  end
  csr_write_ok(12'h100, 32'((1 << NWAYS) - 1));
  mem_b_extra = 0;
  details = {details, $sformatf("formed=%0d ", formed)};
  end_check();
endtask

// ---- data-array error injection and scrub (interface specification, registers and errors)
localparam logic [11:0] REG_CTRL = 12'h010;
localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h018;
localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
localparam logic [11:0] REG_ERR_CE = 12'h080;  // INFO, SET, ADDR_LO, ADDR_HI, COUNT at +0..+0x10
localparam logic [11:0] REG_ERR_UE = 12'h0A0;
localparam logic [11:0] REG_ERR_INJECT = 12'h0C0;
localparam int INJECT_WAY = 1;  // the test client's partition mask puts its lines in this way

task csr_write_ok(input logic [11:0] addr, input logic [31:0] v);
  logic err;
  csr_write(addr, v, err);
  if (err) tb_error($sformatf("APB write %h to %h got PSLVERR", v, addr));
endtask

// Arm a one-beat error in the bank's next data-array write; ARM reads 1 until that write
// (checked only while the bank is quiet)
task arm_inject(input int bank, input logic double_flip, input logic quiet = 1'b1);
  logic [31:0] v;
  logic err;
  csr_write_ok(REG_ERR_INJECT, (32'(bank) << 8) | (32'(double_flip) << 1) | 32'h1);
  csr_read(REG_ERR_INJECT, v, err);
  if (err || (quiet && (!v[0] || v[1] != double_flip)))
    tb_error($sformatf("ERR_INJECT reads %h after arming", v));
endtask

task expect_inject_used();
  logic [31:0] v;
  logic err;
  csr_read(REG_ERR_INJECT, v, err);
  if (err || v[0]) tb_error($sformatf("ERR_INJECT reads %h: ARM still set, no data-array write took the error", v));
endtask

// Clear both logs, their interrupt bits and the counts; enable the CE and UE interrupts
task clear_err_logs();
  csr_write_ok(REG_ERR_CE, 32'h8000_0000);
  csr_write_ok(REG_ERR_UE, 32'h8000_0000);
  csr_write_ok(REG_ERR_CE + 12'h010, 32'h0);
  csr_write_ok(REG_ERR_UE + 12'h010, 32'h0);
  csr_write_ok(REG_IRQ_STATUS, 32'h1F);
  csr_write_ok(REG_IRQ_ENABLE, 32'h3);
endtask

// One log (ce: correctable, else the other log) holds `count` errors, the first of this kind
// in bank line's bank, set and way, with the line's address; its interrupt bit and irq_o follow
task expect_err_log(input logic ce, input int kind, input u64 line, input int way, input int count);
  logic [11:0] base = ce ? REG_ERR_CE : REG_ERR_UE;
  string log_name = ce ? "CE" : "UE";
  logic [31:0] info, set_v, addr_lo, addr_hi, n, irq_status;
  logic err;
  u64 addr = line << 6;
  logic [31:0] exp_hi = (ABITS > 32) ? 32'(addr >> 32) : 32'h0;
  csr_read(base, info, err);
  csr_read(base + 12'h004, set_v, err);
  csr_read(base + 12'h008, addr_lo, err);
  csr_read(base + 12'h00C, addr_hi, err);
  csr_read(base + 12'h010, n, err);
  csr_read(REG_IRQ_STATUS, irq_status, err);
  if (count == 0) begin
    if (info[31] || n != 0)
      tb_error($sformatf("ERR_%s_INFO %h COUNT %0d: expected an empty log", log_name, info, n));
    return;
  end
  if (!info[31] || int'(info[3:0]) != kind || int'(info[10:8]) != bank_of(line) || info[13:12] != 2'd0 ||
      int'(info[19:16]) != way || info[30] != (count > 1))
    tb_error($sformatf("ERR_%s_INFO %h: expected VALID, kind %0d, bank %0d, source bank, way %0d, MORE %0d", log_name,
                       info, kind, bank_of(line), way, count > 1));
  if (int'(set_v[14:0]) != set_of(line) || addr_lo != addr[31:0] || addr_hi != exp_hi)
    tb_error($sformatf("ERR_%s set %h addr %h_%h: expected set %h addr %h", log_name, set_v, addr_hi, addr_lo,
                       set_of(line), addr));
  if (n != 32'(count)) tb_error($sformatf("ERR_%s_COUNT %0d, expected %0d", log_name, n, count));
  if (!irq_status[ce ? 0 : 1]) tb_error($sformatf("IRQ_STATUS %h lacks the %s bit", irq_status, log_name));
  if (!irq_level) tb_error($sformatf("irq_o low with IRQ_STATUS %h and the %s interrupt enabled", irq_status, log_name));
endtask

task expect_ce_count(input int count, input string when);
  logic [31:0] n;
  logic err;
  csr_read(REG_ERR_CE + 12'h010, n, err);
  if (n != 32'(count)) tb_error($sformatf("%s: ERR_CE_COUNT %0d, expected %0d", when, n, count));
endtask

// Wait until a whole writeback of the line has reached memory
task wait_mem_write(input u64 line, input int timeout = 5000);
  int n = 0;
  while (!mem_data.exists(line) && n < timeout) begin
    tick(1);
    n++;
  end
  if (!mem_data.exists(line)) tb_error($sformatf("line %h never written back to memory", line));
endtask

// A single- or double-bit error in a dirty line released by client 0 (stored by its
// ReleaseData); a miss by the same client forces the line out of the only way its mask allows
task t_ecc_dirty_victim(input logic double_flip);
  op_result_t r;
  int bank = NBANKS - 1;
  int set = 6;
  u64 line = line_at(bank, set, (u64'(1) << (TAG_BITS - 1)) + 5);
  u64 other = line_at(bank, set, (u64'(1) << (TAG_BITS - 1)) + 6);
  logic [63:0] value = 64'hC0FF_EE00_1234_5678;
  gline_t g;
  string why;
  clear_err_logs();
  csr_write_ok(12'h100, 32'(1) << INJECT_WAY);
  store(0, line, 0, value);
  tick(200);  // fill written
  arm_inject(bank, double_flip);
  do_op(0, OP_RELEASE, line, r);
  tick(50);
  expect_inject_used();
  expect_err_log(1'b1, 0, line, 0, 0);
  expect_err_log(1'b0, 0, line, 0, 0);
  if (double_flip) begin
    // the first written beat (beat 0) is uncorrectable from here on: memory gets it poisoned
    g = gold_get(line);
    g.poison |= beat_words(0);
    gold_put(line, g);
  end
  do_op(0, OP_LOAD, other, r);
  wait_mem_write(line);
  tick(30);
  g = gold_get(line);
  why = compare_line(g, mem_read(line), mem_poison_of(line), '1);
  if (why != "") tb_error($sformatf("victim line %h in memory: %s", line, why));
  if (double_flip) begin
    if (mem_poison_of(line) != 8'h1) tb_error($sformatf("writeback WUSER poison per beat %b, expected beat 0 only",
                                                       mem_poison_of(line)));
    expect_err_log(1'b0, 2, line, INJECT_WAY, 1);
    expect_err_log(1'b1, 0, line, 0, 0);
  end else begin
    expect_err_log(1'b1, 1, line, INJECT_WAY, 1);
    expect_err_log(1'b0, 0, line, 0, 0);
  end
  csr_write_ok(12'h100, 32'((1 << NWAYS) - 1));
  end_check();
endtask

// A single-bit error injected into a fill is corrected on the first array read and queued for
// rewrite (scrub off); later reads find the beat good
task t_scrub_queue();
  logic [63:0] v;
  op_result_t r;
  int bank = NBANKS - 1;
  u64 line = line_at(bank, 9, (u64'(1) << (TAG_BITS - 1)) + 7);
  clear_err_logs();
  csr_write_ok(12'h100, 32'(1) << INJECT_WAY);
  arm_inject(bank, 1'b0);
  load(0, line, 0, v, r);
  tick(200);
  expect_inject_used();
  do_op(0, OP_DROP, line, r);
  load(0, line, 8, v, r);  // L2 hit: the array read corrects the beat
  tick(300);
  expect_err_log(1'b1, 1, line, INJECT_WAY, 1);
  do_op(0, OP_DROP, line, r);
  load(0, line, 16, v, r);
  tick(50);
  expect_ce_count(1, "read after the queued rewrite");
  expect_err_log(1'b0, 0, line, 0, 0);
  csr_write_ok(12'h100, 32'((1 << NWAYS) - 1));
  end_check();
endtask

// The background walk finds a single-bit error in a line nobody reads, logs it once and
// rewrites it; later walks and reads log nothing new
task t_scrub_walk();
  logic [63:0] v;
  op_result_t r;
  logic [31:0] n;
  logic err;
  int bank = NBANKS - 1;
  u64 line = line_at(bank, NSETS - 3, (u64'(1) << (TAG_BITS - 1)) + 9);
  longint t_start, found_after;
  int timeout = 2 * NSETS * NWAYS * NBEATS + 10000;  // two passes at one beat a cycle, idle pipe
  clear_err_logs();
  csr_write_ok(12'h100, 32'(1) << INJECT_WAY);
  arm_inject(bank, 1'b0);
  load(0, line, 0, v, r);
  do_op(0, OP_DROP, line, r);
  tick(100);  // fill written before other fills reach the bank
  for (int k = 0; k < 8; k++) load(0, any_line(700 + k), 0, v, r);  // more valid lines for the walk
  tick(200);
  expect_inject_used();
  expect_ce_count(0, "before the walk");
  csr_write_ok(REG_SCRUB_INTERVAL, 32'd16);
  csr_write_ok(REG_CTRL, 32'h2);
  t_start = cycle;
  n = 0;
  while (n == 0 && cycle - t_start < timeout) begin
    tick(200);
    csr_read(REG_ERR_CE + 12'h010, n, err);
  end
  found_after = cycle - t_start;
  details = {details, $sformatf("walk_found_after=%0d ", found_after)};
  if (n == 0) begin
    tb_error($sformatf("the scrub walk logged no error in %0d cycles", timeout));
    return;
  end
  tick(50);
  expect_err_log(1'b1, 1, line, INJECT_WAY, 1);
  tick(int'(found_after) + 1000);  // at least one more pass over the line
  expect_ce_count(1, "after a further walk pass");
  load(0, line, 8, v, r);
  tick(50);
  expect_ce_count(1, "read after the walk's rewrite");
  csr_write_ok(REG_CTRL, 32'h0);
  csr_write_ok(12'h100, 32'((1 << NWAYS) - 1));
  end_check();
endtask

// Scrub walks while client 0 owns lines whose stale L2 copies carry injected single-bit
// errors and writes them back again and again; the newest data must survive
task t_scrub_race();
  logic [63:0] v;
  op_result_t r;
  logic [31:0] n, info;
  logic err;
  int bank = NBANKS - 1;
  u64 lines[4];
  int rounds = (len > 0) ? len : 100;
  int reader = (NCL > 1) ? 1 : 0;
  for (int k = 0; k < 4; k++) lines[k] = line_in_set(bank, 20 + k, 0);
  clear_err_logs();
  csr_write_ok(REG_SCRUB_INTERVAL, 32'd4);
  csr_write_ok(REG_CTRL, 32'h2);
  for (int k = 0; k < 4; k++) begin
    arm_inject(bank, 1'b0, 1'b0);
    store(0, lines[k], 8 * k, 64'hA000 + u64'(k));  // the fill takes the error
  end
  for (int i = 0; i < rounds; i++) begin
    u64 line = lines[$urandom_range(3)];
    int id;
    arm_inject(bank, 1'b0, 1'b0);  // taken by the next write in the bank: a release or a rewrite
    store(0, line, 8 * $urandom_range(7), {$urandom(), $urandom()});
    tick($urandom_range(20));
    id = push(0, OP_RELEASE, line);
    wait_op(id);
    tick($urandom_range(40));
    if (i % 8 == 7) load(reader, line, 8 * $urandom_range(7), v, r);  // checked against the latest store
  end
  csr_write_ok(REG_ERR_INJECT, 32'h0);
  tick(500);
  csr_write_ok(REG_CTRL, 32'h0);
  csr_read(REG_ERR_CE + 12'h010, n, err);
  details = {details, $sformatf("corrected=%0d ", n)};
  if (n == 0) tb_error("no correctable error was logged: the injected errors were never read");
  csr_read(REG_ERR_UE, info, err);
  if (info[31]) tb_error($sformatf("ERR_UE_INFO %h: an uncorrectable error was logged", info));
  end_check();
endtask

// RRESP error (or RUSER poison) on the last beat of a fill
task t_fill_error(input logic poison);
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(201);
  int id;
  need_clients(2, ok);
  if (!ok) return;
  if (poison) mem_poison[line] = 8'(1 << (NBEATS - 1));
  else mem_rerr[line] = 8'(1 << (NBEATS - 1));
  id = push(0, OP_STORE, line, 0, 8, 64'h600D);
  wait_op(id);
  if (!results[id].corrupt) tb_error("fill with an errored beat granted without corrupt");
  expect_cap("store miss with errored fill", results[id], D_GRANT_DATA, ST_M);
  load(1, line, 0, v, r);
  if (v != 64'h600D) tb_error($sformatf("good word of an errored fill read as %h", v));
  load(1, line, 56, v, r);  // poisoned word: checked for the corrupt mark only
  expect_ue_log(poison ? 7 : 4, 1);
  // then client 0's ProbeAckData carries the beat corrupt (POISON_IN), and client 1's grant
  // may read it from the array (DATA_UE): interface specification, errors
  begin
    logic [31:0] count, info;
    logic err;
    csr_read(12'h0B0, count, err);
    csr_read(12'h0A0, info, err);
    if (count < 2 || count > 3 || !info[30])
      tb_error($sformatf("ERR_UE_COUNT %0d INFO %h: expected 2 or 3 errors (fill, ProbeAckData poison in, the grant's read) and MORE",
                         count, info));
  end
  end_check();
endtask

task t_bad_opcode();
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(301);
  expect_denied = 1'b0;
  for (int opc = 3; opc < 8; opc++) begin
    raw_a(0, line, 0, opc, 0, 0, r);
    if (!r.denied || r.d_opcode != D_GRANT || r.cap != 0)
      tb_error($sformatf("A opcode %0d: D opcode %0d denied %0d param %0d", opc, r.d_opcode, r.denied, r.cap));
  end
  raw_a(0, line, 0, int'(A_ACQUIRE_M), 2, 0, r);
  if (!r.denied || r.d_opcode != D_GRANT) tb_error("AcquireM param 2 not denied with Grant");
  raw_a(0, line, 0, int'(A_ATOMIC), 9, 3, r);
  if (!r.denied || r.d_opcode != D_ATOMIC_ACK) tb_error("Atomic param 9 not denied with AtomicAck");
  raw_a(0, line, 0, int'(A_ATOMIC), AMO_ADD, 1, r);
  if (!r.denied || r.d_opcode != D_ATOMIC_ACK) tb_error("Atomic size 1 not denied with AtomicAck");
  raw_a(0, line, 4, int'(A_ATOMIC), AMO_ADD, 3, r);
  if (!r.denied || r.d_opcode != D_ATOMIC_ACK) tb_error("misaligned Atomic .D not denied with AtomicAck");
  load(0, line, 0, v, r);
  expect_cap("load after denied requests", r, D_GRANT_DATA, ST_E);
  expect_ue_log(6, 2);
  end_check();
endtask

task t_probeack_no_probe();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  op_t o;
  int id;
  u64 line = any_line(401);
  need_clients(2, ok);
  if (!ok) return;
  store(0, line, 0, 64'h4242);
  o = mk_op(OP_RAW_C, line);
  o.raw_opcode = int'(C_PROBE_ACK);
  o.raw_param = int'(ST_S);
  id = op_push(1, o);
  wait_op(id);
  tick(50);
  if (holder_state(line, 0) != ST_M) tb_error("owner lost its line after a stray ProbeAck");
  load(1, line, 0, v, r);
  if (v != 64'h4242) tb_error($sformatf("stray ProbeAck changed the line: %h", v));
  expect_ue_log(6, 2);
  end_check();
endtask

task t_e_unknown_sink();
  logic [63:0] v;
  op_result_t r;
  op_t o;
  int id;
  o = mk_op(OP_RAW_E, 0);
  o.raw_param = (1 << GACK_BITS) - 1;  // bank 0, last grant-ack entry: unused while idle
  id = op_push(0, o);
  wait_op(id);
  tick(50);
  for (int k = 0; k < 4; k++) begin
    store(0, any_line(411 + k), 0, 64'h99 + k);
    load(NCL - 1, any_line(411 + k), 0, v, r);
  end
  expect_ue_log(6, 2);
  end_check();
endtask

task t_release_not_held();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  op_t o;
  int id;
  u64 line = any_line(421);
  need_clients(2, ok);
  if (!ok) return;
  store(1, line, 0, 64'h7777);
  o = mk_op(OP_RAW_C, line);
  o.raw_opcode = int'(C_RELEASE);
  o.raw_param = int'(ST_S);
  id = op_push(0, o);
  wait_op(id);
  if (!results[id].done || results[id].d_opcode != D_RELEASE_ACK) tb_error("Release of a line not held: no ReleaseAck");
  tick(50);
  if (holder_state(line, 1) != ST_M) tb_error("holder lost its line after another client's stray Release");
  load(0, line, 0, v, r);
  if (v != 64'h7777) tb_error($sformatf("stray Release changed the line: %h", v));
  expect_ue_log(6, 2);
  end_check();
endtask

task t_apb_regs();
  logic [31:0] v;
  logic err;
  expect_csr(12'h000, 32'h5059_4C32, 1'b0, "ID");
  expect_csr(12'h004, 32'h0001_0000, 1'b0, "VERSION");
  expect_csr(12'h008, {8'(ABITS), 8'(NWAYS), 8'(NBANKS), 8'(NCL)}, 1'b0, "CONFIG0");
  expect_csr(12'h00C, {8'(DBITS / 8), 8'(NMSHRS), 16'(NKIB)}, 1'b0, "CONFIG1");
  expect_csr(12'h100, 32'((1 << NWAYS) - 1), 1'b0, "PART_MASK[0] reset");
  expect_csr(12'hFFC, 32'h0, 1'b1, "unmapped offset");
  expect_csr(12'h002, 32'h0, 1'b1, "misaligned offset");
  if (NCL < 16) expect_csr(12'(12'h100 + 4 * NCL), 32'h0, 1'b1, "PART_MASK beyond CLIENTS");
  csr_write(12'h000, 32'h0, err);
  if (!err) tb_error("write to RO ID without PSLVERR");
  expect_csr(12'h000, 32'h5059_4C32, 1'b0, "ID after write");
  csr_write(12'h100, 32'hFFFF_FFFF, err);
  if (err) tb_error("PART_MASK[0] write got PSLVERR");
  expect_csr(12'h100, 32'((1 << NWAYS) - 1), 1'b0, "PART_MASK[0] bits above WAYS");
  end_check();
endtask

task t_amo_basic();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(501);
  need_clients(2, ok);
  if (!ok) return;
  store(0, line, 0, 64'h8000_0000_0000_0005);
  store(0, line, 8, 64'hFFFF_FFFF_8000_0003);
  for (int op = 0; op <= 8; op++) begin
    amo(1, line, 0, 8, op, 64'h0000_0000_0000_0007 + op, r);
    if (!r.done || r.denied) tb_error($sformatf("AMO op %0d .D not answered", op));
    amo(NCL > 2 ? 2 : 0, line, 8 + 4 * (op % 2), 4, op, 64'hFFFF_FFF0 + op, r);
    if (!r.done || r.denied) tb_error($sformatf("AMO op %0d .W not answered", op));
  end
  load(0, line, 0, v, r);
  load(0, line, 8, v, r);
  end_check();
endtask

task t_amo_shared3();
  logic ok;
  logic [63:0] v;
  op_result_t r;
  u64 line = any_line(511);
  need_clients(3, ok);
  if (!ok) return;
  store(0, line, 0, 64'h10);
  load(1, line, 0, v, r);
  load(2, line, 0, v, r);
  amo(NCL - 1, line, 0, 8, AMO_ADD, 64'h5, r);
  if (r.value != 64'h10) tb_error($sformatf("AMO on a line shared by three: old value %h", r.value));
  for (int c = 0; c < 3; c++) if (holder_state(line, c) != ST_I) tb_error($sformatf("client %0d kept the line", c));
  load(1, line, 0, v, r);
  if (v != 64'h15) tb_error($sformatf("AMO result read as %h", v));
  end_check();
endtask

// Random traffic, then reset in the middle of it, then more traffic on the empty cache
task t_reset_traffic();
  footprint_lines(48);
  stress_knobs();
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 1000000;
  tick(3000 + $urandom_range(500));
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  reset_dut(3);
  tick(NSETS / 4 + 20);
  run_random(len, 200000);
  end_check();
endtask

task run_directed(input string name, output logic found);
  found = 1'b1;
  case (name)
    "smoke": t_smoke();
    "load_miss_hit": t_load_miss_hit();
    "store_miss": t_store_miss();
    "acquire_e": t_acquire_e();
    "two_readers": t_two_readers();
    "probe_s_owned": t_probe_s_owned();
    "probe_i_fanout": t_probe_i_fanout();
    "upgrade": t_upgrade();
    "upgrade_race": t_upgrade_race();
    "release": t_release();
    "probe_cross_release": t_probe_cross_release();
    "evict_modified": t_evict_modified();
    "writeback_reread": t_writeback_reread();
    "read_after_evict": t_read_after_evict();
    "wb_forward": t_wb_forward();
    "ecc_single_bit": t_ecc_dirty_victim(1'b0);
    "ecc_double_bit_victim": t_ecc_dirty_victim(1'b1);
    "scrub_queue": t_scrub_queue();
    "scrub_walk": t_scrub_walk();
    "scrub_race": t_scrub_race();
    "fill_rresp_error": t_fill_error(1'b0);
    "fill_poison": t_fill_error(1'b1);
    "bad_opcode": t_bad_opcode();
    "probeack_no_probe": t_probeack_no_probe();
    "e_unknown_sink": t_e_unknown_sink();
    "release_not_held": t_release_not_held();
    "apb_regs": t_apb_regs();
    "amo_basic": t_amo_basic();
    "amo_shared3": t_amo_shared3();
    "reset_traffic": t_reset_traffic();
    default: found = 1'b0;
  endcase
endtask
