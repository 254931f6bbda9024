// Maintenance command tests (interface specification, registers: maintenance commands):
// clean, invalidate and flush by address, by set/way and whole cache, checked against memory
// contents and L1 states; under traffic, with partition masks changing, DONE against the
// writebacks' B, refused fields and CMO_CMD written while BUSY.

localparam logic [11:0] REG_CMO_CMD = 12'h040;
localparam logic [11:0] REG_CMO_ADDR_LO = 12'h044;
localparam logic [11:0] REG_CMO_ADDR_HI = 12'h048;
localparam logic [11:0] REG_CMO_SETWAY = 12'h04C;
localparam logic [11:0] REG_CMO_STATUS = 12'h050;
localparam int CMO_CLEAN = 0, CMO_INVAL = 1, CMO_FLUSH = 2;
localparam int SCOPE_ADDR = 0, SCOPE_SETWAY = 1, SCOPE_ALL = 2;
localparam logic [31:0] CMO_BUSY = 32'h1, CMO_DONE = 32'h2, CMO_ERROR = 32'h4;
localparam logic [31:0] IRQ_BIT_CMO_DONE = 32'h8, IRQ_BIT_CMO_ERR = 32'h10;

longint cmo_started_at;  // cycle of the last CMO_CMD write
longint cmo_done_at;  // cycle of the status read that first saw BUSY low

function logic [31:0] setway_of(input int bank, input int set, input int way);
  return (32'(bank) << 24) | (32'(way) << 16) | 32'(set);
endfunction

// Start a command: address or set/way first, then CMO_CMD
task cmo_start(input int op, input int scope, input u64 line, input logic [31:0] setway, output logic err);
  u64 addr = line << 6;
  apb_write_ok(REG_CMO_STATUS, CMO_DONE | CMO_ERROR, "CMO_STATUS clear");
  apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
  apb_write_ok(REG_CMO_ADDR_LO, addr[31:0], "CMO_ADDR_LO");
  apb_write_ok(REG_CMO_ADDR_HI, 32'(addr >> 32), "CMO_ADDR_HI");
  apb_write_ok(REG_CMO_SETWAY, setway, "CMO_SETWAY");
  csr_write(REG_CMO_CMD, 32'((scope << 2) | op), err);
  cmo_started_at = cycle;
endtask

// Poll CMO_STATUS until BUSY drops; returns the status read then
task cmo_wait(output logic [31:0] status, input int timeout);
  logic err;
  longint t0 = cycle;
  status = CMO_BUSY;
  while (status[0] && cycle - t0 < timeout) csr_read(REG_CMO_STATUS, status, err);
  cmo_done_at = cycle;
  if (status[0]) tb_error($sformatf("maintenance command still BUSY after %0d cycles", timeout));
endtask

// Run one command and check how it ended: DONE and IRQ CMO_DONE, or ERROR and IRQ CMO_ERR
task cmo_run(input int op, input int scope, input u64 line, input logic [31:0] setway, input logic want_error,
             input string what, input int timeout = 50000);
  logic [31:0] status, irq_status;
  logic err;
  cmo_start(op, scope, line, setway, err);
  if (err) tb_error($sformatf("%s: CMO_CMD write got PSLVERR with no command busy", what));
  cmo_wait(status, timeout);
  apb_read_ok(REG_IRQ_STATUS, irq_status, "IRQ_STATUS");
  if (want_error) begin
    if (status[2:1] != 2'b10 || !irq_status[4] || irq_status[3])
      tb_error($sformatf("%s: CMO_STATUS %h IRQ_STATUS %h, expected ERROR and CMO_ERR only", what, status, irq_status));
  end else if (status[2:1] != 2'b01 || !irq_status[3] || irq_status[4])
    tb_error($sformatf("%s: CMO_STATUS %h IRQ_STATUS %h, expected DONE and CMO_DONE only", what, status, irq_status));
  details = {details, $sformatf("%s_cycles=%0d ", what, cmo_done_at - cmo_started_at)};
endtask

// Memory holds the line's latest data (a clean or flush wrote it back)
function void expect_mem_latest(input u64 line, input string what);
  string why = compare_line(gold_get(line), mem_read(line), mem_poison_of(line), '1);
  if (why != "") tb_error($sformatf("%s: memory copy of line %h: %s", what, line, why));
endfunction

// Invalidate discards dirty data: the line's value is memory's again
function void gold_from_memory(input u64 line);
  gline_t g;
  g.data = mem_read(line);
  g.poison = '0;
  for (int b = 0; b < NBEATS; b++) if (mem_poison_of(line)[b] || mem_rerr_of(line)[b]) g.poison |= beat_words(b);
  gold_put(line, g);
endfunction

function void expect_state(input u64 line, input int client, input logic [1:0] st, input string what);
  if (holder_state(line, client) != st)
    tb_error($sformatf("%s: client %0d holds line %h in %s, expected %s", what, client, line,
                       st_name(holder_state(line, client)), st_name(st)));
endfunction

function void expect_writes(input u64 line, input longint since, input int n, input string what);
  if (mem_count(MEV_AW, line, since) != n)
    tb_error($sformatf("%s: %0d memory writes of line %h, expected %0d", what, mem_count(MEV_AW, line, since), line, n));
endfunction

// Reread by a client: hit (no memory read) or miss (one memory read) expected
task reread_expect(input int client, input u64 line, input logic hit, input string what);
  logic [63:0] v;
  op_result_t r;
  longint t0 = cycle;
  load(client, line, 0, v, r);
  if (mem_count(MEV_AR, line, t0) != (hit ? 0 : 1))
    tb_error($sformatf("%s: reread of line %h read memory %0d times, expected %0d", what, line,
                       mem_count(MEV_AR, line, t0), hit ? 0 : 1));
endtask

// Every B of a writeback made before DONE had arrived when DONE was seen
function void expect_no_open_writes(input string what);
  foreach (mem_writes_open[l])
    tb_error($sformatf("%s: DONE seen at %0d while the memory write of line %h has no B yet", what, cmo_done_at, l));
endfunction

// Client 0 places a line in one way: its partition mask allows only that way
task place_in_way(input int client, input u64 line, input int way, input logic dirty, input logic [63:0] v);
  logic [63:0] rv;
  op_result_t r;
  write_mask(client, 32'(1) << way);
  if (dirty) store(client, line, 8, v);
  else load(client, line, 0, rv, r);
  write_mask(client, 32'((1 << NWAYS) - 1));
endtask

// ---------------------------------------------------------------------------------------
// By address: lines M in an L1, Dirty in L2 only, clean E, shared, absent
// ---------------------------------------------------------------------------------------
task t_cmo_addr();
  u64 l_m = any_line(2001), l_d = any_line(2002), l_e = any_line(2003), l_s = any_line(2004), l_abs = any_line(2005);
  u64 f_m = any_line(2011), f_d = any_line(2012), i_m = any_line(2021), i_d = any_line(2022);
  logic [31:0] wb0, wb1;
  longint t0, probes0;
  logic [63:0] v;
  op_result_t r;
  int other = NCL - 1;
  line_data_t old_i_m = mem_read(i_m), old_i_d = mem_read(i_d);
  l1_capacity = 64;
  store(0, l_m, 0, 64'hC1EA_0000_0000_0001);
  store(0, l_d, 0, 64'hC1EA_0000_0000_0002);
  do_op(0, OP_RELEASE, l_d, r);
  load(0, l_e, 0, v, r);
  load(0, l_s, 0, v, r);
  if (NCL > 1) load(1, l_s, 0, v, r);
  store(0, f_m, 0, 64'hF105_0000_0000_0001);
  store(0, f_d, 0, 64'hF105_0000_0000_0002);
  do_op(0, OP_RELEASE, f_d, r);
  store(0, i_m, 0, 64'h1A7A_0000_0000_0001);
  store(0, i_d, 0, 64'h1A7A_0000_0000_0002);
  do_op(0, OP_RELEASE, i_d, r);
  wait_all_idle();
  tick(100);
  counter_read(CNT_WRITEBACKS, wb0);
  t0 = cycle;
  // clean: written back, stays present; the owner keeps S
  cmo_run(CMO_CLEAN, SCOPE_ADDR, l_m, 0, 1'b0, "clean_m");
  expect_mem_latest(l_m, "clean of an M line");
  expect_writes(l_m, t0, 1, "clean of an M line");
  expect_state(l_m, 0, ST_S, "clean of an M line");
  cmo_run(CMO_CLEAN, SCOPE_ADDR, l_d, 0, 1'b0, "clean_dirty");
  expect_mem_latest(l_d, "clean of an L2-dirty line");
  expect_writes(l_d, t0, 1, "clean of an L2-dirty line");
  cmo_run(CMO_CLEAN, SCOPE_ADDR, l_e, 0, 1'b0, "clean_e");
  expect_writes(l_e, t0, 0, "clean of a clean line");
  expect_state(l_e, 0, ST_S, "clean of an E line");
  cmo_run(CMO_CLEAN, SCOPE_ADDR, l_s, 0, 1'b0, "clean_s");
  expect_writes(l_s, t0, 0, "clean of a shared line");
  expect_state(l_s, 0, ST_S, "clean of a shared line");
  if (NCL > 1) expect_state(l_s, 1, ST_S, "clean of a shared line");
  // flush: written back and gone
  cmo_run(CMO_FLUSH, SCOPE_ADDR, f_m, 0, 1'b0, "flush_m");
  expect_mem_latest(f_m, "flush of an M line");
  expect_writes(f_m, t0, 1, "flush of an M line");
  expect_state(f_m, 0, ST_I, "flush of an M line");
  cmo_run(CMO_FLUSH, SCOPE_ADDR, f_d, 0, 1'b0, "flush_dirty");
  expect_mem_latest(f_d, "flush of an L2-dirty line");
  expect_writes(f_d, t0, 1, "flush of an L2-dirty line");
  probes0 = mon_probes[0];
  cmo_run(CMO_FLUSH, SCOPE_ADDR, l_abs, 0, 1'b0, "flush_absent");
  expect_writes(l_abs, t0, 0, "flush of an absent line");
  if (mon_probes[0] != probes0) tb_error("flush of an absent line sent a probe");
  // invalidate: dirty data discarded, memory untouched
  cmo_run(CMO_INVAL, SCOPE_ADDR, i_m, 0, 1'b0, "inval_m");
  cmo_run(CMO_INVAL, SCOPE_ADDR, i_d, 0, 1'b0, "inval_dirty");
  expect_writes(i_m, t0, 0, "invalidate of an M line");
  expect_writes(i_d, t0, 0, "invalidate of an L2-dirty line");
  expect_state(i_m, 0, ST_I, "invalidate of an M line");
  if (mem_read(i_m) !== old_i_m || mem_read(i_d) !== old_i_d) tb_error("invalidate changed memory");
  gold_from_memory(i_m);
  gold_from_memory(i_d);
  tick(30);
  counter_read(CNT_WRITEBACKS, wb1);
  if (wb1 - wb0 != 4) tb_error($sformatf("WRITEBACKS counted %0d, expected 4", wb1 - wb0));
  // cleaned lines stay, flushed and invalidated ones are gone
  reread_expect(other, l_m, 1'b1, "after clean");
  reread_expect(other, l_d, 1'b1, "after clean");
  reread_expect(other, f_m, 1'b0, "after flush");
  reread_expect(other, f_d, 1'b0, "after flush");
  reread_expect(other, i_m, 1'b0, "after invalidate");
  load(other, i_d, 0, v, r);
  if (v !== old_i_d[63:0]) tb_error($sformatf("invalidated line reread %h, expected the old memory value %h", v,
                                             old_i_d[63:0]));
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// By set/way: lines placed in known ways through the partition mask; an empty way; SET and
// BANK bits above the build's widths ignored; WAY >= WAYS and reserved fields end in ERROR
// with no effect
// ---------------------------------------------------------------------------------------
task t_cmo_setway();
  int bank = NBANKS - 1;
  int set = 33;
  int w1 = 1, w2 = NWAYS - 1, w_empty = 2;
  u64 l1 = line_in_set(bank, set, 0), l2 = line_in_set(bank, set, 1);
  logic [31:0] sw_high;
  longint t0, probes0;
  int other = NCL - 1;
  op_result_t r;
  l1_capacity = 64;
  place_in_way(0, l1, w1, 1'b1, 64'h5E71_0000_0000_0001);
  place_in_way(0, l2, w2, 1'b1, 64'h5E71_0000_0000_0002);
  do_op(0, OP_RELEASE, l2, r);
  wait_all_idle();
  tick(100);
  t0 = cycle;
  // SET bits at or above SET_W and BANK bits at or above BANK_BITS are ignored
  sw_high = setway_of(bank, set, w1) | ((SET_BITS < 15) ? (32'h1 << SET_BITS) : 32'h0) |
            ((BANK_BITS < 3) ? (32'h1 << (24 + BANK_BITS)) : 32'h0);
  cmo_run(CMO_CLEAN, SCOPE_SETWAY, 0, sw_high, 1'b0, "setway_clean");
  expect_mem_latest(l1, "set/way clean");
  expect_writes(l1, t0, 1, "set/way clean");
  expect_state(l1, 0, ST_S, "set/way clean");
  cmo_run(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(bank, set, w2), 1'b0, "setway_flush");
  expect_mem_latest(l2, "set/way flush");
  expect_writes(l2, t0, 1, "set/way flush");
  probes0 = mon_probes[0];
  cmo_run(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(bank, set, w_empty), 1'b0, "setway_empty");
  if (mon_probes[0] != probes0) tb_error("set/way flush of an empty way sent a probe");
  // invalidate the cleaned line after a new store: the store is discarded
  store(0, l1, 16, 64'h5E71_0000_0000_0003);
  cmo_run(CMO_INVAL, SCOPE_SETWAY, 0, setway_of(bank, set, w1), 1'b0, "setway_inval");
  expect_state(l1, 0, ST_I, "set/way invalidate");
  expect_writes(l1, t0, 1, "set/way invalidate");
  gold_from_memory(l1);
  reread_expect(other, l1, 1'b0, "after set/way invalidate");
  reread_expect(other, l2, 1'b0, "after set/way flush");
  // refused commands: every way of another set holds an M line of client 0
  begin
    int set2 = 34;
    u64 full[$];
    longint t1;
    logic [31:0] cmd_v;
    logic err;
    for (int w = 0; w < NWAYS; w++) begin
      full.push_back(line_in_set(bank, set2, w));
      place_in_way(0, full[w], w, 1'b1, 64'hF011_0000_0000_0000 + u64'(w));
    end
    wait_all_idle();
    tick(50);
    t1 = cycle;
    probes0 = mon_probes[0];
    if (NWAYS < 16) begin
      cmo_run(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(bank, set2, NWAYS), 1'b1, "way_eq_ways");
      cmo_run(CMO_INVAL, SCOPE_SETWAY, 0, setway_of(bank, set2, 15), 1'b1, "way_15");
    end else details = {details, "way_ge_ways=not_expressible "};
    cmo_start(3, SCOPE_ADDR, full[0], 0, err);  // OP 3 reserved
    cmo_wait(cmd_v, 5000);
    if (cmd_v[2:1] != 2'b10) tb_error($sformatf("reserved OP: CMO_STATUS %h, expected ERROR", cmd_v));
    cmo_start(CMO_INVAL, 3, full[1], 0, err);  // SCOPE 3 reserved
    cmo_wait(cmd_v, 5000);
    if (cmd_v[2:1] != 2'b10) tb_error($sformatf("reserved SCOPE: CMO_STATUS %h, expected ERROR", cmd_v));
    if (mon_probes[0] != probes0) tb_error($sformatf("refused commands sent %0d probes", mon_probes[0] - probes0));
    foreach (full[w]) begin
      expect_state(full[w], 0, ST_M, "refused command");
      expect_writes(full[w], t1, 0, "refused command");
    end
  end
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Whole cache, quiet: flush, then clean, then invalidate, over lines in every bank
// ---------------------------------------------------------------------------------------
task populate(input int round, ref u64 lines[$], ref logic dirty[$], input logic settle = 1'b1);
  logic [63:0] v;
  op_result_t r;
  lines = {};
  dirty = {};
  l1_capacity = 64;  // no L1 evictions: the test knows each line's state
  for (int k = 0; k < 4 * NBANKS; k++) begin
    u64 line = any_line(2100 + 64 * round + k);
    int c = k % NCL;
    lines.push_back(line);
    case (k % 4)
      0: begin
        store(c, line, 8 * (k % 8), 64'hA110_0000_0000_0000 + u64'(64 * round + k));
        dirty.push_back(1'b1);
      end
      1: begin
        store(c, line, 8 * (k % 8), 64'hA110_0000_0000_0000 + u64'(64 * round + k));
        do_op(c, OP_RELEASE, line, r);
        dirty.push_back(1'b1);
      end
      2: begin
        load(c, line, 0, v, r);
        dirty.push_back(1'b0);
      end
      default: begin
        load(c, line, 0, v, r);
        load((c + 1) % NCL, line, 0, v, r);
        dirty.push_back(1'b0);
      end
    endcase
  end
  if (!settle) return;  // under traffic: the operations above have completed, nothing more to wait for
  wait_all_idle();
  tick(100);
endtask

task t_cmo_all();
  u64 lines[$];
  logic dirty[$];
  line_data_t old[$];
  longint t0;
  logic [31:0] wb0, wb1;
  int n_dirty = 0;
  int other = NCL - 1;
  // flush
  populate(0, lines, dirty);
  counter_read(CNT_WRITEBACKS, wb0);
  t0 = cycle;
  cmo_run(CMO_FLUSH, SCOPE_ALL, 0, 0, 1'b0, "flush_all", 200000);
  foreach (lines[i]) begin
    expect_mem_latest(lines[i], "whole-cache flush");
    expect_writes(lines[i], t0, dirty[i] ? 1 : 0, "whole-cache flush");
    for (int c = 0; c < NCL; c++) expect_state(lines[i], c, ST_I, "whole-cache flush");
    if (dirty[i]) n_dirty++;
  end
  expect_no_open_writes("whole-cache flush");
  tick(30);
  counter_read(CNT_WRITEBACKS, wb1);
  if (wb1 - wb0 != 32'(n_dirty)) tb_error($sformatf("WRITEBACKS counted %0d, expected %0d", wb1 - wb0, n_dirty));
  foreach (lines[i]) if (i % 3 == 0) reread_expect(other, lines[i], 1'b0, "after whole-cache flush");
  // clean
  populate(1, lines, dirty);
  t0 = cycle;
  cmo_run(CMO_CLEAN, SCOPE_ALL, 0, 0, 1'b0, "clean_all", 200000);
  foreach (lines[i]) begin
    expect_mem_latest(lines[i], "whole-cache clean");
    expect_writes(lines[i], t0, dirty[i] ? 1 : 0, "whole-cache clean");
    for (int c = 0; c < NCL; c++)
      if (holder_state(lines[i], c) == ST_E || holder_state(lines[i], c) == ST_M)
        tb_error($sformatf("whole-cache clean: client %0d still owns line %h", c, lines[i]));
  end
  expect_no_open_writes("whole-cache clean");
  foreach (lines[i]) if (i % 3 == 0) reread_expect(other, lines[i], 1'b1, "after whole-cache clean");
  // invalidate: every store since the last clean is discarded
  populate(2, lines, dirty);
  foreach (lines[i]) old.push_back(mem_read(lines[i]));
  t0 = cycle;
  cmo_run(CMO_INVAL, SCOPE_ALL, 0, 0, 1'b0, "inval_all", 200000);
  foreach (lines[i]) begin
    expect_writes(lines[i], t0, 0, "whole-cache invalidate");
    if (mem_read(lines[i]) !== old[i]) tb_error($sformatf("whole-cache invalidate changed memory of line %h", lines[i]));
    for (int c = 0; c < NCL; c++) expect_state(lines[i], c, ST_I, "whole-cache invalidate");
    gold_from_memory(lines[i]);
  end
  foreach (lines[i]) if (i % 3 == 0) reread_expect(other, lines[i], 1'b0, "after whole-cache invalidate");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Whole-cache flush and clean under random traffic: lines no traffic touches must be
// written back and (flush) gone at DONE; the traffic stays golden
// ---------------------------------------------------------------------------------------
task t_cmo_all_traffic();
  u64 lines[$];
  logic dirty[$];
  longint t0;
  populate(3, lines, dirty);
  rand_common();
  footprint_lines(64, 64'h53_0000);
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 1000000;  // until stopped below
  tick((len > 0) ? len : 300);
  t0 = cycle;
  cmo_run(CMO_FLUSH, SCOPE_ALL, 0, 0, 1'b0, "flush_all_traffic", 400000);
  foreach (lines[i]) begin
    expect_mem_latest(lines[i], "whole-cache flush under traffic");
    for (int c = 0; c < NCL; c++) expect_state(lines[i], c, ST_I, "whole-cache flush under traffic");
    if (mem_writes_open.exists(lines[i]))
      tb_error($sformatf("whole-cache flush under traffic: DONE before the B of line %h", lines[i]));
  end
  populate(4, lines, dirty, 1'b0);
  cmo_run(CMO_CLEAN, SCOPE_ALL, 0, 0, 1'b0, "clean_all_traffic", 400000);
  foreach (lines[i]) expect_mem_latest(lines[i], "whole-cache clean under traffic");
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle(int'(max_cycles));
  end_check();
endtask

// A set/way flush of a busy way with PART_MASK writes issued between its CMO_CMD write and
// DONE; a mask write followed by a status read that still shows BUSY was in flight for sure
task flush_with_masks(input int bank, input int set, input logic [31:0] ways_rest, inout int in_flight);
  logic [31:0] status, irq_status;
  logic err;
  int writes = $urandom_range(3, 1);
  logic wrote = 1'b0;
  cmo_start(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(bank, set, $urandom_range(NWAYS - 1, 1)), err);
  if (err) tb_error("busy_way: CMO_CMD write got PSLVERR with no command busy");
  status = CMO_BUSY;
  while (status[0] && cycle - cmo_started_at < 100000) begin
    if (writes > 0) begin
      logic [31:0] m = '0;
      while ((m & ways_rest) == 0) m = 32'($urandom_range(32'hFFFF)) & ways_rest;
      write_mask($urandom_range(NCL - 1), m);  // its read-back of PART_MASK follows the write
      writes--;
      wrote = 1'b1;
    end
    csr_read(REG_CMO_STATUS, status, err);
    if (wrote && status[0]) begin
      in_flight++;
      wrote = 1'b0;
    end
  end
  cmo_done_at = cycle;
  if (status[0]) tb_error("busy_way: maintenance command still BUSY after 100000 cycles");
  apb_read_ok(REG_IRQ_STATUS, irq_status, "IRQ_STATUS");
  if (status[2:1] != 2'b01 || !irq_status[3] || irq_status[4])
    tb_error($sformatf("busy_way: CMO_STATUS %h IRQ_STATUS %h, expected DONE and CMO_DONE only", status, irq_status));
endtask

// ---------------------------------------------------------------------------------------
// Requirements corner case: set/way flushes under traffic in one set while partition masks
// change. Way 0 holds a dirty line no traffic can displace (every mask leaves way 0 out);
// its flush must write it back at DONE; flushes of the busy ways must all end with DONE, with
// one to three PART_MASK writes issued while each is in flight
// ---------------------------------------------------------------------------------------
task t_cmo_setway_mask();
  int bank = 0, set = 45;
  u64 pinned = line_in_set(bank, set, 1000);
  logic [31:0] ways_rest = 32'((1 << NWAYS) - 1) & ~32'h1;
  int flushes = 0, mask_writes = 0, masks_in_flight = 0;
  int n = 0;
  place_in_way(0, pinned, 0, 1'b1, 64'h9177_0000_0000_0001);
  for (int c = 0; c < NCL; c++) write_mask(c, ways_rest);
  rand_common();
  footprint = {};
  for (int k = 0; k < NWAYS + 3; k++) footprint.push_back(line_in_set(bank, set, k));
  for (int k = 0; k < 8; k++) footprint.push_back(any_line(2300 + k));
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 1000000;  // until stopped below
  tick(2);
  while (n < ((len > 0) ? len : 60)) begin
    if ($urandom_range(1)) begin
      logic [31:0] m = '0;
      while ((m & ways_rest) == 0) m = 32'($urandom_range(32'hFFFF)) & ways_rest;
      write_mask($urandom_range(NCL - 1), m);
      mask_writes++;
    end else begin
      flush_with_masks(bank, set, ways_rest, masks_in_flight);
      flushes++;
    end
    tick($urandom_range(60, 5));
    n++;
  end
  // the pinned line, under the same traffic
  cmo_run(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(bank, set, 0), 1'b0, "pinned_way", 100000);
  expect_mem_latest(pinned, "set/way flush of the pinned line");
  expect_state(pinned, 0, ST_I, "set/way flush of the pinned line");
  if (mem_writes_open.exists(pinned)) tb_error("set/way flush of the pinned line: DONE before its B");
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle(int'(max_cycles));
  for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  if (flushes > 0 && masks_in_flight == 0) tb_error("case not formed: no PART_MASK write landed while a flush was BUSY");
  details = {details, $sformatf("flushes=%0d mask_writes=%0d masks_in_flight=%0d ", flushes, mask_writes,
                                masks_in_flight)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// DONE only after every writeback in the buffer when the last line operation finished has
// its B: slow memory B; the flush's own writebacks, and a demand victim's writeback made
// just before the command
// ---------------------------------------------------------------------------------------
task t_cmo_done_after_b();
  int bank = NBANKS - 1, set = 52;
  u64 l_addr = any_line(2401), l_way = line_in_set(bank, set, 0), victim = line_in_set(bank, set, 1);
  u64 evictor = line_in_set(bank, set, 2);
  u64 lines[$];
  logic dirty[$];
  longint t0, t_aw;
  op_result_t r;
  mem_b_extra = 1500;
  store(0, l_addr, 0, 64'hB0B0_0000_0000_0001);
  cmo_run(CMO_FLUSH, SCOPE_ADDR, l_addr, 0, 1'b0, "by_address");
  expect_mem_latest(l_addr, "flush by address, slow B");
  expect_no_open_writes("flush by address, slow B");
  place_in_way(0, l_way, 3 % NWAYS, 1'b1, 64'hB0B0_0000_0000_0002);
  cmo_run(CMO_FLUSH, SCOPE_SETWAY, 0, setway_of(bank, set, 3 % NWAYS), 1'b0, "by_setway");
  expect_mem_latest(l_way, "flush by set/way, slow B");
  expect_no_open_writes("flush by set/way, slow B");
  populate(5, lines, dirty);
  cmo_run(CMO_FLUSH, SCOPE_ALL, 0, 0, 1'b0, "whole", 200000);
  expect_no_open_writes("whole-cache flush, slow B");
  foreach (lines[i]) expect_mem_latest(lines[i], "whole-cache flush, slow B");
  // a demand miss evicts a dirty victim; the command starts while its write waits for B
  place_in_way(0, victim, 0, 1'b1, 64'hB0B0_0000_0000_0003);
  do_op(0, OP_RELEASE, victim, r);
  wait_all_idle();
  tick(50);
  t0 = cycle;
  write_mask(0, 32'h1);
  void'(push(0, OP_LOAD, evictor));
  while (mem_first(MEV_AW, victim, t0) < 0 && cycle - t0 < 3000) tick(1);
  t_aw = mem_first(MEV_AW, victim, t0);
  if (t_aw < 0) tb_error("the victim's writeback never started");
  cmo_run(CMO_CLEAN, SCOPE_ALL, 0, 0, 1'b0, "after_victim", 200000);
  if (t_aw >= 0 && mem_last_b.exists(victim) && mem_last_b[victim] < cmo_started_at)
    tb_error("case not formed: the victim's B came before the command started");
  if (mem_writes_open.exists(victim) || !mem_last_b.exists(victim) || mem_last_b[victim] > cmo_done_at)
    tb_error($sformatf("DONE seen at %0d before the B of the demand victim written at %0d", cmo_done_at, t_aw));
  write_mask(0, 32'((1 << NWAYS) - 1));
  mem_b_extra = 0;
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// CMO_CMD written while BUSY: PSLVERR, no effect; the running command finishes as started
// ---------------------------------------------------------------------------------------
task t_cmo_busy();
  u64 lines[$];
  logic dirty[$];
  u64 keep = any_line(2501);
  logic [31:0] status, cmd_v;
  logic err;
  mem_b_extra = 800;  // the clean's writebacks keep it BUSY for this long at least
  populate(6, lines, dirty);
  store(0, keep, 0, 64'hBB5B_0000_0000_0001);
  wait_all_idle();
  tick(50);
  cmo_start(CMO_CLEAN, SCOPE_ALL, keep, 0, err);
  if (err) tb_error("CMO_CMD write got PSLVERR with no command busy");
  csr_read(REG_CMO_STATUS, status, err);
  if (!status[0]) tb_error($sformatf("CMO_STATUS %h right after a whole-cache clean started: not BUSY", status));
  csr_write(REG_CMO_CMD, 32'((SCOPE_ADDR << 2) | CMO_INVAL), err);
  if (!err) tb_error("CMO_CMD written while BUSY: no PSLVERR");
  csr_write(REG_CMO_CMD, 32'((SCOPE_ALL << 2) | CMO_INVAL), err);
  if (!err) tb_error("CMO_CMD written while BUSY: no PSLVERR");
  csr_read(REG_CMO_CMD, cmd_v, err);
  if (cmd_v[3:0] != 4'((SCOPE_ALL << 2) | CMO_CLEAN))
    tb_error($sformatf("CMO_CMD reads %h after refused writes, expected the running command %h", cmd_v,
                       (SCOPE_ALL << 2) | CMO_CLEAN));
  cmo_wait(status, 200000);
  if (status[2:1] != 2'b01) tb_error($sformatf("CMO_STATUS %h after the clean, expected DONE", status));
  tick(200);
  // neither refused invalidate ran: the cleaned line is still held and present
  expect_state(keep, 0, ST_S, "after refused invalidates");
  expect_mem_latest(keep, "whole-cache clean");
  foreach (lines[i]) if (i % 2 == 0) reread_expect(NCL - 1, lines[i], 1'b1, "after refused invalidates");
  mem_b_extra = 0;
  end_check();
endtask

task run_cmo_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "cmo_addr": t_cmo_addr();
    "cmo_setway": t_cmo_setway();
    "cmo_all": t_cmo_all();
    "cmo_all_traffic": t_cmo_all_traffic();
    "cmo_setway_mask": t_cmo_setway_mask();
    "cmo_done_after_b": t_cmo_done_after_b();
    "cmo_busy": t_cmo_busy();
    default: found = 1'b0;
  endcase
endtask
