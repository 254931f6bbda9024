// Test helpers used inside tb_top: reset, operations on the client models, waits, and the
// common end-of-test check (quiesce, inclusion, flush every L1, reread every touched line).

// Knobs and records of the review and error tests, shared with the client and memory models
static int probe_delay[NCL];  // cycles a client holds each probe answer before sending it
static longint probe_answer_cycle[NCL];  // when the client's last probe answer finished on C
static logic d_hold[NCL];  // the client holds d_ready low (C2 allows it) until cleared
static int mem_interleave_port = -1;  // this port sends every burst's first beat before any second beat
static int mem_partial_max[2];  // most read bursts partly returned at one time, per port
static logic lat_on = 1'b0;  // record A-valid to first D beat latency per client
static longint lat_worst[NCL];
static longint lat_sum[NCL];
static longint lat_count[NCL];
static logic irq_level = 1'b0;  // irq_o, sampled every cycle

function void init_knobs();
  for (int c = 0; c < NCL; c++) begin
    probe_delay[c] = 0;
    probe_answer_cycle[c] = 0;
    d_hold[c] = 1'b0;
    lat_worst[c] = 0;
    lat_sum[c] = 0;
    lat_count[c] = 0;
    rnd_ops[c] = 0;
    rnd_issue_pct[c] = 50;
    stream_base[c] = 0;
  end
  pct_store = 30;
  pct_amo = 0;
  pct_release = 5;
  pct_drop = 5;
  l1_capacity = 16;
  silent_pct = 50;
  max_outstanding = NSRC;
  d_stall_pct = 0;
  b_stall_pct = 0;
  e_delay_max = 0;
  e_delay_min = 0;
  c_gap_pct = 0;
  a_gap_pct = 0;
  footprint = {};
  stream_mode = 1'b0;
  loads_only = 1'b0;
  expect_denied = 1'b0;
  mem_fixed = 1'b0;
  mem_lat_min = 10;
  mem_lat_max = 60;
  mem_stall_pct = 0;
  mem_bresp_err_pct = 0;
  measure = 1'b0;
  inclusion_on = 1'b1;
  mem_interleave_port = -1;
  mem_partial_max[0] = 0;
  mem_partial_max[1] = 0;
  lat_on = 1'b0;
  mem_b_extra = 0;
  mem_b_lat_max = 0;
  mem_events = {};
endfunction

// Backpressure and random latency on every channel
function void stress_knobs();
  d_stall_pct = 10;
  b_stall_pct = 10;
  e_delay_max = 6;
  c_gap_pct = 15;
  a_gap_pct = 15;
  mem_stall_pct = 20;
  mem_lat_min = 5;
  mem_lat_max = 150;
endfunction

task reset_dut(input int cycles = 4);
  rst_req = 1'b1;
  repeat (cycles) @(cyc_ev);
  ref_reset();
  dir_reset();
  rst_req = 1'b0;
  @(cyc_ev);
endtask

task tick(input int n = 1);
  repeat (n) @(cyc_ev);
endtask

// ---- operations ---------------------------------------------------------------
function op_t mk_op(input op_kind_e kind, input u64 line, input int off = 0, input int nbytes = 8,
                              input logic [63:0] value = 0);
  op_t op = '0;
  op.kind = kind;
  op.line = line;
  op.off = off;
  op.nbytes = nbytes;
  op.value = value;
  return op;
endfunction

function int push(input int client, input op_kind_e kind, input u64 line, input int off = 0,
                            input int nbytes = 8, input logic [63:0] value = 0);
  return op_push(client, mk_op(kind, line, off, nbytes, value));
endfunction

task wait_op(input int id, input int timeout = 20000);
  int n = 0;
  while (!results[id].done && n < timeout) begin
    @(cyc_ev);
    n++;
  end
  if (!results[id].done) tb_error($sformatf("operation %0d did not complete in %0d cycles", id, timeout));
endtask

task load(input int client, input u64 line, input int off, output logic [63:0] v,
                    output op_result_t r);
  int id = push(client, OP_LOAD, line, off, 8);
  wait_op(id);
  r = results[id];
  v = r.value;
endtask

task store(input int client, input u64 line, input int off, input logic [63:0] v);
  int id = push(client, OP_STORE, line, off, 8, v);
  wait_op(id);
endtask

task do_op(input int client, input op_kind_e kind, input u64 line, output op_result_t r);
  int id = push(client, kind, line);
  wait_op(id);
  r = results[id];
endtask

task amo(input int client, input u64 line, input int off, input int nbytes, input int op,
                   input logic [63:0] operand, output op_result_t r);
  op_t o = mk_op(OP_AMO, line, off, nbytes, operand);
  int id;
  o.amo_op = op;
  id = op_push(client, o);
  wait_op(id);
  r = results[id];
endtask

task raw_a(input int client, input u64 line, input int off, input int opcode, input int param,
                     input int size, output op_result_t r);
  op_t o = mk_op(OP_RAW_A, line, off, 8, 64'h1);
  int id;
  o.raw_opcode = opcode;
  o.raw_param = param;
  o.raw_size = size;
  id = op_push(client, o);
  wait_op(id);
  r = results[id];
endtask

task wait_client_idle(input int client, input int timeout = 50000);
  int id = push(client, OP_WAIT, 0);
  wait_op(id, timeout);
endtask

task wait_all_idle(input int timeout = 100000);
  int n = 0;
  while (n < timeout && !(&l1_idle)) begin
    @(cyc_ev);
    n++;
  end
  if (!(&l1_idle)) tb_error($sformatf("client models not idle after %0d cycles", timeout));
endtask

// Expect a message kind and cap for a completed operation
function void expect_cap(input string what, input op_result_t r, input logic [1:0] dop,
                                   input logic [1:0] cap);
  if (!r.done) return;
  if (r.d_opcode != dop || r.cap != cap)
    tb_error($sformatf("%s: D opcode %0d cap %s, expected opcode %0d cap %s", what, r.d_opcode, st_name(r.cap), dop,
                       st_name(cap)));
endfunction

// ---- addresses -----------------------------------------------------------------
// k-th line of a (bank, set); tags start high so tests don't meet each other
function u64 line_in_set(input int bank, input int set, input int k);
  return line_at(bank, set, u64'(16 + k));
endfunction

function u64 any_line(input int k);
  return u64'(64'h40_0000 + k);
endfunction

task count_mem_reads(output longint n);
  n = mem_r_beats[0] + mem_r_beats[1];
endtask

// ---- end of test ---------------------------------------------------------------
// Quiesce, check inclusion, release every L1 line, then reread every touched line
task end_check(input int max_lines = 4096);
  u64 lines[$];
  int ids[$];
  int n = 0;
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle();
  tick(200);
  ref_check_inclusion(1'b1, 0);
  for (int c = 0; c < NCL; c++) ids.push_back(push(c, OP_FLUSH, 0));
  foreach (ids[i]) wait_op(ids[i], 50000);
  wait_all_idle();
  for (int c = 0; c < NCL; c++)
    if (dq[c].size() != 0) tb_error($sformatf("client %0d still has queued operations", c));
  foreach (holders[l]) tb_error($sformatf("line %h still held after the flush", l));
  foreach (gold[l]) if (n++ < max_lines) lines.push_back(l);
  ids = {};
  foreach (lines[i]) ids.push_back(push(i % NCL, OP_CHECK, lines[i]));
  foreach (ids[i]) wait_op(ids[i], 100000);
  wait_all_idle();
  tick(50);
  details = {details, $sformatf("lines_checked=%0d", lines.size())};
endtask

// ---- random traffic --------------------------------------------------------------
task run_random(input int ops_per_client, input int timeout);
  int n = 0;
  for (int c = 0; c < NCL; c++) rnd_ops[c] = ops_per_client;
  tick(2);  // the client models report busy from the next edge
  while (n < timeout && !(&l1_idle)) begin
    @(cyc_ev);
    n++;
  end
  if (!(&l1_idle)) tb_error($sformatf("random traffic not finished after %0d cycles", timeout));
endtask

function void footprint_sets(input int sets, input int lines_per_set);
  footprint = {};
  for (int s = 0; s < sets; s++)
    for (int b = 0; b < NBANKS; b++)
      for (int k = 0; k < lines_per_set; k++) footprint.push_back(line_in_set(b, (s * 37) % NSETS, k));
endfunction

function void footprint_lines(input int n, input u64 base = 64'h10_0000);
  footprint = {};
  for (int k = 0; k < n; k++) footprint.push_back(base + u64'(k));
endfunction

// ---- APB --------------------------------------------------------------------------
task csr_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata, output logic [31:0] v,
                output logic err);
  apb_req_t q;
  q.write = write;
  q.addr = addr;
  q.wdata = wdata;
  q.strb = 4'hF;
  q.opid = ++next_op_id;
  results[q.opid] = '0;
  apb_q.push_back(q);
  wait_op(q.opid, 1000);
  v = results[q.opid].value[31:0];
  err = results[q.opid].value[32];
endtask

task csr_read(input logic [11:0] addr, output logic [31:0] v, output logic err);
  csr_access(1'b0, addr, 32'h0, v, err);
endtask

task csr_write(input logic [11:0] addr, input logic [31:0] v, output logic err);
  logic [31:0] unused;
  csr_access(1'b1, addr, v, unused, err);
endtask

// ---- dispatch -----------------------------------------------------------------------
task run_test(input string name);
  logic found;
  reset_dut();
  // the banks initialise their tag rows before taking requests
  tick(NSETS / 4 + 20);
  run_directed(name, found);
  if (!found) run_random_test(name, found);
  if (!found) run_bench(name, found);
  if (!found) run_review(name, found);
  if (!found) run_error_test(name, found);
  if (!found) run_dma_test(name, found);
  if (!found) run_cmo_test(name, found);
  if (!found) run_pf_test(name, found);
  if (!found) run_race_test(name, found);
  if (!found) run_fault_test(name, found);
  if (!found) run_merge_test(name, found);
  if (!found) run_review_cmo_test(name, found);
  if (!found) run_fault2_test(name, found);
  if (!found) run_review_pf_test(name, found);
  if (!found) run_fault3_test(name, found);
  if (!found) run_starve_test(name, found);
  if (!found) run_sizes_test(name, found);
  if (!found) run_cmo_traffic_test(name, found);
  if (!found) run_memfault_test(name, found);
  if (!found) run_c_corrupt_test(name, found);
  if (!found) run_c_stream_test(name, found);
  if (!found) run_amo_park_test(name, found);
  if (!found) run_scrub_rate_test(name, found);
  if (!found) run_set_wait_test(name, found);
  if (!found) run_gack_wait_test(name, found);
  if (!found) tb_error($sformatf("unknown test %s", name));
endtask
