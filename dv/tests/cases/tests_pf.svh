// Prefetcher tests (interface specification, registers: CTRL.PF_EN, PF_THRESHOLD, counters
// PF_ISSUED and PF_USEFUL): a strided read stream with and without room to prefetch, and
// random traffic with the prefetcher on.

localparam logic [11:0] REG_PF_THRESHOLD = 12'h014;

task counters_clear();
  for (int i = 0; i < 8; i++) apb_write_ok(12'(12'h200 + 4 * i), 32'h0, "COUNTER clear");
endtask

// One client reads the lines in order, one at a time with a gap, so a prefetch has time to
// land before the demand. Returns the counters, the memory reads and those outside the
// stream's 4 KiB pages.
task pf_stream(input u64 lines[$], input int gap, output logic [31:0] cnt[8], output int ar_total,
               output int ar_outside);
  longint t0;
  logic pages[u64];
  foreach (lines[k]) pages[lines[k] >> 6] = 1'b1;
  max_outstanding = 1;
  l1_capacity = 4;
  silent_pct = 100;
  wait_all_idle();
  tick(200);
  counters_clear();
  t0 = cycle;
  foreach (lines[k]) begin
    int id = push(0, OP_LOAD, lines[k], 8 * (k % 8));
    wait_op(id);
    tick(gap);
  end
  wait_all_idle();
  tick(1000);  // prefetches still in flight land
  for (int i = 0; i < 8; i++) counter_read(i, cnt[i]);
  ar_total = 0;
  ar_outside = 0;
  foreach (mem_events[i])
    if (mem_events[i].kind == MEV_AR && mem_events[i].at >= t0) begin
      ar_total++;
      if (!pages.exists(mem_events[i].line >> 6)) ar_outside++;
    end
  max_outstanding = NSRC;
  details = {details, $sformatf("hits=%0d misses=%0d pf_issued=%0d pf_useful=%0d mem_reads=%0d ", cnt[CNT_HITS],
                                cnt[CNT_MISSES], cnt[CNT_PF_ISSUED], cnt[CNT_PF_USEFUL], ar_total)};
endtask

// n consecutive lines from a page boundary: sequential inside every bank
function void seq_lines(input u64 base, input int n, ref u64 lines[$]);
  lines = {};
  for (int k = 0; k < n; k++) lines.push_back(base + u64'(k));
endfunction

// Lines of one bank at a fixed bank-local index stride
function void bank_stride_lines(input int bank, input u64 first_idx, input int n, input int stride, ref u64 lines[$]);
  lines = {};
  for (int k = 0; k < n; k++) begin
    u64 idx = first_idx + u64'(k * stride);
    lines.push_back(line_at(bank, int'(idx & u64'(NSETS - 1)), idx >> SET_BITS));
  end
endfunction

// Counts that hold with or without prefetches: every acquire is a hit or a miss, every memory
// read a demand miss or a prefetch, and no read leaves the stream's pages
function void pf_consistent(input logic [31:0] cnt[8], input int n, input int ar_total, input int ar_outside,
                            input string what);
  if (cnt[CNT_HITS] + cnt[CNT_MISSES] != 32'(n))
    tb_error($sformatf("%s: HITS %0d + MISSES %0d, expected %0d acquires", what, cnt[CNT_HITS], cnt[CNT_MISSES], n));
  if (32'(ar_total) != cnt[CNT_MISSES] + cnt[CNT_PF_ISSUED])
    tb_error($sformatf("%s: %0d memory reads, expected MISSES %0d + PF_ISSUED %0d", what, ar_total, cnt[CNT_MISSES],
                       cnt[CNT_PF_ISSUED]));
  if (cnt[CNT_PF_USEFUL] > cnt[CNT_PF_ISSUED])
    tb_error($sformatf("%s: PF_USEFUL %0d above PF_ISSUED %0d", what, cnt[CNT_PF_USEFUL], cnt[CNT_PF_ISSUED]));
  if (ar_outside != 0) tb_error($sformatf("%s: %0d memory reads outside the stream's 4 KiB pages", what, ar_outside));
endfunction

task t_pf_stream();
  logic [31:0] cnt[8];
  int ar_total, ar_outside;
  int n = 256;
  u64 lines[$];
  apb_write_ok(REG_PF_THRESHOLD, 32'd1, "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  seq_lines(64'h54_0000, n, lines);
  pf_stream(lines, 40, cnt, ar_total, ar_outside);
  pf_consistent(cnt, n, ar_total, ar_outside, "stride 1");
  if (cnt[CNT_PF_ISSUED] == 0) tb_error("stride 1 with PF_EN: PF_ISSUED is 0");
  if (cnt[CNT_PF_USEFUL] == 0) tb_error("stride 1 with PF_EN: PF_USEFUL is 0");
  // a stride of two bank-local indices in one bank (an address stride of two lines is no
  // stride inside a bank once the bank hash folds the index)
  bank_stride_lines(NBANKS - 1, (64'h54_1000 >> BANK_BITS), n / 2, 2, lines);
  pf_stream(lines, 40, cnt, ar_total, ar_outside);
  pf_consistent(cnt, n / 2, ar_total, ar_outside, "bank-local stride 2");
  if (cnt[CNT_PF_ISSUED] == 0) tb_error("bank-local stride 2 with PF_EN: PF_ISSUED is 0");
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  end_check();
endtask

// PF_THRESHOLD at or above MSHRS, or PF_EN off: no prefetch at all
task t_pf_threshold();
  logic [31:0] cnt[8];
  logic [31:0] v;
  int ar_total, ar_outside;
  int n = 128;
  u64 lines[$];
  apb_read_ok(REG_PF_THRESHOLD, v, "PF_THRESHOLD");
  if (v != 32'd4) tb_error($sformatf("PF_THRESHOLD resets to %0d, expected 4", v));
  apb_write_ok(REG_PF_THRESHOLD, 32'hFFFF_FFC0 | 32'(NMSHRS), "PF_THRESHOLD");
  apb_read_ok(REG_PF_THRESHOLD, v, "PF_THRESHOLD");
  if (v != 32'(NMSHRS)) tb_error($sformatf("PF_THRESHOLD reads %h, expected %h (bits [5:0])", v, NMSHRS));
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  seq_lines(64'h55_0000, n, lines);
  pf_stream(lines, 40, cnt, ar_total, ar_outside);
  pf_consistent(cnt, n, ar_total, ar_outside, "threshold MSHRS");
  if (cnt[CNT_PF_ISSUED] != 0 || cnt[CNT_PF_USEFUL] != 0 || cnt[CNT_MISSES] != 32'(n))
    tb_error($sformatf("PF_THRESHOLD = MSHRS: PF_ISSUED %0d PF_USEFUL %0d MISSES %0d, expected 0, 0, %0d",
                       cnt[CNT_PF_ISSUED], cnt[CNT_PF_USEFUL], cnt[CNT_MISSES], n));
  apb_write_ok(REG_PF_THRESHOLD, 32'd63, "PF_THRESHOLD");
  seq_lines(64'h55_1000, n, lines);
  pf_stream(lines, 40, cnt, ar_total, ar_outside);
  if (cnt[CNT_PF_ISSUED] != 0) tb_error($sformatf("PF_THRESHOLD = 63: PF_ISSUED %0d", cnt[CNT_PF_ISSUED]));
  // prefetcher off, room to spare
  apb_write_ok(REG_PF_THRESHOLD, 32'd0, "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  seq_lines(64'h55_2000, n, lines);
  pf_stream(lines, 40, cnt, ar_total, ar_outside);
  pf_consistent(cnt, n, ar_total, ar_outside, "PF_EN off");
  if (cnt[CNT_PF_ISSUED] != 0) tb_error($sformatf("PF_EN off: PF_ISSUED %0d", cnt[CNT_PF_ISSUED]));
  end_check();
endtask

// Random traffic with the prefetcher on: client 0 streams through lines the others load,
// store and release; every value stays golden and prefetches were issued
task t_pf_random();
  logic [31:0] issued;
  u64 base = 64'h56_0000;
  int stream_len = (len > 0) ? 2 * len : 200;
  apb_write_ok(REG_PF_THRESHOLD, 32'd0, "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  counters_clear();
  rand_common();
  footprint_lines(64, base + 32);
  for (int k = 0; k < stream_len; k++) void'(push(0, (k % 5 == 4) ? OP_STORE : OP_LOAD, base + u64'(k), 8 * (k % 8), 8,
                                                64'h5F00_0000_0000_0000 + u64'(k)));
  for (int c = 0; c < NCL; c++) rnd_ops[c] = (len > 0) ? len : 200;
  run_random((len > 0) ? len : 200, int'(max_cycles));
  counter_read(CNT_PF_ISSUED, issued);
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  details = {details, $sformatf("pf_issued=%0d ", issued)};
  if (issued == 0) tb_error("random traffic with PF_EN and a stream: PF_ISSUED is 0");
  end_check();
endtask

// PF_THRESHOLD between its ends: a prefetch takes an MSHR only while more than PF_THRESHOLD
// are free. MSHRs are not seen at the ports, so this checks the bound the rule implies there,
// assuming a miss keeps its MSHR until its memory read returns. Memory holds every read of a
// window longer than the window, so none frees: client 1's misses (holders), the stream's
// third miss and each prefetch read hold one. At most MSHRS - PF_THRESHOLD - busy demands
// prefetch reads may go out, and exactly as many as an unthrottled run (PF_THRESHOLD 0, no
// holders) sends, up to that bound: fewer busy MSHRs must not throttle the prefetcher.
localparam int PF_HOLD_LATENCY = 2000;
localparam int PF_WINDOW = 600;

// One window: client 1 holds `holders` MSHRs of bank NBANKS-1, client 0 misses on three
// consecutive bank-local lines at a page start (the third one held). Returns the prefetch
// reads seen in the window and the PF_ISSUED increase.
task pf_middle_window(input int threshold, input int holders, input u64 tag, output int reads,
                      output int issued);
  int bank = NBANKS - 1;
  u64 stream[$];
  u64 held[$];
  int ids[$];
  int third;
  int seen;
  longint t_start, t0;
  logic [31:0] issued0, issued1;
  logic [63:0] v;
  op_result_t r;
  review_stream_lines(bank, tag, 16, stream);
  // holder lines in another page, at growing index steps so client 1 confirms no stream
  for (int k = 0; k < holders; k++) held.push_back(line_at(bank, (64 + k * (k + 1) / 2) % NSETS, tag + 1));
  apb_write_ok(REG_PF_THRESHOLD, 32'(threshold), "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  t_start = cycle;
  mem_lat_min = PF_HOLD_LATENCY;
  mem_lat_max = PF_HOLD_LATENCY;
  foreach (held[k]) ids.push_back(push(1, OP_LOAD, held[k]));
  seen = 0;
  for (int n = 0; n < 2000 && seen < holders; n++) begin
    tick(1);
    seen = 0;
    foreach (held[k]) seen += mem_count(MEV_AR, held[k], t_start);
  end
  if (seen != holders) tb_error($sformatf("%0d of %0d holder reads sent", seen, holders));
  // the first two stream misses complete at once; the third is held
  mem_lat_min = 20;
  mem_lat_max = 20;
  load(0, stream[0], 0, v, r);
  load(0, stream[1], 0, v, r);
  counter_read(CNT_PF_ISSUED, issued0);
  mem_lat_min = PF_HOLD_LATENCY;
  mem_lat_max = PF_HOLD_LATENCY;
  t0 = cycle;
  third = push(0, OP_LOAD, stream[2]);
  tick(PF_WINDOW);
  reads = 0;
  foreach (mem_events[i]) begin
    if (mem_events[i].kind == MEV_AR && mem_events[i].at >= t0 && mem_events[i].line != stream[2]) begin
      logic in_stream = 1'b0;
      for (int k = 3; k < stream.size(); k++) if (mem_events[i].line == stream[k]) in_stream = 1'b1;
      if (in_stream) reads++;
      else tb_error($sformatf("window: memory read of line %h, neither the stream's nor a holder's", mem_events[i].line));
    end
  end
  counter_read(CNT_PF_ISSUED, issued1);
  issued = int'(issued1 - issued0);
  if (results[third].done) tb_error("case not formed: the stream's third miss completed inside the window");
  foreach (ids[k]) if (results[ids[k]].done) tb_error("case not formed: a holder completed inside the window");
  mem_lat_min = 20;
  mem_lat_max = 20;
  wait_op(third, 4 * PF_HOLD_LATENCY);
  foreach (ids[k]) wait_op(ids[k], 4 * PF_HOLD_LATENCY);
  wait_all_idle();
  tick(500);  // prefetches admitted after the window land
  apb_write_ok(12'h010, 32'h0, "CTRL off");  // drops the stream's remaining budget
  tick(50);
endtask

task t_pf_threshold_middle();
  int thresholds[$];
  int unthrottled, reads, issued;
  int case_index = 0;
  logic ok;
  need_clients(2, ok);
  if (!ok) return;
  max_outstanding = NSRC;
  l1_capacity = 64;
  silent_pct = 0;
  // reference run, unthrottled: PF_THRESHOLD 0, only the stream's third miss busy
  pf_middle_window(0, 0, 64'h700, unthrottled, issued);
  details = {details, $sformatf("unthrottled=%0d ", unthrottled)};
  if (unthrottled == 0) tb_error("case not formed: no prefetch read at PF_THRESHOLD 0");
  if (issued != unthrottled) tb_error($sformatf("unthrottled: PF_ISSUED rose by %0d, %0d prefetch reads", issued, unthrottled));
  thresholds.push_back((NMSHRS / 4 > 0) ? NMSHRS / 4 : 1);
  if (NMSHRS / 2 != thresholds[0]) thresholds.push_back(NMSHRS / 2);
  foreach (thresholds[t]) begin
    int threshold = thresholds[t];
    int limit = NMSHRS - threshold - 1;  // holders at which the stream's miss leaves none
    int holder_counts[$];
    holder_counts = '{0};
    for (int d = limit - 2; d <= limit; d++) if (d > 0 && d != holder_counts[$]) holder_counts.push_back(d);
    foreach (holder_counts[h]) begin
      int holders = holder_counts[h];
      int bound = NMSHRS - threshold - (holders + 1);  // free MSHRs beyond the threshold
      int expected = (bound < unthrottled) ? bound : unthrottled;
      if (expected < 0) expected = 0;
      case_index++;
      pf_middle_window(threshold, holders, 64'h700 + 64'(4 * case_index), reads, issued);
      details = {details, $sformatf("t%0d/d%0d=%0d ", threshold, holders, reads)};
      if (reads > bound)
        tb_error($sformatf("PF_THRESHOLD %0d, %0d demand MSHRs busy: %0d prefetch reads, at most %0d may take an MSHR",
                           threshold, holders + 1, reads, bound));
      else if (reads != expected)
        tb_error($sformatf("PF_THRESHOLD %0d, %0d demand MSHRs busy: %0d prefetch reads, expected %0d (unthrottled %0d)",
                           threshold, holders + 1, reads, expected, unthrottled));
      if (issued != reads)
        tb_error($sformatf("PF_THRESHOLD %0d, %0d holders: PF_ISSUED rose by %0d, %0d prefetch reads", threshold,
                           holders, issued, reads));
    end
  end
  mem_lat_min = 10;
  mem_lat_max = 60;
  end_check();
endtask

task run_pf_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "pf_stream": t_pf_stream();
    "pf_threshold": t_pf_threshold();
    "pf_random": t_pf_random();
    "pf_threshold_middle": t_pf_threshold_middle();
    default: found = 1'b0;
  endcase
endtask
