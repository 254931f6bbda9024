// Random tests on fixed seeds (included in tb_top): backpressure on every channel, random
// memory latency, and per test contention, evictions, memory errors, atomics, partition
// masks or injected data errors.

task rand_common();
  stress_knobs();
  l1_capacity = 8;
  for (int c = 0; c < NCL; c++) rnd_issue_pct[c] = 40;
endtask

// Lines of one client held in its L1
function int held_of(input int client, input u64 lines[$]);
  int n = 0;
  foreach (lines[i]) if (holder_state(lines[i], client) != ST_I) n++;
  return n;
endfunction

task expect_mask(input int client, input logic [31:0] exp_v);
  logic [31:0] v;
  logic err;
  csr_read(12'(12'h100 + 4 * client), v, err);
  if (err || v != exp_v) tb_error($sformatf("PART_MASK[%0d] reads %h pslverr %0d, expected %h", client, v, err, exp_v));
endtask

task write_mask(input int client, input logic [31:0] v);
  logic err;
  csr_write(12'(12'h100 + 4 * client), v, err);
  if (err) tb_error($sformatf("PART_MASK[%0d] write got PSLVERR", client));
  expect_mask(client, v & 32'((1 << NWAYS) - 1));
endtask

// One miss, then wait until its victim's back-invalidation has been answered
task load_settled(input int client, input u64 line);
  logic [63:0] v;
  op_result_t r;
  load(client, line, 0, v, r);
  wait_all_idle();
  tick(40);
endtask

// Partition masks (interface specification, registers): victims among PART_MASK[c] & existing
// ways, or all ways when that is empty; changes affect later choices only. From the ports the
// test counts the lines each client still holds: inclusion keeps them in the L2 set.
task t_part_mask_traffic();
  logic [31:0] all_ways = 32'((1 << NWAYS) - 1);
  logic [31:0] above = 32'hFFFF & ~all_ways;  // mask bits at or above WAYS
  logic [31:0] mask_a = 0;
  int ways_a = NWAYS / 4 + 1;
  int ways_b = NWAYS - ways_a;
  int a = 0, b = NCL - 1;
  int bank = NBANKS - 1;
  u64 lines_a[$], lines_b[$], lines_new[$], lines_e[$];
  longint probes_b;
  int n;
  int ids[$];
  l1_capacity = 6 * NWAYS;
  silent_pct = 100;
  while ($countones(mask_a) < ways_a) mask_a[$urandom_range(NWAYS - 1)] = 1'b1;
  write_mask(a, mask_a | above | 32'hFFFF_0000);
  if (NCL > 1) begin
    write_mask(b, (~mask_a & all_ways) | above);
    // client b fills its ways of the set with dirty lines
    for (int i = 0; i < ways_b; i++) begin
      lines_b.push_back(line_in_set(bank, 29, i));
      store(b, lines_b[i], 0, 64'hB000 + u64'(i));
    end
  end
  probes_b = mon_probes[b];
  // client a misses twice the ways in the same set: it keeps exactly its ways' worth of
  // lines, and b loses none
  for (int i = 0; i < 2 * NWAYS; i++) begin
    lines_a.push_back(line_in_set(bank, 29, 100 + i));
    load_settled(a, lines_a[i]);
    n = held_of(a, lines_a);
    if (n != ((i + 1 < ways_a) ? i + 1 : ways_a))
      tb_error($sformatf("mask %h: client %0d holds %0d lines of the set after %0d misses, expected %0d", mask_a, a,
                         n, i + 1, (i + 1 < ways_a) ? i + 1 : ways_a));
    if (NCL > 1 && held_of(b, lines_b) != ways_b)
      tb_error($sformatf("client %0d's misses under mask %h evicted client %0d's lines (%0d of %0d left)", a, mask_a,
                         b, held_of(b, lines_b), ways_b));
  end
  if (NCL > 1 && mon_probes[b] != probes_b)
    tb_error($sformatf("client %0d was probed %0d times by another client's misses outside its ways", b,
                       mon_probes[b] - probes_b));
  // a's mask moves to b's ways: a's placed lines stay, later misses replace lines in b's ways
  if (NCL > 1) begin
    write_mask(a, ~mask_a & all_ways);
    for (int i = 0; i < ways_b + 2; i++) begin
      lines_new.push_back(line_in_set(bank, 29, 200 + i));
      load_settled(a, lines_new[i]);
      if (held_of(a, lines_a) != ways_a)
        tb_error($sformatf("client %0d lost lines placed under its old mask (%0d of %0d left)", a,
                           held_of(a, lines_a), ways_a));
      if (held_of(a, lines_new) + held_of(b, lines_b) != ways_b)
        tb_error($sformatf("after %0d misses in ways %h the set holds %0d of a's and %0d of b's lines, expected %0d", i + 1,
                           ~mask_a & all_ways, held_of(a, lines_new), held_of(b, lines_b), ways_b));
    end
    if (held_of(b, lines_b) == ways_b) tb_error("misses into client b's ways evicted none of its lines");
  end
  // a mask empty after AND with the existing ways: every way is a candidate
  write_mask(a, above);
  for (int i = 0; i < NWAYS + 3; i++) begin
    lines_e.push_back(line_in_set(bank, 41, 100 + i));
    load_settled(a, lines_e[i]);
    n = held_of(a, lines_e);
    if (n != ((i + 1 < NWAYS) ? i + 1 : NWAYS))
      tb_error($sformatf("empty mask %h: client %0d holds %0d lines of the set after %0d misses, expected %0d", above, a,
                         n, i + 1, (i + 1 < NWAYS) ? i + 1 : NWAYS));
  end
  // random traffic with evictions while masks change under it
  rand_common();
  footprint_sets(3, NWAYS + 3);
  for (int c = 0; c < NCL; c++) rnd_ops[c] = len;
  tick(2);
  n = 0;
  while (!(&l1_idle) && n < 400) begin
    int c = $urandom_range(NCL - 1);
    logic [31:0] m;
    case ($urandom_range(4))
      0: m = 32'($urandom_range(32'hFFFF));
      1: m = above;
      2: m = 0;
      3: m = 32'(1 << $urandom_range(NWAYS - 1)) | 32'hFFFF_0000;
      default: m = all_ways;
    endcase
    write_mask(c, m);
    tick($urandom_range(300, 50));
    n++;
  end
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle(int'(max_cycles));
  details = $sformatf("mask_writes=%0d ", n);
  end_check();
endtask

// Random traffic with single-bit ERR_INJECT flips armed at random times in random banks,
// then kept armed in one bank under fills, releases and AMOs together; every value seen is
// golden and no UE appears. Which beat takes a flip and whether it is
// read before being overwritten is not visible at the ports, so the CE count of the random
// part is bounded (at most one per data message, memory write or walk find); injections into
// a released line read once at the end must add exactly one CE each.
task t_rand_inject();
  int armed_n = 0, consumed = 0, controlled = 0;
  logic armed, was_armed = 1'b0;
  logic [31:0] ce0, ce1, v;
  longint msgs0, writes0;
  int n = 0;
  rand_common();
  footprint_lines(48);
  for (int s = 0; s < 2; s++)
    for (int bnk = 0; bnk < NBANKS; bnk++)
      for (int k = 0; k < NWAYS + 2; k++) footprint.push_back(line_in_set(bnk, 50 + s, k));
  pct_amo = 10;
  apb_write_ok(12'h018, 32'd64, "SCRUB_INTERVAL");
  apb_write_ok(12'h010, 32'h2, "CTRL scrub on");
  msgs0 = mon_data_msgs;
  writes0 = mon_mem_writes;
  for (int c = 0; c < NCL; c++) rnd_ops[c] = len;
  tick(2);
  while (!(&l1_idle) && n < 2000) begin
    tick($urandom_range(200, 10));
    inject_armed(armed);
    if (was_armed && !armed) consumed++;
    if (!armed) begin
      inject_arm($urandom_range(NBANKS - 1), 1'b0);
      armed_n++;
    end
    was_armed = 1'b1;
    n++;
  end
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle(int'(max_cycles));
  // Two data-array writes in one cycle: an AMO's read-modify-write stores its word after
  // reading it, so it lands beside the fill, release and probe data writes of the bank's
  // other sets. Every client misses, writes back and does AMOs in one bank at a high rate
  // (AMOs, stores, small L1s, releases, short memory latency, no C gaps), and the injection
  // is re-armed within a few cycles of each write that takes it
  begin
    int bank = NBANKS - 1;
    int polls = 0;
    tick(100);
    inject_armed(armed);
    if (armed_n > 0 && !armed) consumed++;
    footprint = {};
    for (int s = 0; s < 4; s++) for (int k = 0; k < NWAYS + 4; k++) footprint.push_back(line_in_set(bank, 60 + s, k));
    pct_amo = 30;
    pct_store = 40;
    pct_release = 30;
    l1_capacity = 4;
    silent_pct = 0;
    c_gap_pct = 0;
    a_gap_pct = 0;
    mem_lat_min = 5;
    mem_lat_max = 30;
    for (int c = 0; c < NCL; c++) rnd_issue_pct[c] = 90;
    inject_arm(bank, 1'b0);
    armed_n++;
    for (int c = 0; c < NCL; c++) rnd_ops[c] = 2 * len;
    tick(2);
    while (!(&l1_idle) && polls < 20000) begin
      tick($urandom_range(8, 1));
      inject_armed(armed);
      if (!armed) begin
        consumed++;
        inject_arm(bank, 1'b0);
        armed_n++;
      end
      polls++;
    end
    for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
    wait_all_idle(int'(max_cycles));
  end
  tick(100);
  inject_armed(armed);
  if (!armed) consumed++;
  apb_write_ok(OFF_ERR_INJECT, 32'h0, "ERR_INJECT disarm");
  apb_write_ok(12'h010, 32'h0, "CTRL scrub off");
  if (consumed == 0) tb_error($sformatf("none of %0d injections was written", armed_n));
  tick(500);
  // one controlled injection per bank, into a set the traffic did not use
  for (int bnk = 0; bnk < NBANKS; bnk++) begin
    u64 line;
    logic [63:0] d;
    op_result_t r;
    apb_read_ok(12'h090, ce0, "ERR_CE_COUNT");
    inject_released(bnk, 52 + bnk, 0, 0, line);
    load(NCL - 1, line, 8, d, r);
    tick(24);
    apb_read_ok(12'h090, ce1, "ERR_CE_COUNT");
    if (ce1 != ce0 + 1) tb_error($sformatf("bank %0d: a released line with one flip read once added %0d CEs, expected 1",
                                           bnk, ce1 - ce0));
    do_op(NCL - 1, OP_DROP, line, r);
    controlled++;
  end
  end_check();
  tick(24);
  apb_read_ok(12'h090, ce1, "ERR_CE_COUNT");
  if (longint'(ce1) < longint'(controlled) ||
      longint'(ce1) > (mon_data_msgs - msgs0) + (mon_mem_writes - writes0) + longint'(consumed + controlled))
    tb_error($sformatf("CE count %0d outside %0d..%0d", ce1, controlled,
                       (mon_data_msgs - msgs0) + (mon_mem_writes - writes0) + consumed + controlled));
  apb_read_ok(12'h0B0, v, "ERR_UE_COUNT");
  if (v != 0) tb_error($sformatf("UE count %0d after single-bit injections", v));
  apb_read_ok(12'h0A0, v, "ERR_UE_INFO");
  if (v != 0) tb_error($sformatf("UE log %h after single-bit injections", v));
  apb_read_ok(12'h020, v, "IRQ_STATUS");
  if (v[2:1] != 0) tb_error($sformatf("IRQ_STATUS %h: UE or PROTOCOL after single-bit injections", v));
  details = {details, $sformatf(" injections=%0d written=%0d controlled=%0d ce=%0d", armed_n, consumed, controlled, ce1)};
endtask

task run_random_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "part_mask_traffic": begin
      t_part_mask_traffic();
      return;
    end
    "rand_inject": begin
      t_rand_inject();
      return;
    end
    default: ;
  endcase
  case (name)
    "rand_mix", "rand_init": begin
      rand_common();
      footprint_lines(96);
    end
    "rand_hot": begin
      rand_common();
      footprint_lines(4);
      pct_store = 50;
    end
    "rand_evict": begin
      // few sets, more lines than ways: dirty victims, back-invalidation, writebacks
      rand_common();
      footprint_sets(2, NWAYS + 4);
      pct_store = 40;
    end
    "rand_memerr": begin
      rand_common();
      footprint_lines(96);
      for (int k = 0; k < 96; k += 11) begin
        if (k % 2) mem_rerr[footprint[k]] = 8'(1 << (k % NBEATS));
        else mem_poison[footprint[k]] = 8'(1 << (k % NBEATS));
      end
      mem_bresp_err_pct = 5;
    end
    "rand_amo": begin
      rand_common();
      footprint_lines(24);
      pct_amo = 20;
    end
    default: found = 1'b0;
  endcase
  if (!found) begin
    run_error_test(name, found);
    return;
  end
  run_random(len, int'(max_cycles));
  end_check();
  details = {details, $sformatf(" ops/client=%0d", len)};
endtask
