// DMA port tests (interface specification, DMA port): hits and misses, narrow, unaligned, WRAP
// and FIXED bursts with strobes, per-ID order, L1-dirty lines, a partial write miss met by an
// acquire, refused bursts, error responses, poison under partial writes, random DMA traffic
// beside the clients, a stream of DMA hits while clients miss, W beat counts other than
// AWLEN+1, and W offered before its AW.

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

// ---------------------------------------------------------------------------------------
// Error responses (interface specification, DMA port and errors). The DMA model predicts
// every RRESP and BRESP from the golden memory and the memory port; the tests below also
// state the expected response of each beat from the words they poisoned.
// ---------------------------------------------------------------------------------------

// Expected RRESP per beat: SLVERR where the beat's bytes in `line` meet a word of `bad_words`
function void dma_expect_rresps(input int opid, input u64 line, input logic [7:0] bad_words, input string what);
  dma_cmd_t c = dma_cmds[opid];
  if (!dma_rresps.exists(opid) || dma_rresps[opid].size() != int'(c.len) + 1) begin
    tb_error($sformatf("%s: %0d read responses captured, expected %0d", what, dma_rresps.exists(opid) ?
                       dma_rresps[opid].size() : 0, int'(c.len) + 1));
    return;
  end
  for (int i = 0; i <= int'(c.len); i++) begin
    u64 beat_base = dma_beat_addr(c, i) & ~u64'(15);
    logic [15:0] lanes = dma_lanes(c, i);
    logic meets = 1'b0;
    logic [1:0] want;
    for (int k = 0; k < 16; k++)
      if (lanes[k] && ((beat_base + u64'(k)) >> 6) == line && bad_words[int'(((beat_base + u64'(k)) & 63) >> 3)])
        meets = 1'b1;
    want = meets ? RESP_SLVERR : RESP_OKAY;
    if (dma_rresps[opid][i] != want)
      tb_error($sformatf("%s: beat %0d (address %h) RRESP %0d, expected %0d", what, i, dma_beat_addr(c, i),
                         dma_rresps[opid][i], want));
  end
endfunction

// The 64-bit words of the memory beats in `beats`
function logic [7:0] words_of_mem_beats(input logic [7:0] beats);
  logic [7:0] w = '0;
  for (int b = 0; b < NBEATS; b++) if (beats[b]) w |= beat_words(b);
  return w;
endfunction

// A DMA-port error of this kind on the line: bank, set and address checked, client not
function err_rec_t dma_err_rec(input int kind, input u64 line);
  return err_rec(kind, -1, bank_of(line), set_of(line), 1'b1, line);
endfunction

// Client 0 writes the line back with a double-bit error injected into word 0 of its first
// beat (ERR_INJECT); the line stays in L2 Dirty with no holder
task make_double_bit(input u64 line, input logic [63:0] value);
  op_result_t r;
  gline_t g;
  store(0, line, 0, value);
  wait_all_idle();
  tick(100);  // nothing else is written in the bank from here
  arm_inject(bank_of(line), 1'b1);
  do_op(0, OP_RELEASE, line, r);
  tick(20);
  expect_inject_used();
  g = gold_get(line);
  g.poison[0] = 1'b1;  // interface specification, ERR_INJECT: data bits 0 and 1 of word 0
  gold_put(line, g);
endtask

// An error that may be logged (count bound); MORE is then either value unless already sure
function void elog_add_maybe_more(input int kind);
  int k = (kind == ERRK_DATA_CE) ? ELOG_CE : ELOG_UE;
  elog_add_maybe(kind);
  if (elog_more[k] == 0 && elog_cands[k].size() != 0) elog_more[k] = 2;
endfunction

// One read burst
function int dma_read_cmd(input int id, input u64 addr, input int beats, input int size, input int burst);
  return dma_push(0, id, addr, beats, size, burst);
endfunction

// ---------------------------------------------------------------------------------------
// dma_slverr: the port's OKAY/SLVERR rules. Legal bursts of every kind, exclusive ones and
// other AxCACHE/AxPROT values included, get OKAY on every beat (never EXOKAY or DECERR); each
// refused kind gets SLVERR on every R beat or on B with no memory access; a read gets SLVERR
// on exactly the beats whose bytes meet a poisoned word, as a miss and as a hit; a write miss
// whose memory write fails gets B SLVERR, and OKAY again once memory answers OKAY.
// ---------------------------------------------------------------------------------------
task t_dma_slverr();
  u64 fresh = any_line(1401), present = any_line(1403), poisoned = any_line(1405), failing = any_line(1407);
  u64 page_end = 64'h51_103F;  // last line of a 4 KiB page
  int ids[$];
  int id;
  longint t0;
  logic [7:0] bad_words;
  // legal: offset, beats, size, burst
  int l_off[8] = '{0, 3, 'h20, 'h10, 0, 'h28, 5, 'h30};
  int l_beats[8] = '{4, 7, 4, 2, 16, 3, 1, 8};
  int l_size[8] = '{4, 0, 2, 3, 1, 3, 0, 1};
  int l_burst[8] = '{DMA_INCR, DMA_INCR, DMA_WRAP, DMA_WRAP, DMA_FIXED, DMA_INCR, DMA_FIXED, DMA_WRAP};
  // refused: offset from the page-end line, beats, size, burst
  int r_off[6] = '{'h20, 0, 4, 0, 0, 0};
  int r_beats[6] = '{4, 3, 4, 17, 2, 1};
  int r_size[6] = '{4, 4, 4, 2, 4, 5};
  int r_burst[6] = '{DMA_INCR, DMA_WRAP, DMA_WRAP, DMA_FIXED, 3, DMA_INCR};
  make_present(present);
  make_present(page_end);
  wait_all_idle();
  tick(50);
  for (int k = 0; k < 16; k++) begin
    dma_cmd_t c = '0;
    int j = k % 8;
    c.write = k >= 8;
    c.id = 4'(k);
    c.addr = (((j % 2 == 0) ? fresh : present) << 6) + u64'(l_off[j]);
    c.len = 8'(l_beats[j] - 1);
    c.size = 3'(l_size[j]);
    c.burst = 2'(l_burst[j]);
    c.lock = k % 3 == 0;
    c.cache_flip = 4'(k * 7);
    c.prot = 3'(k);
    c.data_seed = 1400 + k;
    if (!dma_legal(c)) tb_error($sformatf("legal burst %0d is refused (test error)", k));
    ids.push_back(dma_push_cmd(c));
  end
  foreach (ids[i]) begin
    dma_wait(ids[i], $sformatf("legal burst %0d", i));
    if (!dma_cmds[ids[i]].write) dma_expect_rresps(ids[i], fresh, 8'h0, $sformatf("legal read %0d", i));
    else dma_expect_resp(ids[i], RESP_OKAY, $sformatf("legal write %0d", i));
  end
  // refused kinds: SLVERR on every beat, no memory access
  ids = {};
  t0 = cycle;
  for (int k = 0; k < 12; k++) begin
    int j = k % 6;
    ids.push_back(dma_push(k >= 6, k, (page_end << 6) + u64'(r_off[j]), r_beats[j], r_size[j], r_burst[j], 1420 + k));
  end
  foreach (ids[i]) begin
    dma_wait(ids[i], $sformatf("refused burst %0d", i));
    if (dma_cmds[ids[i]].write) dma_expect_resp(ids[i], RESP_SLVERR, $sformatf("refused write %0d", i));
    else if (results[ids[i]].done && results[ids[i]].value[63:32] != 32'(dma_cmds[ids[i]].len) + 1)
      tb_error($sformatf("refused read %0d: %0d SLVERR beats of %0d", i, results[ids[i]].value[63:32],
                         int'(dma_cmds[ids[i]].len) + 1));
  end
  if (mem_count(MEV_AR, page_end, t0) != 0 || mem_count(MEV_AW, page_end, t0) != 0 ||
      mem_count(MEV_AR, page_end + 1, t0) != 0 || mem_count(MEV_AW, page_end + 1, t0) != 0)
    tb_error("a refused burst accessed memory");
  // poison on the last memory beat: SLVERR on the DMA beats in it, as a miss and as a hit
  mem_poison[poisoned] = 8'(1 << (NBEATS - 1));
  bad_words = words_of_mem_beats(8'(1 << (NBEATS - 1)));
  id = dma_read_cmd(1, poisoned << 6, 4, 4, DMA_INCR);
  dma_wait(id, "read miss of a poisoned beat");
  dma_expect_rresps(id, poisoned, bad_words, "read miss of a poisoned beat");
  make_present(poisoned);
  wait_all_idle();
  id = dma_read_cmd(2, poisoned << 6, 4, 4, DMA_INCR);
  dma_wait(id, "read hit of a poisoned beat");
  dma_expect_rresps(id, poisoned, bad_words, "read hit of a poisoned beat");
  // a failing memory write on a write miss
  mem_berr[failing] = 1'b1;
  id = dma_push(1, 3, failing << 6, 4, 4, DMA_INCR, 1440);
  dma_wait(id, "write miss, memory write error");
  dma_expect_resp(id, RESP_SLVERR, "write miss, memory write error");
  mem_berr.delete(failing);
  id = dma_push(1, 3, failing << 6, 4, 4, DMA_INCR, 1441);
  dma_wait(id, "write miss, memory OKAY");
  dma_expect_resp(id, RESP_OKAY, "write miss, memory OKAY");
  details = {details, $sformatf("predicted_slverr=%0d ", dma_slverr_seen)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// dma_read_miss_error: RRESP error and RUSER poison on one memory beat of lines absent from
// L2, each beat position in turn. Whole-line reads, narrow reads inside and outside the errored
// beat and a two-line burst: SLVERR exactly on the beats whose bytes fall in the errored memory
// beat, right data elsewhere, every read a memory read (no allocation), UE log MEM_READ or
// POISON_IN with the line's bank, set and address.
// ---------------------------------------------------------------------------------------
task t_dma_read_miss_error();
  for (int kind = 0; kind < 2; kind++)
    for (int b = 0; b < NBEATS; b++) begin
      u64 line = any_line(1500 + 16 * kind + 2 * b);  // line + 1 stays clean
      logic [7:0] bad_words = words_of_mem_beats(8'(1 << b));
      int err_kind = (kind == 0) ? ERRK_MEM_READ : ERRK_POISON_IN;
      int good_off = (b == 0) ? 64 - 8 : 0;  // a word outside the errored beat
      int ids[4];
      string label = $sformatf("%s on memory beat %0d", (kind == 0) ? "RRESP error" : "RUSER poison", b);
      longint t0;
      if (kind == 0) mem_rerr[line] = 8'(1 << b);
      else mem_poison[line] = 8'(1 << b);
      elog_clear_all();
      t0 = cycle;
      ids[0] = dma_read_cmd(1, line << 6, 4, 4, DMA_INCR);
      dma_wait(ids[0], label);
      dma_expect_rresps(ids[0], line, bad_words, {label, ", whole line"});
      elog_add(dma_err_rec(err_kind, line));
      elog_wait();
      elog_check({label, ", whole line"});
      ids[1] = dma_read_cmd(2, (line << 6) + u64'(BEAT_BYTES * b + BEAT_BYTES - 1), 1, 0, DMA_INCR);  // last byte
      ids[2] = dma_read_cmd(3, (line << 6) + u64'(good_off), 1, 3, DMA_INCR);
      ids[3] = dma_read_cmd(4, line << 6, 8, 4, DMA_INCR);
      for (int k = 1; k < 4; k++) dma_wait(ids[k], $sformatf("%s, read %0d", label, k));
      dma_expect_rresps(ids[1], line, bad_words, {label, ", one byte inside"});
      dma_expect_rresps(ids[2], line, bad_words, {label, ", one word outside"});
      dma_expect_rresps(ids[3], line, bad_words, {label, ", two-line burst"});
      elog_add(dma_err_rec(err_kind, line));
      elog_add(dma_err_rec(err_kind, line));
      elog_add_maybe_more(err_kind);  // the read of a good word still takes the errored memory beat
      elog_wait();
      elog_check({label, ", later reads"});
      if (mem_count(MEV_AR, line, t0) != 4)
        tb_error($sformatf("%s: %0d memory reads of the line for 4 DMA reads, expected 4 (no allocation)", label,
                           mem_count(MEV_AR, line, t0)));
    end
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// dma_read_hit_error: lines present in L2 with a double-bit error (ERR_INJECT, word 0 of a
// released dirty line), a poisoned fill (RUSER) and an RRESP-errored fill. Whole-line, narrow
// and WRAP reads get SLVERR exactly on the beats whose bytes meet a bad word, no memory read;
// the first such read logs DATA_UE with the line's bank, set and address.
// ---------------------------------------------------------------------------------------
task t_dma_read_hit_error();
  u64 dbl = line_in_set(NBANKS - 1, 12 % NSETS, 0);
  u64 pois = any_line(1601), rerr = any_line(1603);
  logic [7:0] bad[3];
  u64 lines[3];
  int ids[$];
  longint t0;
  make_double_bit(dbl, 64'hD0B1_E000_0000_0001);
  bad[0] = 8'h01;
  mem_poison[pois] = 8'h1;
  bad[1] = words_of_mem_beats(8'h1);
  make_present(pois);
  mem_rerr[rerr] = 8'(1 << (NBEATS - 1));
  bad[2] = words_of_mem_beats(8'(1 << (NBEATS - 1)));
  make_present(rerr);
  lines = '{dbl, pois, rerr};
  wait_all_idle();
  tick(50);
  for (int j = 0; j < 3; j++) begin
    string label = $sformatf("read hit of line %0d", j);
    elog_clear_all();
    t0 = cycle;
    ids = {};
    ids.push_back(dma_read_cmd(1, lines[j] << 6, 4, 4, DMA_INCR));
    dma_wait(ids[0], label);
    dma_expect_rresps(ids[0], lines[j], bad[j], {label, ", whole line"});
    elog_add(dma_err_rec(ERRK_DATA_UE, lines[j]));
    elog_wait();
    elog_check({label, ", whole line"});
    ids.push_back(dma_read_cmd(2, (lines[j] << 6) + 8, 1, 3, DMA_INCR));  // word 1 only
    ids.push_back(dma_read_cmd(3, (lines[j] << 6) + 7, 1, 0, DMA_INCR));  // last byte of word 0
    ids.push_back(dma_read_cmd(4, (lines[j] << 6) + 4, 1, 2, DMA_INCR));
    ids.push_back(dma_read_cmd(5, (lines[j] << 6) + 8, 4, 2, DMA_WRAP));  // bytes 8..15 then 0..7
    ids.push_back(dma_read_cmd(6, (lines[j] << 6) + 56, 2, 3, DMA_INCR));  // word 7, then the next line
    for (int k = 1; k < ids.size(); k++) begin
      dma_wait(ids[k], $sformatf("%s, read %0d", label, k));
      dma_expect_rresps(ids[k], lines[j], bad[j], $sformatf("%s, read %0d", label, k));
      elog_add_maybe_more(ERRK_DATA_UE);
    end
    elog_wait();
    elog_check({label, ", narrow reads"});
    if (mem_count(MEV_AR, lines[j], t0) != 0) tb_error($sformatf("%s: the line was read from memory", label));
  end
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// dma_write_miss_error: memory answers BRESP SLVERR for chosen lines. A full-line and a
// partial write miss get B SLVERR after the memory B; a three-line burst whose middle line
// misses into a failing write gets SLVERR while its two hit lines are written; a burst over
// present lines and a miss to a line whose memory answers OKAY get OKAY; UE log MEM_WRITE.
// ---------------------------------------------------------------------------------------
task t_dma_write_miss_error();
  u64 full_line = any_line(1701), part_line = any_line(1703), run = any_line(1708);
  int id_full, id_part, id_run, id_hits, id_ok;
  longint t0;
  make_present(run);
  make_present(run + 2);
  make_present(run + 4);
  make_present(run + 5);
  make_present(run + 6);
  wait_all_idle();
  tick(50);
  mem_berr[full_line] = 1'b1;
  mem_berr[part_line] = 1'b1;
  mem_berr[run + 1] = 1'b1;
  elog_clear_all();
  t0 = cycle;
  id_full = dma_push(1, 1, full_line << 6, 4, 4, DMA_INCR, 1710);
  dma_wait(id_full, "full-line write miss");
  dma_expect_resp(id_full, RESP_SLVERR, "full-line write miss");
  if (!mem_last_b.exists(full_line) || results[id_full].done_cycle < mem_last_b[full_line])
    tb_error("full-line write miss: B before the memory B");
  elog_add(dma_err_rec(ERRK_MEM_WRITE, full_line));
  elog_wait();
  elog_check("full-line write miss");
  id_part = dma_push(1, 2, (part_line << 6) + 12, 3, 2, DMA_INCR, 1711);
  id_run = dma_push(1, 3, run << 6, 12, 4, DMA_INCR, 1712);  // hit, miss into a failing write, hit
  id_hits = dma_push(1, 4, (run + 4) << 6, 12, 4, DMA_INCR, 1713);
  id_ok = dma_push(1, 5, (run + 3) << 6, 4, 4, DMA_INCR, 1714);
  dma_wait(id_part, "partial write miss");
  dma_wait(id_run, "three-line burst with a failing miss");
  dma_wait(id_hits, "three-line burst of hits");
  dma_wait(id_ok, "write miss, memory OKAY");
  dma_expect_resp(id_part, RESP_SLVERR, "partial write miss");
  dma_expect_resp(id_run, RESP_SLVERR, "three-line burst with a failing miss");
  dma_expect_resp(id_hits, RESP_OKAY, "three-line burst of hits");
  dma_expect_resp(id_ok, RESP_OKAY, "write miss, memory OKAY");
  elog_add(dma_err_rec(ERRK_MEM_WRITE, part_line));
  elog_add(dma_err_rec(ERRK_MEM_WRITE, run + 1));
  elog_wait();
  elog_check("later write misses");
  if (mem_count(MEV_AW, run, t0) != 0 || mem_count(MEV_AW, run + 2, t0) != 0)
    tb_error("three-line burst: a hit line was written to memory");
  if (mem_count(MEV_AW, run + 1, t0) != 1)
    tb_error("three-line burst: the missing line was not written to memory once");
  mem_berr.delete();
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// dma_partial_poison: partial DMA writes into poisoned words of a present line. All eight
// words poisoned by a RUSER fill; one burst per case: word 0 written whole (clears), 4 bytes of
// word 1 (stays), word 2 whole and half of word 3 in one burst, word 4 whole beside an empty
// beat over word 5, word 6 whole from two 4-byte beats of one burst (one line operation,
// clears), word 7 in two bursts of 4 bytes (stays). A word-per-beat read then gets SLVERR on
// words 1, 3, 5 and 7 only, with the written data elsewhere. A double-bit word (ERR_INJECT)
// stays bad under a 4-byte write and is cleared by an 8-byte one.
// ---------------------------------------------------------------------------------------
task t_dma_partial_poison();
  u64 line = any_line(1801), dbl = line_in_set(NBANKS - 1, 14 % NSETS, 0);
  int id;
  longint t0;
  dma_cmd_t c;
  // offset, beats, size, odd beats empty
  int w_off[7] = '{0, 8, 16, 32, 48, 56, 60};
  int w_beats[7] = '{1, 1, 3, 2, 2, 1, 1};
  int w_size[7] = '{3, 2, 2, 3, 2, 2, 2};
  int w_odd[7] = '{0, 0, 0, 1, 0, 0, 0};
  mem_poison[line] = 8'((1 << NBEATS) - 1);
  make_present(line);
  wait_all_idle();
  tick(50);
  t0 = cycle;
  for (int k = 0; k < 7; k++) begin
    c = '0;
    c.write = 1'b1;
    c.id = 4'(k);
    c.addr = (line << 6) + u64'(w_off[k]);
    c.len = 8'(w_beats[k] - 1);
    c.size = 3'(w_size[k]);
    c.burst = DMA_INCR;
    c.data_seed = 1800 + k;
    c.odd_beats_empty = w_odd[k][0];
    id = dma_push_cmd(c);
    dma_wait(id, $sformatf("partial write %0d", k));
    dma_expect_resp(id, RESP_OKAY, $sformatf("partial write %0d", k));
  end
  if (gold_get(line).poison != 8'hAA)
    tb_error($sformatf("golden poison %b after the writes, expected 10101010 (test or model error)",
                       gold_get(line).poison));
  id = dma_read_cmd(1, line << 6, 8, 3, DMA_INCR);
  dma_wait(id, "word-per-beat read");
  dma_expect_rresps(id, line, 8'hAA, "word-per-beat read");
  if (mem_count(MEV_AR, line, t0) != 0 || mem_count(MEV_AW, line, t0) != 0)
    tb_error("partial writes into a present line accessed memory");
  // double-bit word 0: a 4-byte write keeps it bad, an 8-byte write clears it
  make_double_bit(dbl, 64'hD0B1_E000_0000_0002);
  id = dma_push(1, 8, (dbl << 6) + 2, 1, 2, DMA_INCR, 1810);
  dma_wait(id, "4-byte write into a double-bit word");
  id = dma_read_cmd(2, (dbl << 6) + 4, 1, 2, DMA_INCR);
  dma_wait(id, "read after the 4-byte write");
  dma_expect_rresps(id, dbl, 8'h01, "read after the 4-byte write");
  id = dma_push(1, 8, dbl << 6, 1, 3, DMA_INCR, 1811);
  dma_wait(id, "8-byte write over the double-bit word");
  id = dma_read_cmd(2, dbl << 6, 4, 4, DMA_INCR);
  dma_wait(id, "read after the 8-byte write");
  dma_expect_rresps(id, dbl, 8'h00, "read after the 8-byte write");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// dma_hit_stream: one bank takes a stream of one-beat DMA read hits, AR on every cycle and
// RREADY high, with a write miss now and then, while clients (as many as half the MSHRs, one
// operation open each) miss and store into other sets of that bank. The stream runs until
// every client operation is done. Every
// operation must finish within the worst-wait target's 2,000 cycles of being queued, and all
// data is checked against the golden memory (fills, write-miss W beats and MSHR completions
// must get S0 slots between the DMA hits).
// ---------------------------------------------------------------------------------------
task t_dma_hit_stream();
  localparam int HIT_LINES = 32;
  localparam int WAIT_LIMIT = 2000;
  int ops_per_client = (len > 0) ? len : 24;
  int half = NSETS / 2;
  u64 hits[HIT_LINES];
  int open_ops[NCL][$];
  longint queued_at[int];
  int active = (NCL < NMSHRS / 2) ? NCL : NMSHRS / 2;  // client misses hold half the MSHRs, DMA hits the rest
  int done_ops = 0, total_ops = ops_per_client * active, next_op[NCL];
  int dma_ids[$];
  longint worst = 0, t_start, ar0, r0;
  int dma_reads = 0, dma_writes = 0;
  for (int k = 0; k < HIT_LINES; k++) begin
    hits[k] = line_in_set(0, k % half, 40 + k / half);
    make_present(hits[k]);
  end
  wait_all_idle();
  // one DMA read each first: its ProbeS leaves the lines with no owner, so the stream is clean hits
  for (int k = 0; k < HIT_LINES; k++) dma_ids.push_back(dma_push(0, k % 16, hits[k] << 6, 1, 4, DMA_INCR));
  foreach (dma_ids[i]) dma_wait(dma_ids[i], "warm-up read");
  dma_ids = {};
  tick(50);
  dma_back_to_back = 1'b1;
  dma_rready_pct = 100;
  dma_bready_pct = 100;
  for (int c = 0; c < NCL; c++) next_op[c] = 0;
  t_start = cycle;
  ar0 = dma_ar_count;
  r0 = dma_r_beats;
  while (done_ops < total_ops) begin
    // keep the DMA queue full of one-beat hits, a write miss every 64th
    while (dma_q.size() < 16) begin
      int n = dma_reads + dma_writes;
      if (n % 64 == 63) begin
        u64 wline = line_in_set(0, half + (dma_writes % half), 200 + dma_writes / half);
        dma_ids.push_back(dma_push(1, n % 16, (wline << 6) + u64'(8 * (dma_writes % 8)), 1, 3, DMA_INCR, 1900 + n));
        dma_writes++;
      end else begin
        int size = $urandom_range(4);
        u64 a = (hits[$urandom_range(HIT_LINES - 1)] << 6) + u64'($urandom_range(63) & ~((1 << size) - 1));
        dma_ids.push_back(dma_push(0, n % 16, a, 1, size, DMA_INCR));
        dma_reads++;
      end
    end
    // each active client keeps one miss or store open in the upper half of the sets
    for (int c = 0; c < active; c++) begin
      for (int i = open_ops[c].size() - 1; i >= 0; i--)
        if (results[open_ops[c][i]].done) begin
          longint waited = results[open_ops[c][i]].done_cycle - queued_at[open_ops[c][i]];
          if (waited > worst) worst = waited;
          if (waited > WAIT_LIMIT)
            tb_error($sformatf("client %0d operation %0d took %0d cycles during the DMA hit stream", c, open_ops[c][i],
                               waited));
          open_ops[c].delete(i);
          done_ops++;
        end
      while (open_ops[c].size() < 1 && next_op[c] < ops_per_client) begin
        int k = c * ops_per_client + next_op[c];
        u64 line = line_in_set(0, half + k % half, 60 + k / half);
        int id = (k % 3 == 2) ? push(c, OP_STORE, line, 8 * (k % 8), 8, 64'hD5A0_0000_0000_0000 + u64'(k)) :
                                push(c, OP_LOAD, line, 8 * (k % 8));
        queued_at[id] = cycle;
        open_ops[c].push_back(id);
        next_op[c]++;
      end
      foreach (open_ops[c][i])
        if (!results[open_ops[c][i]].done && cycle - queued_at[open_ops[c][i]] > 4 * WAIT_LIMIT) begin
          tb_error($sformatf("client %0d operation %0d not done after %0d cycles", c, open_ops[c][i], 4 * WAIT_LIMIT));
          return;
        end
    end
    tick(1);
  end
  details = {details, $sformatf("stream_cycles=%0d dma_ar=%0d dma_r_beats=%0d dma_writes=%0d client_ops=%0d ",
                                cycle - t_start, dma_ar_count - ar0, dma_r_beats - r0, dma_writes, total_ops),
             $sformatf("worst_client_wait=%0d ", worst)};
  foreach (dma_ids[i]) dma_wait(dma_ids[i], "stream burst", 40000);
  dma_back_to_back = 1'b0;
  dma_rready_pct = 90;
  dma_bready_pct = 90;
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// dma_wlast_error: W beat counts other than AWLEN+1 (interface specification, DMA port, W beat
// count). Beats past AWLEN are dropped and an early WLAST writes only the beats received; both
// bursts get B SLVERR and a DMA protocol error with the burst's AWADDR line; the lines beside
// them (one held Modified by an L1) keep their data, and the next burst's beats are its own.
// ---------------------------------------------------------------------------------------
task t_dma_wlast_error();
  u64 base = any_line(1408);  // page-aligned: eight lines in one 4 KiB page
  dma_cmd_t c, early_taken;
  int fill_id, late_id, early_id, after_id, read_id;
  logic [31:0] writes0, writes1, lo, hi;
  line_data_t exp[u64];
  u64 lines[$];
  fill_id = dma_push(1, 1, base << 6, 32, 4, DMA_INCR, 201);
  dma_wait(fill_id, "fill");
  dma_expect_resp(fill_id, RESP_OKAY, "fill");
  store(0, base + 1, 8, 64'hC0DE_0000_0000_0001);
  wait_all_idle();
  tick(100);
  elog_clear_all();
  for (int k = 0; k < 8; k++) lines.push_back(base + u64'(k));
  gold_lines(lines, exp);
  counter_read(CNT_DMA_WRITES, writes0);
  // late: AWLEN 3 in line 0, eight beats sent; beats 4..7 would land in line 1
  c = '0;
  c.write = 1'b1;
  c.id = 4'd2;
  c.addr = base << 6;
  c.len = 8'd3;
  c.size = 3'd4;
  c.burst = 2'(DMA_INCR);
  c.data_seed = 202;
  c.w_beats = 8;
  late_id = dma_push_cmd(c);
  exp[base] = dma_merge(exp[base], base, c);
  // early: AWLEN 7 over lines 2 and 3, WLAST on beat 2; line 3 keeps its data
  c.id = 4'd3;
  c.addr = (base + 2) << 6;
  c.len = 8'd7;
  c.data_seed = 203;
  c.w_beats = 3;
  early_id = dma_push_cmd(c);
  early_taken = c;
  early_taken.len = 8'd2;
  exp[base+2] = dma_merge(exp[base+2], base + 2, early_taken);
  // a whole burst after them, same ID as the late one
  after_id = dma_push(1, 2, ((base + 4) << 6) + 8, 4, 4, DMA_INCR, 204);
  exp[base+4] = dma_merge(exp[base+4], base + 4, dma_cmds[after_id]);
  for (int k = 0; k < 2; k++) begin
    err_rec_t e = err_rec(ERRK_PROTOCOL, -1, -1, -1, 1'b0, 0);
    e.source = 3;  // DMA port
    elog_add(e);
  end
  dma_wait(late_id, "late WLAST");
  dma_wait(early_id, "early WLAST");
  dma_wait(after_id, "burst after them");
  dma_expect_resp(late_id, RESP_SLVERR, "late WLAST");
  dma_expect_resp(early_id, RESP_SLVERR, "early WLAST");
  dma_expect_resp(after_id, RESP_OKAY, "burst after them");
  tick(30);
  counter_read(CNT_DMA_WRITES, writes1);
  if (writes1 - writes0 != 3)
    tb_error($sformatf("DMA_WRITES counted %0d line operations, expected 3 (lines 0, 2 and 4)", writes1 - writes0));
  if (holder_state(base + 1, 0) != ST_M) tb_error("the L1 lost its M copy of the line after the late burst");
  elog_wait();
  elog_check("W beat count errors");
  apb_read_ok(12'h0A8, lo, "ERR_UE_ADDR_LO");
  apb_read_ok(12'h0AC, hi, "ERR_UE_ADDR_HI");
  if ({hi, lo} != 64'(base << 6))
    tb_error($sformatf("ERR_UE_ADDR %h, expected the late burst's AWADDR line %h", {hi, lo}, base << 6));
  exp[base+1] = gold_get(base + 1).data;  // the L1's store, seen by the read after a ProbeS
  read_id = dma_push(0, 5, base << 6, 32, 4, DMA_INCR);
  dma_wait(read_id, "read back");
  dma_expect_resp(read_id, RESP_OKAY, "read back");
  dma_check_read(read_id, exp, "read back");
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// W before AW (AXI4 lets W lead AW): with the DMA model's W lead mode (+dma_w_lead) every
// write offers its W beats before or with its AW; the port takes W only after its AW, which
// the model checks at each W beat (interface specification, DMA port). Random writes and
// reads beside client traffic, with R and B backpressure, data checked by the golden memory
// and a full read-back; a hang shows as the cycle watchdog.
// ---------------------------------------------------------------------------------------
function int dma_w_lead_knob();
  int lead_max;
  if (!$value$plusargs("dma_w_lead=%d", lead_max)) lead_max = 0;
  return lead_max;
endfunction

// Writes whose first W beat went valid before their AW, and with it (the model's W lead); a
// write with no lead recorded went outside the mode
function void dma_w_lead_count(input int ids[$], output int w_first, output int w_with, output longint lead_sum);
  int unmeasured = 0;
  w_first = 0;
  w_with = 0;
  lead_sum = 0;
  foreach (ids[i])
    if (dma_cmds[ids[i]].write && results[ids[i]].done) begin
      int lead = int'(results[ids[i]].value[63:32]) - 1;
      if (lead < 0) unmeasured++;
      else if (lead > 0) w_first++;
      else w_with++;
      if (lead > 0) lead_sum += lead;
    end
  if (unmeasured > 0) tb_error($sformatf("%0d writes went outside the DMA model's W lead mode", unmeasured));
endfunction

task t_dma_w_before_aw();
  localparam int NLINES = 32;
  u64 base = 64'h53_0000;
  int open_ids[$], all_ids[$], check_ids[$];
  int bursts = 0, writes = 0, w_first, w_with;
  longint lead_sum;
  u64 lines[$];
  line_data_t exp[u64];
  int budget = (len > 0) ? len : 200;
  if (dma_w_lead_knob() <= 0) begin
    tb_error("needs the DMA model's W lead mode: +dma_w_lead=N with N > 0");
    return;
  end
  rand_common();
  footprint_lines(NLINES, base);
  dma_rready_pct = 70;
  dma_bready_pct = 70;
  dma_back_to_back = 1'b1;
  for (int c = 0; c < NCL; c++) rnd_ops[c] = budget / 2;
  tick(2);
  while (bursts < budget) begin
    dma_cmd_t c;
    u64 blines[$];
    logic clash = 1'b0;
    for (int i = open_ids.size() - 1; i >= 0; i--) if (results[open_ids[i]].done) open_ids.delete(i);
    if (open_ids.size() >= 6) begin
      tick(1);
      continue;
    end
    c = dma_random_cmd(base, NLINES);
    if ($urandom_range(3) != 0) c.write = 1'b1;  // mostly writes
    dma_lines(c, blines);
    // outstanding writes never share a line: their order would not be seen at the ports
    if (c.write)
      foreach (open_ids[i]) begin
        u64 other[$];
        if (!dma_cmds[open_ids[i]].write) continue;
        dma_lines(dma_cmds[open_ids[i]], other);
        foreach (blines[a]) foreach (other[o]) if (blines[a] == other[o]) clash = 1'b1;
      end
    if (clash) begin
      tick(1);
      continue;
    end
    open_ids.push_back(dma_push_cmd(c));
    all_ids.push_back(open_ids[$]);
    if (c.write) writes++;
    bursts++;
    if ($urandom_range(3) == 0) tick($urandom_range(20));
  end
  foreach (open_ids[i]) dma_wait(open_ids[i], "random burst", 40000);
  dma_w_lead_count(all_ids, w_first, w_with, lead_sum);
  // the mode must have made both cases, W first in most writes
  if (w_first < writes / 4 || w_with == 0)
    tb_error($sformatf("W lead mode: %0d of %0d writes had W valid before AWVALID and %0d together", w_first, writes,
                       w_with));
  for (int c = 0; c < NCL; c++) rnd_ops[c] = 0;
  wait_all_idle(int'(max_cycles));
  // every line read back whole by DMA against the golden memory
  for (int k = 0; k < NLINES; k++) lines.push_back(base + u64'(k));
  gold_lines(lines, exp);
  foreach (lines[k]) check_ids.push_back(dma_push(0, k % 16, lines[k] << 6, 4, 4, DMA_INCR));
  foreach (check_ids[k]) dma_wait(check_ids[k], "read-back");
  foreach (check_ids[k]) begin
    dma_expect_resp(check_ids[k], RESP_OKAY, "read-back");
    dma_check_read(check_ids[k], exp, $sformatf("read-back of line %h", lines[k]));
  end
  dma_rready_pct = 90;
  dma_bready_pct = 90;
  dma_back_to_back = 1'b0;
  details = {details, $sformatf("bursts=%0d writes=%0d w_first=%0d w_with=%0d mean_w_lead=%0d undecided_beats=%0d ",
                                bursts, writes, w_first, w_with, (writes > 0) ? lead_sum / writes : 0,
                                dma_reads_undecided)};
  end_check();
endtask

// ---------------------------------------------------------------------------------------
// Same-ID order under R and B backpressure with W before AW: per ID a slow miss then a fast
// hit, for writes and reads, over several IDs at once. The model gives each R and B to the
// oldest burst of its ID, so a reorder shows as a wrong burst: a read pair has different
// lengths and lines (RLAST and data fail), and a write hit answered first shows as the miss's
// B ahead of its memory B.
// ---------------------------------------------------------------------------------------
task t_dma_w_id_order();
  localparam int ROUNDS = 3, IDS = 4;
  u64 wmiss[ROUNDS*IDS], whit[ROUNDS*IDS], rmiss[ROUNDS*IDS], rhit[ROUNDS*IDS];
  int w_ids[$], r_ids[$], all_ids[$];
  int w_first, w_with;
  longint lead_sum;
  line_data_t exp[u64];
  u64 lines[$];
  if (dma_w_lead_knob() <= 0) begin
    tb_error("needs the DMA model's W lead mode: +dma_w_lead=N with N > 0");
    return;
  end
  for (int k = 0; k < ROUNDS * IDS; k++) begin
    wmiss[k] = any_line(1201 + k);
    whit[k] = any_line(1241 + k);
    rmiss[k] = any_line(1281 + k);
    rhit[k] = any_line(1321 + k);
    make_present(whit[k]);
    make_present(rhit[k]);
  end
  wait_all_idle();
  tick(50);
  mem_b_extra = 300;
  mem_lat_min = 100;
  mem_lat_max = 200;
  dma_rready_pct = 30;
  dma_bready_pct = 30;
  dma_back_to_back = 1'b1;
  for (int r = 0; r < ROUNDS; r++)
    for (int i = 0; i < IDS; i++) begin
      int k = r * IDS + i;
      int id = (i + 5 * r) % 16;
      // write miss (partial line) then write hit, one ID; reads: miss 4 beats, hit 1 or 2
      w_ids.push_back(dma_push(1, id, (wmiss[k] << 6) + 8, 1 + k % 3, 3, DMA_INCR, 41 + k));
      w_ids.push_back(dma_push(1, id, (whit[k] << 6) + 16, 1 + (k + 1) % 3, 3, DMA_INCR, 61 + k));
      r_ids.push_back(dma_push(0, id, rmiss[k] << 6, 4, 4, DMA_INCR));
      r_ids.push_back(dma_push(0, id, rhit[k] << 6, 1 + k % 2, 4, DMA_INCR));
    end
  foreach (w_ids[i]) dma_wait(w_ids[i], $sformatf("write %0d", i), 60000);
  foreach (r_ids[i]) dma_wait(r_ids[i], $sformatf("read %0d", i), 60000);
  foreach (w_ids[i]) dma_expect_resp(w_ids[i], RESP_OKAY, $sformatf("write %0d", i));
  foreach (r_ids[i]) dma_expect_resp(r_ids[i], RESP_OKAY, $sformatf("read %0d", i));
  for (int k = 0; k < ROUNDS * IDS; k++) begin
    if (!mem_last_b.exists(wmiss[k]) || results[w_ids[2*k]].done_cycle < mem_last_b[wmiss[k]])
      tb_error($sformatf("write miss %0d: B at %0d before the memory B of its line", k, results[w_ids[2*k]].done_cycle));
  end
  all_ids = w_ids;
  dma_w_lead_count(all_ids, w_first, w_with, lead_sum);
  if (w_first == 0) tb_error($sformatf("W lead mode: no write had W valid before AWVALID (%0d together)", w_with));
  foreach (r_ids[i]) lines.push_back(dma_cmds[r_ids[i]].addr >> 6);
  gold_lines(lines, exp);
  foreach (r_ids[i]) dma_check_read(r_ids[i], exp, $sformatf("read %0d", i));
  mem_b_extra = 0;
  mem_lat_min = 10;
  mem_lat_max = 60;
  dma_rready_pct = 90;
  dma_bready_pct = 90;
  dma_back_to_back = 1'b0;
  details = {details, $sformatf("writes=%0d w_first=%0d w_with=%0d ", w_ids.size(), w_first, w_with)};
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
    "dma_slverr": t_dma_slverr();
    "dma_read_miss_error": t_dma_read_miss_error();
    "dma_read_hit_error": t_dma_read_hit_error();
    "dma_write_miss_error": t_dma_write_miss_error();
    "dma_partial_poison": t_dma_partial_poison();
    "dma_hit_stream": t_dma_hit_stream();
    "dma_wlast_error": t_dma_wlast_error();
    "dma_w_before_aw": t_dma_w_before_aw();
    "dma_w_id_order": t_dma_w_id_order();
    default: found = 1'b0;
  endcase
endtask
