// Prefetcher tests (interface specification, registers: CTRL.PF_EN, PF_THRESHOLD, counters
// PF_ISSUED and PF_USEFUL): a strided read stream with and without room to prefetch, and
// random traffic with the prefetcher on.

localparam logic [11:0] REG_PF_THRESHOLD = 12'h014;

task counters_clear();
  for (int i = 0; i < 8; i++) apb_write_ok(12'(12'h200 + 4 * i), 32'h0, "COUNTER clear");
endtask

// One client reads `n` lines from a page boundary on, one at a time with a gap, so a
// prefetch has time to land before the demand. Returns the counters and memory reads.
task pf_stream(input u64 base, input int n, input int stride, input int gap, output logic [31:0] cnt[8],
               output int ar_total, output int ar_outside);
  longint t0;
  int ids[$];
  u64 first_page = base >> 6, last_page = (base + u64'((n - 1) * stride)) >> 6;
  max_outstanding = 1;
  l1_capacity = 4;
  silent_pct = 100;
  wait_all_idle();
  tick(200);
  counters_clear();
  t0 = cycle;
  for (int k = 0; k < n; k++) begin
    int id = push(0, OP_LOAD, base + u64'(k * stride), 8 * (k % 8));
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
      if ((mem_events[i].line >> 6) < first_page || (mem_events[i].line >> 6) > last_page) ar_outside++;
    end
  max_outstanding = NSRC;
  details = {details, $sformatf("hits=%0d misses=%0d pf_issued=%0d pf_useful=%0d mem_reads=%0d ", cnt[CNT_HITS],
                                cnt[CNT_MISSES], cnt[CNT_PF_ISSUED], cnt[CNT_PF_USEFUL], ar_total)};
endtask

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
  apb_write_ok(REG_PF_THRESHOLD, 32'd1, "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  pf_stream(64'h54_0000, n, 1, 40, cnt, ar_total, ar_outside);
  pf_consistent(cnt, n, ar_total, ar_outside, "stride 1");
  if (cnt[CNT_PF_ISSUED] == 0) tb_error("stride 1 with PF_EN: PF_ISSUED is 0");
  if (cnt[CNT_PF_USEFUL] == 0) tb_error("stride 1 with PF_EN: PF_USEFUL is 0");
  // a stride of two lines
  pf_stream(64'h54_1000, n / 2, 2, 40, cnt, ar_total, ar_outside);
  pf_consistent(cnt, n / 2, ar_total, ar_outside, "stride 2");
  if (cnt[CNT_PF_ISSUED] == 0) tb_error("stride 2 with PF_EN: PF_ISSUED is 0");
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  end_check();
endtask

// PF_THRESHOLD at or above MSHRS, or PF_EN off: no prefetch at all
task t_pf_threshold();
  logic [31:0] cnt[8];
  logic [31:0] v;
  int ar_total, ar_outside;
  int n = 128;
  apb_read_ok(REG_PF_THRESHOLD, v, "PF_THRESHOLD");
  if (v != 32'd4) tb_error($sformatf("PF_THRESHOLD resets to %0d, expected 4", v));
  apb_write_ok(REG_PF_THRESHOLD, 32'hFFFF_FFC0 | 32'(NMSHRS), "PF_THRESHOLD");
  apb_read_ok(REG_PF_THRESHOLD, v, "PF_THRESHOLD");
  if (v != 32'(NMSHRS)) tb_error($sformatf("PF_THRESHOLD reads %h, expected %h (bits [5:0])", v, NMSHRS));
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  pf_stream(64'h55_0000, n, 1, 40, cnt, ar_total, ar_outside);
  pf_consistent(cnt, n, ar_total, ar_outside, "threshold MSHRS");
  if (cnt[CNT_PF_ISSUED] != 0 || cnt[CNT_PF_USEFUL] != 0 || cnt[CNT_MISSES] != 32'(n))
    tb_error($sformatf("PF_THRESHOLD = MSHRS: PF_ISSUED %0d PF_USEFUL %0d MISSES %0d, expected 0, 0, %0d",
                       cnt[CNT_PF_ISSUED], cnt[CNT_PF_USEFUL], cnt[CNT_MISSES], n));
  apb_write_ok(REG_PF_THRESHOLD, 32'd63, "PF_THRESHOLD");
  pf_stream(64'h55_1000, n, 1, 40, cnt, ar_total, ar_outside);
  if (cnt[CNT_PF_ISSUED] != 0) tb_error($sformatf("PF_THRESHOLD = 63: PF_ISSUED %0d", cnt[CNT_PF_ISSUED]));
  // prefetcher off, room to spare
  apb_write_ok(REG_PF_THRESHOLD, 32'd0, "PF_THRESHOLD");
  apb_write_ok(12'h010, 32'h0, "CTRL off");
  pf_stream(64'h55_2000, n, 1, 40, cnt, ar_total, ar_outside);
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

task run_pf_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "pf_stream": t_pf_stream();
    "pf_threshold": t_pf_threshold();
    "pf_random": t_pf_random();
    default: found = 1'b0;
  endcase
endtask
