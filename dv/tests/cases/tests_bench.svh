// Benchmarks of the four performance targets (interface specification, performance
// targets). Each prints 'FIGURE <name> <value> target <target>' and fails when missed.

function void figure(input string fname, input real value, input string target, input logic met);
  $display("FIGURE %s %0.2f target %s", fname, value, target);
  if (!met) tb_error($sformatf("%s %0.2f misses its target %s", fname, value, target));
  details = {details, $sformatf("%s=%0.2f ", fname, value)};
endfunction

// Idle load hit: A handshake to the first D beat, line present in L2 and absent in the L1
task b_hit_latency();
  logic [63:0] v;
  op_result_t r;
  longint worst = 0;
  for (int k = 0; k < 8; k++) begin
    u64 line = any_line(900 + k);
    load(0, line, 0, v, r);
    do_op(0, OP_DROP, line, r);
    wait_all_idle();
    tick(100);
    load(0, line, 0, v, r);
    if (hit_latency_last > worst) worst = hit_latency_last;
  end
  figure("hit_latency_cycles", real'(worst), "<=12", worst <= 12);
endtask

// Uniform random hits from every client over lines already shared in L2
task b_hit_bw();
  longint beats = 0;
  int window = 4000 + len;
  int per_batch = 32;
  int ids[$];
  footprint_lines(1024, 64'h20_0000);
  l1_capacity = 64;
  silent_pct = 100;
  // warm-up: every line read by two clients in turn, so it is shared and not owned
  for (int base = 0; base < footprint.size(); base += per_batch) begin
    ids = {};
    for (int k = base; k < base + per_batch; k++) ids.push_back(push(0, OP_LOAD, footprint[k]));
    foreach (ids[i]) wait_op(ids[i]);
    ids = {};
    for (int k = base; k < base + per_batch; k++) ids.push_back(push(NCL > 1 ? 1 : 0, OP_LOAD, footprint[k]));
    foreach (ids[i]) wait_op(ids[i]);
    ids = {};
    for (int k = base; k < base + per_batch; k++) begin
      ids.push_back(push(0, OP_DROP, footprint[k]));
      if (NCL > 1) ids.push_back(push(1, OP_DROP, footprint[k]));
    end
    foreach (ids[i]) wait_op(ids[i]);
  end
  l1_capacity = 16;  // every source usable; clean lines dropped silently
  loads_only = 1'b1;
  for (int c = 0; c < NCL; c++) begin
    rnd_issue_pct[c] = 100;
    rnd_ops[c] = 100000000;
  end
  tick(2000);
  stats_reset();
  measure = 1'b1;
  tick(window);
  measure = 1'b0;
  for (int c = 0; c < NCL; c++) beats += d_data_beats[c];
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  figure("hit_bw_bytes_per_cycle", real'(beats * BEAT_BYTES) / real'(window), ">=96",
         real'(beats * BEAT_BYTES) / real'(window) >= 96.0);
  wait_all_idle();
endtask

// Streaming read misses, fixed 64-cycle memory without backpressure: the target
// with PF_EN off, then the same streams with PF_EN on (reported); the mean cycles
// of each phase of a miss's MSHR hold and the fill-credit waits (tb_miss_phases.sv)
task miss_bw_window(input string fname, input int window, input logic has_target);
  real pct;
  tb_miss_pkg::clear();
  stats_reset();
  measure = 1'b1;
  tb_miss_pkg::on = 1'b1;
  tick(window);
  measure = 1'b0;
  tb_miss_pkg::on = 1'b0;
  pct = 100.0 * real'(mem_r_beats[0] + mem_r_beats[1]) / real'(2 * window);
  for (int p = 0; p < tb_miss_pkg::PHASES; p++) begin
    $display("NOTE %s phase %s %0.2f cycles over %0d misses", fname, tb_miss_pkg::PHASE_NAME[p],
             tb_miss_pkg::mean(p), tb_miss_pkg::phase_count[p]);
  end
  $display("NOTE %s fill-credit wait %0.3f cycles per read (%0d read-cycles, %0d reads)", fname,
           (tb_miss_pkg::reads == 0) ? 0.0 : real'(tb_miss_pkg::credit_wait_cycles) / real'(tb_miss_pkg::reads),
           tb_miss_pkg::credit_wait_cycles, tb_miss_pkg::reads);
  figure(fname, pct, has_target ? ">=85" : "none", !has_target || (pct >= 85.0));
endtask

task b_miss_bw();
  int window = 6000 + len;
  mem_fixed = 1'b1;
  stream_mode = 1'b1;
  l1_capacity = 16;  // 16 misses in flight per client
  silent_pct = 100;
  for (int c = 0; c < NCL; c++) begin
    stream_base[c] = 64'h100_0000 * u64'(c + 1);
    rnd_issue_pct[c] = 100;
    rnd_ops[c] = 100000000;
  end
  tick(1500);
  miss_bw_window("miss_bw_pct_of_ports", window, 1'b1);
  apb_write_ok(12'h010, 32'h1, "CTRL PF_EN");
  tick(1500);
  miss_bw_window("miss_bw_pf_pct_of_ports", window, 1'b0);
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle();
endtask

// Worst wait from A valid to the first D beat under saturating random traffic
task b_worst_wait(input logic has_target);
  int window = 20000 + len;
  mem_lat_min = 32;
  mem_lat_max = 96;
  $display("NOTE worst-wait memory latency range %0d..%0d cycles, no memory backpressure", mem_lat_min, mem_lat_max);
  // more lines than the cache holds: misses, dirty victims and writebacks
  footprint_lines(2 * (NKIB * 1024 / 64), 64'h30_0000);
  l1_capacity = 8;
  pct_store = 40;
  for (int c = 0; c < NCL; c++) begin
    rnd_issue_pct[c] = 100;
    rnd_ops[c] = 100000000;
  end
  stats_reset();
  measure = 1'b1;
  tick(window);
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle();
  measure = 1'b0;
  if (has_target) figure("worst_wait_cycles", real'(worst_wait), "<=2000", worst_wait <= 2000);
  else figure("worst_wait_cycles", real'(worst_wait), "none", 1'b1);
endtask

task run_bench(input string name, output logic found);
  found = 1'b1;
  case (name)
    "bench_hit_latency": b_hit_latency();
    "bench_hit_bw": b_hit_bw();
    "bench_miss_bw": b_miss_bw();
    "bench_worst_wait": b_worst_wait(1'b1);
    "bench_worst_wait_report": b_worst_wait(1'b0);
    default: found = 1'b0;
  endcase
endtask
