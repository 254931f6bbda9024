// Scrub's forced rate under load (interface specification, registers: SCRUB_INTERVAL; errors:
// scrub): one bank kept busy with hits while the walk meets a single-bit error every SETS/2 slots.

// The walk visits every (set, way, beat) of the bank, set fastest, one slot each. Every beat of
// every way of sets s and s + SETS/2 holds an error, so two walk reads of an error are SETS/2
// slots apart. With SCRUB_INTERVAL n, after max(n, SCRUB_MIN) cycles without a scrub slot scrub
// takes the next one, so under load a slot comes at least every max(n, SCRUB_MIN) + 1 cycles. A
// log reaches ERR_CE_* and IRQ_STATUS at most 16 cycles after its event (errors: error logs), so
// two DATA_CE logs are at most SETS/2 * (max(n, SCRUB_MIN) + 1) + 16 cycles apart, timed from
// irq_o's CE edges.
localparam int SR_LOG_SLACK = 16;
// SCRUB_MIN (registers: SCRUB_INTERVAL): 3 with DATA_BITS 256, 4 with 128
localparam int SR_SCRUB_MIN = (DBITS == 256) ? 3 : 4;
localparam int SR_GAPS = 4;  // gaps measured per interval
localparam int SR_LINES = 32;  // lines of the bank that the clients keep acquiring
localparam int SR_OUTSTANDING = 16;  // AcquireS outstanding per loading client
localparam int SR_MAX_LOADERS = 7;
localparam int SR_WAIT_BOUND = 2000;  // the specification's worst-wait limit (performance targets)
localparam int SR_INTERVALS[3] = '{1, 2, 4};

int sr_loaders[$];  // loading clients
u64 sr_lines[SR_LINES];
int sr_slot_op[SR_MAX_LOADERS][SR_OUTSTANDING];  // operation in flight per slot, 0: none
int sr_slot_line[SR_MAX_LOADERS][SR_OUTSTANDING];
longint sr_slot_since[SR_MAX_LOADERS][SR_OUTSTANDING];  // cycle the slot's operation was queued
logic sr_busy_line[SR_MAX_LOADERS][SR_LINES];  // line in flight for that client
int sr_next_line[SR_MAX_LOADERS];
logic sr_load_on = 1'b0;
int sr_logs_seen;  // ERR_CE_COUNT at the last log

// One cycle of the load: every free slot takes the next line its client does not hold and
// sends an AcquireS for it; the model drops the line silently after its GrantAck
function void sr_feed();
  foreach (sr_loaders[i]) begin
    int c = sr_loaders[i];
    for (int j = 0; j < SR_OUTSTANDING; j++) begin
      if (sr_slot_op[i][j] != 0) begin
        if (!results[sr_slot_op[i][j]].done) continue;
        sr_busy_line[i][sr_slot_line[i][j]] = 1'b0;
        sr_slot_op[i][j] = 0;
      end
      if (!sr_load_on) continue;
      for (int tries = 0; tries < SR_LINES; tries++) begin
        int k = sr_next_line[i];
        sr_next_line[i] = (k + 1) % SR_LINES;
        if (sr_busy_line[i][k] || holder_state(sr_lines[k], c) != ST_I) continue;
        sr_busy_line[i][k] = 1'b1;
        sr_slot_line[i][j] = k;
        sr_slot_op[i][j] = push(c, OP_CHECK, sr_lines[k]);
        sr_slot_since[i][j] = cycle;
        break;
      end
    end
  end
endfunction

function logic sr_load_idle();
  foreach (sr_loaders[i]) for (int j = 0; j < SR_OUTSTANDING; j++) if (sr_slot_op[i][j] != 0) return 1'b0;
  return 1'b1;
endfunction

task sr_run(input int cycles);
  repeat (cycles) begin
    sr_feed();
    tick(1);
  end
endtask

// Wait for the next DATA_CE log under load, check it is one of the placed errors, clear it
task sr_wait_log(input int bank, input int set_lo, input int set_hi, input int limit, output logic seen,
                 output longint at);
  logic [31:0] info, set_v, count;
  longint start = cycle;
  seen = 1'b0;
  while (!irq_level && cycle - start < limit) begin
    sr_feed();
    tick(1);
  end
  if (!irq_level) return;
  seen = 1'b1;
  at = cycle;
  csr_read_ok(REG_ERR_CE, info);
  csr_read_ok(REG_ERR_CE + 12'h004, set_v);
  csr_read_ok(REG_ERR_CE + 12'h010, count);
  if (!info[31] || info[3:0] != 4'd1 || info[13:12] != 2'd0 || int'(info[10:8]) != bank ||
      (int'(set_v) != set_lo && int'(set_v) != set_hi))
    tb_error($sformatf("ERR_CE_INFO %h SET %h: expected a DATA_CE of bank %0d, set %0d or %0d", info, set_v, bank,
                       set_lo, set_hi));
  sr_logs_seen = int'(count);
  csr_write_ok(REG_ERR_CE, 32'h8000_0000);
  csr_write_ok(REG_IRQ_STATUS, 32'h1);
  sr_run(2);
endtask

task csr_read_ok(input logic [11:0] addr, output logic [31:0] v);
  logic err;
  csr_read(addr, v, err);
  if (err) tb_error($sformatf("APB read of %h got PSLVERR", addr));
endtask

// A single-bit error in every beat of every way of a set: client 0's next line of the set fills
// the one way its partition mask allows, then an Atomic ADD 0 to each beat writes that beat
// with the armed flip
task sr_place_errors(input int bank, input int set);
  logic [63:0] v;
  op_result_t r;
  for (int w = 0; w < NWAYS; w++) begin
    u64 line = line_in_set(bank, set, w);
    csr_write_ok(12'h100, 32'(1) << w);
    load(0, line, 0, v, r);
    tick(40);  // the fill is written before the flip is armed (arm_inject checks ARM reads 1)
    for (int b = 0; b < NBEATS; b++) begin
      arm_inject(bank, 1'b0);
      amo(0, line, b * BEAT_BYTES, 8, AMO_ADD, 64'h0, r);
      tick(20);
      expect_inject_used();
    end
  end
endtask

// Grant rate and worst wait (A valid to first D beat, counted in the phase the D comes in) of a
// phase of the load ("load" before scrub, "n<k>" with SCRUB_INTERVAL k, "drain"), and the oldest
// load operation still unanswered at its end; a wait above the limit fails
task sr_phase_end(input string phase, input longint start);
  longint oldest = 0;
  u64 oldest_line = 0;
  foreach (sr_loaders[i])
    for (int j = 0; j < SR_OUTSTANDING; j++)
      if (sr_slot_op[i][j] != 0 && !results[sr_slot_op[i][j]].done && cycle - sr_slot_since[i][j] > oldest) begin
        oldest = cycle - sr_slot_since[i][j];
        oldest_line = sr_lines[sr_slot_line[i][j]];
      end
  details = {details, $sformatf("%s grants_per_cycle=%0.2f worst_wait=%0d oldest_open=%0d; ", phase,
                                real'(grants) / real'(cycle - start), worst_wait, oldest)};
  if (worst_wait > SR_WAIT_BOUND)
    tb_error($sformatf("%s: a load AcquireS (line %h) waited %0d cycles for its grant, limit %0d", phase,
                       worst_wait_line, worst_wait, SR_WAIT_BOUND));
  if (oldest > SR_WAIT_BOUND)
    tb_error($sformatf("%s: a load AcquireS (line %h) unanswered after %0d cycles, limit %0d", phase, oldest_line,
                       oldest, SR_WAIT_BOUND));
endtask

task t_scrub_interval_load();
  int bank = NBANKS - 1;
  int set_lo = NSETS / 4;
  int set_hi = NSETS / 4 + NSETS / 2;
  // clients 1..7 load the bank (CLIENTS - 1 on smaller builds, client 0 alone on one client)
  int loaders = (NCL > 1) ? ((NCL - 1 < SR_MAX_LOADERS) ? NCL - 1 : SR_MAX_LOADERS) : 1;
  int ids[$];
  int other = (NCL > 1) ? 1 : 0;
  logic [31:0] count;
  longint phase_start;
  // loaded lines: one per set from set 0 up, never in the error sets
  begin
    int set = 0;
    int k = 0;
    while (k < SR_LINES) begin
      if (set % NSETS != set_lo && set % NSETS != set_hi) begin
        sr_lines[k] = line_in_set(bank, set % NSETS, 100 + set / NSETS);
        k++;
      end
      set++;
    end
  end
  sr_loaders = {};
  for (int i = 0; i < loaders; i++) sr_loaders.push_back((NCL > 1) ? i + 1 : 0);
  for (int i = 0; i < SR_MAX_LOADERS; i++) begin
    sr_next_line[i] = (i * 5) % SR_LINES;
    for (int j = 0; j < SR_OUTSTANDING; j++) sr_slot_op[i][j] = 0;
    for (int k = 0; k < SR_LINES; k++) sr_busy_line[i][k] = 1'b0;
  end
  l1_capacity = 64;  // every source usable
  silent_pct = 100;

  // errors placed with SCRUB_EN off, the bank otherwise quiet
  clear_err_logs();
  csr_write_ok(REG_IRQ_ENABLE, 32'h1);  // CE only: irq_o marks each DATA_CE log
  sr_place_errors(bank, set_lo);
  sr_place_errors(bank, set_hi);
  csr_write_ok(12'h100, 32'((1 << NWAYS) - 1));
  csr_read_ok(REG_ERR_CE + 12'h010, count);
  if (count != 0) tb_error($sformatf("%0d correctable errors logged while the errors were placed", count));
  // the loaded lines filled and shared by two clients, so later AcquireS are hits without probes
  for (int k = 0; k < SR_LINES; k++) ids.push_back(push(0, OP_LOAD, sr_lines[k]));
  foreach (ids[i]) wait_op(ids[i]);
  ids = {};
  for (int k = 0; k < SR_LINES; k++) ids.push_back(push(other, OP_LOAD, sr_lines[k]));
  foreach (ids[i]) wait_op(ids[i]);
  ids = {};
  for (int k = 0; k < SR_LINES; k++) begin
    ids.push_back(push(0, OP_DROP, sr_lines[k]));
    ids.push_back(push(other, OP_DROP, sr_lines[k]));
  end
  foreach (ids[i]) wait_op(ids[i]);
  csr_write_ok(REG_ERR_CE, 32'h8000_0000);
  csr_write_ok(REG_IRQ_STATUS, 32'h1F);

  measure = 1'b1;
  sr_load_on = 1'b1;
  stats_reset();
  phase_start = cycle;
  sr_run(1000);
  sr_phase_end("load", phase_start);
  sr_logs_seen = 0;
  for (int i = 0; i < 3; i++) begin
    int n = SR_INTERVALS[i];
    int forced = (n > SR_SCRUB_MIN) ? n : SR_SCRUB_MIN;  // cycles without a slot before a forced one
    int bound = (NSETS / 2) * (forced + 1) + SR_LOG_SLACK;
    longint last, at;
    logic seen;
    stats_reset();
    phase_start = cycle;
    csr_write_ok(REG_SCRUB_INTERVAL, 32'(n));
    if (i == 0) csr_write_ok(REG_CTRL, 32'h2);  // SCRUB_EN
    // the first log after the change ends a gap partly under the old interval: not measured
    sr_wait_log(bank, set_lo, set_hi, 4 * bound, seen, last);
    details = {details, $sformatf("n%0d gaps=", n)};  // then the phase's rate and wait
    for (int g = 0; g < SR_GAPS && seen; g++) begin
      sr_wait_log(bank, set_lo, set_hi, 4 * bound, seen, at);
      if (!seen) break;
      details = {details, $sformatf("%0d%s", at - last, (g == SR_GAPS - 1) ? " " : "/")};
      if (at - last > bound)
        tb_error($sformatf("SCRUB_INTERVAL %0d: %0d cycles between DATA_CE logs, bound %0d (%0d slots x %0d + %0d)",
                           n, at - last, bound, NSETS / 2, forced + 1, SR_LOG_SLACK));
      last = at;
    end
    if (!seen) begin
      tb_error($sformatf("SCRUB_INTERVAL %0d: no DATA_CE log in %0d cycles (%0d logged so far of %0d placed)", n,
                         4 * bound, sr_logs_seen, 2 * NWAYS * NBEATS));
      break;
    end
    sr_phase_end($sformatf("n%0d", n), phase_start);
  end
  csr_write_ok(REG_CTRL, 32'h0);
  sr_load_on = 1'b0;
  stats_reset();
  phase_start = cycle;
  begin
    int waited = 0;
    while (!sr_load_idle() && waited < 20000) begin
      sr_feed();
      tick(1);
      waited++;
    end
    if (!sr_load_idle()) tb_error("load did not drain in 20000 cycles after it stopped");
  end
  wait_all_idle();
  sr_phase_end("drain", phase_start);
  measure = 1'b0;
  details = {details, $sformatf("loaders=%0d ", loaders)};
  csr_read_ok(REG_ERR_UE, count);
  if (count[31]) tb_error($sformatf("ERR_UE_INFO %h: an uncorrectable error was logged", count));
  end_check();
endtask

task run_scrub_rate_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "scrub_interval_load": t_scrub_interval_load();
    default: found = 1'b0;
  endcase
endtask
