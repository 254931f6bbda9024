// Scrub's forced rate under load (interface specification, registers: SCRUB_INTERVAL; errors:
// scrub): one bank kept busy with hits while the walk meets a single-bit error every SETS/2 slots,
// and SCRUB_INTERVAL and SCRUB_EN written at random times under client and DMA traffic.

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
      sc_wait_inject_used();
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

// ---------------------------------------------------------------------------------------
// SCRUB_INTERVAL and CTRL.SCRUB_EN written at random times under client and DMA traffic
// (registers: CTRL, SCRUB_INTERVAL; errors: scrub). Every beat of every way of a few sets of
// the last bank holds a double-bit error, which the walk logs on each visit and leaves, so
// DATA_UE logs come every pass, sc_spacing walk slots apart. With SCRUB_EN and n > 0 a scrub
// slot comes at least every max(n, SCRUB_MIN) + 1 cycles against A candidates, so once a value
// has settled two logs are at most sc_spacing x (max(n, SCRUB_MIN) + 1) + 16 cycles apart.
// C and MSHR work go above a forced slot, with no figure in the specification: each C message
// and memory burst of the bank in a gap adds SC_HIGHER_CYCLES. n = 0 needs no log; with
// SCRUB_EN = 0 none comes once the slots already issued have logged.
localparam int SC_INTERVAL = 32;  // the interval the writes start from and come back to
localparam int SC_PLACE_MAX = 256;  // error beats placed at most
localparam int SC_MIN_SPACING = 16;  // fewest walk slots between two error beats
localparam int SC_SETTLE = SC_INTERVAL + 1 + 8;  // a slot under the old value, the write's own latency
localparam int SC_OFF_DRAIN = 64;  // walk slots issued before SCRUB_EN went low log within this
// a C message or fill and the replay it may wake each hold the data path for a line's beats,
// plus a read-modify-write
localparam int SC_HIGHER_CYCLES = 2 * NBEATS + 4;
localparam int SC_TRAFFIC_LINES = 48;

int sc_spacing;  // walk slots between two error beats
int sc_err_set[$];
logic sc_en;
int sc_n;
longint sc_changed_at;  // cycle the last register write ended
logic sc_settled;  // a log came since that write
longint sc_last_log;
longint sc_higher;  // memory read and write bursts of the bank so far (C messages: the C monitor)
longint sc_higher_mark;  // sc_higher at the start of the current gap
int sc_mem_seen;  // mem_events already counted
longint sc_ue_count;  // ERR_UE_COUNT as last read
logic sc_flagged;  // this window's overdue error was reported
int sc_to_zero, sc_to_4, sc_to_1_3, sc_to_mid, sc_to_base, sc_en_off, sc_en_on;  // writes by kind
int sc_logs, sc_gaps_low, sc_gaps_base, sc_gaps_other;
real sc_worst_low, sc_worst_base, sc_worst_other;  // gap over bound
longint sc_gap_cycles, sc_gap_higher;  // summed over measured gaps
int sc_worst_excess;  // most cycles a gap went over its bound before the allowance
longint sc_worst_excess_higher;
longint sc_least_margin;  // fewest cycles a gap stayed under its bound with the allowance

function int sc_bound(input int n);
  int forced = (n > SR_SCRUB_MIN) ? n : SR_SCRUB_MIN;
  return sc_spacing * (forced + 1) + SR_LOG_SLACK;
endfunction

function logic sc_forced();
  return sc_en && sc_n > 0;
endfunction

function void sc_count_higher(input int bank);
  while (sc_mem_seen < mem_events.size()) begin
    if (mem_events[sc_mem_seen].kind != MEV_B && bank_of(mem_events[sc_mem_seen].line) == bank) sc_higher++;
    sc_mem_seen++;
  end
endfunction

function longint sc_higher_now();
  longint n = sc_higher;
  for (int c = 0; c < NCL; c++) for (int k = 0; k < 4; k++) n += cs_kind_count[c][k];
  return n;
endfunction

// ARM reads 0 once a data-array write has taken the flips
task sc_wait_inject_used();
  logic [31:0] v = 32'h1;
  longint start = cycle;
  while (v[0] && cycle - start < 40) csr_read_ok(REG_ERR_INJECT, v);
  if (v[0]) tb_error($sformatf("ERR_INJECT reads %h 40 cycles after the Atomic: no array write took the flips", v));
endtask

// A double-bit error in every beat of every way of a set: client 0's line fills the one way
// its partition mask allows, then an Atomic ADD 0 to each beat writes it with the armed flips
task sc_place_errors(input int bank, input int set);
  logic [63:0] v;
  op_result_t r;
  gline_t g;
  for (int w = 0; w < NWAYS; w++) begin
    u64 line = line_in_set(bank, set, w);
    csr_write_ok(12'h100, 32'(1) << w);
    load(0, line, 0, v, r);
    tick(40);  // the fill is written before the flips are armed
    for (int b = 0; b < NBEATS; b++) begin
      arm_inject(bank, 1'b1);
      amo(0, line, b * BEAT_BYTES, 8, AMO_ADD, 64'h0, r);
      sc_wait_inject_used();
    end
    g = gold_get(line);
    g.poison = '1;  // every beat reads uncorrectable from here on
    gold_put(line, g);
  end
endtask

// Logs since the last look: the first one's INFO, SET and ADDR_LO (DATA_UE of the bank,
// source bank, an error line's set, way and address), then INFO and IRQ_STATUS cleared. The
// gap ends when irq_o was seen; a log that came while they were read counts from now.
task sc_take_log(input int bank);
  logic [31:0] info, set_v, addr_lo, count, count_after;
  longint seen_at = cycle;
  longint gap_end, log_at;
  int set;
  u64 line;
  csr_read_ok(REG_ERR_UE + 12'h010, count);
  if (longint'(count) != sc_ue_count) begin
    csr_read_ok(REG_ERR_UE, info);
    csr_read_ok(REG_ERR_UE + 12'h004, set_v);
    csr_read_ok(REG_ERR_UE + 12'h008, addr_lo);
    set = int'(set_v[14:0]);
    line = line_in_set(bank, set, int'(info[19:16]));
    if (!info[31] || info[3:0] != 4'd2 || info[13:12] != 2'd0 || int'(info[10:8]) != bank ||
        int'(info[19:16]) >= NWAYS || !(set inside {sc_err_set}) || addr_lo != 32'(line << 6))
      tb_error($sformatf("ERR_UE_INFO %h SET %h ADDR_LO %h: expected a DATA_UE of bank %0d in an error set", info,
                         set_v, addr_lo, bank));
  end
  csr_write_ok(REG_ERR_UE, 32'h8000_0000);
  csr_write_ok(REG_IRQ_STATUS, 32'h2);
  csr_read_ok(REG_ERR_UE + 12'h010, count_after);
  if (longint'(count_after) == sc_ue_count) return;  // irq_o of a log counted at the last look
  gap_end = (longint'(count) != sc_ue_count) ? seen_at : cycle;
  log_at = (count_after != count || longint'(count) > sc_ue_count + 1) ? cycle : seen_at;
  sc_ue_count = longint'(count_after);
  sc_logs++;
  if (!sc_en && gap_end - sc_changed_at > SC_OFF_DRAIN)
    tb_error($sformatf("DATA_UE logged at cycle %0d, %0d cycles after SCRUB_EN was cleared", gap_end,
                       gap_end - sc_changed_at));
  if (!sc_forced()) return;
  if (sc_settled) begin
    longint gap = gap_end - sc_last_log;
    longint higher = sc_higher_now() - sc_higher_mark;
    int bound = sc_bound(sc_n);
    longint allowed = longint'(bound) + higher * SC_HIGHER_CYCLES;
    real ratio = real'(gap) / real'(bound);
    sc_gap_cycles += gap;
    sc_gap_higher += higher;
    if (gap - bound > sc_worst_excess) begin
      sc_worst_excess = int'(gap - bound);
      sc_worst_excess_higher = higher;
    end
    if (allowed - gap < sc_least_margin) sc_least_margin = allowed - gap;
    if (gap > allowed)
      tb_error($sformatf("SCRUB_INTERVAL %0d: %0d cycles between DATA_UE logs (to cycle %0d), bound %0d + %0d x %0d",
                         sc_n, gap, gap_end, bound, higher, SC_HIGHER_CYCLES));
    if (sc_n == SC_INTERVAL) begin
      sc_gaps_base++;
      if (ratio > sc_worst_base) sc_worst_base = ratio;
    end else if (sc_n <= 4) begin
      sc_gaps_low++;
      if (ratio > sc_worst_low) sc_worst_low = ratio;
    end else begin
      sc_gaps_other++;
      if (ratio > sc_worst_other) sc_worst_other = ratio;
    end
  end
  sc_settled = 1'b1;
  sc_last_log = log_at;
  sc_higher_mark = sc_higher_now();
endtask

// No log overdue: since the last one under a settled value, or since the write
function void sc_watch();
  longint higher = sc_higher_now() - sc_higher_mark;
  longint since = sc_settled ? sc_last_log : sc_changed_at;
  int bound = sc_settled ? sc_bound(sc_n) : sc_bound(sc_n) + SC_SETTLE;
  if (!sc_forced() || sc_flagged || cycle <= since + bound + higher * SC_HIGHER_CYCLES) return;
  if (sc_settled)
    tb_error($sformatf("SCRUB_INTERVAL %0d: no DATA_UE log for %0d cycles since the last at %0d, bound %0d + %0d x %0d",
                       sc_n, cycle - since, since, bound, higher, SC_HIGHER_CYCLES));
  else
    tb_error($sformatf("SCRUB_INTERVAL %0d: no DATA_UE log %0d cycles after the write at %0d, bound %0d + %0d x %0d",
                       sc_n, cycle - since, since, bound, higher, SC_HIGHER_CYCLES));
  sc_flagged = 1'b1;
endfunction

task sc_step(input int bank);
  sr_feed();
  if ($urandom_range(3) == 0) ct_dma_step();
  tick(1);
  sc_count_higher(bank);
  sc_watch();
  if (irq_level) sc_take_log(bank);
endtask

task sc_run(input int bank, input int cycles);
  longint end_at = cycle + cycles;
  while (cycle < end_at) sc_step(bank);
endtask

// One register write; the window of the new value starts when it has ended
task sc_write(input logic en, input int n);
  logic [31:0] v;
  tb_note($sformatf("SCRUB_EN %0d SCRUB_INTERVAL %0d written", en, n));
  if (en != sc_en) begin
    csr_write_ok(REG_CTRL, en ? 32'h2 : 32'h0);
    if (en) sc_en_on++;
    else sc_en_off++;
  end else begin
    csr_write_ok(REG_SCRUB_INTERVAL, 32'(n));
    csr_read_ok(REG_SCRUB_INTERVAL, v);
    if (v != 32'(n)) tb_error($sformatf("SCRUB_INTERVAL reads %h after a write of %h", v, n));
    if (n == 0) sc_to_zero++;
    else if (n == SC_INTERVAL) sc_to_base++;
    else if (n == 4) sc_to_4++;
    else if (n < 4) sc_to_1_3++;
    else sc_to_mid++;
  end
  sc_en = en;
  sc_n = n;
  sc_changed_at = cycle;
  sc_settled = 1'b0;
  sc_flagged = 1'b0;
  sc_higher_mark = sc_higher_now();
endtask

task t_scrub_interval_change();
  int bank = NBANKS - 1;
  int loaders = (NCL > 1) ? ((NCL - 1 < SR_MAX_LOADERS) ? NCL - 1 : SR_MAX_LOADERS) : 0;
  int other = (NCL > 1) ? 1 : 0;
  int writes = (len > 0) ? len : 40;
  int load_sets[$];
  int ids[$];
  logic [31:0] count;
  int m = 1;
  // error sets: as many as SC_PLACE_MAX beats allow, at least SC_MIN_SPACING slots apart
  while (2 * m * NWAYS * NBEATS <= SC_PLACE_MAX && NSETS / (2 * m) >= SC_MIN_SPACING) m *= 2;
  sc_spacing = NSETS / m;
  sc_err_set = {};
  for (int k = 0; k < m; k++) sc_err_set.push_back(sc_spacing / 2 + k * sc_spacing);
  // loaded lines: one per set from set 0 up, never in an error set
  begin
    int set = 0;
    int k = 0;
    while (k < SR_LINES) begin
      if (!((set % NSETS) inside {sc_err_set})) begin
        sr_lines[k] = line_in_set(bank, set % NSETS, 100 + set / NSETS);
        load_sets.push_back(set % NSETS);
        k++;
      end
      set++;
    end
  end
  // random traffic: half its lines in the bank (all with one bank), none in an error or loaded set
  ct_traffic = {};
  begin
    u64 line = 64'h10_0000;
    int room_in = (NBANKS == 1) ? SC_TRAFFIC_LINES : SC_TRAFFIC_LINES / 2;
    int room_out = SC_TRAFFIC_LINES - room_in;
    while (room_in + room_out > 0) begin
      if (bank_of(line) != bank) begin
        if (room_out > 0) begin
          ct_traffic.push_back(line);
          room_out--;
        end
      end else if (room_in > 0 && !(set_of(line) inside {sc_err_set}) && !(set_of(line) inside {load_sets})) begin
        ct_traffic.push_back(line);
        room_in--;
      end
      line++;
    end
  end
  footprint = ct_traffic;
  sr_loaders = {};
  for (int i = 0; i < loaders; i++) sr_loaders.push_back(i + 1);
  for (int i = 0; i < SR_MAX_LOADERS; i++) begin
    sr_next_line[i] = (i * 5) % SR_LINES;
    for (int j = 0; j < SR_OUTSTANDING; j++) sr_slot_op[i][j] = 0;
    for (int k = 0; k < SR_LINES; k++) sr_busy_line[i][k] = 1'b0;
  end
  l1_capacity = 64;
  silent_pct = 100;
  rnd_issue_pct[0] = 40;
  pct_release = 10;
  ct_dma_open = {};
  ct_dma_bursts = 0;

  clear_err_logs();
  csr_write_ok(REG_IRQ_ENABLE, 32'h2);  // UE only: irq_o marks each DATA_UE log
  foreach (sc_err_set[i]) sc_place_errors(bank, sc_err_set[i]);
  csr_write_ok(12'h100, 32'((1 << NWAYS) - 1));
  csr_read_ok(REG_ERR_CE + 12'h010, count);
  if (count != 0) tb_error($sformatf("%0d correctable errors logged while the errors were placed", count));
  // loaded lines filled and shared by two clients, so the loaders' AcquireS hit without probes
  if (loaders > 0) begin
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
  end
  csr_write_ok(REG_ERR_UE, 32'h8000_0000);
  csr_write_ok(REG_ERR_UE + 12'h010, 32'h0);
  csr_write_ok(REG_IRQ_STATUS, 32'h1F);
  sc_ue_count = 0;
  sc_logs = 0;
  sc_gaps_low = 0;
  sc_gaps_base = 0;
  sc_gaps_other = 0;
  sc_worst_low = 0.0;
  sc_worst_base = 0.0;
  sc_worst_other = 0.0;
  sc_worst_excess = -1000000;
  sc_least_margin = 1000000;
  sc_gap_cycles = 0;
  sc_gap_higher = 0;
  sc_worst_excess_higher = 0;
  sc_higher = 0;
  sc_mem_seen = mem_events.size();
  cs_reset();
  cs_bank = bank;
  cs_on = 1'b1;

  // traffic, then SCRUB_INTERVAL 32 with SCRUB_EN
  details = {details, $sformatf("traffic_from=%0d ", cycle)};
  sr_load_on = (loaders > 0);
  rnd_ops[0] = 1000000;
  sc_en = 1'b0;
  sc_n = 0;
  sc_write(1'b0, SC_INTERVAL);
  sc_run(bank, 200);
  sc_write(1'b1, SC_INTERVAL);
  sc_to_zero = 0;
  sc_to_4 = 0;
  sc_to_1_3 = 0;
  sc_to_mid = 0;
  sc_to_base = 0;
  sc_en_off = 0;
  sc_en_on = 0;
  for (int w = 0; w < writes; w++) begin
    logic en = sc_en;
    int n = sc_n;
    int p = $urandom_range(99);
    // a forced value held for one to three bounds, n <= 4 longer for its short gaps
    if (!sc_forced()) sc_run(bank, $urandom_range(1500, 50));
    else if (sc_n <= 4) sc_run(bank, $urandom_range(6 * sc_bound(sc_n) + SC_SETTLE, sc_bound(sc_n)));
    else sc_run(bank, $urandom_range(3 * sc_bound(sc_n), sc_bound(sc_n)));
    // every change of the brief once, then at random
    if (w < 8) begin
      case (w)
        0: n = 0;
        2: n = 4;
        4: n = $urandom_range(3, 1);
        6: en = 1'b0;
        7: en = 1'b1;
        default: n = SC_INTERVAL;
      endcase
    end else if (!en) begin
      if (p < 70) en = 1'b1;
      else n = (p < 85) ? 0 : SC_INTERVAL;
    end else if (n == SC_INTERVAL) begin
      if (p < 25) n = 0;
      else if (p < 45) n = 4;
      else if (p < 65) n = $urandom_range(3, 1);
      else if (p < 80) n = $urandom_range(SC_INTERVAL - 1, 5);
      else en = 1'b0;
    end else begin
      if (p < 60) n = SC_INTERVAL;
      else if (p < 70) n = 0;
      else if (p < 80) n = $urandom_range(4, 1);
      else if (p < 90) n = $urandom_range(SC_INTERVAL - 1, 5);
      else en = 1'b0;
    end
    sc_write(en, n);
  end
  sc_run(bank, sc_forced() ? sc_bound(sc_n) * 3 / 2 : 200);

  // traffic stops, scrub off
  sr_load_on = 1'b0;
  rnd_ops[0] = 0;
  begin
    int waited = 0;
    while ((!sr_load_idle() || ct_dma_open.size() != 0) && waited < 20000) begin
      sr_feed();
      for (int i = ct_dma_open.size() - 1; i >= 0; i--) if (results[ct_dma_open[i]].done) ct_dma_open.delete(i);
      tick(1);
      waited++;
    end
    if (!sr_load_idle() || ct_dma_open.size() != 0) tb_error("traffic did not drain in 20000 cycles after it stopped");
  end
  sc_write(1'b0, sc_n);
  wait_all_idle();
  cs_on = 1'b0;
  if (sc_logs == 0) tb_error("no DATA_UE log at all");
  if (sc_gaps_base == 0 || sc_gaps_low == 0)
    tb_error($sformatf("gaps measured: %0d at SCRUB_INTERVAL %0d, %0d at 1..4: too few windows", sc_gaps_base,
                       SC_INTERVAL, sc_gaps_low));
  csr_read_ok(REG_ERR_CE + 12'h010, count);
  if (count != 0) tb_error($sformatf("%0d correctable errors logged under traffic", count));
  details = {details, $sformatf("writes=%0d (to0=%0d to4=%0d to1..3=%0d mid=%0d to32=%0d en_off=%0d en_on=%0d) ",
                                writes, sc_to_zero, sc_to_4, sc_to_1_3, sc_to_mid, sc_to_base, sc_en_off, sc_en_on),
             $sformatf("spacing=%0d logs=%0d gaps n32=%0d/%0.2f n1..4=%0d/%0.2f other=%0d/%0.2f ", sc_spacing, sc_logs,
                       sc_gaps_base, sc_worst_base, sc_gaps_low, sc_worst_low, sc_gaps_other, sc_worst_other),
             $sformatf("worst_excess=%0d higher=%0d least_margin=%0d higher_per_kcycle=%0.1f ", sc_worst_excess,
                       sc_worst_excess_higher, sc_least_margin,
                       1000.0 * real'(sc_gap_higher) / real'(sc_gap_cycles + 1)),
             $sformatf("dma=%0d loaders=%0d ", ct_dma_bursts, loaders)};
  end_check();
endtask

task run_scrub_rate_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "scrub_interval_load": t_scrub_interval_load();
    "scrub_interval_change": t_scrub_interval_change();
    default: found = 1'b0;
  endcase
endtask
