// Error tests (included in the test runner class): error-log and IRQ semantics checked
// against the log model of tb_pkg, bad input on every port, ERR_INJECT data errors, and
// tag parity errors injected with ERR_INJECT TAG on acquires, DMA and maintenance.

localparam logic [11:0] OFF_IRQ_STATUS = 12'h020;
localparam logic [11:0] OFF_IRQ_ENABLE = 12'h024;
localparam logic [11:0] OFF_ERR_INJECT = 12'h0C0;
localparam logic [11:0] OFF_PART_MASK = 12'h100;
localparam logic [31:0] ERR_VALID = 32'h8000_0000;

function logic [11:0] elog_base(input int k);
  return (k == ELOG_CE) ? 12'h080 : 12'h0A0;
endfunction

task csr_write_strb(input logic [11:0] addr, input logic [31:0] v, input logic [3:0] strb, output logic err);
  apb_req_t q;
  q.write = 1'b1;
  q.addr = addr;
  q.wdata = v;
  q.strb = strb;
  q.opid = ++next_op_id;
  results[q.opid] = '0;
  apb_q.push_back(q);
  wait_op(q.opid, 1000);
  err = results[q.opid].value[32];
endtask

task csr_write_at(input logic [11:0] addr, input logic [31:0] v, output logic err, output longint at);
  apb_req_t q;
  q.write = 1'b1;
  q.addr = addr;
  q.wdata = v;
  q.strb = 4'hF;
  q.opid = ++next_op_id;
  results[q.opid] = '0;
  apb_q.push_back(q);
  wait_op(q.opid, 1000);
  err = results[q.opid].value[32];
  at = results[q.opid].done_cycle;  // the edge at which the register takes the write
endtask

task apb_write_ok(input logic [11:0] addr, input logic [31:0] v, input string what);
  logic err;
  csr_write(addr, v, err);
  if (err) tb_error($sformatf("APB write %s (%h) got PSLVERR", what, addr));
endtask

task apb_read_ok(input logic [11:0] addr, output logic [31:0] v, input string what);
  logic err;
  csr_read(addr, v, err);
  if (err) tb_error($sformatf("APB read %s (%h) got PSLVERR", what, addr));
endtask

// Read both logs and IRQ_STATUS and compare them with the model
task elog_check(input string what);
  logic [31:0] info, set_v, lo, hi, count, status;
  string why;
  for (int k = 0; k < 2; k++) begin
    apb_read_ok(elog_base(k) + 12'h00, info, "ERR_INFO");
    apb_read_ok(elog_base(k) + 12'h04, set_v, "ERR_SET");
    apb_read_ok(elog_base(k) + 12'h08, lo, "ERR_ADDR_LO");
    apb_read_ok(elog_base(k) + 12'h0C, hi, "ERR_ADDR_HI");
    apb_read_ok(elog_base(k) + 12'h10, count, "ERR_COUNT");
    why = elog_compare(k, info, set_v, lo, hi, count);
    if (why != "") tb_error($sformatf("%s: %s", what, why));
  end
  apb_read_ok(OFF_IRQ_STATUS, status, "IRQ_STATUS");
  why = irq_compare(status);
  if (why != "") tb_error($sformatf("%s: %s", what, why));
endtask

// Let every error made so far reach its log (at most 16 cycles after its port event)
task elog_wait();
  tick(24);
  elog_settle();
endtask

task elog_clear_all();
  for (int k = 0; k < 2; k++) begin
    apb_write_ok(elog_base(k), ERR_VALID, "ERR_INFO clear");
    apb_write_ok(elog_base(k) + 12'h10, 32'h0, "ERR_COUNT clear");
    elog_clear_info(k);
    elog_clear_count(k);
  end
  apb_write_ok(OFF_IRQ_STATUS, 32'h1F, "IRQ_STATUS clear");
  irq_clear(5'h1F);
endtask

// Non-blocking raw messages: each returns the operation id
function int push_raw_a(input int client, input u64 line, input int off, input int opcode, input int param,
                        input int size);
  op_t o = mk_op(OP_RAW_A, line, off, 8, 64'h1);
  o.raw_opcode = opcode;
  o.raw_param = param;
  o.raw_size = size;
  return op_push(client, o);
endfunction

function int push_raw_c(input int client, input u64 line, input int opcode, input int param);
  op_t o = mk_op(OP_RAW_C, line);
  o.raw_opcode = opcode;
  o.raw_param = param;
  return op_push(client, o);
endfunction

function int push_raw_e(input int client, input int sink);
  op_t o = mk_op(OP_RAW_E, 0);
  o.raw_param = sink;
  return op_push(client, o);
endfunction

function int sink_of(input int bank, input int entry);
  return (bank << GACK_BITS) | entry;
endfunction

function err_rec_t err_e(input int client, input int sink);
  err_rec_t r = err_rec(ERRK_PROTOCOL, client, (BANK_BITS > 0) ? (sink >> GACK_BITS) : 0, -1, 1'b0, 0);
  r.no_addr = 1'b1;  // interface specification: a protocol error on E has no address
  return r;
endfunction

// Check a denied answer of a raw A message: opcode and param
function void expect_denied_answer(input string what, input op_result_t r, input logic atomic);
  if (!r.done) return;
  if (!r.denied) tb_error($sformatf("%s: answer not denied", what));
  if (atomic && r.d_opcode != D_ATOMIC_ACK) tb_error($sformatf("%s: D opcode %0d, expected AtomicAck", what, r.d_opcode));
  if (!atomic && (r.d_opcode != D_GRANT || r.cap != 0))
    tb_error($sformatf("%s: D opcode %0d param %0d, expected Grant with param 0", what, r.d_opcode, r.cap));
endfunction

// ---------------------------------------------------------------------------------------
// err_burst: RRESP errors on fills in every bank at once plus tag-free protocol errors
// from several clients in the same cycles; every error is counted.
// ---------------------------------------------------------------------------------------
task t_err_burst();
  logic [63:0] v;
  op_result_t r;
  logic err;
  int ids[$];
  int fill_clients = (NCL > 1) ? NCL - 1 : 1;
  int quiet = NCL - 1;  // sends E and ProbeAck only, so no E of its own can match a raw sink
  int n_errors = 0;
  u64 first_line = line_in_set(NBANKS - 1, 7, 0);
  u64 bad_line;
  longint t_clear;
  int before_clear;

  // one RRESP error alone: the log takes its fields
  mem_rerr[first_line] = 8'(1 << (NBEATS - 1));
  load(0, first_line, 0, v, r);
  if (!r.corrupt) tb_error("GrantData of a fill with an RRESP error not corrupt");
  elog_add(err_at_line(ERRK_MEM_READ, 0, first_line));
  elog_wait();
  elog_check("one RRESP error");

  // a later error sets MORE and counts, the log keeps the first
  bad_line = any_line(601);
  raw_a(0, bad_line, 0, 5, 0, 0, r);
  expect_denied_answer("A opcode 5", r, 1'b0);
  elog_add(err_at_line(ERRK_PROTOCOL, 0, bad_line));
  elog_wait();
  elog_check("second error");

  // W1C: writing 0 keeps the log; VALID needs only its own byte strobe; COUNT clears with any strobe
  csr_write_strb(elog_base(ELOG_UE), 32'h0, 4'hF, err);
  elog_check("INFO write of 0");
  csr_write_strb(elog_base(ELOG_UE), ERR_VALID, 4'b1000, err);
  if (err) tb_error("ERR_UE_INFO W1C got PSLVERR");
  elog_clear_info(ELOG_UE);
  csr_write_strb(elog_base(ELOG_UE) + 12'h10, 32'h0, 4'b0001, err);
  if (err) tb_error("ERR_UE_COUNT clear got PSLVERR");
  elog_clear_count(ELOG_UE);
  elog_check("UE log cleared");
  csr_write_strb(OFF_IRQ_STATUS, 32'h0000_0006, 4'b0001, err);
  irq_clear(5'h06);
  elog_check("IRQ_STATUS cleared");

  // a protocol error alone fills the cleared log with its own fields
  bad_line = any_line(602);
  raw_a(NCL - 1, bad_line, 0, 7, 0, 0, r);
  expect_denied_answer("A opcode 7", r, 1'b0);
  elog_add(err_at_line(ERRK_PROTOCOL, NCL - 1, bad_line));
  elog_wait();
  elog_check("one protocol error after the clear");

  // the burst: fixed 64-cycle memory, so R beats of many banks return in the same cycles
  mem_fixed = 1'b1;
  for (int c = 0; c < NCL; c++)
    if (NCL == 1 || c == quiet) begin
      for (int b = 0; b < NBANKS; b++)
        for (int e = 0; e < 2 && e < NMSHRS; e++) begin
          ids.push_back(push_raw_e(c, sink_of(b, NMSHRS - 1 - e)));
          elog_add(err_e(c, sink_of(b, NMSHRS - 1 - e)));
          n_errors++;
        end
      for (int k = 0; k < 4; k++) begin
        u64 l = any_line(1000 + 8 * c + k);
        ids.push_back(push_raw_c(c, l, int'(C_PROBE_ACK), k % 3));
        elog_add(err_at_line(ERRK_PROTOCOL, c, l));
        n_errors++;
      end
    end
  for (int k = 0; k < 3 * NBANKS + 4; k++) begin
    int b = k % NBANKS;
    int c = k % fill_clients;
    u64 l = line_in_set(b, 20 + 3 * (k / NBANKS), 1);
    mem_rerr[l] = 8'(1 << (k % NBEATS));
    ids.push_back(push(c, OP_LOAD, l, 8 * (k % 8)));
    elog_add(err_at_line(ERRK_MEM_READ, c, l));
    n_errors++;
  end
  for (int c = 0; c < NCL; c++)
    for (int opc = 3; opc < 8; opc++) begin
      u64 l = any_line(1200 + 8 * c + opc);
      ids.push_back(push_raw_a(c, l, 0, opc, opc, 0));
      elog_add(err_at_line(ERRK_PROTOCOL, c, l));
      n_errors++;
    end
  foreach (ids[i]) wait_op(ids[i]);
  elog_wait();
  elog_spread(ELOG_UE);  // one client's A messages pass in different cycles
  elog_check($sformatf("burst of %0d errors", n_errors));

  // COUNT cleared in the middle of a stream of errors: errors sent after the write must
  // count, errors answered more than 16 cycles before it must not
  ids = {};
  for (int c = 0; c < NCL; c++)
    for (int k = 0; k < 24; k++) ids.push_back(push_raw_a(c, any_line(1400 + 32 * c + k), 0, 3 + k % 5, 0, 0));
  tick(6);
  csr_write_at(elog_base(ELOG_UE) + 12'h10, 32'h0, err, t_clear);
  elog_clear_count(ELOG_UE);
  before_clear = 0;
  foreach (ids[i]) begin
    wait_op(ids[i]);
    if (results[ids[i]].issue_cycle >= t_clear) elog_add(err_at_line(ERRK_PROTOCOL, 0, 0));
    else begin
      before_clear++;
      if (results[ids[i]].done_cycle + 17 >= t_clear) elog_add_maybe(ERRK_PROTOCOL);
    end
  end
  if (before_clear == 0 || before_clear == ids.size())
    tb_error($sformatf("COUNT clear did not fall inside the stream (%0d of %0d before it)", before_clear,
                       ids.size()));
  elog_wait();
  elog_check("COUNT cleared during errors");

  // irq_o is IRQ_STATUS & IRQ_ENABLE, from the registers
  tick(2);
  if (mon_irq) tb_error("irq_o high with IRQ_ENABLE 0");
  apb_write_ok(OFF_IRQ_ENABLE, 32'h1, "IRQ_ENABLE CE only");
  tick(2);
  if (mon_irq) tb_error("irq_o high with only CE enabled and no CE logged");
  apb_write_ok(OFF_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE all");
  tick(2);
  if (!mon_irq) tb_error("irq_o low with UE and PROTOCOL pending and enabled");
  apb_write_ok(OFF_IRQ_STATUS, 32'h1F, "IRQ_STATUS clear");
  irq_clear(5'h1F);
  tick(2);
  if (mon_irq) tb_error("irq_o high after IRQ_STATUS was cleared");
  elog_check("IRQ cleared");
  apb_write_ok(OFF_IRQ_ENABLE, 32'h0, "IRQ_ENABLE off");
  mem_fixed = 1'b0;
  details = $sformatf("errors=%0d ", n_errors);
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// err_bad_inputs: each client protocol error of the specification's table, on a line
// Modified in another client, under random traffic; the answer is as defined, the error is
// counted once and nothing else changes.
// ---------------------------------------------------------------------------------------
task start_traffic(input int quiet);
  footprint_lines(32, 64'h20_0000);
  l1_capacity = 64;  // held test lines are never capacity victims
  for (int c = 0; c < NCL; c++) begin
    rnd_issue_pct[c] = 30;
    rnd_ops[c] = (c == quiet) ? 0 : 1000000;
  end
endtask

task stop_traffic();
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle();
endtask

task t_err_bad_inputs();
  op_result_t r;
  int id;
  int sender = NCL - 1;
  int holder = 0;
  int n_errors = 0;
  u64 target = any_line(801);
  logic [63:0] value = 64'hB0B0_CAFE_0000_0001;
  logic [63:0] v;
  e_delay_max = 2;

  if (NCL > 1) begin
    // E from the wrong client: the sink of another client's grant whose E is still delayed
    logic done_row = 1'b0;
    int old_delay = e_delay_max;
    e_delay_max = 2000;
    for (int k = 0; k < 6 && !done_row; k++) begin
      u64 line = any_line(850 + k);
      longint e_before = mon_e_count[holder];
      int sink;
      load(holder, line, 0, v, r);
      tick(2);  // the port monitor has seen the last beat
      sink = int'(mon_last_sink[holder]);
      if (mon_e_count[holder] != e_before) continue;  // its E went already: try another line
      id = push_raw_e(sender, sink);
      wait_op(id);
      if (mon_e_count[holder] != e_before) continue;
      done_row = 1'b1;
      elog_add(err_e(sender, sink));
      n_errors++;
      // the holder's own E must still free its entry: no second error, and H2 holds for the next probe
      id = push(sender, OP_LOAD, line);
      wait_op(id, 10000);
      elog_wait();
      elog_check("E from the wrong client");
    end
    if (!done_row) tb_error("no grant with a delayed E was found for the wrong-client E case");
    e_delay_max = old_delay;
    wait_all_idle();
  end

  if (NCL > 1) begin
    store(holder, target, 0, value);
    start_traffic(sender);
  end else store(0, target, 0, value);

  // A channel: reserved opcodes, bad AcquireM param, bad atomics
  for (int opc = 3; opc < 8; opc++) begin
    raw_a(sender, target, 8 * opc, opc, opc, opc % 4, r);
    expect_denied_answer($sformatf("A opcode %0d", opc), r, 1'b0);
    elog_add(err_at_line(ERRK_PROTOCOL, sender, target));
    n_errors++;
    elog_wait();
  end
  for (int p = 2; p < 16; p += 3) begin
    raw_a(sender, target, 0, int'(A_ACQUIRE_M), p, 0, r);
    expect_denied_answer($sformatf("AcquireM param %0d", p), r, 1'b0);
    elog_add(err_at_line(ERRK_PROTOCOL, sender, target));
    n_errors++;
  end
  for (int p = 9; p < 16; p += 2) begin
    raw_a(sender, target, 8, int'(A_ATOMIC), p, 3, r);
    expect_denied_answer($sformatf("Atomic param %0d", p), r, 1'b1);
    elog_add(err_at_line(ERRK_PROTOCOL, sender, target));
    n_errors++;
  end
  for (int sz = 0; sz < 2; sz++) begin
    raw_a(sender, target, 16, int'(A_ATOMIC), AMO_ADD, sz, r);
    expect_denied_answer($sformatf("Atomic size %0d", sz), r, 1'b1);
    elog_add(err_at_line(ERRK_PROTOCOL, sender, target));
    n_errors++;
  end
  for (int off = 1; off < 8; off++) begin
    logic dbl = off >= 4 || off % 2 == 0;
    raw_a(sender, target, 24 + off, int'(A_ATOMIC), AMO_SWAP, dbl ? 3 : 2, r);
    expect_denied_answer($sformatf("misaligned Atomic %s at +%0d", dbl ? ".D" : ".W", off), r, 1'b1);
    elog_add(err_at_line(ERRK_PROTOCOL, sender, target));
    n_errors++;
  end
  elog_wait();
  elog_check("bad A messages");

  // C channel: ProbeAck and ProbeAckData with no probe open, Release and ReleaseData of a line not held
  if (NCL > 1) begin
    for (int p = 0; p < 3; p++) begin
      id = push_raw_c(sender, target, int'(C_PROBE_ACK), p);
      wait_op(id);
      elog_add(err_at_line(ERRK_PROTOCOL, sender, target));
      n_errors++;
    end
    id = push_raw_c(sender, target, int'(C_PROBE_ACK_DATA), ST_M);  // its data must be discarded
    wait_op(id);
    elog_add(err_at_line(ERRK_PROTOCOL, sender, target));
    n_errors++;
    for (int k = 0; k < 3; k++) begin
      id = push_raw_c(sender, target, (k == 2) ? int'(C_RELEASE_DATA) : int'(C_RELEASE), (k == 2) ? ST_M : ST_S + k);
      wait_op(id);
      if (!results[id].done || results[id].d_opcode != D_RELEASE_ACK)
        tb_error("Release of a line not held: no ReleaseAck");
      elog_add(err_at_line(ERRK_PROTOCOL, sender, target));
      n_errors++;
    end
    elog_wait();
    elog_check("bad C messages");
  end

  // E channel: unused sinks (or another client's grant: also dropped); the sender has no grants
  for (int b = 0; b < NBANKS; b++) begin
    int sink = sink_of(b, (b * 5 + 3) % NMSHRS);
    if (NCL == 1) wait_all_idle();
    id = push_raw_e(sender, sink);
    wait_op(id);
    elog_add(err_e(sender, sink));
    n_errors++;
  end
  elog_wait();
  elog_check("bad E messages");

  stop_traffic();
  if (NCL > 1 && holder_state(target, holder) != ST_M)
    tb_error($sformatf("holder of the target line is %s after the bad messages, expected M",
                       st_name(holder_state(target, holder))));
  load(sender, target, 0, v, r);
  if (v != value) tb_error($sformatf("target line reads %h after the bad messages, expected %h", v, value));
  elog_wait();
  elog_check("after the bad messages");
  details = $sformatf("errors=%0d ", n_errors);
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// err_dma_bad: DMA bursts the specification refuses (SLVERR, no access), under client traffic
// ---------------------------------------------------------------------------------------
task t_err_dma_bad();
  int ids[$];
  dma_cmd_t c;
  int n = 0;
  longint writes0;
  // addr, len, size, burst: INCR over 4 KiB, WRAP of 3 beats, WRAP unaligned, FIXED of 17, burst 3, size > 4
  u64 addrs[8] = '{64'h3_0FC0, 64'h3_1000, 64'h3_1004, 64'h3_2000, 64'h3_3000, 64'h3_4000, 64'h3_5000, 64'h3_6000};
  int lens[8] = '{7, 2, 3, 16, 1, 0, 1, 0};
  int sizes[8] = '{4, 4, 4, 2, 4, 5, 6, 7};
  int bursts[8] = '{1, 2, 2, 0, 3, 1, 1, 1};
  start_traffic(-1);
  tick(200);
  writes0 = mon_mem_writes;
  for (int k = 0; k < 16; k++) begin
    int id = ++next_op_id;
    int j = k % 8;
    c = '0;
    c.write = k >= 8;
    c.id = 4'(k);
    c.addr = addrs[j];
    c.len = 8'(lens[j]);
    c.size = 3'(sizes[j]);
    c.burst = 2'(bursts[j]);
    c.data_seed = k;
    c.opid = id;
    results[id] = '0;
    dma_q.push_back(c);
    ids.push_back(id);
    begin
      err_rec_t e = err_rec(ERRK_PROTOCOL, -1, -1, -1, 1'b0, 0);
      e.source = 3;  // DMA port
      elog_add(e);
    end
    n++;
  end
  foreach (ids[i]) begin
    wait_op(ids[i], 5000);
    if (results[ids[i]].done && results[ids[i]].value[1:0] != RESP_SLVERR)
      tb_error($sformatf("bad DMA burst %0d answered %0d, expected SLVERR", i, results[ids[i]].value[1:0]));
  end
  stop_traffic();
  foreach (mon_mem_write_lines[i])
    if (i >= writes0 && mon_mem_write_lines[i] >= 64'h3_0FC0 >> 6 && mon_mem_write_lines[i] <= 64'h3_6000 >> 6)
      tb_error($sformatf("memory write of line %h after a refused DMA burst", mon_mem_write_lines[i]));
  elog_wait();
  elog_check("refused DMA bursts");
  details = $sformatf("bursts=%0d ", n);
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// err_apb_bad: unmapped, misaligned and read-only accesses under traffic: PSLVERR, read
// data 0, no effect; strobes; reserved bits
// ---------------------------------------------------------------------------------------
task t_err_apb_bad();
  logic [31:0] v, snap[$], now;
  logic err;
  logic [11:0] rw_regs[$];
  logic [11:0] bad_offs[$];
  logic [11:0] ro_regs[$];
  logic [31:0] ways_mask = 32'((1 << NWAYS) - 1);
  start_traffic(-1);
  rw_regs = '{12'h010, 12'h014, 12'h018, 12'h024, 12'h044, 12'h048, 12'h04C, OFF_ERR_INJECT};
  for (int c = 0; c < NCL; c++) rw_regs.push_back(OFF_PART_MASK + 12'(4 * c));
  // give the RW registers values of their own first
  apb_write_ok(12'h014, 32'h0000_0009, "PF_THRESHOLD");
  apb_write_ok(12'h018, 32'h0000_1234, "SCRUB_INTERVAL");
  apb_write_ok(12'h044, 32'h1234_5640, "CMO_ADDR_LO");
  apb_write_ok(12'h04C, 32'h0001_0002, "CMO_SETWAY");
  for (int c = 0; c < NCL; c++) apb_write_ok(OFF_PART_MASK + 12'(4 * c), 32'(c + 1) & ways_mask, "PART_MASK");
  foreach (rw_regs[i]) begin
    apb_read_ok(rw_regs[i], v, "RW register");
    snap.push_back(v);
  end
  bad_offs = '{12'h01C, 12'h028, 12'h030, 12'h054, 12'h07C, 12'h094, 12'h098, 12'h0B4, 12'h0BC, 12'h0C4,
               12'h0FC, 12'h220, 12'h400, 12'hFFC, 12'h101, 12'h102, 12'h103, 12'h011, 12'h026, 12'h0C1};
  if (NCL < 16) bad_offs.push_back(OFF_PART_MASK + 12'(4 * NCL));
  foreach (bad_offs[i]) begin
    csr_read(bad_offs[i], v, err);
    if (!err || v != 0) tb_error($sformatf("APB read of bad offset %h: data %h pslverr %0d, expected 0 and 1",
                                           bad_offs[i], v, err));
    csr_write(bad_offs[i], 32'hFFFF_FFFF, err);
    if (!err) tb_error($sformatf("APB write of bad offset %h without PSLVERR", bad_offs[i]));
  end
  ro_regs = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h084, 12'h088, 12'h08C, 12'h0A4, 12'h0A8, 12'h0AC};
  foreach (ro_regs[i]) begin
    logic [31:0] old_v;
    apb_read_ok(ro_regs[i], old_v, "RO register");
    csr_write(ro_regs[i], ~old_v, err);
    if (!err) tb_error($sformatf("APB write of RO offset %h without PSLVERR", ro_regs[i]));
    apb_read_ok(ro_regs[i], v, "RO register");
    if (v != old_v) tb_error($sformatf("RO offset %h changed from %h to %h by a write", ro_regs[i], old_v, v));
  end
  foreach (rw_regs[i]) begin
    apb_read_ok(rw_regs[i], now, "RW register");
    if (now != snap[i]) tb_error($sformatf("RW offset %h changed from %h to %h by refused accesses", rw_regs[i],
                                           snap[i], now));
  end
  // strobes: only bytes with a strobe change
  csr_write_strb(OFF_PART_MASK, 32'hFFFF_FF05, 4'b0001, err);
  apb_read_ok(OFF_PART_MASK, v, "PART_MASK[0]");
  if (v != ((32'h0000_0105 & ways_mask & 32'h0000_00FF) | (snap[8] & 32'h0000_FF00)))
    tb_error($sformatf("PART_MASK[0] after a byte-0 write of 05: %h (was %h)", v, snap[8]));
  csr_write_strb(12'h018, 32'h0000_AB00, 4'b0010, err);
  apb_read_ok(12'h018, v, "SCRUB_INTERVAL");
  if (v != 32'h0000_AB34) tb_error($sformatf("SCRUB_INTERVAL after a byte-1 write of AB: %h, expected 0000ab34", v));
  // reserved bits read 0
  apb_write_ok(12'h010, 32'hFFFF_FFFC, "CTRL");  // enables stay off
  apb_read_ok(12'h010, v, "CTRL");
  if (v != 0) tb_error($sformatf("CTRL reserved bits read %h", v));
  apb_write_ok(12'h014, 32'hFFFF_FFFF, "PF_THRESHOLD");
  apb_read_ok(12'h014, v, "PF_THRESHOLD");
  if (v != 32'h3F) tb_error($sformatf("PF_THRESHOLD all ones reads %h, expected 3f", v));
  apb_write_ok(12'h024, 32'hFFFF_FFE0, "IRQ_ENABLE");
  apb_read_ok(12'h024, v, "IRQ_ENABLE");
  if (v != 0) tb_error($sformatf("IRQ_ENABLE reserved bits read %h", v));
  apb_write_ok(12'h044, 32'hFFFF_FFFF, "CMO_ADDR_LO");
  apb_read_ok(12'h044, v, "CMO_ADDR_LO");
  if (v != 32'hFFFF_FFC0) tb_error($sformatf("CMO_ADDR_LO all ones reads %h, expected ffffffc0", v));
  apb_write_ok(12'h048, 32'hFFFF_FFFF, "CMO_ADDR_HI");
  apb_read_ok(12'h048, v, "CMO_ADDR_HI");
  if (v != 32'((u64'(1) << (ABITS - 32)) - 1)) tb_error($sformatf("CMO_ADDR_HI all ones reads %h", v));
  apb_write_ok(12'h04C, 32'hFFFF_FFFF, "CMO_SETWAY");
  apb_read_ok(12'h04C, v, "CMO_SETWAY");
  if ((v & 32'hF8F0_8000) != 0) tb_error($sformatf("CMO_SETWAY reserved bits read %h", v));
  for (int c = 0; c < NCL; c++) begin
    apb_write_ok(OFF_PART_MASK + 12'(4 * c), 32'hFFFF_FFFF, "PART_MASK");
    apb_read_ok(OFF_PART_MASK + 12'(4 * c), v, "PART_MASK");
    if (v != ways_mask) tb_error($sformatf("PART_MASK[%0d] all ones reads %h, expected %h", c, v, ways_mask));
  end
  apb_write_ok(OFF_ERR_INJECT, 32'hFFFF_F8FE, "ERR_INJECT disarmed");  // ARM = 0: nothing injected
  apb_read_ok(OFF_ERR_INJECT, v, "ERR_INJECT");
  // DOUBLE, TAG, BANK and WAY keep what was written; ARM is 0 and reserved bits read 0
  if (v != 32'h000F_0006) tb_error($sformatf("ERR_INJECT reads %h after writing fffff8fe, expected 000f0006", v));
  apb_write_ok(OFF_ERR_INJECT, 32'h0, "ERR_INJECT");
  stop_traffic();
  elog_check("after refused APB accesses");  // APB errors are not logged
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// ERR_INJECT helpers: a flip placed in a known beat write
// ---------------------------------------------------------------------------------------
task inject_arm(input int bank, input logic dbl);
  apb_write_ok(OFF_ERR_INJECT, 32'(1 | (dbl << 1) | (bank << 8)), "ERR_INJECT arm");
endtask

task inject_armed(output logic armed);
  logic [31:0] v;
  apb_read_ok(OFF_ERR_INJECT, v, "ERR_INJECT");
  armed = v[0];
endtask

// A released dirty line takes the flip; the next read corrects it and logs one CE
task inject_released(input int bank, input int set, input int k, input int writer, output u64 line);
  logic [63:0] v;
  op_result_t r;
  logic armed;
  line = line_in_set(bank, set, k);
  store(writer, line, 8, 64'h5C5C_0000 + u64'(k));
  tick(100);  // nothing else is written in the bank from here
  inject_arm(bank, 1'b0);
  inject_armed(armed);
  if (!armed) tb_error("ERR_INJECT does not read ARM = 1 after arming an idle bank");
  do_op(writer, OP_RELEASE, line, r);
  tick(10);
  inject_armed(armed);
  if (armed) tb_error($sformatf("ERR_INJECT still armed after a ReleaseData into bank %0d", bank));
endtask

// ---------------------------------------------------------------------------------------
// Tag parity (interface specification, registers: ERR_INJECT TAG and WAY; errors): a flip
// stored by the first tag-row write in the bank after arming, read as a parity error in WAY
// until the row is written again. A hit is served when its own way's parity is good; a miss
// is denied when any way of the set is bad; a denied request changes nothing.
// ---------------------------------------------------------------------------------------
localparam logic [31:0] INJ_ARM = 32'h1, INJ_TAG = 32'h4;

task inject_tag_arm(input int bank, input int way);
  apb_write_ok(OFF_ERR_INJECT, INJ_ARM | INJ_TAG | 32'(bank << 8) | 32'(way << 16), "ERR_INJECT tag arm");
endtask

// The line is placed in the way by client 0 (partition mask), then released: in L2, no holder
task place_released(input u64 line, input int way, input logic dirty, input logic [63:0] v);
  op_result_t r;
  place_in_way(0, line, way, dirty, v);
  do_op(0, OP_RELEASE, line, r);
endtask

// With the bank quiet, arm TAG for `way` and make one tag-row write on `trigger`, a line of
// the same set in another way: a hit by `client`, or (by_release) the Release of the line
// the client holds. ARM must read 1 before (for an existing way) and 0 after.
task tag_flip(input int way, input u64 trigger, input int client, input logic by_release = 1'b0);
  logic [31:0] v;
  logic [63:0] d;
  op_result_t r;
  wait_all_idle();
  tick(100);
  inject_tag_arm(bank_of(trigger), way);
  apb_read_ok(OFF_ERR_INJECT, v, "ERR_INJECT");
  // a WAY >= WAYS flips nothing; whether its arm is dropped at once or by the row write is not fixed
  if (way < NWAYS && (!v[0] || !v[2] || int'(v[19:16]) != way))
    tb_error($sformatf("ERR_INJECT reads %h after a tag arm of way %0d", v, way));
  if (by_release) do_op(client, OP_RELEASE, trigger, r);  // its directory update is the row write
  else begin
    load(client, trigger, 0, d, r);  // a hit: its PLRU and directory update is the row write
    if (r.denied) tb_error($sformatf("hit of line %h that writes the row for the flip denied", trigger));
  end
  tick(20);
  apb_read_ok(OFF_ERR_INJECT, v, "ERR_INJECT");
  if (v[0]) tb_error($sformatf("ERR_INJECT %h still armed after a tag-row write in bank %0d", v, bank_of(trigger)));
endtask

// The UE log's first error is TAG_PARITY in (bank, set, way), from SOURCE (-1: not checked)
task expect_tag_log(input int bank, input int set, input int way, input string what, input int source = 0);
  logic [31:0] info, set_v;
  apb_read_ok(elog_base(ELOG_UE), info, "ERR_UE_INFO");
  apb_read_ok(elog_base(ELOG_UE) + 12'h04, set_v, "ERR_UE_SET");
  if (!info[31] || int'(info[3:0]) != ERRK_TAG_PARITY || int'(info[10:8]) != bank ||
      (source >= 0 && int'(info[13:12]) != source) ||
      int'(info[19:16]) != way || int'(set_v[14:0]) != set)
    tb_error($sformatf("%s: UE INFO %h SET %h, expected TAG_PARITY from bank %0d, set %0d, way %0d", what, info, set_v,
                       bank, set, way));
endtask

function err_rec_t tag_err(input int client, input u64 line);
  return err_rec(ERRK_TAG_PARITY, client, bank_of(line), set_of(line), 1'b0, 0);
endfunction

// err_tag_acquire: a hit on the bad way is denied, a miss into the set is denied, a hit on
// another way of the set is served and its row write clears the error: the bad way and the
// miss are then served. A WAY >= WAYS disarms with no flip.
task t_err_tag_acquire();
  int bank = NBANKS - 1, set = 20;
  int way_bad = 1, way_trig = 2, way_hit = 3;
  u64 bad = line_in_set(bank, set, 0), trig = line_in_set(bank, set, 1), hit = line_in_set(bank, set, 2);
  u64 miss = line_in_set(bank, set, 3);
  int obs = NCL - 1;
  logic [63:0] v;
  logic [31:0] status;
  op_result_t r;
  place_released(bad, way_bad, 1'b1, 64'h7A60_0000_0000_0001);
  place_released(trig, way_trig, 1'b0, 0);
  place_released(hit, way_hit, 1'b0, 0);
  apb_write_ok(OFF_IRQ_ENABLE, 32'h2, "IRQ_ENABLE UE");
  tag_flip(way_bad, trig, 0);
  expect_denied = 1'b1;
  load(obs, bad, 0, v, r);
  expect_denied_answer("hit on the way with bad parity", r, 1'b0);
  elog_add(tag_err(obs, bad));
  elog_wait();
  elog_check("hit on the bad way");
  expect_tag_log(bank, set, way_bad, "hit on the bad way");
  tick(2);
  if (!mon_irq) tb_error("irq_o low with a TAG_PARITY error logged and UE enabled");
  load(obs, miss, 0, v, r);
  expect_denied_answer("miss into the set with a bad way", r, 1'b0);
  elog_add(tag_err(obs, miss));
  expect_denied = 1'b0;
  elog_wait();
  elog_spread(ELOG_UE);
  elog_check("miss into the set");
  expect_tag_log(bank, set, way_bad, "miss into the set (the log keeps the first)");
  // a hit on a good way of the set is served; its row write clears the bad parity
  load(obs, hit, 0, v, r);
  if (r.denied) tb_error("hit on a good way of a set with a bad way denied");
  do_op(obs, OP_DROP, hit, r);
  elog_wait();
  elog_check("hit on a good way");
  load(obs, bad, 8, v, r);
  if (r.denied) tb_error("hit on the flipped way after the row was written again denied");
  load(obs, miss, 0, v, r);
  if (r.denied) tb_error("miss into the set after the row was written again denied");
  elog_wait();
  elog_check("after the row was written again");
  // WAY >= WAYS: the next row write disarms and flips nothing
  if (NWAYS < 16) begin
    tag_flip(NWAYS, hit, 0);
    for (int k = 0; k < 3; k++) begin
      load(obs, line_in_set(bank, set, k), 16, v, r);
      if (r.denied) tb_error($sformatf("line %0d of the set denied after a tag arm with WAY = WAYS", k));
    end
    elog_wait();
    elog_check("tag arm with WAY = WAYS");
  end
  apb_write_ok(OFF_IRQ_ENABLE, 32'h0, "IRQ_ENABLE off");
  end_check();
endtask

// err_tag_dma: DMA reads and writes of the line in the bad way get SLVERR (every read beat,
// B) and change nothing; a DMA read of another way of the set is served; after the row is
// written again the line reads and writes OKAY
task t_err_tag_dma();
  int bank = NBANKS - 1, set = 21;
  int way_bad = 1, way_trig = 2, way_hit = 3;
  u64 bad = line_in_set(bank, set, 0), trig = line_in_set(bank, set, 1), hit = line_in_set(bank, set, 2);
  int obs = NCL - 1;
  int ids[$];
  logic [63:0] v;
  op_result_t r;
  place_released(bad, way_bad, 1'b1, 64'h7A61_0000_0000_0001);
  place_released(trig, way_trig, 1'b0, 0);
  place_released(hit, way_hit, 1'b0, 0);
  tag_flip(way_bad, trig, 0);
  dma_parity_lines[bad] = 1'b1;
  ids.push_back(dma_read_cmd(1, bad << 6, 4, 4, DMA_INCR));
  dma_wait(ids[0], "DMA read of the bad way");
  ids.push_back(dma_push(1, 2, bad << 6, 4, 4, DMA_INCR, 77));
  dma_wait(ids[1], "DMA write of the bad way");
  ids.push_back(dma_push(1, 3, (bad << 6) + 8, 1, 2, DMA_INCR, 78));
  dma_wait(ids[2], "DMA partial write of the bad way");
  dma_expect_resp(ids[0], RESP_SLVERR, "DMA read of the bad way");
  dma_expect_resp(ids[1], RESP_SLVERR, "DMA write of the bad way");
  dma_expect_resp(ids[2], RESP_SLVERR, "DMA partial write of the bad way");
  if (results[ids[0]].value[63:32] != 4)
    tb_error($sformatf("DMA read of the bad way: %0d SLVERR beats of 4", results[ids[0]].value[63:32]));
  for (int k = 0; k < 3; k++) elog_add(tag_err(-1, bad));
  elog_wait();
  elog_spread(ELOG_UE);
  elog_check("DMA operations on the bad way");
  expect_tag_log(bank, set, way_bad, "DMA operations on the bad way", -1);
  dma_parity_lines.delete(bad);
  // another way of the set: served
  ids.push_back(dma_read_cmd(4, hit << 6, 4, 4, DMA_INCR));
  dma_wait(ids[3], "DMA read of a good way");
  dma_expect_resp(ids[3], RESP_OKAY, "DMA read of a good way");
  // a client hit on a good way writes the row: the line reads and writes OKAY again
  load(obs, hit, 0, v, r);
  if (r.denied) tb_error("hit on a good way of a set with a bad way denied");
  ids.push_back(dma_read_cmd(5, bad << 6, 4, 4, DMA_INCR));
  dma_wait(ids[4], "DMA read after the row was written again");
  dma_expect_resp(ids[4], RESP_OKAY, "DMA read after the row was written again");
  ids.push_back(dma_push(1, 6, bad << 6, 4, 4, DMA_INCR, 79));
  dma_wait(ids[5], "DMA write after the row was written again");
  dma_expect_resp(ids[5], RESP_OKAY, "DMA write after the row was written again");
  elog_wait();
  elog_check("after the row was written again");
  end_check();
endtask

// err_tag_cmo: a clean or flush by address of the line in the bad way ends with ERROR, logs
// TAG_PARITY and writes nothing back; a clean of another way of the set ends DONE and its
// row write clears the error, so the flush then writes the line back. A whole-cache clean
// that meets a bad way ends with ERROR but still cleans every other line.
task t_err_tag_cmo();
  int bank = NBANKS - 1, set = 22, set2 = 24;
  int way_bad = 1, way_trig = 2;
  u64 bad = line_in_set(bank, set, 0), trig = line_in_set(bank, set, 1);
  u64 bad2 = line_in_set(bank, set2, 0), trig2 = line_in_set(bank, set2, 1);
  u64 lines[$];
  logic dirty[$];
  line_data_t mem_bad;
  longint t0;
  logic [31:0] v;
  op_result_t r;
  place_released(bad, way_bad, 1'b1, 64'h7A62_0000_0000_0001);
  place_released(trig, way_trig, 1'b1, 64'h7A62_0000_0000_0002);
  tag_flip(way_bad, trig, 0);  // client 0 now holds trig (E of a Dirty line)
  mem_bad = mem_read(bad);
  t0 = cycle;
  cmo_run(CMO_FLUSH, SCOPE_ADDR, bad, 0, 1'b1, "flush_bad_way");
  elog_add(tag_err(-1, bad));
  cmo_run(CMO_CLEAN, SCOPE_ADDR, bad, 0, 1'b1, "clean_bad_way");
  elog_add(tag_err(-1, bad));
  apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
  elog_wait();
  elog_spread(ELOG_UE);
  elog_check("maintenance by address on the bad way");
  expect_tag_log(bank, set, way_bad, "maintenance by address on the bad way");
  expect_writes(bad, t0, 0, "maintenance by address on the bad way");
  if (mem_read(bad) !== mem_bad) tb_error("maintenance on the bad way changed memory");
  // a clean of the trigger line (good way) is served; its row write clears the bad parity
  cmo_run(CMO_CLEAN, SCOPE_ADDR, trig, 0, 1'b0, "clean_good_way");
  expect_mem_latest(trig, "clean of a good way");
  cmo_run(CMO_FLUSH, SCOPE_ADDR, bad, 0, 1'b0, "flush_after_rewrite");
  expect_mem_latest(bad, "flush after the row was written again");
  expect_writes(bad, t0, 1, "flush after the row was written again");
  apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
  elog_wait();
  elog_check("after the row was written again");
  // whole cache: the bad way's line operation fails, the others go on. The other line of the
  // set is Clean with no holder after the Release that makes the flip, so the clean has
  // nothing to write in that row
  place_released(bad2, way_bad, 1'b1, 64'h7A62_0000_0000_0003);
  place_in_way(0, trig2, way_trig, 1'b0, 0);
  tag_flip(way_bad, trig2, 0, 1'b1);
  populate(7, lines, dirty);
  elog_clear_all();
  mem_bad = mem_read(bad2);
  t0 = cycle;
  cmo_run(CMO_CLEAN, SCOPE_ALL, 0, 0, 1'b1, "clean_all_bad_way", 200000);
  elog_add(tag_err(-1, bad2));
  apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
  foreach (lines[i]) begin
    expect_mem_latest(lines[i], "whole-cache clean past a bad way");
    expect_writes(lines[i], t0, dirty[i] ? 1 : 0, "whole-cache clean past a bad way");
  end
  expect_writes(bad2, t0, 0, "whole-cache clean past a bad way");
  if (mem_read(bad2) !== mem_bad) tb_error("whole-cache clean wrote the line of the bad way");
  elog_wait();
  elog_check("whole-cache clean past a bad way");
  expect_tag_log(bank, set2, way_bad, "whole-cache clean past a bad way");
  // a hit on the other way writes the row; the bad way's line is then flushed
  begin
    logic [63:0] d;
    load(NCL - 1, trig2, 0, d, r);
    if (r.denied) tb_error("hit on a good way of a set with a bad way denied");
  end
  cmo_run(CMO_FLUSH, SCOPE_ADDR, bad2, 0, 1'b0, "flush2_after_rewrite");
  expect_mem_latest(bad2, "flush after the row was written again");
  apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
  elog_wait();
  elog_check("end");
  end_check();
endtask

task run_error_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "err_burst": t_err_burst();
    "err_bad_inputs": t_err_bad_inputs();
    "err_dma_bad": t_err_dma_bad();
    "err_apb_bad": t_err_apb_bad();
    "err_tag_acquire": t_err_tag_acquire();
    "err_tag_dma": t_err_tag_dma();
    "err_tag_cmo": t_err_tag_cmo();
    default: found = 1'b0;
  endcase
endtask
