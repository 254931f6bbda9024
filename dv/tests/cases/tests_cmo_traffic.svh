// Maintenance commands under random client and DMA traffic (interface specification,
// registers: maintenance commands): invalidate in all three scopes, clean by address and by
// set/way, flush by address; each command counted as formed when traffic had lines of its sets.

localparam int CT_LINE_BOUND = 5000;  // cycles from CMO_CMD to BUSY low, by address and by set/way
localparam int CT_WALK_BOUND = 40000;  // the same for a whole-cache walk
localparam int CT_PIN_WAY = 0;  // the way traffic never allocates into (every mask leaves it out)

u64 ct_traffic[$];  // lines of the random traffic, client and DMA
int ct_dma_open[$];  // DMA bursts not yet answered
int ct_dma_bursts;
longint ct_worst_busy;
int ct_undecided;  // memory checks whose window fell outside the kept versions (each fails)
int ct_dma_open_fits;  // memory checks met by a version with an unanswered DMA write merged over it

// Traffic holds the line: Modified in an L1, or an acquire accepted and not yet granted
function logic ct_line_busy(input u64 line);
  for (int c = 0; c < NCL; c++) if (holder_state(line, c) == ST_M) return 1'b1;
  if (macq.exists(line)) foreach (macq[line][i]) if (!macq[line][i].granted) return 1'b1;
  return 1'b0;
endfunction

// Traffic lines of one (bank, set) that traffic holds; set < 0: of any set
function int ct_busy_lines(input int bank, input int set);
  int n = 0;
  foreach (ct_traffic[i])
    if ((set < 0 || (bank_of(ct_traffic[i]) == bank && set_of(ct_traffic[i]) == set)) && ct_line_busy(ct_traffic[i])) n++;
  return n;
endfunction

task ct_traffic_on();
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 1000000;  // until ct_traffic_off
  tick(2);
endtask

task ct_traffic_off();
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  while (ct_dma_open.size() != 0) begin
    if (!results[ct_dma_open[0]].done) dma_wait(ct_dma_open[0], "traffic burst", 40000);
    void'(ct_dma_open.pop_front());
  end
  wait_all_idle(100000);
endtask

// At most two DMA bursts in flight, each within one traffic line; no two writes of a line open
function void ct_dma_step();
  u64 line;
  logic write;
  int start, beats;
  for (int i = ct_dma_open.size() - 1; i >= 0; i--) if (results[ct_dma_open[i]].done) ct_dma_open.delete(i);
  if (ct_dma_open.size() >= 2 || $urandom_range(7) != 0) return;
  line = ct_traffic[$urandom_range(ct_traffic.size() - 1)];
  write = $urandom_range(1);
  if (write)
    foreach (ct_dma_open[i])
      if (dma_cmds[ct_dma_open[i]].write && (dma_cmds[ct_dma_open[i]].addr >> 6) == line) return;
  start = $urandom_range(3);
  beats = $urandom_range(4 - start, 1);
  ct_dma_open.push_back(dma_push(write, $urandom_range(15), (line << 6) + u64'(16 * start), beats, 4, DMA_INCR,
                                 $urandom(), 1'b1));
  ct_dma_bursts++;
endfunction

// Wait for BUSY low within the bound, keeping DMA traffic going; busy_seen: a poll found traffic
// holding a line of (bank, set) (set < 0: any traffic line); target_seen: holding the target
task ct_wait(input int bank, input int set, input u64 target, input int bound, input string what,
             output logic busy_seen, output logic target_seen);
  logic [31:0] status, irq_status;
  logic err;
  status = CMO_BUSY;
  busy_seen = 1'b0;
  target_seen = 1'b0;
  while (status[0] && cycle - cmo_started_at < 100000) begin
    if (ct_busy_lines(bank, set) > 0) busy_seen = 1'b1;
    if (ct_line_busy(target)) target_seen = 1'b1;
    ct_dma_step();
    csr_read(REG_CMO_STATUS, status, err);
  end
  cmo_done_at = cycle;
  if (status[0]) tb_error($sformatf("%s: still BUSY after 100000 cycles", what));
  else if (cmo_done_at - cmo_started_at > bound)
    tb_error($sformatf("%s: BUSY for %0d cycles, bound %0d", what, cmo_done_at - cmo_started_at, bound));
  if (cmo_done_at - cmo_started_at > ct_worst_busy) ct_worst_busy = cmo_done_at - cmo_started_at;
  apb_read_ok(REG_IRQ_STATUS, irq_status, "IRQ_STATUS");
  if (status[2:1] != 2'b01 || !irq_status[3] || irq_status[4])
    tb_error($sformatf("%s: CMO_STATUS %h IRQ_STATUS %h, expected DONE and CMO_DONE only", what, status, irq_status));
endtask

// Memory at DONE holds a version of the line that was the latest at some time since the
// start. A DMA write miss of the line may have put its W into memory with its B still to come,
// and the golden memory places a DMA write at its B (or when a read shows it): so memory may
// also hold such a version with a DMA write of the line not yet answered merged over it.
function void ct_expect_mem_recent(input u64 line, input longint since, input string what);
  int fit, n;
  line_data_t mem = mem_read(line);
  logic [7:0] mem_poison_beats = mem_poison_of(line);
  void'(gold_get(line));
  fit = hist_window_match(line, since, mem, mem_poison_beats, '1);
  if (fit != 1 && rops.exists(line)) begin
    n = hist[line].size();
    foreach (rops[line][k]) begin
      if (!rops[line][k].is_dma) continue;
      for (int h = 0; h < n; h++) begin
        if (h + 1 < n && hist_since[line][h+1] <= since) continue;  // replaced before the window opened
        if (compare_line(rop_apply(hist[line][h], rops[line][k]), mem, mem_poison_beats, '1) == "") fit = 1;
      end
    end
    if (fit == 1) ct_dma_open_fits++;
  end
  if (fit < 0) begin
    ct_undecided++;  // undecided is no pass
    tb_error($sformatf("%s: memory copy of line %h undecided: the versions since cycle %0d were dropped", what, line,
                       since));
  end else if (fit == 0) tb_error($sformatf("%s: memory copy of line %h is no version since cycle %0d", what, line, since));
endfunction

// A line no traffic touches, placed dirty in the pinned way with traffic stopped: Modified in
// client 0's L1, or (release) Dirty in L2 only
task ct_place_pinned(input u64 line, input logic in_l2_only, input logic [63:0] v, input logic [31:0] traffic_ways);
  op_result_t r;
  write_mask(0, 32'(1) << CT_PIN_WAY);
  store(0, line, 8 * int'(v[2:0]), v);
  write_mask(0, traffic_ways);
  if (in_l2_only) do_op(0, OP_RELEASE, line, r);
endtask

// ---------------------------------------------------------------------------------------
// One operation by address or by set/way, rounds under traffic in one set. Even rounds: a
// line pinned in the way no traffic takes, Dirty in an L1 or in L2, exact results checked.
// Odd rounds: by address a traffic line, by set/way a traffic way; an invalidate leaves the
// golden memory to accept memory's value for the lines it may cover, a clean or flush by
// address must leave memory with a version of the line since the command started.
// ---------------------------------------------------------------------------------------
task t_cmo_line_traffic(input int op, input int scope);
  int bank = NBANKS - 1, set = 57;
  logic [31:0] traffic_ways = 32'((1 << NWAYS) - 1) & ~(32'(1) << CT_PIN_WAY);
  int rounds = (len > 0) ? len : 12;
  int formed = 0, target_held = 0;
  string name = (op == CMO_INVAL) ? "invalidate" : (op == CMO_CLEAN) ? "clean" : "flush";
  name = {name, (scope == SCOPE_ADDR) ? " by address" : " by set/way"};
  ct_worst_busy = 0;
  ct_undecided = 0;
  ct_dma_open_fits = 0;
  ct_dma_bursts = 0;
  inval_placed = 0;
  rand_common();
  ct_traffic = {};
  for (int k = 0; k < NWAYS + 3; k++) ct_traffic.push_back(line_in_set(bank, set, k));
  footprint = ct_traffic;
  for (int c = 0; c < NCL; c++) write_mask(c, traffic_ways);
  ct_traffic_on();
  for (int r = 0; r < rounds; r++) begin
    logic pinned = (r % 2 == 0);
    u64 target = ct_traffic[$urandom_range(ct_traffic.size() - 1)];
    int way = $urandom_range(NWAYS - 1, 1);
    gline_t old_mem;
    longint placed_at = cycle;
    logic err, busy_seen, target_seen;
    string what = $sformatf("%s, round %0d (%s)", name, r, pinned ? "pinned line" : "traffic");
    if (pinned) begin
      ct_traffic_off();
      target = line_in_set(bank, set, 100 + r);
      way = CT_PIN_WAY;
      old_mem = mem_version(target);
      ct_place_pinned(target, r % 4 == 2, 64'hC7A0_0000_0000_0000 + u64'(r), traffic_ways);
      placed_at = cycle;
      ct_traffic_on();
      tick($urandom_range(150, 30));
    end
    cmo_start(op, scope, target, setway_of(bank, set, way), err);
    if (err) tb_error($sformatf("%s: CMO_CMD write got PSLVERR with no command busy", what));
    if (op == CMO_INVAL && !pinned) begin
      if (scope == SCOPE_ADDR) inval_begin(target);
      else foreach (ct_traffic[i]) inval_begin(ct_traffic[i]);  // any of them may be in the way
    end
    ct_wait(bank, set, target, CT_LINE_BOUND, what, busy_seen, target_seen);
    if (busy_seen) formed++;
    if (target_seen && !pinned) target_held++;
    if (op == CMO_INVAL) inval_end();
    if (pinned) begin
      // nothing but the command touches the line: its results are exact
      case (op)
        CMO_INVAL: begin
          expect_writes(target, placed_at, 0, what);
          if (mem_version(target) != old_mem) tb_error($sformatf("%s: invalidate changed memory", what));
          for (int c = 0; c < NCL; c++) expect_state(target, c, ST_I, what);
          gold_from_memory(target);
        end
        CMO_CLEAN: begin
          expect_writes(target, placed_at, 1, what);
          expect_mem_latest(target, what);
          for (int c = 0; c < NCL; c++)
            if (holder_state(target, c) == ST_E || holder_state(target, c) == ST_M)
              tb_error($sformatf("%s: client %0d still owns line %h", what, c, target));
        end
        default: begin
          expect_writes(target, placed_at, 1, what);
          expect_mem_latest(target, what);
          for (int c = 0; c < NCL; c++) expect_state(target, c, ST_I, what);
        end
      endcase
      if (mem_writes_open.exists(target)) tb_error($sformatf("%s: DONE before the B of line %h", what, target));
    end else if (op != CMO_INVAL && scope == SCOPE_ADDR) ct_expect_mem_recent(target, cmo_started_at, what);
    tick($urandom_range(60, 5));
  end
  ct_traffic_off();
  for (int c = 0; c < NCL; c++) write_mask(c, 32'((1 << NWAYS) - 1));
  if (2 * formed < rounds)
    tb_error($sformatf("case not formed: %0d of %0d commands ran while traffic held a line of the set", formed, rounds));
  details = {details, $sformatf("commands=%0d formed=%0d traffic_target_held=%0d worst_busy=%0d bound=%0d dma_bursts=%0d ",
                                rounds, formed, target_held, ct_worst_busy, CT_LINE_BOUND, ct_dma_bursts),
             $sformatf("inval_placed=%0d undecided=%0d dma_open_fits=%0d ", inval_placed, ct_undecided, ct_dma_open_fits)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Whole-cache invalidate under traffic. Each round places lines no traffic touches in other
// sets of every bank (Modified in an L1, Dirty in L2 only, clean), then starts the walk with
// traffic running: those lines must read memory's old value afterwards with no memory
// write; the golden memory accepts memory's value for every other line.
// ---------------------------------------------------------------------------------------
task t_cmo_inval_all_traffic();
  int rounds = (len > 0) ? len : 3;
  int formed = 0;
  ct_worst_busy = 0;
  ct_undecided = 0;
  ct_dma_bursts = 0;
  inval_placed = 0;
  rand_common();
  footprint_sets(2, NWAYS + 2);  // sets 0 and 37 of every bank
  ct_traffic = footprint;
  ct_traffic_on();
  for (int r = 0; r < rounds; r++) begin
    u64 quiet[$];
    gline_t old_mem[$];
    longint placed_at;
    logic err, busy_seen, unused;
    string what = $sformatf("whole-cache invalidate, round %0d", r);
    op_result_t res;
    logic [63:0] v;
    ct_traffic_off();
    for (int b = 0; b < NBANKS; b++)
      for (int k = 0; k < 3; k++) begin
        u64 line = line_in_set(b, (NSETS / 2 + 3 * r + k) % NSETS, 200 + 4 * r + k);
        int c = (b + k) % NCL;
        quiet.push_back(line);
        old_mem.push_back(mem_version(line));
        case (k)
          0: store(c, line, 0, 64'hA11A_0000_0000_0000 + u64'(16 * r + b));
          1: begin
            store(c, line, 8, 64'hA11B_0000_0000_0000 + u64'(16 * r + b));
            do_op(c, OP_RELEASE, line, res);
          end
          default: load(c, line, 0, v, res);
        endcase
      end
    placed_at = cycle;
    ct_traffic_on();
    tick($urandom_range(200, 50));
    cmo_start(CMO_INVAL, SCOPE_ALL, 0, 0, err);
    if (err) tb_error($sformatf("%s: CMO_CMD write got PSLVERR with no command busy", what));
    // every line but the quiet ones: also traffic lines not yet cached, which the walk meets
    // when traffic fills them ahead of it
    foreach (ct_traffic[i]) inval_begin(ct_traffic[i]);
    foreach (gold[l]) begin
      logic is_quiet = 1'b0;
      foreach (quiet[i]) if (quiet[i] == l) is_quiet = 1'b1;
      if (!is_quiet) inval_begin(l);
    end
    ct_wait(0, -1, quiet[0], CT_WALK_BOUND, what, busy_seen, unused);
    if (busy_seen) formed++;
    inval_end();
    foreach (quiet[i]) begin
      expect_writes(quiet[i], placed_at, 0, what);
      if (mem_version(quiet[i]) != old_mem[i]) tb_error($sformatf("%s: invalidate changed memory of line %h", what, quiet[i]));
      for (int c = 0; c < NCL; c++) expect_state(quiet[i], c, ST_I, what);
      gold_from_memory(quiet[i]);
    end
    details = {details, $sformatf("walk%0d_cycles=%0d ", r, cmo_done_at - cmo_started_at)};
  end
  ct_traffic_off();
  if (formed < rounds)
    tb_error($sformatf("case not formed: %0d of %0d walks ran while traffic held a line", formed, rounds));
  details = {details, $sformatf("commands=%0d formed=%0d worst_busy=%0d bound=%0d dma_bursts=%0d inval_placed=%0d ",
                                rounds, formed, ct_worst_busy, CT_WALK_BOUND, ct_dma_bursts, inval_placed)};
  end_check();
endtask

task run_cmo_traffic_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "cmo_inval_addr_traffic": t_cmo_line_traffic(CMO_INVAL, SCOPE_ADDR);
    "cmo_inval_setway_traffic": t_cmo_line_traffic(CMO_INVAL, SCOPE_SETWAY);
    "cmo_clean_addr_traffic": t_cmo_line_traffic(CMO_CLEAN, SCOPE_ADDR);
    "cmo_clean_setway_traffic": t_cmo_line_traffic(CMO_CLEAN, SCOPE_SETWAY);
    "cmo_flush_addr_traffic": t_cmo_line_traffic(CMO_FLUSH, SCOPE_ADDR);
    "cmo_inval_all_traffic": t_cmo_inval_all_traffic();
    default: found = 1'b0;
  endcase
endtask
