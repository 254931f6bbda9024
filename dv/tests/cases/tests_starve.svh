// Starvation probes: a set/way operation or a walk meeting a line that two clients keep
// re-acquiring, a miss into a set whose every way is held by hot hits, and a clean hit
// waiting for a grant-ack entry while other hits keep taking the entries.

// The specification gives no bound for these waits; each test allows a stated 5,000 cycles of
// continuing hot traffic (the architecture's fairness rule: a wait is bounded by the requests
// ahead times the transaction time, a few tens of cycles each here).
localparam int STARVE_BOUND = 5000;
localparam int STARVE_MIN_REACQ = 2;  // re-acquires of the hot line while the operation waited: formed

// Hot traffic: each slot is a (client, line) pair that acquires the line and drops it silently
// after its GrantAck (or releases it), then acquires it again as soon as it is gone
int hot_client[$];
u64 hot_line[$];
logic hot_release[$];
int hot_op[$];  // operation in flight, 0: none
logic hot_releasing[$];  // the operation in flight is the Release
logic hot_on = 1'b0;

function void hot_clear();
  hot_client = {};
  hot_line = {};
  hot_release = {};
  hot_op = {};
  hot_releasing = {};
endfunction

function void hot_add(input int client, input u64 line, input logic release_mode);
  hot_client.push_back(client);
  hot_line.push_back(line);
  hot_release.push_back(release_mode);
  hot_op.push_back(0);
  hot_releasing.push_back(1'b0);
endfunction

// One cycle of the hot traffic: start the next operation of every slot whose last one is done
function void hot_step();
  foreach (hot_op[k]) begin
    int c = hot_client[k];
    if (hot_op[k] != 0 && !results[hot_op[k]].done) continue;
    if (!hot_on) begin
      hot_op[k] = 0;
      continue;
    end
    if (hot_release[k]) begin
      if (hot_op[k] != 0 && !hot_releasing[k]) begin
        hot_op[k] = push(c, OP_RELEASE, hot_line[k]);  // waits in the model for its GrantAck
        hot_releasing[k] = 1'b1;
      end else begin
        hot_op[k] = push(c, OP_LOAD, hot_line[k], 0);
        hot_releasing[k] = 1'b0;
      end
    end else if (holder_state(hot_line[k], c) == ST_I) begin
      hot_op[k] = push(c, OP_CHECK, hot_line[k]);  // AcquireS, then a silent drop after its E
    end
  end
endfunction

function logic hot_idle();
  foreach (hot_op[k]) if (hot_op[k] != 0 && !results[hot_op[k]].done) return 1'b0;
  return 1'b1;
endfunction

task hot_run(input int cycles);
  repeat (cycles) begin
    hot_step();
    tick(1);
  end
endtask

task hot_stop();
  int n = 0;
  hot_on = 1'b0;
  while (!hot_idle() && n < 20000) begin
    hot_step();
    tick(1);
    n++;
  end
  if (!hot_idle()) tb_error("hot traffic did not drain in 20000 cycles after it stopped");
  wait_all_idle();
endtask

// APB access queued without waiting, so the hot traffic keeps running around it
function int apb_push(input logic write, input logic [11:0] addr, input logic [31:0] wdata);
  apb_req_t q;
  q.write = write;
  q.addr = addr;
  q.wdata = wdata;
  q.strb = 4'hF;
  q.opid = ++next_op_id;
  results[q.opid] = '0;
  apb_q.push_back(q);
  return q.opid;
endfunction

// Acquires of any of the lines accepted in [from, to]
function int acquires_between(input u64 lines[$], input longint from, input longint to);
  macq_t a[$];
  int n = 0;
  foreach (lines[i]) begin
    merge_acquires(lines[i], from, a);
    foreach (a[j]) if (a[j].accepted <= to) n++;
  end
  return n;
endfunction

// Grants of the lines whose A came after accepted_after and whose grant came before granted_by
function int overtakers(input u64 lines[$], input longint accepted_after, input longint granted_by);
  macq_t a[$];
  int n = 0;
  foreach (lines[i]) begin
    merge_acquires(lines[i], accepted_after + 1, a);
    foreach (a[j]) if (a[j].granted && a[j].first_valid >= 0 && a[j].first_valid < granted_by) n++;
  end
  return n;
endfunction

// First probe of a kind of the line to any client at or after a cycle, -1 if none
function longint first_probe(input u64 line, input logic [1:0] opcode, input longint since);
  foreach (probe_log[i]) if (probe_log[i].line == line && probe_log[i].opcode == opcode && probe_log[i].at >= since)
    return probe_log[i].at;
  return -1;
endfunction

// Drop a clean line once its GrantAck has gone (a drop before it is ignored by the model)
task drop_line(input int client, input u64 line);
  int n = 0;
  while (holder_state(line, client) != ST_I && n < 100) begin
    int id = push(client, OP_DROP, line);
    wait_op(id);
    tick(2);
    n++;
  end
  if (holder_state(line, client) != ST_I) tb_error($sformatf("client %0d could not drop line %h", client, line));
endtask

// One maintenance command started while the hot slots run. BUSY must clear within `bound`
// cycles of continuing hot traffic; formed when the hot line was accepted again at least
// STARVE_MIN_REACQ times while the command was BUSY.
task starve_cmo_round(input int op, input int scope, input logic [31:0] setway, input u64 hot, input int bound,
                      input string what, inout int formed, inout longint worst);
  logic [31:0] status = CMO_BUSY;
  longint t_cmd = -1, t_end = -1;
  int cmd_id, poll_id = 0, reacq;
  u64 hot_lines[$];
  hot_lines.push_back(hot);
  apb_write_ok(REG_CMO_STATUS, CMO_DONE | CMO_ERROR, "CMO_STATUS clear");
  apb_write_ok(REG_IRQ_STATUS, IRQ_BIT_CMO_DONE | IRQ_BIT_CMO_ERR, "IRQ_STATUS clear");
  apb_write_ok(REG_CMO_ADDR_LO, 32'(hot << 6), "CMO_ADDR_LO");
  apb_write_ok(REG_CMO_ADDR_HI, 32'((hot << 6) >> 32), "CMO_ADDR_HI");
  apb_write_ok(REG_CMO_SETWAY, setway, "CMO_SETWAY");
  hot_on = 1'b1;
  hot_run(200 + $urandom_range(40));
  cmd_id = apb_push(1'b1, REG_CMO_CMD, 32'((scope << 2) | op));
  while (!results[cmd_id].done) begin
    hot_step();
    tick(1);
  end
  if (results[cmd_id].value[32]) tb_error($sformatf("%s: CMO_CMD write got PSLVERR", what));
  t_cmd = cycle;
  while (t_end < 0 && cycle - t_cmd < bound) begin
    hot_step();
    if (poll_id == 0) poll_id = apb_push(1'b0, REG_CMO_STATUS, 0);
    else if (results[poll_id].done) begin
      status = results[poll_id].value[31:0];
      poll_id = 0;
      if (!status[0]) t_end = cycle;
    end
    tick(1);
  end
  // flush and invalidate: count up to the command's ProbeI of the line (the hot clients only
  // AcquireS, so no other ProbeI of it is sent); clean: over the whole BUSY time
  begin
    longint t_act = (t_end < 0) ? cycle : t_end;
    longint t_probe = first_probe(hot, B_PROBE_I, t_cmd);
    if (op != CMO_CLEAN && t_probe >= 0 && t_probe < t_act) t_act = t_probe;
    reacq = acquires_between(hot_lines, t_cmd, t_act);
  end
  if (t_end < 0) begin
    logic [31:0] late_status;
    tb_error($sformatf("%s: BUSY for %0d cycles of hot traffic, line %h accepted %0d times meanwhile", what, bound,
                       hot, reacq));
    if (reacq >= STARVE_MIN_REACQ) formed++;
    hot_stop();
    cmo_wait(late_status, 20000);
    details = {details, $sformatf("%s_after_stop=%0d ", what, cmo_done_at - t_cmd - bound)};
    status = late_status;
  end else begin
    if (reacq >= STARVE_MIN_REACQ) formed++;
    if (t_end - t_cmd > worst) worst = t_end - t_cmd;
    while (poll_id != 0 && !results[poll_id].done) tick(1);
    hot_stop();
  end
  if (status[2:1] != 2'b01) tb_error($sformatf("%s: CMO_STATUS %h, expected DONE", what, status));
  details = {details, $sformatf("%s=%0d/%0d ", what, (t_end < 0) ? -1 : t_end - t_cmd, reacq)};
endtask

// ---------------------------------------------------------------------------------------
// Set/way clean, flush and invalidate of the way holding a line that both clients keep
// re-acquiring (one drops it silently after each GrantAck, the other releases it)
// ---------------------------------------------------------------------------------------
task t_cmo_setway_hot_line();
  int bank = 0, set = 77 % NSETS, way = 2 % NWAYS;
  int ops[3] = '{CMO_CLEAN, CMO_FLUSH, CMO_INVAL};
  int formed = 0, rounds = 0;
  longint worst = 0;
  l1_capacity = 64;
  review_mem_latency(20);
  for (int round = 0; round < 6; round++) begin
    u64 hot = line_in_set(bank, set, round);  // clean in L2: invalidate loses nothing
    string what = $sformatf("r%0d_op%0d", round, ops[round % 3]);
    place_in_way(0, hot, way, 1'b0, 0);
    drop_line(0, hot);
    wait_all_idle();
    tick(50);
    hot_clear();
    hot_add(0, hot, round % 2 == 1);
    if (NCL > 1) hot_add(1, hot, round % 2 == 0);
    starve_cmo_round(ops[round % 3], SCOPE_SETWAY, setway_of(bank, set, way), hot, STARVE_BOUND, what, formed, worst);
    rounds++;
  end
  if (2 * formed < rounds)
    tb_error($sformatf("case not formed: only %0d of %0d commands saw the hot line accepted %0d times while BUSY",
                       formed, rounds, STARVE_MIN_REACQ));
  details = {details, $sformatf("formed=%0d/%0d worst_busy=%0d ", formed, rounds, worst)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Whole-cache flush, clean and invalidate while both clients keep re-acquiring one line. The
// walk of a nearly empty cache takes about one pipe slot per set (interface, maintenance
// commands), so the bound is 4 cycles per set on top of STARVE_BOUND. The hot line is in
// set 0, which the walk's first row op reads, so re-acquires before its ProbeI are waits.
// ---------------------------------------------------------------------------------------
task t_cmo_walk_hot_line();
  int bank = NBANKS - 1, set = 0, way = 1 % NWAYS;
  int ops[3] = '{CMO_FLUSH, CMO_CLEAN, CMO_INVAL};
  int formed = 0, rounds = 0;
  longint worst = 0;
  l1_capacity = 64;
  review_mem_latency(20);
  // the same walk with the line present and no hot traffic, for comparison (reported only)
  place_in_way(0, line_in_set(bank, set, 9), way, 1'b0, 0);
  drop_line(0, line_in_set(bank, set, 9));
  wait_all_idle();
  cmo_run(CMO_FLUSH, SCOPE_ALL, 0, 0, 1'b0, "idle_walk", 50000);
  for (int round = 0; round < 3; round++) begin
    u64 hot = line_in_set(bank, set, 10 + round);
    string what = $sformatf("r%0d_op%0d", round, ops[round]);
    place_in_way(0, hot, way, 1'b0, 0);
    drop_line(0, hot);
    wait_all_idle();
    tick(50);
    hot_clear();
    hot_add(0, hot, round % 2 == 1);
    if (NCL > 1) hot_add(1, hot, round % 2 == 0);
    starve_cmo_round(ops[round], SCOPE_ALL, 0, hot, STARVE_BOUND + 4 * NSETS, what, formed, worst);
    rounds++;
  end
  if (formed == 0)
    tb_error($sformatf("case not formed: no walk saw the hot line accepted %0d times while BUSY", STARVE_MIN_REACQ));
  details = {details, $sformatf("formed=%0d/%0d worst_busy=%0d ", formed, rounds, worst)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// (1) A demand miss into a set whose every way holds a line both clients keep re-acquiring
// (GrantAcks held E_HOLD cycles, and the other client's acquire of each line waits behind
// the holder): the miss may wait for a way, but must be granted within STARVE_BOUND cycles.
// (2) A clean hit while one client keeps more hits in flight than there are grant-ack
// entries (GrantAcks held GACK_HOLD cycles): granted within STARVE_BOUND cycles as well.
// ---------------------------------------------------------------------------------------
// Every line held at cycle t: an acquire of it accepted by then and not granted yet, or
// granted within the last e_hold cycles (its GrantAck still held back)
function logic all_held(input u64 lines[$], input longint t, input int e_hold);
  macq_t a[$];
  foreach (lines[i]) begin
    logic held = 1'b0;
    merge_acquires(lines[i], 0, a);
    foreach (a[j])
      if (a[j].accepted <= t && (!a[j].granted || (a[j].first_valid >= t - longint'(e_hold)))) held = 1'b1;
    if (!held) return 1'b0;
  end
  return 1'b1;
endfunction

// Wait for a waiting acquire while the hot traffic runs; formed when it waited at least
// min_wait cycles and, for a miss (e_hold > 0), every hot line was held as it reached S2,
// or, for a hit (need_full_gack), every grant-ack entry of its bank was in use meanwhile
task starve_wait_op(input int id, input u64 hot_lines[$], input u64 line, input string what, inout int formed,
                    inout longint worst, input int min_wait, input logic need_full_gack, input int e_hold);
  longint t_push = cycle, t_acc, t_grant;
  logic full_seen = 1'b0;
  macq_t a[$];
  int over;
  while (!results[id].done && cycle - t_push < STARVE_BOUND) begin
    int in_use = 0;
    hot_step();
    foreach (sink_owner[s]) if ((s >> GACK_BITS) == bank_of(line)) in_use++;
    if (in_use >= NMSHRS && !full_seen) begin  // every entry in use after the A and before the grant
      merge_acquires(line, t_push, a);
      if (a.size() > 0 && !a[0].granted) full_seen = 1'b1;
    end
    tick(1);
  end
  if (!results[id].done) begin
    tb_error($sformatf("%s: line %h not granted within %0d cycles of hot hits (%0d hot grants meanwhile)", what, line,
                       STARVE_BOUND, acquires_between(hot_lines, t_push, cycle)));
    formed++;  // it waited past the bound
    hot_stop();
    wait_op(id, 20000);
    details = {details, $sformatf("%s_after_stop=%0d ", what, results[id].done_cycle - t_push - STARVE_BOUND)};
    return;
  end
  merge_acquires(line, t_push, a);
  t_acc = (a.size() > 0) ? a[0].accepted : t_push;
  t_grant = (a.size() > 0 && a[0].granted) ? a[0].first_valid : results[id].done_cycle;
  over = overtakers(hot_lines, t_acc, t_grant);
  if (t_grant - t_acc > worst) worst = t_grant - t_acc;
  if (e_hold > 0) full_seen = all_held(hot_lines, t_acc + 3, e_hold);  // S2 is 3 cycles after the A
  if (t_grant - t_acc >= min_wait && (full_seen || (!need_full_gack && e_hold == 0))) formed++;
  // wait, hot grants that overtook it, hot acquires meanwhile, and whether the case formed
  details = {details, $sformatf("%s=%0d/%0d/%0d%s ", what, t_grant - t_acc, over,
                                acquires_between(hot_lines, t_acc, t_grant), full_seen ? "/held" : "")};
endtask

task t_set_full_hot_hits();
  localparam int E_HOLD = 100, GACK_HOLD = 150;
  int bank = 0, set = 91 % NSETS;
  int formed_set = 0, formed_gack = 0;
  longint worst_set = 0, worst_gack = 0, idle_miss;
  logic [63:0] v;
  op_result_t r;
  l1_capacity = 64;
  review_mem_latency(20);
  // an idle miss of the same bank, for the formed check: the miss must wait well beyond it
  begin
    u64 probe_line = line_in_set(bank, (set + 1) % NSETS, 0);
    int id = push(0, OP_LOAD, probe_line, 0);
    wait_op(id);
    idle_miss = results[id].done_cycle - results[id].issue_cycle;
    drop_line(0, probe_line);
  end
  for (int round = 0; round < 4; round++) begin
    u64 hot_lines[$];
    u64 miss_line = line_in_set(bank, set, 200 + round);
    int id;
    hot_lines = {};
    for (int w = 0; w < NWAYS; w++) begin
      u64 line = line_in_set(bank, set, 20 * round + w);
      hot_lines.push_back(line);
      place_in_way(0, line, w, 1'b0, 0);
      drop_line(0, line);
    end
    wait_all_idle();
    tick(50);
    hot_clear();
    foreach (hot_lines[k]) begin
      hot_add(0, hot_lines[k], 1'b0);
      if (NCL > 1) hot_add(1, hot_lines[k], 1'b1);
    end
    e_delay_min = E_HOLD;
    e_delay_max = E_HOLD;
    hot_on = 1'b1;
    hot_run(300 + 17 * round);
    id = push(0, OP_LOAD, miss_line, 8);
    starve_wait_op(id, hot_lines, miss_line, $sformatf("set_r%0d", round), formed_set, worst_set,
                   int'(idle_miss + 10), 1'b0, E_HOLD);
    hot_stop();
    e_delay_min = 0;
    e_delay_max = 0;
    wait_all_idle();
  end
  for (int round = 0; round < 4; round++) begin
    u64 hot_lines[$];
    u64 hit_line = line_in_set(bank, (set + 40 + round) % NSETS, 1);
    int hitter = (NCL > 1) ? 1 : 0;
    int id;
    hot_lines = {};
    for (int k = 0; k < 2 * NMSHRS; k++) hot_lines.push_back(line_in_set(bank, (set + 100 + k) % NSETS, 2 + round));
    load(0, hit_line, 0, v, r);
    drop_line(0, hit_line);
    wait_all_idle();
    hot_clear();
    foreach (hot_lines[k]) hot_add(hitter, hot_lines[k], 1'b0);
    e_delay_min = GACK_HOLD;
    e_delay_max = GACK_HOLD;
    hot_on = 1'b1;
    hot_run(3 * GACK_HOLD + 13 * round);  // the hot lines are hits by now
    id = push(0, OP_LOAD, hit_line, 16);
    starve_wait_op(id, hot_lines, hit_line, $sformatf("gack_r%0d", round), formed_gack, worst_gack, GACK_HOLD / 2, 1'b1, 0);
    hot_stop();
    e_delay_min = 0;
    e_delay_max = 0;
    wait_all_idle();
  end
  if (formed_set == 0) tb_error("case not formed: no miss met every way of its set held and waited");
  if (formed_gack == 0) tb_error("case not formed: no clean hit waited with every grant-ack entry in use");
  details = {details, $sformatf("idle_miss=%0d formed_set=%0d/4 worst_set=%0d formed_gack=%0d/4 worst_gack=%0d ",
                                idle_miss, formed_set, worst_set, formed_gack, worst_gack)};
  end_check();
endtask

task run_starve_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "cmo_setway_hot_line": t_cmo_setway_hot_line();
    "cmo_walk_hot_line": t_cmo_walk_hot_line();
    "set_full_hot_hits": t_set_full_hot_hits();
    default: found = 1'b0;
  endcase
endtask
