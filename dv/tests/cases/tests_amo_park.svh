// A set/way flush or clean meeting the way an Atomic's miss is filling (interface specification,
// registers: counters, MISSES once each; client ports, H4 arrival order; maintenance commands),
// as a directed sweep of the command's time around the fill, and as random traffic on one set.

localparam int AP_FILL_LATENCY = 200;  // memory read latency while an Atomic's fill is held
localparam int AP_EARLY[2] = '{-150, -80};  // after the fill: offsets that park on the way long before it
localparam int AP_FILL_FROM = -16, AP_FILL_TO = 40, AP_FILL_STEP = 4;  // cycles from the fill's first R beat
localparam int AP_PUSH_FROM = -8, AP_PUSH_TO = 8;  // cycles from the Atomic's push
localparam int AP_BEHIND_FROM = -10, AP_BEHIND_TO = 50;  // cycles from the first request's first R beat
localparam int AP_FIRST_CMD = 50;  // cycles from the first request's AR to CMO_CMD
localparam int AP_CMO_TIMEOUT = 100000;

typedef enum {
  AP_AFTER_FILL,  // CMO_CMD offset cycles after the Atomic's first R beat (nominal)
  AP_AFTER_PUSH,  // CMO_CMD offset cycles after the Atomic is handed to the client model
  AP_BEHIND_AMO,  // an Atomic of another line misses into the way first; CMO_CMD while its fill
                  // waits, and the Atomic pushed offset cycles after that fill's first R beat
  AP_BEHIND_ACQ,  // the same with an AcquireS as the first request
  AP_BESIDE  // the same with an AcquireS into another way of the set as the first request
} ap_mode_e;

int ap_before_a, ap_before_fill, ap_window, ap_after_ack;  // where CMO_CMD fell against the Atomic
int ap_operated, ap_skipped;  // the command wrote the line back, or left it (way not valid at its start)
int ap_behind_on_line;  // runs with a first request whose command waited through the Atomic's fill

// One run: client 0's Atomic ADD misses into `way` of (bank, set), its fill held for
// AP_FILL_LATENCY, and CMO_CMD set/way `op` of that way is written as `mode` says.
task ap_run(input int op, input int bank, input int set, input int way, input ap_mode_e mode, input int offset,
            input int run);
  u64 line = line_in_set(bank, set, 40), first_line = line_in_set(bank, set, 41);
  int off = 8 * (run % 8);
  int other_way = (way + 1) % NWAYS;
  logic first_amo = mode == AP_BEHIND_AMO;
  logic has_first = mode == AP_BEHIND_AMO || mode == AP_BEHIND_ACQ || mode == AP_BESIDE;
  logic [63:0] operand = 64'h0101_0000_0000_0000 + u64'(run) * 64'h1_0001;
  line_data_t old_data = mem_read(line), new_data, first_old = mem_read(first_line), first_new;
  logic [63:0] old_word, new_word;
  logic [31:0] hits0, misses0, hits1, misses1, status, irq_status;
  longint t0, ar_at, r_at, cmd_at, ack_at, a_at, amo_push_at, cmd_queue_at, first_ar;
  int id, first_id, cmd_id, mask_id, reads, writes;
  logic operated;
  op_t o, first_o;
  apb_req_t q, mq;
  string what;
  old_word = word_at(old_data, off, 8);
  new_word = old_word + operand;
  new_data = put_bytes(old_data, off, 8, new_word);
  first_new = first_amo ? put_bytes(first_old, off, 8, word_at(first_old, off, 8) + ~operand) : first_old;
  write_mask(0, 32'(1) << ((mode == AP_BESIDE) ? other_way : way));
  apb_write_ok(REG_CMO_STATUS, CMO_DONE | CMO_ERROR, "CMO_STATUS clear");
  apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
  apb_write_ok(REG_CMO_SETWAY, setway_of(bank, set, way), "CMO_SETWAY");
  counter_read(CNT_HITS, hits0);
  counter_read(CNT_MISSES, misses0);
  o = mk_op(OP_AMO, line, off, 8, operand);
  o.amo_op = AMO_ADD;
  first_o = mk_op(first_amo ? OP_AMO : OP_LOAD, first_line, off, 8, ~operand);
  first_o.amo_op = AMO_ADD;
  q.write = 1'b1;
  q.addr = REG_CMO_CMD;
  q.wdata = 32'((SCOPE_SETWAY << 2) | op);
  q.strb = 4'hF;
  mq = q;
  mq.addr = 12'(12'h100);
  mq.wdata = 32'(1) << way;
  t0 = cycle;
  first_id = has_first ? op_push(0, first_o) : 0;
  // the APB write takes effect about three edges after it is queued
  amo_push_at = (mode == AP_AFTER_PUSH && offset < 0) ? t0 - longint'(offset) : has_first ? -1 : t0;
  cmd_queue_at = (mode == AP_AFTER_PUSH) ? amo_push_at + longint'(offset) - 3 : -1;
  id = -1;
  cmd_id = -1;
  mask_id = -1;
  while (id < 0 || cmd_id < 0) begin
    first_ar = has_first ? mem_first(MEV_AR, first_line, t0) : -1;
    if (first_ar >= 0) begin
      cmd_queue_at = first_ar + AP_FIRST_CMD - 3;
      amo_push_at = first_ar + AP_FILL_LATENCY + longint'(offset);
      if (mode == AP_BESIDE && mask_id < 0) begin  // the Atomic's victim is `way` again
        mq.opid = ++next_op_id;
        results[mq.opid] = '0;
        apb_q.push_back(mq);
        mask_id = mq.opid;
      end
    end
    if (id < 0 && amo_push_at >= 0 && cycle >= amo_push_at) id = op_push(0, o);
    if (mode == AP_AFTER_FILL && id >= 0 && mem_first(MEV_AR, line, t0) >= 0)
      cmd_queue_at = mem_first(MEV_AR, line, t0) + AP_FILL_LATENCY + longint'(offset) - 3;
    if (cmd_id < 0 && cmd_queue_at >= 0 && cycle >= cmd_queue_at) begin
      q.opid = ++next_op_id;
      results[q.opid] = '0;
      apb_q.push_back(q);
      cmd_id = q.opid;
    end
    if (cycle - t0 > 2000) begin
      tb_error($sformatf("run %0d: no Atomic or command started in 2000 cycles", run));
      return;
    end
    if (id < 0 || cmd_id < 0) tick(1);
  end
  wait_op(cmd_id, 1000);
  cmd_at = results[cmd_id].done_cycle;
  if (results[cmd_id].value[32]) tb_error($sformatf("run %0d: CMO_CMD write got PSLVERR with no command busy", run));
  wait_op(id, AP_CMO_TIMEOUT);
  if (first_id != 0) wait_op(first_id, AP_CMO_TIMEOUT);
  cmo_wait(status, AP_CMO_TIMEOUT);
  if (mem_writes_open.exists(line))
    tb_error($sformatf("run %0d: DONE seen at %0d while the memory write of line %h has no B yet", run, cmo_done_at, line));
  apb_read_ok(REG_IRQ_STATUS, irq_status, "IRQ_STATUS");
  wait_all_idle();
  // a first Atomic's Dirty line leaves the way for the second: wait for its writeback
  while (first_amo && mem_count(MEV_AW, first_line, t0) == 0 && cycle - t0 < 5000) tick(1);
  tick(20);
  counter_read(CNT_HITS, hits1);
  counter_read(CNT_MISSES, misses1);
  reads = mem_count(MEV_AR, line, t0);
  writes = mem_count(MEV_AW, line, t0);
  ar_at = mem_first(MEV_AR, line, t0);
  r_at = (reads == 1 && fill_r_at.exists(line) && fill_r_at[line] >= 0) ? fill_r_at[line] : ar_at + AP_FILL_LATENCY;
  ack_at = results[id].done_cycle;
  a_at = results[id].issue_cycle;
  what = $sformatf("%s run %0d (bank %0d set %0d way %0d line %h; %s %0d: A at %0d, AR at %0d, R at %0d, CMO_CMD at %0d, AtomicAck at %0d)",
                   (op == CMO_FLUSH) ? "flush" : "clean", run, bank, set, way, line,
                   (mode == AP_AFTER_FILL) ? "CMO_CMD after the fill's first R beat by" :
                   (mode == AP_AFTER_PUSH) ? "CMO_CMD after the Atomic's push by" :
                   (mode == AP_BEHIND_AMO) ? "behind an Atomic into the way, pushed after its first R beat by" :
                   (mode == AP_BEHIND_ACQ) ? "behind an AcquireS into the way, pushed after its first R beat by" :
                   "beside an AcquireS into another way, pushed after its first R beat by",
                   offset, a_at, ar_at, r_at, cmd_at, ack_at);
  if (cmd_at <= a_at) ap_before_a++;
  else if (cmd_at < r_at) ap_before_fill++;
  else if (cmd_at < ack_at) ap_window++;
  else ap_after_ack++;
  if (debug) $display("%0d AP %s reads %0d writes %0d misses +%0d hits +%0d; first: A %0d AR %0d done %0d AW %0d; L AW %0d; DONE %0d", cycle, what, reads, writes,
                      misses1 - misses0, hits1 - hits0, (first_id != 0) ? results[first_id].issue_cycle : 0,
                      mem_first(MEV_AR, first_line, t0), (first_id != 0) ? results[first_id].done_cycle : 0,
                      mem_first(MEV_AW, first_line, t0), mem_first(MEV_AW, line, t0), cmo_done_at);
  if (has_first) begin
    // the first request: one read; a first Atomic's old value, and its Dirty line leaves the way
    // once (flushed, cleaned or evicted for the second); an AcquireS leaves memory as it was
    if (mem_count(MEV_AR, first_line, t0) != 1)
      tb_error($sformatf("%s: first line %h read from memory %0d times, expected once", what, first_line,
                         mem_count(MEV_AR, first_line, t0)));
    if (!results[first_id].done || results[first_id].denied ||
        (first_amo && results[first_id].value != word_at(first_old, off, 8)))
      tb_error($sformatf("%s: first request done %0d denied %0d old value %h, expected %h", what,
                         results[first_id].done, results[first_id].denied, results[first_id].value,
                         word_at(first_old, off, 8)));
    if (mem_count(MEV_AW, first_line, t0) != (first_amo ? 1 : 0) || mem_read(first_line) !== first_new)
      tb_error($sformatf("%s: first line %h written to memory %0d times, memory %s its latest value", what, first_line,
                         mem_count(MEV_AW, first_line, t0), (mem_read(first_line) === first_new) ? "holds" : "lacks"));
    if (writes != 0) ap_behind_on_line++;
    misses0 += 1;
  end
  // one fetch, one miss, the Atomic's old value from memory
  if (reads != 1) tb_error($sformatf("%s: line read from memory %0d times, expected once", what, reads));
  if (misses1 - misses0 != 1 || hits1 - hits0 != 0)
    tb_error($sformatf("%s: MISSES +%0d HITS +%0d, expected MISSES +1 HITS +0", what, misses1 - misses0, hits1 - hits0));
  if (!results[id].done || results[id].denied || results[id].d_opcode != D_ATOMIC_ACK)
    tb_error($sformatf("%s: no AtomicAck (done %0d denied %0d)", what, results[id].done, results[id].denied));
  else if (results[id].value != old_word)
    tb_error($sformatf("%s: AtomicAck old value %h, expected %h", what, results[id].value, old_word));
  if (status[2:1] != 2'b01 || !irq_status[3] || irq_status[4])
    tb_error($sformatf("%s: CMO_STATUS %h IRQ_STATUS %h, expected DONE and CMO_DONE only", what, status, irq_status));
  // The way was invalid until the fill, so a command started before it may leave the line; one
  // started after the AtomicAck meets it valid and Dirty. Either way it follows the Atomic (H4).
  operated = writes != 0;
  if (writes > 1) tb_error($sformatf("%s: %0d memory writes of the line, expected at most one", what, writes));
  if (operated) begin
    ap_operated++;
    if (mem_read(line) !== new_data) tb_error($sformatf("%s: memory holds %h after the command, expected %h", what,
                                                        mem_read(line), new_data));
  end else begin
    ap_skipped++;
    if (cmd_at >= ack_at) tb_error($sformatf("%s: the command did not write back the Dirty line", what));
    if (mem_read(line) !== old_data) tb_error($sformatf("%s: memory changed with no write of the line", what));
  end
  if (gold_get(line).data !== new_data) tb_error($sformatf("%s: golden memory holds %h, expected %h", what,
                                                           gold_get(line).data, new_data));
  // the line's value after the command: a flush that wrote it back removed it, else it is present
  begin
    longint t1 = cycle;
    int cid = push(0, OP_CHECK, line);
    wait_op(cid, AP_CMO_TIMEOUT);
    if (mem_count(MEV_AR, line, t1) != ((op == CMO_FLUSH && operated) ? 1 : 0))
      tb_error($sformatf("%s: reread of the line read memory %0d times, expected %0d", what, mem_count(MEV_AR, line, t1),
                         (op == CMO_FLUSH && operated) ? 1 : 0));
  end
  wait_all_idle();
endtask

// One operation over the sweeps; every run in a set of its own
task ap_sweep(input int op, input int way, inout int run);
  foreach (AP_EARLY[i]) begin
    ap_run(op, (NBANKS - 1 - run / NSETS) % NBANKS, run % NSETS, way, AP_AFTER_FILL, AP_EARLY[i], run);
    run++;
  end
  for (int k = AP_FILL_FROM; k <= AP_FILL_TO; k += AP_FILL_STEP) begin
    ap_run(op, (NBANKS - 1 - run / NSETS) % NBANKS, run % NSETS, way, AP_AFTER_FILL, k, run);
    run++;
  end
  for (int k = AP_PUSH_FROM; k <= AP_PUSH_TO; k++) begin
    ap_run(op, (NBANKS - 1 - run / NSETS) % NBANKS, run % NSETS, way, AP_AFTER_PUSH, k, run);
    run++;
  end
  for (int m = AP_BEHIND_AMO; m <= AP_BESIDE; m++) begin
    int offsets[$] = (m == AP_BESIDE) ? '{-140, -100, -60} : '{};
    for (int k = AP_BEHIND_FROM; k <= AP_BEHIND_TO; k += 2) offsets.push_back(k);
    foreach (offsets[i]) begin
      ap_run(op, (NBANKS - 1 - run / NSETS) % NBANKS, run % NSETS, way, ap_mode_e'(m), offsets[i], run);
      run++;
    end
  end
endtask

task t_amo_setway_park();
  int way = (NWAYS > 2) ? 2 : 1;
  int run = 0;
  ap_before_a = 0;
  ap_before_fill = 0;
  ap_window = 0;
  ap_after_ack = 0;
  ap_operated = 0;
  ap_skipped = 0;
  ap_behind_on_line = 0;
  l1_capacity = 64;
  mem_lat_min = AP_FILL_LATENCY;
  mem_lat_max = AP_FILL_LATENCY;
  ap_sweep(CMO_FLUSH, way, run);
  ap_sweep(CMO_CLEAN, way, run);
  write_mask(0, 32'((1 << NWAYS) - 1));
  mem_lat_min = 10;
  mem_lat_max = 60;
  if (ap_before_fill == 0 || ap_window == 0)
    tb_error($sformatf("case not formed: %0d CMO_CMD writes between the Atomic's A and its fill data, %0d between the fill data and the AtomicAck",
                       ap_before_fill, ap_window));
  details = {details, $sformatf("runs=%0d cmd_before_a=%0d before_fill=%0d before_ack=%0d after_ack=%0d written_back=%0d left=%0d behind_on_line=%0d ",
                                run, ap_before_a, ap_before_fill, ap_window, ap_after_ack, ap_operated, ap_skipped, ap_behind_on_line)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Random: client 0 sends AcquireS, AcquireM, stores, releases and Atomics to ten lines of one
// set; set/way flushes and cleans of random ways of the set about every 100 cycles, and
// PART_MASK[0] changes. With one client (C1: one A per line outstanding) and no prefetch or
// DMA, every memory read of a line belongs to the one request of that line outstanding, and a
// request fetches its line at most once; each Acquire and Atomic counts once in HITS + MISSES,
// and MISSES is at least the reads (a miss may be served from the writeback buffer).
// ---------------------------------------------------------------------------------------
u64 ar_lines[$];
int ar_ops[$];  // op ids of the random traffic
int ar_amos[$];  // those that are Atomics
u64 ar_line_of[int];  // op id -> its line

function void ar_feed();
  while (dq[0].size() < 2) begin
    u64 line = ar_lines[$urandom_range(ar_lines.size() - 1)];
    int p = $urandom_range(99);
    int id;
    if (p < 30) id = push(0, OP_LOAD, line, 8 * $urandom_range(7), 8);
    else if (p < 55) id = push(0, OP_STORE, line, 8 * $urandom_range(7), 8, {$urandom(), $urandom()});
    else if (p < 75) begin
      logic dbl = $urandom_range(1);
      op_t o = mk_op(OP_AMO, line, dbl ? 8 * $urandom_range(7) : 4 * $urandom_range(15), dbl ? 8 : 4,
                     {$urandom(), $urandom()});
      o.amo_op = $urandom_range(8);
      id = op_push(0, o);
      ar_amos.push_back(id);
    end else if (p < 90) id = push(0, OP_RELEASE, line);
    else id = push(0, OP_DROP, line);
    ar_ops.push_back(id);
    ar_line_of[id] = line;
  end
endfunction

task ar_tick(input int n);
  repeat (n) begin
    ar_feed();
    tick(1);
  end
endtask

task t_amo_setway_random();
  int bank = NBANKS - 1, set = 21 % NSETS;
  int commands = (len > 0) ? len : 100;
  int masks = 0, ops_served, amo_acks = 0, reads = 0, requests_read = 0;
  longint grants0, t0, t_end;
  logic [31:0] hits0, misses0, hits1, misses1;
  int reads_of[int];  // op id -> memory reads of its line while its A was outstanding
  rand_common();
  l1_capacity = 4;
  ar_lines = {};
  ar_ops = {};
  ar_amos = {};
  ar_line_of.delete();
  for (int k = 0; k < 10; k++) ar_lines.push_back(line_in_set(bank, set, k));
  counter_read(CNT_HITS, hits0);
  counter_read(CNT_MISSES, misses0);
  grants0 = mon_grants[0];
  t0 = cycle;
  for (int n = 0; n < commands; n++) begin
    logic [31:0] status, irq_status;
    logic err;
    int op = $urandom_range(1) ? CMO_FLUSH : CMO_CLEAN;
    int way = $urandom_range(NWAYS - 1);
    string what;
    ar_tick($urandom_range(140, 60));
    if ($urandom_range(1)) begin
      logic [31:0] mask = $urandom_range((1 << NWAYS) - 1);  // 0: victims among all ways
      write_mask(0, mask);
      masks++;
      ar_feed();
    end
    apb_write_ok(REG_CMO_STATUS, CMO_DONE | CMO_ERROR, "CMO_STATUS clear");
    apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
    apb_write_ok(REG_CMO_SETWAY, setway_of(bank, set, way), "CMO_SETWAY");
    ar_feed();
    csr_write(REG_CMO_CMD, 32'((SCOPE_SETWAY << 2) | op), err);
    cmo_started_at = cycle;
    what = $sformatf("command %0d (%s of way %0d at cycle %0d)", n, (op == CMO_FLUSH) ? "flush" : "clean", way,
                     cmo_started_at);
    if (err) tb_error($sformatf("%s: CMO_CMD write got PSLVERR with no command busy", what));
    status = CMO_BUSY;
    while (status[0] && cycle - cmo_started_at < AP_CMO_TIMEOUT) begin
      ar_feed();
      csr_read(REG_CMO_STATUS, status, err);
    end
    if (status[0]) tb_error($sformatf("%s: still BUSY after %0d cycles", what, AP_CMO_TIMEOUT));
    apb_read_ok(REG_IRQ_STATUS, irq_status, "IRQ_STATUS");
    if (status[2:1] != 2'b01 || !irq_status[3] || irq_status[4])
      tb_error($sformatf("%s: CMO_STATUS %h IRQ_STATUS %h, expected DONE and CMO_DONE only", what, status, irq_status));
  end
  wait_all_idle(200000);
  tick(50);
  t_end = cycle;
  counter_read(CNT_HITS, hits1);
  counter_read(CNT_MISSES, misses1);
  foreach (ar_amos[i]) if (results[ar_amos[i]].done && !results[ar_amos[i]].denied) amo_acks++;
  ops_served = int'(mon_grants[0] - grants0) + amo_acks;
  if ((hits1 - hits0) + (misses1 - misses0) != 32'(ops_served))
    tb_error($sformatf("HITS +%0d MISSES +%0d: %0d counted for %0d Acquires and Atomics served", hits1 - hits0,
                       misses1 - misses0, (hits1 - hits0) + (misses1 - misses0), ops_served));
  // each memory read of a traffic line inside the A-to-D window of one request of that line
  foreach (mem_events[e]) begin
    mem_ev_t ev = mem_events[e];
    int owner = -1;
    logic ours = 1'b0;
    if (ev.kind != MEV_AR || ev.at < t0 || ev.at > t_end) continue;
    foreach (ar_lines[k]) if (ar_lines[k] == ev.line) ours = 1'b1;
    if (!ours) continue;
    reads++;
    foreach (ar_ops[i]) begin
      op_result_t r = results[ar_ops[i]];
      if (ar_line_of[ar_ops[i]] == ev.line && r.done && r.issue_cycle != 0 && r.issue_cycle <= ev.at &&
          r.done_cycle >= ev.at)
        owner = ar_ops[i];
    end
    if (owner < 0) tb_error($sformatf("memory read of line %h at cycle %0d with no request of the line outstanding",
                                      ev.line, ev.at));
    else begin
      reads_of[owner] = reads_of.exists(owner) ? reads_of[owner] + 1 : 1;
      if (reads_of[owner] == 1) requests_read++;
      else
        tb_error($sformatf("request of line %h (A at %0d, D at %0d) read memory %0d times, the last at cycle %0d",
                           ev.line, results[owner].issue_cycle, results[owner].done_cycle, reads_of[owner], ev.at));
    end
  end
  if (misses1 - misses0 < 32'(requests_read))
    tb_error($sformatf("MISSES +%0d for %0d requests that read memory", misses1 - misses0, requests_read));
  details = {details, $sformatf("commands=%0d mask_changes=%0d served=%0d atomics=%0d hits=%0d misses=%0d reads=%0d ",
                                commands, masks, ops_served, amo_acks, hits1 - hits0, misses1 - misses0, reads)};
  end_check();
endtask

task run_amo_park_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "amo_setway_park": t_amo_setway_park();
    "amo_setway_random": t_amo_setway_random();
    default: found = 1'b0;
  endcase
endtask
