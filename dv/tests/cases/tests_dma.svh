// DMA port tests (interface specification, DMA port): hits and misses, narrow, unaligned, WRAP
// and FIXED bursts with strobes, per-ID order, L1-dirty lines, a partial write miss met by an
// acquire, refused bursts, and random DMA traffic beside the clients.

localparam int DMA_FIXED = 0, DMA_INCR = 1, DMA_WRAP = 2;
localparam int CNT_HITS = 0, CNT_MISSES = 1, CNT_WRITEBACKS = 2, CNT_PROBES = 3;
localparam int CNT_PF_ISSUED = 4, CNT_PF_USEFUL = 5, CNT_DMA_READS = 6, CNT_DMA_WRITES = 7;

task counter_read(input int i, output logic [31:0] v);
  logic err;
  csr_read(12'(12'h200 + 4 * i), v, err);
  if (err) tb_error($sformatf("COUNTER[%0d] read got PSLVERR", i));
endtask

task dma_wait(input int opid, input string what, input int timeout = 20000);
  wait_op(opid, timeout);
  if (!results[opid].done) tb_error($sformatf("%s: DMA burst not answered in %0d cycles", what, timeout));
endtask

function void dma_expect_resp(input int opid, input logic [1:0] resp, input string what);
  if (results[opid].done && results[opid].value[1:0] != resp)
    tb_error($sformatf("%s: response %0d, expected %0d", what, results[opid].value[1:0], resp));
endfunction

// A line with the bytes of one write burst that fall in it merged over `base`
function line_data_t dma_merge(input line_data_t base, input u64 line, input dma_cmd_t c);
  for (int i = 0; i <= int'(c.len); i++) begin
    u64 beat_base = dma_beat_addr(c, i) & ~u64'(15);
    logic [15:0] strb = dma_wstrb(c, i);
    logic [127:0] d = dma_wdata(c, i);
    for (int k = 0; k < 16; k++)
      if (strb[k] && ((beat_base + u64'(k)) >> 6) == line) base[8*int'((beat_base + u64'(k)) & 63)+:8] = d[8*k+:8];
  end
  return base;
endfunction

// Every lane byte a read returned must equal the expected line data (lines not in exp: skipped)
function void dma_check_read(input int opid, input line_data_t exp[u64], input string what);
  dma_cmd_t c = dma_cmds[opid];
  int bad = 0;
  if (!dma_rbeats.exists(opid) || dma_rbeats[opid].size() != int'(c.len) + 1) begin
    tb_error($sformatf("%s: %0d read beats captured, expected %0d", what, dma_rbeats.exists(opid) ?
                       dma_rbeats[opid].size() : 0, int'(c.len) + 1));
    return;
  end
  for (int i = 0; i <= int'(c.len); i++) begin
    u64 beat_base = dma_beat_addr(c, i) & ~u64'(15);
    logic [15:0] lanes = dma_lanes(c, i);
    for (int k = 0; k < 16; k++) begin
      u64 a = beat_base + u64'(k);
      logic [7:0] got = dma_rbeats[opid][i][8*k+:8];
      logic [7:0] want;
      if (!lanes[k] || !exp.exists(a >> 6)) continue;
      want = exp[a>>6][8*int'(a&63)+:8];
      if (got !== want && bad++ < 4)
        tb_error($sformatf("%s: beat %0d byte address %h read %h, expected %h", what, i, a, got, want));
    end
  end
endfunction

// The current golden data of a set of lines
function void gold_lines(input u64 lines[$], ref line_data_t exp[u64]);
  foreach (lines[i]) exp[lines[i]] = gold_get(lines[i]).data;
endfunction

// Eight loads cover a line: the L1 copy granted must equal the expected data
task load_line_expect(input int client, input u64 line, input line_data_t exp, input string what);
  logic [63:0] v;
  op_result_t r;
  for (int w = 0; w < 8; w++) begin
    load(client, line, 8 * w, v, r);
    if (v !== exp[64*w+:64]) tb_error($sformatf("%s: line %h word %0d read %h, expected %h", what, line, w, v, exp[64*w+:64]));
  end
endtask

function logic [31:0] lines_count(input dma_cmd_t c);
  u64 lines[$];
  dma_lines(c, lines);
  return 32'(lines.size());
endfunction

// L2 present, no L1 holder left recorded as holding it (clean, silently dropped)
task make_present(input u64 line);
  logic [63:0] v;
  op_result_t r;
  load(0, line, 0, v, r);
  do_op(0, OP_DROP, line, r);
endtask

// ---------------------------------------------------------------------------------------
// Reads: a miss reads memory and does not allocate, a hit reads no memory; full line and a
// four-line INCR burst half present
// ---------------------------------------------------------------------------------------
task t_dma_read_hit_miss();
  u64 miss_line = any_line(1001), hit_line = any_line(1002);
  u64 span[$];
  line_data_t exp[u64];
  logic [31:0] reads0, reads1;
  int id_miss, id_hit, id_span;
  longint t0, t1;
  logic [63:0] v;
  op_result_t r;
  dma_expect_slverr = 1'b0;
  make_present(hit_line);
  for (int k = 0; k < 4; k++) span.push_back(any_line(1008 + k));
  make_present(span[1]);
  make_present(span[3]);
  wait_all_idle();
  tick(100);
  counter_read(CNT_DMA_READS, reads0);
  t0 = cycle;
  id_miss = dma_push(0, 1, miss_line << 6, 4, 4, DMA_INCR);
  id_hit = dma_push(0, 2, hit_line << 6, 4, 4, DMA_INCR);
  id_span = dma_push(0, 3, span[0] << 6, 16, 4, DMA_INCR);
  dma_wait(id_miss, "read miss");
  dma_wait(id_hit, "read hit");
  dma_wait(id_span, "four-line read");
  dma_expect_resp(id_miss, RESP_OKAY, "read miss");
  dma_expect_resp(id_hit, RESP_OKAY, "read hit");
  dma_expect_resp(id_span, RESP_OKAY, "four-line read");
  span.push_back(miss_line);
  span.push_back(hit_line);
  gold_lines(span, exp);
  dma_check_read(id_miss, exp, "read miss");
  dma_check_read(id_hit, exp, "read hit");
  dma_check_read(id_span, exp, "four-line read");
  if (mem_count(MEV_AR, miss_line, t0) != 1)
    tb_error($sformatf("read miss: %0d memory reads of the line, expected 1", mem_count(MEV_AR, miss_line, t0)));
  if (mem_count(MEV_AR, hit_line, t0) != 0) tb_error("read hit: the line was read from memory");
  for (int k = 0; k < 4; k++)
    if (mem_count(MEV_AR, span[k], t0) != ((k % 2 == 0) ? 1 : 0))
      tb_error($sformatf("four-line read: line %0d read %0d times from memory", k, mem_count(MEV_AR, span[k], t0)));
  tick(30);
  counter_read(CNT_DMA_READS, reads1);
  if (reads1 - reads0 != 6) tb_error($sformatf("DMA_READS counted %0d line reads, expected 6", reads1 - reads0));
  // no allocation: the next client read of each missed line goes to memory
  t1 = cycle;
  load(0, miss_line, 0, v, r);
  load(0, span[0], 0, v, r);
  if (mem_count(MEV_AR, miss_line, t1) != 1 || mem_count(MEV_AR, span[0], t1) != 1)
    tb_error("a DMA read miss allocated its line: the next acquire read no memory");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Writes: a full-line miss goes to memory (no read, no allocation, B after memory B); a
// partial hit merges into the L2 line (no memory write) and a later acquire sees it
// ---------------------------------------------------------------------------------------
task t_dma_write_hit_miss();
  u64 miss_line = any_line(1021), hit_line = any_line(1022), part_line = any_line(1023);
  line_data_t exp_miss, exp_hit, exp_part;
  logic [31:0] writes0, writes1;
  int id_miss, id_hit, id_part;
  longint t0, t1;
  logic [63:0] v;
  op_result_t r;
  dma_expect_slverr = 1'b0;
  make_present(hit_line);
  wait_all_idle();
  tick(100);
  counter_read(CNT_DMA_WRITES, writes0);
  t0 = cycle;
  id_miss = dma_push(1, 1, miss_line << 6, 4, 4, DMA_INCR, 11);
  id_hit = dma_push(1, 2, hit_line << 6, 4, 4, DMA_INCR, 12, 1'b1);
  id_part = dma_push(1, 3, (part_line << 6) + 20, 3, 2, DMA_INCR, 13);  // partial miss: strobed memory write
  exp_miss = dma_merge(mem_read(miss_line), miss_line, dma_cmds[id_miss]);
  exp_hit = dma_merge(gold_get(hit_line).data, hit_line, dma_cmds[id_hit]);
  exp_part = dma_merge(mem_read(part_line), part_line, dma_cmds[id_part]);
  dma_wait(id_miss, "write miss");
  dma_wait(id_hit, "write hit");
  dma_wait(id_part, "partial write miss");
  dma_expect_resp(id_miss, RESP_OKAY, "write miss");
  dma_expect_resp(id_hit, RESP_OKAY, "write hit");
  dma_expect_resp(id_part, RESP_OKAY, "partial write miss");
  if (mem_count(MEV_AW, miss_line, t0) != 1 || mem_count(MEV_AR, miss_line, t0) != 0)
    tb_error($sformatf("full-line write miss: %0d memory writes and %0d reads, expected 1 and 0",
                       mem_count(MEV_AW, miss_line, t0), mem_count(MEV_AR, miss_line, t0)));
  if (mem_count(MEV_AW, part_line, t0) != 1)
    tb_error($sformatf("partial write miss: %0d memory writes, expected 1", mem_count(MEV_AW, part_line, t0)));
  if (!mem_last_b.exists(miss_line) || results[id_miss].done_cycle < mem_last_b[miss_line])
    tb_error("write miss: B answered before the memory write's B");
  if (!mem_last_b.exists(part_line) || results[id_part].done_cycle < mem_last_b[part_line])
    tb_error("partial write miss: B answered before the memory write's B");
  if (mem_read(miss_line) !== exp_miss) tb_error("write miss: memory does not hold the written line");
  if (mem_read(part_line) !== exp_part) tb_error("partial write miss: memory does not hold the merged line");
  if (mem_count(MEV_AW, hit_line, t0) != 0) tb_error("write hit: the line was written to memory");
  tick(30);
  counter_read(CNT_DMA_WRITES, writes1);
  if (writes1 - writes0 != 3) tb_error($sformatf("DMA_WRITES counted %0d line writes, expected 3", writes1 - writes0));
  // a later acquire sees every write; the hit is served from L2, the misses from memory
  t1 = cycle;
  load_line_expect(NCL - 1, hit_line, exp_hit, "acquire after a write hit");
  load_line_expect(NCL - 1, miss_line, exp_miss, "acquire after a write miss");
  load_line_expect(NCL - 1, part_line, exp_part, "acquire after a partial write miss");
  if (mem_count(MEV_AR, hit_line, t1) != 0) tb_error("acquire after a write hit read memory");
  if (mem_count(MEV_AR, miss_line, t1) != 1) tb_error("a DMA write miss allocated its line");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Narrow, unaligned, WRAP and FIXED bursts, random and empty strobes, over four lines of one
// page; first with the lines absent, then present in L2. Expected bytes kept per line.
// ---------------------------------------------------------------------------------------
task dma_narrow_pass(input u64 base_line, input int seed0, input string label);
  line_data_t exp[u64];
  u64 lines[$];
  int ids[$];
  dma_cmd_t c;
  u64 b = base_line << 6;
  // address offset, beats, size, burst, random strobes, odd beats empty
  int w_off[14] = '{3, 'h11, 'h34, 'h28, 'h47, 'h20, 'h14, 'h80, 'hB8, 'h30, 'h60, 'h0, 'h9, 'h52};
  int w_beats[14] = '{6, 8, 21, 4, 9, 4, 8, 16, 2, 4, 16, 16, 5, 12};
  int w_size[14] = '{0, 1, 2, 3, 4, 4, 2, 4, 3, 2, 4, 4, 0, 1};
  int w_burst[14] = '{1, 1, 1, 1, 1, 2, 2, 2, 2, 0, 0, 1, 0, 1};
  int w_rand[14] = '{0, 0, 1, 0, 1, 0, 1, 0, 0, 0, 1, 1, 0, 1};
  int w_odd[14] = '{0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 1, 0, 0};
  int r_off[8] = '{0, 'h5, 'h30, 'h48, 'h3A, 'h70, 'h10, 'h81};
  int r_beats[8] = '{16, 64, 4, 8, 3, 16, 2, 30};
  int r_size[8] = '{4, 0, 4, 3, 1, 4, 2, 2};
  int r_burst[8] = '{1, 1, 2, 2, 0, 0, 1, 1};
  for (int k = 0; k < 4; k++) lines.push_back(base_line + u64'(k));
  gold_lines(lines, exp);
  for (int j = 0; j < 14; j++) begin
    int id;
    c = '0;
    c.write = 1'b1;
    c.id = 4'(j % 3);
    c.addr = b + u64'(w_off[j]);
    if (w_burst[j] == DMA_WRAP) c.addr &= ~((u64'(1) << w_size[j]) - 1);
    c.len = 8'(w_beats[j] - 1);
    c.size = 3'(w_size[j]);
    c.burst = 2'(w_burst[j]);
    c.data_seed = seed0 + j;
    c.random_strobes = w_rand[j][0];
    c.odd_beats_empty = w_odd[j][0];
    if (!dma_legal(c)) tb_error($sformatf("%s: write %0d is not a legal burst (test error)", label, j));
    id = dma_push_cmd(c);
    dma_wait(id, $sformatf("%s write %0d", label, j));
    dma_expect_resp(id, RESP_OKAY, $sformatf("%s write %0d", label, j));
    foreach (lines[i]) exp[lines[i]] = dma_merge(exp[lines[i]], lines[i], dma_cmds[id]);
  end
  for (int j = 0; j < 8; j++) begin
    int id;
    u64 a = b + u64'(r_off[j]);
    if (r_burst[j] == DMA_WRAP) a &= ~((u64'(1) << r_size[j]) - 1);
    id = dma_push(0, j % 2 + 4, a, r_beats[j], r_size[j], r_burst[j]);
    ids.push_back(id);
  end
  foreach (ids[i]) begin
    dma_wait(ids[i], $sformatf("%s read %0d", label, i));
    dma_expect_resp(ids[i], RESP_OKAY, $sformatf("%s read %0d", label, i));
    dma_check_read(ids[i], exp, $sformatf("%s read %0d", label, i));
  end
  // the clients see the same bytes
  foreach (lines[i]) load_line_expect(i % NCL, lines[i], exp[lines[i]], $sformatf("%s acquire", label));
endtask

task t_dma_narrow();
  u64 page_a = 64'h50_0040, page_b = 64'h50_0080;  // line addresses at 4 KiB boundaries
  dma_expect_slverr = 1'b0;
  dma_narrow_pass(page_a, 100, "absent lines");
  for (int k = 0; k < 4; k++) make_present(page_b + u64'(k));
  wait_all_idle();
  dma_narrow_pass(page_b, 200, "present lines");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Order per ID: with slow memory responses, a later burst of the same ID that hits must not
// be answered before an earlier miss; different IDs may pass each other
// ---------------------------------------------------------------------------------------
task t_dma_id_order();
  u64 wmiss[2], whit[2], rmiss[2], rhit[2];
  line_data_t exp[u64];
  u64 lines[$];
  int w[4], rd[4];
  dma_expect_slverr = 1'b0;
  mem_b_extra = 400;
  mem_lat_min = 150;
  mem_lat_max = 200;
  for (int k = 0; k < 2; k++) begin
    wmiss[k] = any_line(1101 + k);
    whit[k] = any_line(1111 + k);
    rmiss[k] = any_line(1121 + k);
    rhit[k] = any_line(1131 + k);
    make_present(whit[k]);
    make_present(rhit[k]);
  end
  wait_all_idle();
  tick(50);
  // same ID: miss then hit; then different IDs: miss (ID 6) and hit (ID 7)
  w[0] = dma_push(1, 5, (wmiss[0] << 6) + 8, 1, 3, DMA_INCR, 31);
  w[1] = dma_push(1, 5, (whit[0] << 6) + 8, 1, 3, DMA_INCR, 32);
  w[2] = dma_push(1, 6, (wmiss[1] << 6) + 16, 1, 3, DMA_INCR, 33);
  w[3] = dma_push(1, 7, (whit[1] << 6) + 16, 1, 3, DMA_INCR, 34);
  rd[0] = dma_push(0, 9, rmiss[0] << 6, 4, 4, DMA_INCR);
  rd[1] = dma_push(0, 9, rhit[0] << 6, 4, 4, DMA_INCR);
  rd[2] = dma_push(0, 10, rmiss[1] << 6, 4, 4, DMA_INCR);
  rd[3] = dma_push(0, 11, rhit[1] << 6, 4, 4, DMA_INCR);
  for (int k = 0; k < 4; k++) begin
    dma_wait(w[k], $sformatf("write %0d", k), 40000);
    dma_wait(rd[k], $sformatf("read %0d", k), 40000);
    dma_expect_resp(w[k], RESP_OKAY, $sformatf("write %0d", k));
    dma_expect_resp(rd[k], RESP_OKAY, $sformatf("read %0d", k));
  end
  // the model gives each B to the oldest write of its ID: answered before its memory B means
  // a younger write of the same ID was answered first
  for (int k = 0; k < 2; k++)
    if (!mem_last_b.exists(wmiss[k]) || results[w[2*k]].done_cycle < mem_last_b[wmiss[k]])
      tb_error($sformatf("write miss of ID %0d: B at %0d before the memory B of its line", 5 + k,
                         results[w[2*k]].done_cycle));
  if (results[w[1]].done_cycle <= results[w[0]].done_cycle) tb_error("same-ID writes answered out of order");
  if (results[rd[1]].done_cycle <= results[rd[0]].done_cycle) tb_error("same-ID reads answered out of order");
  lines = {rmiss[0], rmiss[1], rhit[0], rhit[1]};
  gold_lines(lines, exp);
  for (int k = 0; k < 4; k++) dma_check_read(rd[k], exp, $sformatf("read %0d", k));
  details = {details, $sformatf("hit_after_miss_other_id=%0d ", results[w[3]].done_cycle - results[w[2]].done_cycle)};
  mem_b_extra = 0;
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A read of a line dirty in an L1 returns the L1's data; the owner is downgraded to S
// ---------------------------------------------------------------------------------------
task t_dma_read_dirty_l1();
  u64 line_m = any_line(1201), line_e = any_line(1202);
  line_data_t exp[u64];
  int id;
  logic [63:0] v;
  op_result_t r;
  dma_expect_slverr = 1'b0;
  store(0, line_m, 8, 64'h0D1A_0000_0000_0008);
  store(0, line_m, 40, 64'h0D1A_0000_0000_0028);
  load(NCL - 1, line_e, 0, v, r);  // E in the last client
  exp[line_m] = put_bytes(put_bytes(mem_read(line_m), 8, 8, 64'h0D1A_0000_0000_0008), 40, 8, 64'h0D1A_0000_0000_0028);
  exp[line_e] = mem_read(line_e);
  id = dma_push(0, 1, line_m << 6, 4, 4, DMA_INCR);
  dma_wait(id, "read of an M line");
  dma_expect_resp(id, RESP_OKAY, "read of an M line");
  dma_check_read(id, exp, "read of an M line");
  if (holder_state(line_m, 0) != ST_S)
    tb_error($sformatf("M owner holds %s after a DMA read, expected S", st_name(holder_state(line_m, 0))));
  id = dma_push(0, 2, (line_e << 6) + 36, 1, 2, DMA_INCR);
  dma_wait(id, "narrow read of an E line");
  dma_check_read(id, exp, "narrow read of an E line");
  if (holder_state(line_e, NCL - 1) != ST_S)
    tb_error($sformatf("E owner holds %s after a DMA read, expected S", st_name(holder_state(line_e, NCL - 1))));
  // the owner upgrades and stores again; the next read sees that store
  store(0, line_m, 12, 64'h0D1A_0000_0000_000C);
  exp[line_m] = put_bytes(exp[line_m], 12, 8, 64'h0D1A_0000_0000_000C);
  id = dma_push(0, 3, (line_m << 6) + 12, 2, 2, DMA_INCR);
  dma_wait(id, "read after the owner stored again");
  dma_check_read(id, exp, "read after the owner stored again");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Requirements corner case: a partial DMA write to a line dirty in an L1. The owner's data is
// merged first (ProbeI), then the strobed bytes; memory is not written
// ---------------------------------------------------------------------------------------
task t_dma_write_dirty_l1();
  u64 lines[3];
  int reader = NCL - 1;
  dma_expect_slverr = 1'b0;
  for (int k = 0; k < 3; k++) lines[k] = line_in_set(k % NBANKS, 70 + k, 0);
  for (int k = 0; k < 3; k++) begin
    line_data_t exp;
    line_data_t expm[u64];
    int id, id_rd;
    longint t0;
    u64 line = lines[k];
    store(0, line, 0, 64'hD1D1_0000_0000_0000 + u64'(k));
    store(0, line, 32, 64'hD2D2_0000_0000_0000 + u64'(k));
    exp = put_bytes(put_bytes(mem_read(line), 0, 8, 64'hD1D1_0000_0000_0000 + u64'(k)), 32, 8,
                    64'hD2D2_0000_0000_0000 + u64'(k));
    t0 = cycle;
    case (k)
      0: id = dma_push(1, 1, (line << 6) + 4, 1, 2, DMA_INCR, 41);  // 4 bytes inside the stored word
      1: id = dma_push(1, 2, (line << 6) + 30, 4, 1, DMA_INCR, 42);  // 8 bytes across both stored words' edge
      default: id = dma_push(1, 3, line << 6, 4, 4, DMA_INCR, 43, 1'b1);  // whole line, random strobes
    endcase
    exp = dma_merge(exp, line, dma_cmds[id]);
    dma_wait(id, $sformatf("partial write %0d", k));
    dma_expect_resp(id, RESP_OKAY, $sformatf("partial write %0d", k));
    if (holder_state(line, 0) != ST_I)
      tb_error($sformatf("partial write %0d: the M owner holds %s after the write, expected I", k,
                         st_name(holder_state(line, 0))));
    if (mem_count(MEV_AW, line, t0) != 0) tb_error($sformatf("partial write %0d: a hit wrote memory", k));
    expm[line] = exp;
    id_rd = dma_push(0, 4, line << 6, 4, 4, DMA_INCR);
    dma_wait(id_rd, "read back");
    dma_check_read(id_rd, expm, $sformatf("DMA read after partial write %0d", k));
    load_line_expect(reader, line, exp, $sformatf("acquire after partial write %0d", k));
  end
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// A partial DMA write that misses, then an acquire of that line before the write's memory B:
// the acquire must see the merged bytes over the old memory data, and its AR must not pass
// the write
// ---------------------------------------------------------------------------------------
task t_dma_write_miss_acquire();
  int reader = NCL - 1;
  dma_expect_slverr = 1'b0;
  mem_b_extra = 300;
  for (int k = 0; k < 4; k++) begin
    u64 line = line_in_set(k % NBANKS, 90 + k, 0);
    line_data_t exp;
    int id, acq;
    longint t0, t_aw;
    logic [63:0] v;
    op_result_t r;
    t0 = cycle;
    id = dma_push(1, k, (line << 6) + 8 + 4 * k, 1, 2, DMA_INCR, 51 + k);
    exp = dma_merge(mem_read(line), line, dma_cmds[id]);
    while (mem_first(MEV_AW, line, t0) < 0 && cycle - t0 < 3000) tick(1);
    t_aw = mem_first(MEV_AW, line, t0);
    if (t_aw < 0) begin
      tb_error($sformatf("write miss %0d: no memory write of the line in 3000 cycles", k));
      continue;
    end
    // AcquireS on even rounds, AcquireM (store) on odd ones
    if (k % 2 == 0) acq = push(reader, OP_LOAD, line, 8, 8);
    else acq = push(reader, OP_STORE, line, 48, 8, 64'h5703_E000_0000_0000 + u64'(k));
    dma_wait(id, $sformatf("write miss %0d", k));
    dma_expect_resp(id, RESP_OKAY, $sformatf("write miss %0d", k));
    wait_op(acq);
    if (!mem_last_b.exists(line) || results[id].done_cycle < mem_last_b[line])
      tb_error($sformatf("write miss %0d: B before the memory write's B", k));
    else if (results[acq].issue_cycle >= mem_last_b[line])
      tb_error($sformatf("write miss %0d: case not formed: acquire accepted at %0d, memory B at %0d", k,
                         results[acq].issue_cycle, mem_last_b[line]));
    if (mem_first(MEV_AR, line, t0) >= 0 && mem_first(MEV_AR, line, t0) < mem_last_b[line])
      tb_error($sformatf("write miss %0d: the acquire's AR at %0d passed the write (memory B at %0d)", k,
                         mem_first(MEV_AR, line, t0), mem_last_b[line]));
    if (k % 2 == 0 && results[acq].value !== exp[64+:64])
      tb_error($sformatf("write miss %0d: acquire read %h at offset 8, expected %h", k, results[acq].value, exp[64+:64]));
    if (k % 2 == 1) exp = put_bytes(exp, 48, 8, 64'h5703_E000_0000_0000 + u64'(k));
    load_line_expect(reader, line, exp, $sformatf("line after write miss %0d", k));
  end
  mem_b_extra = 0;
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Refused bursts (SLVERR, no access) beside legal ones: no probe, no memory access, no change
// to the target lines, a DMA protocol error logged for each
// ---------------------------------------------------------------------------------------
task t_dma_refused();
  u64 page_end = 64'h51_003F;  // last line of a 4 KiB page
  u64 targets[2];
  u64 legal_lines[$];
  int ids[$];
  int n_bad = 0;
  longint t0, probes0 = 0;
  logic [31:0] reads0, writes0, reads1, writes1, info, count;
  logic [63:0] v;
  op_result_t r;
  // addr offset from the page end line, beats, size, burst
  int b_off[7] = '{'h20, 0, 4, 0, 0, 0, 0};
  int b_beats[7] = '{4, 3, 4, 17, 2, 1, 1};
  int b_size[7] = '{4, 4, 4, 2, 4, 5, 7};
  int b_burst[7] = '{1, 2, 2, 0, 3, 1, 1};
  dma_expect_slverr = 1'b0;
  targets[0] = page_end;
  targets[1] = page_end + 1;
  store(0, page_end, 0, 64'hBAD0_0000_0000_0001);
  make_present(page_end + 1);
  wait_all_idle();
  tick(100);
  elog_clear_all();
  for (int c = 0; c < NCL; c++) probes0 += mon_probes[c];
  counter_read(CNT_DMA_READS, reads0);
  counter_read(CNT_DMA_WRITES, writes0);
  t0 = cycle;
  for (int j = 0; j < 14; j++) begin
    dma_cmd_t c = '0;
    int k = j % 7;
    c.addr = (page_end << 6) + u64'(b_off[k]);
    c.len = 8'(b_beats[k] - 1);
    c.size = 3'(b_size[k]);
    c.burst = 2'(b_burst[k]);
    if (dma_legal(c)) tb_error($sformatf("refused burst %0d is legal (test error)", k));
    ids.push_back(dma_push(j >= 7, j, c.addr, b_beats[k], b_size[k], b_burst[k], 60 + j));
    n_bad++;
    // a legal burst to a fresh line between the refused ones
    legal_lines.push_back(any_line(1301 + j));
    ids.push_back(dma_push(j % 2, 15 - j, (legal_lines[j] << 6) + 16, 2, 4, DMA_INCR, 80 + j));
  end
  foreach (ids[i]) begin
    dma_wait(ids[i], $sformatf("burst %0d", i));
    dma_expect_resp(ids[i], (i % 2 == 0) ? RESP_SLVERR : RESP_OKAY, $sformatf("burst %0d", i));
  end
  for (int c = 0; c < NCL; c++) probes0 -= mon_probes[c];
  if (probes0 != 0) tb_error($sformatf("%0d probes sent during refused and fresh-line bursts", -probes0));
  foreach (targets[i])
    if (mem_count(MEV_AR, targets[i], t0) != 0 || mem_count(MEV_AW, targets[i], t0) != 0)
      tb_error($sformatf("refused bursts accessed memory for line %h", targets[i]));
  if (holder_state(page_end, 0) != ST_M) tb_error("the owner lost its M line to a refused burst");
  tick(30);
  counter_read(CNT_DMA_READS, reads1);
  counter_read(CNT_DMA_WRITES, writes1);
  if (reads1 - reads0 != 7 || writes1 - writes0 != 7)
    tb_error($sformatf("DMA_READS/DMA_WRITES counted %0d/%0d line operations, expected 7/7 (legal bursts only)",
                       reads1 - reads0, writes1 - writes0));
  apb_read_ok(12'h0A0, info, "ERR_UE_INFO");
  apb_read_ok(12'h0B0, count, "ERR_UE_COUNT");
  if (!info[31] || int'(info[3:0]) != ERRK_PROTOCOL || info[13:12] != 2'd3 || count != 32'(n_bad))
    tb_error($sformatf("ERR_UE_INFO %h COUNT %0d: expected a DMA protocol error, count %0d", info, count, n_bad));
  load(NCL - 1, page_end, 0, v, r);
  if (v != 64'hBAD0_0000_0000_0001) tb_error($sformatf("line under refused writes read %h", v));
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Random DMA bursts beside random client traffic on the same lines; every DMA read and
// every grant is checked against the golden memory, where DMA writes are events in each
// line's order. Outstanding writes never share a line (their order would be unobservable).
// ---------------------------------------------------------------------------------------
function logic lines_in_range(input dma_cmd_t c, input u64 base_line, input int nlines);
  u64 lines[$];
  dma_lines(c, lines);
  foreach (lines[i]) if (lines[i] < base_line || lines[i] >= base_line + u64'(nlines)) return 1'b0;
  return 1'b1;
endfunction

function dma_cmd_t dma_random_cmd(input u64 base_line, input int nlines);
  dma_cmd_t c;
  do begin
    int kind = $urandom_range(9);
    c = '0;
    c.write = $urandom_range(1);
    c.id = DMA_ID_BITS'($urandom_range(15));
    c.size = 3'($urandom_range(4));
    c.burst = (kind < 6) ? 2'b01 : (kind < 8) ? 2'b10 : 2'b00;
    case (c.burst)
      2'b10: c.len = 8'((2 << $urandom_range(3)) - 1);
      2'b00: c.len = 8'($urandom_range(3));
      default: c.len = 8'($urandom_range((c.size >= 3) ? 15 : 31));
    endcase
    c.addr = ((base_line + u64'($urandom_range(nlines - 1))) << 6) + u64'($urandom_range(63));
    if (c.burst == 2'b10) c.addr &= ~((u64'(1) << c.size) - 1);
    c.data_seed = $urandom();
    c.random_strobes = $urandom_range(1);
  end while (!dma_legal(c) || !lines_in_range(c, base_line, nlines));
  return c;
endfunction

task t_dma_random();
  localparam int NLINES = 48;
  u64 base = 64'h52_0000;
  int open_ids[$];
  int bursts = 0, line_reads = 0, line_writes = 0, run_reads = 0, run_writes = 0;
  logic [31:0] reads0, writes0, reads1, writes1;
  int budget = (len > 0) ? len : 200;
  dma_expect_slverr = 1'b0;
  rand_common();
  footprint_lines(NLINES, base);
  counter_read(CNT_DMA_READS, reads0);
  counter_read(CNT_DMA_WRITES, writes0);
  for (int c = 0; c < NCL; c++) rnd_ops[c] = budget;
  tick(2);
  while (!(&l1_idle) || bursts < budget / 2) begin
    dma_cmd_t c;
    u64 lines[$];
    logic clash = 1'b0;
    for (int i = open_ids.size() - 1; i >= 0; i--) if (results[open_ids[i]].done) open_ids.delete(i);
    if (open_ids.size() >= 4 || bursts >= 4 * budget) begin
      tick(1);
      if (bursts >= 4 * budget && &l1_idle) break;
      continue;
    end
    c = dma_random_cmd(base, NLINES);
    dma_lines(c, lines);
    if (c.write)
      foreach (open_ids[i]) begin
        u64 other[$];
        if (!dma_cmds[open_ids[i]].write) continue;
        dma_lines(dma_cmds[open_ids[i]], other);
        foreach (lines[a]) foreach (other[o]) if (lines[a] == other[o]) clash = 1'b1;
      end
    if (clash) begin
      tick(1);
      continue;
    end
    open_ids.push_back(dma_push(c.write, c.id, c.addr, int'(c.len) + 1, c.size, c.burst, c.data_seed, c.random_strobes));
    if (c.write) begin
      line_writes += lines.size();
      run_writes += dma_line_runs(c);
    end else begin
      line_reads += lines.size();
      run_reads += dma_line_runs(c);
    end
    bursts++;
    tick($urandom_range(40));
  end
  foreach (open_ids[i]) dma_wait(open_ids[i], "random burst", 40000);
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle(int'(max_cycles));
  tick(30);
  counter_read(CNT_DMA_READS, reads1);
  counter_read(CNT_DMA_WRITES, writes1);
  // one operation per line touched, or per run of beats in a line where a WRAP comes back
  if (reads1 - reads0 < 32'(line_reads) || reads1 - reads0 > 32'(run_reads) || writes1 - writes0 < 32'(line_writes) ||
      writes1 - writes0 > 32'(run_writes))
    tb_error($sformatf("DMA_READS/DMA_WRITES %0d/%0d, expected %0d..%0d/%0d..%0d line operations", reads1 - reads0,
                       writes1 - writes0, line_reads, run_reads, line_writes, run_writes));
  details = {details, $sformatf("bursts=%0d line_reads=%0d line_writes=%0d undecided_beats=%0d ", bursts, line_reads,
                                line_writes, dma_reads_undecided)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// DMA against the writeback buffer: a dirty victim's memory write waits 2,000 cycles for its
// B. A DMA read of the line takes it from the buffer (no memory read); a DMA partial write
// of it writes memory only after that B, and memory ends with the victim's data under the
// written bytes
// ---------------------------------------------------------------------------------------
task t_dma_wb_race();
  int rounds = 4;
  dma_expect_slverr = 1'b0;
  l1_capacity = 64;
  mem_b_extra = 2000;
  csr_write_ok(12'h100, 32'h1);  // client 0 allocates only into way 0
  for (int k = 0; k < rounds; k++) begin
    int bank = k % NBANKS, set = (110 + k) % NSETS;  // solo has 64 sets
    u64 line = line_in_set(bank, set, 0), evictor = line_in_set(bank, set, 1);
    line_data_t exp[u64];
    longint t0, t_aw, t_dma_aw;
    int id;
    store(0, line, 8 * k, 64'hDB00_0000_0000_0000 + u64'(k));
    wait_all_idle();
    exp[line] = gold_get(line).data;
    t0 = cycle;
    void'(push(0, OP_LOAD, evictor));  // way 0 again: the M line goes to the writeback buffer
    while (mem_first(MEV_AW, line, t0) < 0 && cycle - t0 < 3000) tick(1);
    t_aw = mem_first(MEV_AW, line, t0);
    if (t_aw < 0) begin
      tb_error($sformatf("round %0d: the victim's writeback never started", k));
      continue;
    end
    if (k % 2 == 0) begin
      id = dma_push(0, k, line << 6, 4, 4, DMA_INCR);
      dma_wait(id, $sformatf("round %0d read", k), 10000);
      dma_expect_resp(id, RESP_OKAY, $sformatf("round %0d read", k));
      dma_check_read(id, exp, $sformatf("round %0d read of a buffered line", k));
      if (mem_count(MEV_AR, line, t0) != 0)
        tb_error($sformatf("round %0d: DMA read of a buffered line read memory", k));
      if (!mem_writes_open.exists(line))
        tb_error($sformatf("round %0d: case not formed: the writeback's B came before the DMA read ended", k));
    end else begin
      id = dma_push(1, k, (line << 6) + 16, 2, 3, DMA_INCR, 90 + k);
      exp[line] = dma_merge(exp[line], line, dma_cmds[id]);
      dma_wait(id, $sformatf("round %0d write", k), 10000);
      dma_expect_resp(id, RESP_OKAY, $sformatf("round %0d write", k));
      t_dma_aw = mem_first(MEV_AW, line, t_aw + 1);
      if (t_dma_aw >= 0 && mem_last_b.exists(line) && t_dma_aw < mem_first(MEV_B, line, t0))
        tb_error($sformatf("round %0d: the DMA write's AW at %0d came before the victim's B", k, t_dma_aw));
      if (mem_writes_open.exists(line)) tb_error($sformatf("round %0d: DMA B answered before its memory B", k));
      if (mem_read(line) !== exp[line] && mem_count(MEV_AW, line, t0) == 2)
        tb_error($sformatf("round %0d: memory does not hold the victim's line under the DMA bytes", k));
      load_line_expect(NCL - 1, line, exp[line], $sformatf("round %0d acquire after the write", k));
    end
    wait_all_idle();
  end
  csr_write_ok(12'h100, 32'((1 << NWAYS) - 1));
  mem_b_extra = 0;
  end_check();
endtask

task run_dma_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "dma_read_hit_miss": t_dma_read_hit_miss();
    "dma_write_hit_miss": t_dma_write_hit_miss();
    "dma_narrow": t_dma_narrow();
    "dma_id_order": t_dma_id_order();
    "dma_read_dirty_l1": t_dma_read_dirty_l1();
    "dma_write_dirty_l1": t_dma_write_dirty_l1();
    "dma_write_miss_acquire": t_dma_write_miss_acquire();
    "dma_refused": t_dma_refused();
    "dma_random": t_dma_random();
    "dma_wb_race": t_dma_wb_race();
    default: found = 1'b0;
  endcase
endtask
