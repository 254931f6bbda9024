// A set/way flush or clean meeting the way an Atomic's miss is filling (interface specification,
// registers: counters, MISSES once each; client ports, H4 arrival order; maintenance commands),
// as directed sweeps of the command's time around the fill, and as random traffic on one set.

localparam int AP_FILL_LATENCY = 200;  // memory read latency while a fill is held
localparam int AP_EARLY[2] = '{-150, -80};  // after the fill: offsets long before it
localparam int AP_FILL_FROM = -16, AP_FILL_TO = 48, AP_FILL_STEP = 8;  // cycles from the fill's first R beat
localparam int AP_PUSH_FROM = -4, AP_PUSH_TO = 4, AP_PUSH_STEP = 2;  // cycles from the Atomic's push
localparam int AP_BEHIND_FROM = -10, AP_BEHIND_TO = 50, AP_BEHIND_STEP = 4;  // from the first fill's R beat
localparam int AP_WAKE_FROM = 0, AP_WAKE_TO = 30;
localparam int AP_FIRST_CMD = 50;  // cycles from the first AcquireS's AR to CMO_CMD
localparam int AP_WAKE_PUSH = 4;  // cycles from the first fill's R beat to the Atomic's push
localparam int AP_WAKE_LATENCY = 100;  // memory latency of the waking AcquireS
localparam int AP_TAKE_AFTER = 14;  // cycles from the Atomic's R beat to a clean run's taking AcquireS
localparam int AP_CMO_TIMEOUT = 100000;

typedef enum {
  AP_AFTER_FILL,  // CMO_CMD `offset` cycles after the Atomic's first R beat (nominal)
  AP_AFTER_PUSH,  // CMO_CMD `offset` cycles after the Atomic is handed to the client model
  AP_BEHIND,  // an AcquireS misses into the way first; CMO_CMD while its fill waits (the command
              // parks on the way); the Atomic pushed `offset` cycles after that fill's R beat
  AP_WAKE  // as AP_BEHIND with the Atomic pushed AP_WAKE_PUSH cycles after the first fill, so it
           // takes the way ahead of the parked command, and an AcquireS into another way whose
           // fill lands about offset - 7 cycles before the Atomic's: its FILL pass wakes the command
           // just before the Atomic's FILL; a clean run then has a third AcquireS take the way
} ap_mode_e;

int ap_before_fill, ap_window, ap_after_ack;  // where CMO_CMD fell against the Atomic
int ap_operated, ap_skipped;  // the command wrote the line back, or left it (way not valid at its start)
int ap_wake_on_line;  // AP_WAKE runs whose command waited through the Atomic's fill and wrote it back

// A line's memory traffic since t0 against what is expected, as one error
function void ap_expect_mem(input string what, input string name, input u64 line, input longint t0, input int reads,
                            input int writes);
  if (mem_count(MEV_AR, line, t0) != reads || mem_count(MEV_AW, line, t0) != writes)
    tb_error($sformatf("%s: %s line %h read from memory %0d times and written %0d times, expected %0d and %0d", what,
                       name, line, mem_count(MEV_AR, line, t0), mem_count(MEV_AW, line, t0), reads, writes));
endfunction

function apb_req_t ap_apb_write(input logic [11:0] addr, input logic [31:0] v);
  apb_req_t q;
  q.write = 1'b1;
  q.addr = addr;
  q.wdata = v;
  q.strb = 4'hF;
  q.opid = ++next_op_id;
  results[q.opid] = '0;
  apb_q.push_back(q);
  return q;
endfunction

// One run: client 0's Atomic ADD misses into `way` of (bank, set), its fill held for
// AP_FILL_LATENCY, and CMO_CMD set/way `op` of that way is written as `mode` says. No other
// client sends anything, so the counters and memory traffic are exact.
task ap_run(input int op, input int bank, input int set, input int way, input ap_mode_e mode, input int offset,
            input int run);
  u64 line = line_in_set(bank, set, 40), first_line = line_in_set(bank, set, 41);
  u64 wake_line = line_in_set(bank, set, 42), take_line = line_in_set(bank, set, 43);
  int off = 8 * (run % 8);
  int other_way = (way + 1) % NWAYS;
  logic has_first = mode == AP_BEHIND || mode == AP_WAKE;
  logic wake = mode == AP_WAKE;
  logic take = mode == AP_WAKE && op == CMO_CLEAN;
  int requests = 1 + int'(has_first) + int'(wake) + int'(take);  // misses, one each
  logic [63:0] operand = 64'h0101_0000_0000_0000 + u64'(run) * 64'h1_0001;
  line_data_t old_data = mem_read(line), new_data;
  logic [63:0] old_word;
  logic [31:0] hits0, misses0, hits1, misses1, status, irq_status;
  longint t0, ar_at, r_at, cmd_at, ack_at, a_at, amo_push_at, cmd_queue_at, wake_push_at, take_push_at;
  int id, first_id, wake_id, take_id, cmd_id, mask_id, reads, writes, reread_reads;
  logic operated;
  op_t o;
  string what, how;
  old_word = word_at(old_data, off, 8);
  new_data = put_bytes(old_data, off, 8, old_word + operand);
  write_mask(0, 32'(1) << way);
  apb_write_ok(REG_CMO_STATUS, CMO_DONE | CMO_ERROR, "CMO_STATUS clear");
  apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
  apb_write_ok(REG_CMO_SETWAY, setway_of(bank, set, way), "CMO_SETWAY");
  counter_read(CNT_HITS, hits0);
  counter_read(CNT_MISSES, misses0);
  o = mk_op(OP_AMO, line, off, 8, operand);
  o.amo_op = AMO_ADD;
  t0 = cycle;
  first_id = has_first ? push(0, OP_LOAD, first_line) : 0;
  // APB writes take effect about three edges after they are queued
  amo_push_at = has_first ? -1 : (mode == AP_AFTER_PUSH && offset < 0) ? t0 - longint'(offset) : t0;
  cmd_queue_at = (mode == AP_AFTER_PUSH) ? amo_push_at + longint'(offset) - 3 : -1;
  wake_push_at = -1;
  take_push_at = -1;
  id = -1;
  cmd_id = -1;
  mask_id = -1;
  wake_id = wake ? -1 : 0;
  take_id = take ? -1 : 0;
  while (id < 0 || cmd_id < 0 || wake_id < 0 || take_id < 0 || mem_lat_min != AP_FILL_LATENCY) begin
    longint first_ar = has_first ? mem_first(MEV_AR, first_line, t0) : -1;
    longint line_ar = (id >= 0) ? mem_first(MEV_AR, line, t0) : -1;
    if (first_ar >= 0) begin
      cmd_queue_at = first_ar + AP_FIRST_CMD - 3;
      amo_push_at = first_ar + AP_FILL_LATENCY + longint'(wake ? AP_WAKE_PUSH : offset);
    end
    if (mode == AP_AFTER_FILL && line_ar >= 0) cmd_queue_at = line_ar + AP_FILL_LATENCY + longint'(offset) - 3;
    if (id < 0 && amo_push_at >= 0 && cycle >= amo_push_at) id = op_push(0, o);
    if (cmd_id < 0 && cmd_queue_at >= 0 && cycle >= cmd_queue_at)
      cmd_id = ap_apb_write(REG_CMO_CMD, 32'((SCOPE_SETWAY << 2) | op)).opid;
    if (wake && line_ar >= 0 && mask_id < 0) begin  // the waking AcquireS goes into another way
      mask_id = ap_apb_write(12'h100, 32'(1) << other_way).opid;
      wake_push_at = line_ar + AP_FILL_LATENCY - AP_WAKE_LATENCY - longint'(offset);
    end
    if (wake_id < 0 && wake_push_at >= 0 && cycle >= wake_push_at && results[mask_id].done) begin
      mem_lat_min = AP_WAKE_LATENCY;
      mem_lat_max = AP_WAKE_LATENCY;
      wake_id = push(0, OP_LOAD, wake_line);
    end
    if (wake_id > 0 && mem_first(MEV_AR, wake_line, t0) >= 0 && mem_lat_min != AP_FILL_LATENCY) begin
      mem_lat_min = AP_FILL_LATENCY;
      mem_lat_max = AP_FILL_LATENCY;
      if (take) begin  // the taking AcquireS goes into the Atomic's way
        mask_id = ap_apb_write(12'h100, 32'(1) << way).opid;
        take_push_at = line_ar + AP_FILL_LATENCY + AP_TAKE_AFTER;
      end
    end
    if (take_id < 0 && take_push_at >= 0 && cycle >= take_push_at && results[mask_id].done)
      take_id = push(0, OP_LOAD, take_line);
    if (cycle - t0 > 3000) begin
      tb_error($sformatf("run %0d: the requests and the command not all started in 3000 cycles", run));
      mem_lat_min = AP_FILL_LATENCY;
      mem_lat_max = AP_FILL_LATENCY;
      return;
    end
    if (id < 0 || cmd_id < 0 || wake_id < 0 || take_id < 0 || mem_lat_min != AP_FILL_LATENCY) tick(1);
  end
  wait_op(cmd_id, 1000);
  cmd_at = results[cmd_id].done_cycle;
  if (results[cmd_id].value[32]) tb_error($sformatf("run %0d: CMO_CMD write got PSLVERR with no command busy", run));
  wait_op(id, AP_CMO_TIMEOUT);
  cmo_wait(status, AP_CMO_TIMEOUT);
  if (mem_writes_open.exists(line))
    tb_error($sformatf("run %0d: DONE seen at %0d while the memory write of line %h has no B yet", run, cmo_done_at,
                       line));
  apb_read_ok(REG_IRQ_STATUS, irq_status, "IRQ_STATUS");
  wait_all_idle();
  tick(20);
  counter_read(CNT_HITS, hits1);
  counter_read(CNT_MISSES, misses1);
  reads = mem_count(MEV_AR, line, t0);
  writes = mem_count(MEV_AW, line, t0);
  ar_at = mem_first(MEV_AR, line, t0);
  r_at = (reads == 1 && fill_r_at.exists(line) && fill_r_at[line] >= 0) ? fill_r_at[line] : ar_at + AP_FILL_LATENCY;
  ack_at = results[id].done_cycle;
  a_at = results[id].issue_cycle;
  case (mode)
    AP_AFTER_FILL: how = $sformatf("CMO_CMD %0d cycles after the fill's first R beat", offset);
    AP_AFTER_PUSH: how = $sformatf("CMO_CMD %0d cycles after the Atomic's push", offset);
    AP_BEHIND: how = $sformatf("command parked behind an AcquireS, Atomic pushed %0d cycles after its fill", offset);
    default:
      how = $sformatf("command parked, the Atomic took the way ahead of it, another way's fill R beat at %0d",
                      fill_r_at.exists(wake_line) ? fill_r_at[wake_line] : -1);
  endcase
  what = $sformatf("%s run %0d (bank %0d set %0d way %0d line %h, %s: ", (op == CMO_FLUSH) ? "flush" : "clean", run,
                   bank, set, way, line, how);
  what = {what, $sformatf("Atomic A at %0d, AR at %0d, R at %0d, CMO_CMD at %0d, AtomicAck at %0d)", a_at, ar_at, r_at,
                          cmd_at, ack_at)};
  if (cmd_at < r_at) ap_before_fill++;
  else if (cmd_at < ack_at) ap_window++;
  else ap_after_ack++;
  if (debug)
    $display("%0d AMO_PARK %s reads %0d writes %0d misses +%0d hits +%0d; DONE at %0d, line written at %0d", cycle, what,
             reads, writes, misses1 - misses0, hits1 - hits0, cmo_done_at, mem_first(MEV_AW, line, t0));
  // one fetch and one miss per request, the Atomic's old value from memory
  if (reads != 1) tb_error($sformatf("%s: line read from memory %0d times, expected once", what, reads));
  if (misses1 - misses0 != 32'(requests) || hits1 - hits0 != 0)
    tb_error($sformatf("%s: MISSES +%0d HITS +%0d, expected MISSES +%0d HITS +0", what, misses1 - misses0,
                       hits1 - hits0, requests));
  if (!results[id].done || results[id].denied || results[id].d_opcode != D_ATOMIC_ACK)
    tb_error($sformatf("%s: no AtomicAck (done %0d denied %0d)", what, results[id].done, results[id].denied));
  else if (results[id].value != old_word)
    tb_error($sformatf("%s: AtomicAck old value %h, expected %h", what, results[id].value, old_word));
  if (status[2:1] != 2'b01 || !irq_status[3] || irq_status[4])
    tb_error($sformatf("%s: CMO_STATUS %h IRQ_STATUS %h, expected DONE and CMO_DONE only", what, status, irq_status));
  if (has_first) ap_expect_mem(what, "first AcquireS's", first_line, t0, 1, 0);
  if (wake) ap_expect_mem(what, "waking AcquireS's", wake_line, t0, 1, 0);
  if (take) ap_expect_mem(what, "taking AcquireS's", take_line, t0, 1, 0);
  begin
    int acquires[3] = '{first_id, wake_id, take_id};
    foreach (acquires[i])
      if (acquires[i] > 0 && (!results[acquires[i]].done || results[acquires[i]].denied))
        tb_error($sformatf("%s: an AcquireS of the run was not granted", what));
  end
  // The way was invalid until the fill, so a command started before it may leave the line; one
  // started after the AtomicAck meets it valid and Dirty. Either way it follows the Atomic (H4).
  // A taking AcquireS evicts the line, Dirty, if the command left it so.
  operated = writes != 0;
  if (writes > 1) tb_error($sformatf("%s: %0d memory writes of the line, expected at most one", what, writes));
  if (operated) begin
    ap_operated++;
    if (wake) ap_wake_on_line++;
    if (mem_read(line) !== new_data)
      tb_error($sformatf("%s: memory holds %h after the command, expected %h", what, mem_read(line), new_data));
  end else begin
    ap_skipped++;
    if (cmd_at >= ack_at) tb_error($sformatf("%s: the command did not write back the Dirty line", what));
    if (take) tb_error($sformatf("%s: the taking AcquireS's victim, the Dirty line, was not written back", what));
    if (mem_read(line) !== old_data) tb_error($sformatf("%s: memory changed with no write of the line", what));
  end
  if (gold_get(line).data !== new_data)
    tb_error($sformatf("%s: golden memory holds %h, expected %h", what, gold_get(line).data, new_data));
  // the line's value after the command: a flush that wrote it back removed it, as does a taking
  // AcquireS (the reread may then come from the writeback buffer), else it is present
  begin
    longint t1 = cycle;
    int cid = push(0, OP_CHECK, line);
    wait_op(cid, AP_CMO_TIMEOUT);
    reread_reads = mem_count(MEV_AR, line, t1);
    if (take && reread_reads > 1)
      tb_error($sformatf("%s: reread of the line read memory %0d times, expected at most once", what, reread_reads));
    if (!take && reread_reads != ((op == CMO_FLUSH && operated) ? 1 : 0))
      tb_error($sformatf("%s: reread of the line read memory %0d times, expected %0d", what, reread_reads,
                         (op == CMO_FLUSH && operated) ? 1 : 0));
  end
  wait_all_idle();
endtask

// One operation over the sweeps; every run in a set of its own
task ap_sweep(input int op, input int way, inout int run);
  int offsets[$];
  ap_mode_e modes[$];
  foreach (AP_EARLY[i]) begin
    offsets.push_back(AP_EARLY[i]);
    modes.push_back(AP_AFTER_FILL);
  end
  for (int k = AP_FILL_FROM; k <= AP_FILL_TO; k += AP_FILL_STEP) begin
    offsets.push_back(k);
    modes.push_back(AP_AFTER_FILL);
  end
  for (int k = AP_PUSH_FROM; k <= AP_PUSH_TO; k += AP_PUSH_STEP) begin
    offsets.push_back(k);
    modes.push_back(AP_AFTER_PUSH);
  end
  for (int k = AP_BEHIND_FROM; k <= AP_BEHIND_TO; k += AP_BEHIND_STEP) begin
    offsets.push_back(k);
    modes.push_back(AP_BEHIND);
  end
  for (int k = AP_WAKE_FROM; k <= AP_WAKE_TO; k++) begin
    offsets.push_back(k);
    modes.push_back(AP_WAKE);
  end
  foreach (offsets[i]) begin
    ap_run(op, (NBANKS - 1 - run / NSETS) % NBANKS, run % NSETS, way, modes[i], offsets[i], run);
    run++;
  end
endtask

task t_amo_setway_park();
  int way = (NWAYS > 2) ? 2 : 1;
  int run = 0;
  ap_before_fill = 0;
  ap_window = 0;
  ap_after_ack = 0;
  ap_operated = 0;
  ap_skipped = 0;
  ap_wake_on_line = 0;
  l1_capacity = 64;
  mem_lat_min = AP_FILL_LATENCY;
  mem_lat_max = AP_FILL_LATENCY;
  ap_sweep(CMO_FLUSH, way, run);
  ap_sweep(CMO_CLEAN, way, run);
  write_mask(0, 32'((1 << NWAYS) - 1));
  mem_lat_min = 10;
  mem_lat_max = 60;
  // formed: commands written between the fill's data and the AtomicAck, and commands that
  // waited through the Atomic's fill and then wrote its line back
  if (ap_window == 0 || ap_wake_on_line == 0)
    tb_error($sformatf({"case not formed: %0d CMO_CMD writes between the fill's data and the AtomicAck, %0d commands ",
                        "woken by the other fill that wrote the Atomic's line back"}, ap_window, ap_wake_on_line));
  details = {details, $sformatf("runs=%0d cmd_before_fill=%0d before_ack=%0d after_ack=%0d ", run, ap_before_fill,
                                ap_window, ap_after_ack),
             $sformatf("written_back=%0d left=%0d woken_on_line=%0d ", ap_operated, ap_skipped, ap_wake_on_line)};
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
      if (debug) $display("%0d AMO_RANDOM PART_MASK %h", cycle, mask);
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
    if (debug) $display("%0d AMO_RANDOM %s done", cycle, what);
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
      else begin
        string kind = "acquire";
        if (results[owner].d_opcode == D_ATOMIC_ACK) kind = "Atomic";
        tb_error($sformatf("%s of line %h (A at %0d, D at %0d) read memory %0d times, the last at cycle %0d", kind,
                           ev.line, results[owner].issue_cycle, results[owner].done_cycle, reads_of[owner], ev.at));
      end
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
