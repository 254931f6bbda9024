// Dirty evictions in every bank against a memory that takes writes slower than the banks evict:
// the wait of each writeback from its eviction to its memory AW, against a stated bound
// (interface specification, memory ports; architecture, writeback buffer).

// The specification gives no bound for a writeback. Memory takes beats on every channel in half
// the cycles and answers B 64 cycles after the data. A bank has one write in its data phase at a
// time while its reads overlap, so the writes set the pace and every bank keeps its writeback
// buffer full. A write takes about 2*BEATS cycles of its port and the two ports carry the writes
// of every bank, so a bank's next write comes about every NBANKS*BEATS cycles. Served in turn, a
// writeback waits for its bank's other MSHRS-1 entries and as many victims waiting for an entry,
// then for an entry to free (its write, 64 cycles and the B): about 2*MSHRS*NBANKS*BEATS + 100
// cycles, 356 on the default build, plus some tens for the probe answer and VICTIM pass. WO_BOUND
// allows five times that; the stores keep coming for WO_SPAN cycles, three bounds, so a writeback
// that goes only once the evictions stop fails it. The directory shadow splits a wait into
// eviction to writeback entry (the VICTIM pass clears the way) and entry to AW.
localparam int WO_BOUND = 2000;
localparam int WO_SPAN = 3 * WO_BOUND;
localparam int WO_SETS = 8;  // sets per bank the stores go to: every store misses, each miss past
                             // the first WO_SETS*WAYS of a bank evicts a Modified line
localparam int WO_QUEUE = 4;  // stores waiting in each client model ahead of its sources
localparam int WO_TAG0 = 200;

typedef struct {
  u64 line;
  int bank;
  int client;
  longint evicted;  // ProbeI taken by the holder
  longint left;  // the directory shadow lost the line: its VICTIM pass took a writeback entry; -1 until then
  longint aw;  // -1 until the AW
  longint b;  // -1 until the B
  logic flagged;
} wo_wb_t;

wo_wb_t wo_wbs[u64];  // by line; each line is stored once and evicted at most once
u64 wo_waiting[$];  // evicted lines without their AW
int wo_pending;  // evicted lines without their B
int wo_probe_at;  // next probe_log entry to read
int wo_event_at;  // next mem_events entry to read
int wo_open[NBANKS];  // evicted, B not seen
int wo_open_peak[NBANKS];
longint wo_worst;
u64 wo_worst_line;
longint wo_worst_entry;  // eviction to writeback entry (VICTIM pass)
longint wo_worst_aw;  // writeback entry to AW
int wo_over;
logic wo_stop;
int wo_next;  // lines handed out

function void wo_reset();
  wo_wbs.delete();
  wo_waiting = {};
  wo_pending = 0;
  wo_probe_at = probe_log.size();
  wo_event_at = mem_events.size();
  for (int b = 0; b < NBANKS; b++) begin
    wo_open[b] = 0;
    wo_open_peak[b] = 0;
  end
  wo_worst = 0;
  wo_worst_line = 0;
  wo_worst_entry = 0;
  wo_worst_aw = 0;
  wo_over = 0;
  wo_stop = 1'b0;
  wo_next = 0;
endfunction

// Next fresh line: banks in turn, then WO_SETS sets of each, then a new tag
function u64 wo_line();
  int n = wo_next;
  int bank = n % NBANKS;
  int set = ((n / NBANKS) % WO_SETS) * 37 % NSETS;
  wo_next++;
  return line_in_set(bank, set, u64'(WO_TAG0 + n / (NBANKS * WO_SETS)));
endfunction

// Way of the line in its bank's directory shadow, -1 if absent
function int wo_dir_way(input u64 line);
  int key = bank_of(line) * NSETS + set_of(line);
  if (!dir_rows.exists(key)) return -1;
  for (int w = 0; w < NWAYS; w++)
    if (dir_rows[key].ways[w].state != pyl2_pkg::L2_INVALID && u64'(dir_rows[key].ways[w].tag) == tag_of(line))
      return w;
  return -1;
endfunction

function logic wo_in_dir(input u64 line);
  return wo_dir_way(line) >= 0;
endfunction

function void wo_report(input wo_wb_t w, input string how, input longint waited);
  int later = 0, later_in = 0;
  int way = wo_dir_way(w.line);
  string where = "no writeback entry yet";
  foreach (wo_wbs[l])
    if (wo_wbs[l].bank == w.bank && wo_wbs[l].evicted > w.evicted && wo_wbs[l].aw >= 0) begin
      later++;
      if (w.left >= 0 && wo_wbs[l].left > w.left) later_in++;
    end
  if (way >= 0)
    where = $sformatf("still in the directory, way %0d, state %s, sharers %b (no writeback entry yet)", way,
                      dir_rows[bank_of(w.line) * NSETS + set_of(w.line)].ways[way].state.name(),
                      dir_rows[bank_of(w.line) * NSETS + set_of(w.line)].ways[way].sharers);
  else if (w.left >= 0)
    where = $sformatf("in a writeback entry from cycle %0d, %0d writebacks of the bank entered after it went first",
                      w.left, later_in);
  tb_error($sformatf("writeback of line %h (bank %0d, evicted from client %0d at cycle %0d): %s %0d cycles, bound %0d; %0d writebacks of the bank evicted after it went first; %s",
                     w.line, w.bank, w.client, w.evicted, how, waited, WO_BOUND, later, where));
endfunction

// One cycle of the monitor: evictions from the probes the client models took, AW and B from
// the memory models
function void wo_sample();
  while (wo_probe_at < probe_log.size()) begin
    probe_ev_t p = probe_log[wo_probe_at];
    wo_wb_t w;
    wo_probe_at++;
    if (p.opcode != B_PROBE_I) begin
      tb_error($sformatf("ProbeS of line %h to client %0d: no line of this traffic is shared", p.line, p.client));
      continue;
    end
    if (wo_wbs.exists(p.line)) begin
      tb_error($sformatf("second eviction probe of line %h (first at cycle %0d)", p.line, wo_wbs[p.line].evicted));
      continue;
    end
    w.line = p.line;
    w.bank = bank_of(p.line);
    w.client = p.client;
    w.evicted = p.at;
    w.left = -1;
    w.aw = -1;
    w.b = -1;
    w.flagged = 1'b0;
    wo_wbs[p.line] = w;
    wo_waiting.push_back(p.line);
    wo_pending++;
    wo_open[w.bank]++;
    if (wo_open[w.bank] > wo_open_peak[w.bank]) wo_open_peak[w.bank] = wo_open[w.bank];
  end
  foreach (wo_waiting[i])
    if (wo_wbs[wo_waiting[i]].left < 0 && !wo_in_dir(wo_waiting[i])) wo_wbs[wo_waiting[i]].left = cycle;
  while (wo_event_at < mem_events.size()) begin
    mem_ev_t e = mem_events[wo_event_at];
    wo_event_at++;
    if (e.kind == MEV_AR) continue;
    if (!wo_wbs.exists(e.line)) begin
      tb_error($sformatf("memory %s of line %h with no eviction of it seen", (e.kind == MEV_AW) ? "AW" : "B", e.line));
      continue;
    end
    if (e.kind == MEV_AW) begin
      wo_wb_t w = wo_wbs[e.line];
      if (w.aw >= 0) tb_error($sformatf("second memory write of line %h", e.line));
      w.aw = e.at;
      if (w.left < 0) w.left = e.at;
      if (w.left - w.evicted > wo_worst_entry) wo_worst_entry = w.left - w.evicted;
      if (e.at - w.left > wo_worst_aw) wo_worst_aw = e.at - w.left;
      if (e.at - w.evicted > wo_worst) begin
        wo_worst = e.at - w.evicted;
        wo_worst_line = e.line;
      end
      if (w.flagged) wo_report(w, "AW after", e.at - w.evicted);
      wo_wbs[e.line] = w;
      foreach (wo_waiting[i])
        if (wo_waiting[i] == e.line) begin
          wo_waiting.delete(i);
          break;
        end
    end else begin
      if (wo_wbs[e.line].aw < 0 || wo_wbs[e.line].b >= 0) tb_error($sformatf("memory B of line %h out of turn", e.line));
      wo_wbs[e.line].b = e.at;
      wo_open[wo_wbs[e.line].bank]--;
      wo_pending--;
    end
  end
  foreach (wo_waiting[i]) begin
    u64 l = wo_waiting[i];
    if (!wo_wbs[l].flagged && cycle - wo_wbs[l].evicted > WO_BOUND) begin
      wo_wbs[l].flagged = 1'b1;
      wo_over++;
      wo_report(wo_wbs[l], "no AW after", cycle - wo_wbs[l].evicted);
      wo_stop = 1'b1;
    end
  end
endfunction

// ---------------------------------------------------------------------------------------
// wb_write_order: every client stores to fresh lines of WO_SETS sets in every bank, keeping its
// sources busy, so each miss past the first fills evicts a Modified line (ProbeI, ProbeAckData,
// writeback); memory takes beats in half the cycles and sends B 64 cycles after the data.
// Checked: every evicted line reaches the memory AW within WO_BOUND cycles of its eviction probe
// (the traffic stops at the first one that does not), exactly one write per evicted line, memory
// holding the line's latest data after its B, every grant golden (client model), every line read
// back at the end. Formed: every bank had MSHRS writebacks open (evicted, no B) at once.
// ---------------------------------------------------------------------------------------
task t_wb_write_order();
  int span = (len > 0) ? len : WO_SPAN;
  longint n = 0;
  int flushed = 0;
  int value = 0;
  string peaks = "";
  l1_capacity = WO_SETS * NWAYS * NBANKS + 64;  // no L1 victim: a line leaves an L1 only by ProbeI
  silent_pct = 0;
  mem_stall_pct = 50;
  mem_lat_min = 20;
  mem_lat_max = 40;
  mem_b_lat_max = 1;
  mem_b_extra = 63;  // B 64 cycles after the write's data
  // a fill's FILL pass waits for its victim's writeback entry, under this memory for longer than
  // the periodic inclusion check's 400-cycle quiet window; end_check checks it once all are written
  inclusion_on = 1'b0;
  wo_reset();
  while (n < span && !wo_stop) begin
    for (int c = 0; c < NCL; c++)
      while (dq[c].size() < WO_QUEUE) begin
        void'(push(c, OP_STORE, wo_line(), 8 * (value % 8), 8, {32'h0B0D_E000 | 32'(c), 32'(value)}));
        value++;
      end
    wo_sample();
    tick(1);
    n++;
  end
  // drain: the stores in flight end, then every open writeback writes
  n = 0;
  while (!(&l1_idle && dq_empty()) && n < 20000) begin
    wo_sample();
    tick(1);
    n++;
  end
  if (!(&l1_idle && dq_empty())) tb_error("stores not finished 20000 cycles after the traffic stopped");
  n = 0;
  while (wo_pending > 0 && n < 20000) begin
    wo_sample();
    tick(1);
    n++;
  end
  wo_sample();
  if (wo_pending > 0) tb_error($sformatf("%0d writebacks without their B 20000 cycles after the stores ended", wo_pending));
  // memory holds each written-back line's latest value (the line left every L1 and the L2)
  foreach (wo_wbs[l])
    if (wo_wbs[l].b >= 0) begin
      expect_mem_latest(l, "after its writeback");
      flushed++;
    end
  for (int b = 0; b < NBANKS; b++) begin
    peaks = {peaks, $sformatf("%s%0d", (b == 0) ? "" : "/", wo_open_peak[b])};
    if (!wo_stop && wo_open_peak[b] < NMSHRS)
      tb_error($sformatf("case not formed: bank %0d had at most %0d writebacks open, under MSHRS %0d", b,
                         wo_open_peak[b], NMSHRS));
  end
  details = {details, $sformatf("stores=%0d writebacks=%0d worst_wait=%0d (line %h; to entry %0d, entry to AW %0d) ",
                                wo_next, flushed, wo_worst, wo_worst_line, wo_worst_entry, wo_worst_aw),
             $sformatf("bound=%0d over=%0d open_peak=%s ", WO_BOUND, wo_over, peaks)};
  // end check at full memory speed
  mem_stall_pct = 0;
  mem_b_extra = 0;
  inclusion_on = 1'b1;
  end_check();
endtask

function logic dq_empty();
  for (int c = 0; c < NCL; c++) if (dq[c].size() != 0) return 1'b0;
  return 1'b1;
endfunction

task run_wb_order_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "wb_write_order": t_wb_write_order();
    default: found = 1'b0;
  endcase
endtask
