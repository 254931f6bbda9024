// Error tests (included in the test runner class): error-log and IRQ semantics checked
// against the log model of tb_pkg, bad input on every port, and ERR_INJECT data errors.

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
  if (v[0] || !v[1] || (v & 32'hFFFF_F8FC) != 0) tb_error($sformatf("ERR_INJECT reads %h after writing fffff8fe", v));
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

task run_error_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "err_burst": t_err_burst();
    "err_bad_inputs": t_err_bad_inputs();
    "err_dma_bad": t_err_dma_bad();
    "err_apb_bad": t_err_apb_bad();
    default: found = 1'b0;
  endcase
endtask
