// Testbench package: build constants, channel encodings and address hashes written from
// the interface specification, the shared sparse memory, the golden memory with its per-line
// coherence order, the error-log model, and the queues through which tests drive the clients.

package tb_pkg;

  // ---------------------------------------------------------------------------
  // Build (widths taken from the shared package; everything else derived here)
  // ---------------------------------------------------------------------------
  localparam int NCL = pyl2_pkg::CLIENTS;
  localparam int NBANKS = pyl2_pkg::BANKS;
  localparam int NWAYS = pyl2_pkg::WAYS;
  localparam int NKIB = pyl2_pkg::KIB;
  localparam int NMSHRS = pyl2_pkg::MSHRS;
  localparam int DBITS = pyl2_pkg::DATA_BITS;
  localparam int ABITS = pyl2_pkg::ADDR_BITS;
  localparam int SBITS = pyl2_pkg::SOURCE_BITS;
  localparam int NSRC = 1 << SBITS;
  localparam int NBEATS = 512 / DBITS;
  localparam int BEAT_BYTES = DBITS / 8;
  localparam int WORDS_PER_BEAT = DBITS / 64;
  localparam int NSETS = (NKIB * 1024) / (64 * NWAYS * NBANKS);
  localparam int BANK_BITS = (NBANKS > 1) ? $clog2(NBANKS) : 0;
  localparam int SET_BITS = $clog2(NSETS);
  localparam int LINE_BITS = ABITS - 6;
  localparam int IDX_BITS = LINE_BITS - BANK_BITS;
  localparam int TAG_BITS = IDX_BITS - SET_BITS;
  localparam int GACK_BITS = (NMSHRS > 1) ? $clog2(NMSHRS) : 1;
  localparam int SINK_BITS = BANK_BITS + GACK_BITS;
  localparam int MEM_ID_BITS = 6;
  localparam int DMA_ID_BITS = 4;

  typedef longint unsigned u64;
  typedef logic [511:0] line_data_t;

  // Channel encodings (interface specification, client ports)
  localparam logic [2:0] A_ACQUIRE_S = 3'd0;
  localparam logic [2:0] A_ACQUIRE_M = 3'd1;
  localparam logic [2:0] A_ATOMIC = 3'd2;
  localparam logic [1:0] B_PROBE_S = 2'd0;
  localparam logic [1:0] B_PROBE_I = 2'd1;
  localparam logic [1:0] C_PROBE_ACK = 2'd0;
  localparam logic [1:0] C_PROBE_ACK_DATA = 2'd1;
  localparam logic [1:0] C_RELEASE = 2'd2;
  localparam logic [1:0] C_RELEASE_DATA = 2'd3;
  localparam logic [1:0] D_GRANT_DATA = 2'd0;
  localparam logic [1:0] D_GRANT = 2'd1;
  localparam logic [1:0] D_RELEASE_ACK = 2'd2;
  localparam logic [1:0] D_ATOMIC_ACK = 2'd3;
  localparam logic [1:0] ST_I = 2'd0;
  localparam logic [1:0] ST_S = 2'd1;
  localparam logic [1:0] ST_E = 2'd2;
  localparam logic [1:0] ST_M = 2'd3;
  localparam int AMO_SWAP = 0, AMO_ADD = 1, AMO_AND = 2, AMO_OR = 3, AMO_XOR = 4;
  localparam int AMO_MIN = 5, AMO_MAX = 6, AMO_MINU = 7, AMO_MAXU = 8;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;

  function automatic string st_name(input logic [1:0] st);
    case (st)
      ST_I: return "I";
      ST_S: return "S";
      ST_E: return "E";
      default: return "M";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Run state, error reporting
  // ---------------------------------------------------------------------------
  longint cycle = '0;
  int errors = '0;
  string first_error;
  string test_name;
  int seed = '0;
  logic debug = '0;
  logic dump_req = '0;  // watchdog: every model prints what it waits for

  function automatic void tb_error(input string msg);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void tb_note(input string msg);
    $display("NOTE  cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Address split (interface specification, address split and hashes)
  // ---------------------------------------------------------------------------
  function automatic u64 line_mask();
    return (u64'(1) << LINE_BITS) - 1;
  endfunction

  function automatic u64 idx_of(input u64 line);
    return (line & line_mask()) >> BANK_BITS;
  endfunction

  function automatic int fold_of(input u64 idx);
    int fold = 0;
    if (BANK_BITS == 0) return 0;
    for (int i = 0; i < IDX_BITS; i++) fold ^= int'((idx >> i) & 1) << (i % BANK_BITS);
    return fold;
  endfunction

  function automatic int bank_of(input u64 line);
    if (BANK_BITS == 0) return 0;
    return int'(line & u64'(NBANKS - 1)) ^ fold_of(idx_of(line));
  endfunction

  function automatic int set_of(input u64 line);
    return int'(idx_of(line) & u64'(NSETS - 1));
  endfunction

  function automatic u64 tag_of(input u64 line);
    return idx_of(line) >> SET_BITS;
  endfunction

  function automatic int port_of(input u64 line);
    u64 idx = idx_of(line);
    int parity = 0;
    for (int i = 0; i < IDX_BITS; i++) parity ^= int'((idx >> i) & 1);
    return parity;
  endfunction

  // Line address of {tag, set} in a bank: low bits = bank ^ fold(idx)
  function automatic u64 line_at(input int bank, input int set, input u64 tag);
    u64 idx = (tag << SET_BITS) | u64'(set);
    if (BANK_BITS == 0) return idx & line_mask();
    return ((idx << BANK_BITS) | u64'(bank ^ fold_of(idx))) & line_mask();
  endfunction

  // Compare the hashes above with the worked example and with the design's package
  function automatic void check_hashes();
    if (NBANKS == 4 && NSETS == 512) begin
      u64 line = 64'h48D1_59E2;
      int exp_bank[6] = '{0, 1, 3, 2, 1, 0};
      int exp_port[6] = '{1, 1, 0, 0, 0, 0};
      if (set_of(line) != 'h78 || tag_of(line) != 'h91A2B)
        tb_error("hash: worked example set/tag differ");
      for (int k = 0; k < 6; k++)
        if (bank_of(line + k) != exp_bank[k] || port_of(line + k) != exp_port[k])
          tb_error($sformatf("hash: worked example line +%0d bank %0d port %0d", k,
                             bank_of(line + k), port_of(line + k)));
    end
    for (int k = 0; k < 2000; k++) begin
      u64 line = {$urandom(), $urandom()} & line_mask();
      pyl2_pkg::line_t pl = pyl2_pkg::line_t'(line);
      if (bank_of(line) != int'(pyl2_pkg::bank_of(pl)) ||
          set_of(line) != int'(pyl2_pkg::set_of(pl)) ||
          tag_of(line) != u64'(pyl2_pkg::tag_of(pl)) ||
          port_of(line) != int'(pyl2_pkg::mem_port_of(pl))) begin
        tb_error($sformatf("hash: line %h differs from pyl2_pkg", line));
        break;
      end
      if (line_at(bank_of(line), set_of(line), tag_of(line)) != line) begin
        tb_error($sformatf("hash: line %h not recovered from bank/set/tag", line));
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Shared sparse memory behind both AXI ports. Untouched lines hold a pattern
  // derived from the address, so the golden memory knows them without a copy.
  // ---------------------------------------------------------------------------
  line_data_t mem_data[u64];
  logic [7:0] mem_poison[u64];  // per beat, returned as RUSER
  logic [7:0] mem_rerr[u64];  // per beat, returned as RRESP SLVERR until the line is written
  int mem_outstanding[u64];  // bursts in flight per line over both ports

  // Memory traffic per line, for tests that count or order accesses
  typedef enum logic [1:0] {
    MEV_AR,
    MEV_AW,
    MEV_B
  } mem_ev_kind_e;
  typedef struct packed {
    mem_ev_kind_e kind;
    u64 line;
    longint at;
    logic err;  // B: BRESP was an error
  } mem_ev_t;
  mem_ev_t mem_events[$];
  int mem_writes_open[u64];  // AW accepted, B not yet sent
  longint mem_last_b[u64];  // cycle of the line's last B handshake
  int mem_b_extra = 0;  // added to every write response latency
  int mem_b_lat_max = 0;  // write response latency drawn from 1..this; 0: 1..mem_lat_max/2
  logic mem_berr[u64];  // lines whose every write is answered BRESP SLVERR

  function automatic void mem_event(input mem_ev_kind_e kind, input u64 line, input logic err = 1'b0);
    mem_ev_t e;
    e.kind = kind;
    e.line = line;
    e.at = cycle;
    e.err = err;
    mem_events.push_back(e);
    if (kind == MEV_AW) mem_writes_open[line] = mem_writes_open.exists(line) ? mem_writes_open[line] + 1 : 1;
    if (kind == MEV_B) begin
      mem_last_b[line] = cycle;
      if (mem_writes_open.exists(line)) begin
        if (mem_writes_open[line] <= 1) mem_writes_open.delete(line);
        else mem_writes_open[line] = mem_writes_open[line] - 1;
      end
    end
  endfunction

  // Accesses of one kind to a line at or after a cycle
  function automatic int mem_count(input mem_ev_kind_e kind, input u64 line, input longint since = 0);
    int n = 0;
    foreach (mem_events[i]) if (mem_events[i].kind == kind && mem_events[i].line == line && mem_events[i].at >= since) n++;
    return n;
  endfunction

  // An errored B of the line at or after a cycle
  function automatic logic mem_b_error_since(input u64 line, input longint since);
    foreach (mem_events[i])
      if (mem_events[i].kind == MEV_B && mem_events[i].line == line && mem_events[i].at >= since && mem_events[i].err)
        return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint mem_first(input mem_ev_kind_e kind, input u64 line, input longint since = 0);
    foreach (mem_events[i]) if (mem_events[i].kind == kind && mem_events[i].line == line && mem_events[i].at >= since)
      return mem_events[i].at;
    return -1;
  endfunction

  function automatic line_data_t init_pattern(input u64 line);
    line_data_t d;
    for (int w = 0; w < 8; w++) begin
      u64 x = (line << 3) + u64'(w);
      x = x ^ (x >> 17) ^ 64'h9E37_79B9_7F4A_7C15;
      x = x * 64'hBF58_476D_1CE4_E5B9;
      x = x ^ (x >> 31);
      d[64*w+:64] = x;
    end
    return d;
  endfunction

  function automatic line_data_t mem_read(input u64 line);
    if (mem_data.exists(line)) return mem_data[line];
    return init_pattern(line);
  endfunction

  function automatic logic [7:0] mem_poison_of(input u64 line);
    return mem_poison.exists(line) ? mem_poison[line] : 8'h0;
  endfunction

  function automatic logic [7:0] mem_rerr_of(input u64 line);
    return mem_rerr.exists(line) ? mem_rerr[line] : 8'h0;
  endfunction

  // ---------------------------------------------------------------------------
  // Golden memory: current value and poison (per 64-bit word) of each line,
  // a short history of its versions, its holders in the L1 models, and the
  // remote writes (atomics, DMA writes) not yet placed in its order.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] poison;
    line_data_t data;
  } gline_t;

  gline_t gold[u64];
  gline_t hist[u64][$];
  longint hist_since[u64][$];  // cycle from which each kept version was the latest
  localparam int HIST_DEPTH = 8;
  logic [31:0] holders[u64];  // 2 bits per client
  longint last_activity[u64];
  // (bank, set) -> when a probe answer a test held back in that set is due or left: a fill
  // waits for its victim's answer, so until then its line is in no way of the set
  longint held_answer[int];

  typedef struct packed {
    int id;
    logic is_dma;
    int client;
    int off;  // atomic: byte offset of the operand
    int nbytes;
    int amo_op;
    logic [63:0] operand;
    logic [63:0] wmask;  // DMA write: byte mask in the line
    line_data_t wdata;
    logic applied;
    logic [63:0] exp_old;
  } rop_t;
  rop_t rops[u64][$];
  int next_rop_id = '0;

  function automatic logic [7:0] beat_words(input int beat);
    return 8'(((1 << WORDS_PER_BEAT) - 1) << (beat * WORDS_PER_BEAT));
  endfunction

  function automatic gline_t gold_get(input u64 line);
    gline_t g;
    if (gold.exists(line)) return gold[line];
    g.data = mem_read(line);
    g.poison = '0;
    for (int b = 0; b < NBEATS; b++)
      if (mem_poison_of(line)[b] || mem_rerr_of(line)[b]) g.poison |= beat_words(b);
    gold[line] = g;
    hist[line] = {};
    hist[line].push_back(g);
    hist_since[line] = {};
    hist_since[line].push_back(0);
    return g;
  endfunction

  function automatic void gold_put(input u64 line, input gline_t g);
    gold[line] = g;
    if (!hist.exists(line)) begin
      hist[line] = {};
      hist_since[line] = {};
    end
    hist[line].push_back(g);
    hist_since[line].push_back(cycle);
    if (hist[line].size() > HIST_DEPTH) begin
      void'(hist[line].pop_front());
      void'(hist_since[line].pop_front());
    end
  endfunction

  // Does some version that was the latest at a time in [from, now] match the observation?
  // 1: yes, 0: no, -1: undecided (the versions of the window's start were dropped)
  function automatic int hist_window_match(input u64 line, input longint from, input line_data_t obs,
                                           input logic [7:0] corrupt_beats, input logic [63:0] byte_mask);
    int n;
    if (!hist.exists(line)) return 0;
    n = hist[line].size();
    for (int h = 0; h < n; h++) begin
      if (h + 1 < n && hist_since[line][h+1] <= from) continue;  // replaced before the window opened
      if (compare_line(hist[line][h], obs, corrupt_beats, byte_mask) == "") return 1;
    end
    if (hist_since[line][0] > from) return -1;
    return 0;
  endfunction

  function automatic void touch(input u64 line);
    last_activity[line] = cycle;
  endfunction

  function automatic void note_held_answer(input u64 line, input longint due);
    int key = bank_of(line) * NSETS + set_of(line);
    if (!held_answer.exists(key) || held_answer[key] < due) held_answer[key] = due;
  endfunction

  // Reset takes the whole system: the cache is empty, memory holds what was written
  function automatic void ref_reset();
    gold.delete();
    hist.delete();
    hist_since.delete();
    holders.delete();
    rops.delete();
    last_activity.delete();
    held_answer.delete();
    inval_pending.delete();
    elog_reset();
    mon_reset();
    merge_reset();
  endfunction

  // ---- single writer or many readers -----------------------------------------
  function automatic logic [1:0] holder_state(input u64 line, input int client);
    if (!holders.exists(line)) return ST_I;
    return holders[line][2*client+:2];
  endfunction

  function automatic void ref_set_state(input int client, input u64 line, input logic [1:0] st);
    logic [31:0] h = holders.exists(line) ? holders[line] : '0;
    h[2*client+:2] = st;
    if (h == 0) holders.delete(line);
    else holders[line] = h;
    if (st == ST_E || st == ST_M) begin
      for (int c = 0; c < NCL; c++)
        if (c != client && h[2*c+:2] != ST_I)
          tb_error($sformatf("single writer: line %h client %0d took %s while client %0d holds %s",
                             line, client, st_name(st), c, st_name(h[2*c+:2])));
    end else if (st == ST_S) begin
      for (int c = 0; c < NCL; c++)
        if (c != client && (h[2*c+:2] == ST_E || h[2*c+:2] == ST_M))
          tb_error($sformatf("single writer: line %h client %0d took S while client %0d holds %s",
                             line, client, c, st_name(h[2*c+:2])));
    end
  endfunction

  // ---- atomics ---------------------------------------------------------------
  function automatic logic [63:0] amo_calc(input int op, input logic dbl, input logic [63:0] old_v,
                                           input logic [63:0] operand);
    logic [63:0] a, b, r;
    logic lt_s, lt_u;
    a = dbl ? old_v : {32'h0, old_v[31:0]};
    b = dbl ? operand : {32'h0, operand[31:0]};
    if (dbl) begin
      lt_s = $signed(a) < $signed(b);
      lt_u = a < b;
    end else begin
      lt_s = $signed(a[31:0]) < $signed(b[31:0]);
      lt_u = a[31:0] < b[31:0];
    end
    case (op)
      AMO_SWAP: r = b;
      AMO_ADD: r = a + b;
      AMO_AND: r = a & b;
      AMO_OR: r = a | b;
      AMO_XOR: r = a ^ b;
      AMO_MIN: r = lt_s ? a : b;
      AMO_MAX: r = lt_s ? b : a;
      AMO_MINU: r = lt_u ? a : b;
      default: r = lt_u ? b : a;
    endcase
    if (!dbl) r[63:32] = 0;
    return r;
  endfunction

  function automatic logic [63:0] word_at(input line_data_t d, input int off, input int nbytes);
    logic [63:0] v = 0;
    for (int i = 0; i < nbytes; i++) v[8*i+:8] = d[8*(off+i)+:8];
    return v;
  endfunction

  function automatic line_data_t put_bytes(input line_data_t d, input int off, input int nbytes,
                                           input logic [63:0] v);
    for (int i = 0; i < nbytes; i++) d[8*(off+i)+:8] = v[8*i+:8];
    return d;
  endfunction

  function automatic gline_t rop_apply(input gline_t g, input rop_t r);
    if (!r.is_dma) begin
      logic [63:0] old_v = word_at(g.data, r.off, r.nbytes);
      g.data = put_bytes(g.data, r.off, r.nbytes, amo_calc(r.amo_op, r.nbytes == 8, old_v, r.operand));
    end else begin
      for (int w = 0; w < 8; w++) begin
        if (r.wmask[8*w+:8] == 8'hFF) g.poison[w] = 1'b0;  // a whole-word write clears poison
      end
      for (int i = 0; i < 64; i++) if (r.wmask[i]) g.data[8*i+:8] = r.wdata[8*i+:8];
    end
    return g;
  endfunction

  // Compare observed line data (with per-beat corrupt flags) against a golden version.
  // Returns an empty string when they agree.
  function automatic string compare_line(input gline_t g, input line_data_t obs, input logic [7:0] corrupt_beats,
                                         input logic [63:0] byte_mask);
    for (int b = 0; b < NBEATS; b++) begin
      logic [7:0] words = beat_words(b);
      logic any_poison = |(g.poison & words);
      if (any_poison && !corrupt_beats[b]) return $sformatf("beat %0d holds poison but is not corrupt", b);
      if (!any_poison && corrupt_beats[b]) return $sformatf("beat %0d corrupt without poison", b);
      for (int w = 0; w < 8; w++) begin
        if (!words[w] || g.poison[w]) continue;
        for (int i = 8 * w; i < 8 * w + 8; i++)
          if (byte_mask[i] && obs[8*i+:8] !== g.data[8*i+:8])
            return $sformatf("byte %0d is %h, expected %h", i, obs[8*i+:8], g.data[8*i+:8]);
      end
    end
    return "";
  endfunction

  function automatic void rop_commit(input u64 line, input int k, input gline_t g_before);
    rop_t r = rops[line][k];
    r.exp_old = word_at(g_before.data, r.off, r.nbytes);
    r.applied = 1'b1;
    rops[line][k] = r;
    gold_put(line, rop_apply(g_before, r));
  endfunction

  // ---- invalidate under traffic ---------------------------------------------
  // Interface specification, maintenance commands: an invalidate leaves a line with
  // memory's value, at a point in the line's order that the ports do not show. A line a
  // running invalidate may cover also fits memory's value at any observation while it runs
  // (a walk's way operation also meets a line refilled into that way after the walk read the
  // set, so one command may invalidate a line more than once). Once the command has ended, a
  // line no L1 holds and whose latest value differs from memory's is decided by its next
  // observation: the latest value (the invalidate came before its last grant) or memory's.
  localparam int INVAL_RUNNING = 1;
  localparam int INVAL_ENDED = 2;
  int inval_pending[u64];
  int inval_placed = '0;  // observations that placed an invalidate

  // What memory holds for the line, as the golden memory keeps a line
  function automatic gline_t mem_version(input u64 line);
    gline_t g;
    g.data = mem_read(line);
    g.poison = '0;
    for (int b = 0; b < NBEATS; b++) if (mem_poison_of(line)[b] || mem_rerr_of(line)[b]) g.poison |= beat_words(b);
    return g;
  endfunction

  function automatic void inval_begin(input u64 line);
    inval_pending[line] = INVAL_RUNNING;
  endfunction

  // The command has ended (BUSY low): every line it covered has been invalidated
  function automatic void inval_end();
    foreach (inval_pending[line]) begin
      if (inval_pending[line] != INVAL_RUNNING) continue;
      if (holders.exists(line) || gold_get(line) == mem_version(line)) inval_pending.delete(line);
      else inval_pending[line] = INVAL_ENDED;
    end
  endfunction

  // Observed data fitting the latest value decides an ended command's line, unless memory's
  // value fits it too
  function automatic void inval_fits_latest(input u64 line, input line_data_t obs, input logic [7:0] corrupt_beats,
                                            input logic [63:0] byte_mask);
    if (inval_pending.exists(line) && inval_pending[line] == INVAL_ENDED &&
        compare_line(mem_version(line), obs, corrupt_beats, byte_mask) != "")
      inval_pending.delete(line);
  endfunction

  // Observed data fitting neither the latest value nor pending remote writes: memory's value
  // places the invalidate of a covered line
  function automatic logic inval_explains(input u64 line, input line_data_t obs, input logic [7:0] corrupt_beats,
                                          input logic [63:0] byte_mask);
    gline_t g;
    if (!inval_pending.exists(line) || holders.exists(line)) return 1'b0;  // a holder was granted after it
    g = mem_version(line);
    if (compare_line(g, obs, corrupt_beats, byte_mask) != "") return 1'b0;
    gold_put(line, g);
    if (inval_pending[line] == INVAL_ENDED) inval_pending.delete(line);
    inval_placed++;
    return 1'b1;
  endfunction

  // An observation of the line (grant data, DMA read) may show remote writes that the
  // golden memory has not placed yet; place them in the order that explains it.
  function automatic string ref_observe(input u64 line, input line_data_t obs, input logic [7:0] corrupt_beats,
                                        input logic [63:0] byte_mask);
    gline_t g = gold_get(line);
    string why = compare_line(g, obs, corrupt_beats, byte_mask);
    int pend[$];
    if (why == "") begin
      inval_fits_latest(line, obs, corrupt_beats, byte_mask);
      return "";
    end
    if (rops.exists(line))
      foreach (rops[line][k]) if (!rops[line][k].applied) pend.push_back(k);
    // depth-first over up to three pending writes
    foreach (pend[i]) begin
      gline_t g1 = rop_apply(g, rops[line][pend[i]]);
      if (compare_line(g1, obs, corrupt_beats, byte_mask) == "") begin
        rop_commit(line, pend[i], g);
        inval_fits_latest(line, obs, corrupt_beats, byte_mask);
        return "";
      end
      foreach (pend[j]) begin
        gline_t g2;
        if (j == i) continue;
        g2 = rop_apply(g1, rops[line][pend[j]]);
        if (compare_line(g2, obs, corrupt_beats, byte_mask) == "") begin
          rop_commit(line, pend[i], g);
          rop_commit(line, pend[j], g1);
          inval_fits_latest(line, obs, corrupt_beats, byte_mask);
          return "";
        end
      end
    end
    if (inval_explains(line, obs, corrupt_beats, byte_mask)) return "";
    return why;
  endfunction

  function automatic int rop_add(input u64 line, input rop_t r);
    r.id = ++next_rop_id;
    r.applied = 1'b0;
    if (!rops.exists(line)) rops[line] = {};
    rops[line].push_back(r);
    return r.id;
  endfunction

  function automatic int rop_find(input u64 line, input int id);
    if (!rops.exists(line)) return -1;
    foreach (rops[line][k]) if (rops[line][k].id == id) return k;
    return -1;
  endfunction

  function automatic void rop_remove(input u64 line, input int k);
    rops[line].delete(k);
    if (rops[line].size() == 0) rops.delete(line);
  endfunction

  // AtomicAck: the old value places the atomic in the line's order
  function automatic void ref_amo_ack(input u64 line, input int id, input logic [63:0] old_v,
                                      input logic corrupt, input int client);
    int k = rop_find(line, id);
    gline_t g = gold_get(line);
    rop_t r;
    int word;
    logic [63:0] cur;
    if (k < 0) begin
      tb_error($sformatf("atomic ack: no record for line %h", line));
      return;
    end
    r = rops[line][k];
    word = r.off / 8;
    if (g.poison[word]) begin
      if (!corrupt) tb_error($sformatf("client %0d AtomicAck of poisoned word line %h not corrupt", client, line));
      if (!r.applied) gold_put(line, rop_apply(g, r));
      rop_remove(line, k);
      return;
    end
    if (corrupt) tb_error($sformatf("client %0d AtomicAck corrupt, line %h word not poisoned", client, line));
    if (r.nbytes == 4 && old_v[63:32] != 0)
      tb_error($sformatf("client %0d AtomicAck .W upper half %h not zero", client, old_v[63:32]));
    if (r.nbytes == 4) old_v = {32'h0, old_v[31:0]};
    if (r.applied) begin
      if (old_v != r.exp_old)
        tb_error($sformatf("client %0d atomic line %h off %0d old value %h, expected %h", client, line, r.off,
                           old_v, r.exp_old));
      rop_remove(line, k);
      return;
    end
    cur = word_at(g.data, r.off, r.nbytes);
    if (old_v == cur) begin
      gold_put(line, rop_apply(g, r));
      rop_remove(line, k);
      return;
    end
    // another pending write on the same bytes went first
    foreach (rops[line][j]) begin
      rop_t o = rops[line][j];
      gline_t g1;
      if (j == k || o.applied) continue;
      g1 = rop_apply(g, o);
      if (word_at(g1.data, r.off, r.nbytes) == old_v) begin
        rop_commit(line, j, g);
        k = rop_find(line, id);
        gold_put(line, rop_apply(g1, r));
        rop_remove(line, k);
        return;
      end
    end
    // an atomic that left the word unchanged may sit earlier in the order
    if (hist.exists(line)) foreach (hist[line][h]) begin
      if (word_at(hist[line][h].data, r.off, r.nbytes) == old_v &&
          amo_calc(r.amo_op, r.nbytes == 8, old_v, r.operand) == old_v) begin
        rop_remove(line, k);
        return;
      end
    end
    tb_error($sformatf("client %0d atomic line %h off %0d old value %h, latest %h", client, line, r.off, old_v, cur));
    gold_put(line, rop_apply(g, r));
    rop_remove(line, k);
  endfunction

  // A store by an L1 holding M
  function automatic void ref_store(input int client, input u64 line, input int off, input int nbytes,
                                    input logic [63:0] v);
    gline_t g = gold_get(line);
    if (holder_state(line, client) != ST_M)
      tb_error($sformatf("client %0d stores to line %h in state %s", client, line,
                         st_name(holder_state(line, client))));
    g.data = put_bytes(g.data, off, nbytes, v);
    for (int w = 0; w < 8; w++) if (off <= 8 * w && off + nbytes >= 8 * w + 8) g.poison[w] = 1'b0;
    gold_put(line, g);
  endfunction

  // A load hit: the L1 copy must be the latest value in the line's order
  function automatic void ref_load(input int client, input u64 line, input int off, input int nbytes,
                                   input logic [63:0] v, input logic [7:0] l1_poison);
    gline_t g = gold_get(line);
    logic [63:0] exp_v = word_at(g.data, off, nbytes);
    int w0 = off / 8, w1 = (off + nbytes - 1) / 8;
    if (g.poison[w0] || g.poison[w1]) begin
      if (!l1_poison[w0] && !l1_poison[w1])
        tb_error($sformatf("client %0d load line %h off %0d: poisoned word read as good", client, line, off));
      return;
    end
    if (v != exp_v)
      tb_error($sformatf("client %0d load line %h off %0d size %0d = %h, latest is %h", client, line, off,
                         nbytes, v, exp_v));
  endfunction

  // A line the L1 sent with corrupt beats is stored poisoned in whole beats
  function automatic void ref_poison_beats(input u64 line, input logic [7:0] corrupt_beats);
    gline_t g = gold_get(line);
    for (int b = 0; b < NBEATS; b++) if (corrupt_beats[b]) g.poison |= beat_words(b);
    gold[line] = g;
  endfunction

  // A memory write must carry one of the line's recent versions
  function automatic void ref_mem_write(input u64 line, input line_data_t d, input logic [7:0] poison_beats,
                                        input logic [63:0] byte_mask);
    string why = "no version";
    void'(gold_get(line));  // a line the golden memory has not seen yet keeps memory's value before this write
    if (byte_mask != '1) return;  // DMA write miss: checked through its reads
    foreach (hist[line][h]) begin
      why = compare_line(hist[line][h], d, poison_beats, '1);
      if (why == "") return;
    end
    if (rops.exists(line)) return;  // a pending remote write may explain it
    tb_error($sformatf("memory write line %h matches no recent version (latest: %s)", line, why));
  endfunction

  // ---------------------------------------------------------------------------
  // Directory shadow, written by the monitor bound to every tag/directory interface
  // ---------------------------------------------------------------------------
  pyl2_pkg::tag_row_t dir_rows[int];
  string bank_paths[int];  // bank id -> hierarchical path of its pyl2_bank instance
  int dir_monitors = '0;  // tag/directory interfaces seen
  int dir_writes = '0;

  function automatic void dir_reset();
    dir_rows.delete();
  endfunction

  // Is the line present in its bank's directory with the client recorded?
  function automatic string dir_lookup(input u64 line, input int client, input logic [1:0] st);
    int key = bank_of(line) * NSETS + set_of(line);
    pyl2_pkg::tag_row_t row;
    if (!dir_rows.exists(key)) return "line absent (set never written)";
    row = dir_rows[key];
    for (int w = 0; w < NWAYS; w++) begin
      if (row.ways[w].state == pyl2_pkg::L2_INVALID || u64'(row.ways[w].tag) != tag_of(line)) continue;
      if (!row.ways[w].sharers[client]) return $sformatf("way %0d lacks client %0d", w, client);
      if ((st == ST_E || st == ST_M) && !row.ways[w].owned) return $sformatf("way %0d not owned", w);
      return "";
    end
    return "line absent";
  endfunction

  // Inclusion: every line an L1 holds is recorded for it. Lines with recent traffic are
  // skipped unless final (a fill may be written after its grant).
  function automatic void ref_check_inclusion(input logic final_check, input int quiet_cycles);
`ifdef TB_STUB
    return;  // the behavioral L2 has no directory arrays
`endif
    if (dir_monitors != NBANKS) begin
      tb_error($sformatf("directory monitor bound to %0d of %0d banks: inclusion unchecked", dir_monitors,
                         NBANKS));
      return;
    end
    foreach (holders[line]) begin
      if (!final_check && last_activity.exists(line) && cycle - last_activity[line] < quiet_cycles) continue;
      if (!final_check && held_answer.exists(bank_of(line) * NSETS + set_of(line)) &&
          cycle - held_answer[bank_of(line) * NSETS + set_of(line)] < quiet_cycles) continue;
      for (int c = 0; c < NCL; c++) begin
        logic [1:0] st = holders[line][2*c+:2];
        string why;
        if (st == ST_I) continue;
        why = dir_lookup(line, c, st);
        if (why != "")
          tb_error($sformatf("inclusion: client %0d holds line %h in %s; directory: %s", c, line, st_name(st), why));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test interface to the client models
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OP_LOAD,
    OP_STORE,
    OP_AMO,
    OP_RELEASE,  // voluntary release of a held line
    OP_DROP,  // silent drop of a clean line
    OP_CHECK,  // AcquireS, compare the whole line, drop it
    OP_FLUSH,  // release every held line
    OP_RAW_A,  // A message with raw opcode/param/size (protocol error tests)
    OP_RAW_C,  // C message without data (ProbeAck with no probe, Release of a line not held)
    OP_RAW_E,  // E with a raw sink
    OP_WAIT  // wait until the client has nothing outstanding
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    int id;
    u64 line;
    int off;
    int nbytes;
    logic [63:0] value;  // store data, atomic operand
    int amo_op;
    int raw_opcode;
    int raw_param;
    int raw_size;
  } op_t;

  typedef struct packed {
    logic done;
    logic denied;
    logic corrupt;
    logic [1:0] cap;
    logic [1:0] d_opcode;
    logic [63:0] value;
    longint issue_cycle;
    longint done_cycle;
  } op_result_t;

  op_t dq[NCL][$];  // directed operations per client, issued in order
  op_result_t results[int];
  int next_op_id = '0;

  // Random traffic knobs, per client
  int rnd_ops[NCL] = '{default: 0};  // operations still to generate
  int rnd_issue_pct[NCL] = '{default: 0};
  int pct_store = 30;
  int pct_amo = 0;
  int pct_release = 5;
  int pct_drop = 5;
  int l1_capacity = 16;
  int silent_pct = 50;  // victims: clean lines dropped silently vs Release
  int max_outstanding = NSRC;
  int d_stall_pct = 0;  // per cycle chance that d_ready goes low (for a short burst)
  int b_stall_pct = 0;
  int e_delay_max = 0;
  int e_delay_min = 0;  // GrantAck held at least this many cycles after the grant
  int c_gap_pct = 0;
  int a_gap_pct = 0;
  u64 footprint[$];  // shared line pool of the random traffic
  u64 stream_base[NCL] = '{default: 0};  // streaming mode: AcquireS of consecutive lines, never reused
  int stream_stride = 1;
  logic stream_mode = '0;
  logic loads_only = '0;
  logic expect_denied = '0;  // a denied answer is expected (protocol error tests)
  int rsize_mask = 15;  // sizes drawn from {1,2,4,8}

  // Memory model knobs
  logic mem_fixed = '0;  // fixed 64-cycle round trip, no backpressure
  int mem_lat_min = 10;
  int mem_lat_max = 60;
  int mem_stall_pct = 0;  // ready/valid gaps on every channel
  int mem_bresp_err_pct = 0;
  localparam int MEM_FIXED_LATENCY = 64;

  // Statistics
  longint d_data_beats[NCL] = '{default: 0};
  longint mem_r_beats[2] = '{default: 0};
  longint worst_wait = '0;
  longint worst_wait_line = '0;
  longint grants = '0;
  longint hit_latency_last = '0;
  logic measure = '0;  // statistics count only while set

  function automatic void stats_reset();
    for (int c = 0; c < NCL; c++) d_data_beats[c] = 0;
    mem_r_beats[0] = 0;
    mem_r_beats[1] = 0;
    worst_wait = 0;
    grants = 0;
  endfunction

  // APB requests, carried out in order by the APB driver
  typedef struct packed {
    logic write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
    int opid;
  } apb_req_t;
  apb_req_t apb_q[$];

  // Run control shared by tb_top and the tests
  event cyc_ev;  // every rising clock edge
  logic rst_req = 1'b1;
  longint max_cycles = '0;
  int len = '0;
  logic inclusion_on = '0;
  string details;

  // Quiescence, as reported by the client models
  logic [NCL-1:0] l1_idle = '0;

  // DMA master commands (AXI4 bursts on the 128-bit slave port)
  typedef struct packed {
    logic write;
    logic [DMA_ID_BITS-1:0] id;
    u64 addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    int data_seed;
    logic random_strobes;
    logic odd_beats_empty;  // beats 1, 3, ... carry no strobes
    logic lock;  // AxLOCK: exclusive, done as a normal access
    logic [3:0] cache_flip;  // XORed into the usual AxCACHE 4'b0011 (ignored by the port)
    logic [2:0] prot;
    int w_beats;  // beats sent on W, WLAST on the last; 0: AWLEN+1 (a test of wrong counts)
    int opid;
  } dma_cmd_t;
  dma_cmd_t dma_q[$];
  dma_cmd_t dma_cmds[int];  // every queued command by operation id
  logic dma_idle = '0;
  logic [127:0] dma_rbeats[int][$];  // read data per command (opid), in beat order
  logic [1:0] dma_rresps[int][$];
  longint dma_slverr_seen = '0;  // SLVERR responses on legal bursts, each one predicted by the model
  longint dma_reads_undecided = '0;  // read beats whose window fell outside the kept versions
  logic dma_back_to_back = '0;  // AR/AW on consecutive cycles (else a gap cycle after each handshake)
  int dma_rready_pct = 90;
  logic dma_parity_lines[u64];  // lines whose DMA operations meet a tag parity error: SLVERR, no write
  int dma_bready_pct = 90;
  longint dma_ar_count = '0;  // AR handshakes
  longint dma_r_beats = '0;  // R handshakes

  // AXI4 burst rules on the 128-bit DMA port: byte address of beat i, its byte lanes, the
  // model's data and strobes for it
  function automatic u64 dma_beat_addr(input dma_cmd_t c, input int i);
    u64 nbytes = u64'(1) << c.size;
    u64 aligned = c.addr & ~(nbytes - 1);
    case (c.burst)
      2'b00: return c.addr;
      2'b10: begin
        u64 wrap = nbytes * (u64'(c.len) + 1);
        u64 lower = c.addr & ~(wrap - 1);
        return lower + ((c.addr - lower + u64'(i) * nbytes) % wrap);
      end
      default: return (i == 0) ? c.addr : aligned + u64'(i) * nbytes;
    endcase
  endfunction

  function automatic logic [15:0] dma_lanes(input dma_cmd_t c, input int i);
    u64 a = dma_beat_addr(c, i);
    u64 nbytes = u64'(1) << c.size;
    int lo = int'(a % 16);
    int hi = int'(((a & ~(nbytes - 1)) % 16) + nbytes - 1);
    logic [15:0] m = '0;
    for (int k = lo; k <= hi; k++) m[k] = 1'b1;
    return m;
  endfunction

  function automatic logic [127:0] dma_wdata(input dma_cmd_t c, input int i);
    logic [127:0] d;
    for (int w = 0; w < 4; w++) d[32*w+:32] = 32'(c.data_seed * 32'h9E3779B1 + i * 32'h85EBCA6B + w * 32'hC2B2AE35);
    return d;
  endfunction

  function automatic logic [15:0] dma_wstrb(input dma_cmd_t c, input int i);
    logic [15:0] m = dma_lanes(c, i);
    if (c.random_strobes) m &= 16'(c.data_seed * 32'h2545F491 + i * 32'h6C8E9CF5);
    if (c.odd_beats_empty && i % 2 == 1) m = '0;
    return m;
  endfunction

  // Interface specification, DMA port: the bursts answered SLVERR with no access
  function automatic logic dma_legal(input dma_cmd_t c);
    u64 nbytes = u64'(1) << c.size;
    int beats = int'(c.len) + 1;
    if (c.size > 3'd4 || c.burst == 2'b11) return 1'b0;
    if (c.burst == 2'b00) return beats <= 16;
    if (c.burst == 2'b10) return (beats == 2 || beats == 4 || beats == 8 || beats == 16) && (c.addr % nbytes) == 0;
    return ((c.addr & ~(nbytes - 1)) >> 12) == (((c.addr & ~(nbytes - 1)) + u64'(beats) * nbytes - 1) >> 12);
  endfunction

  // W beats a command sends, and the beats whose data the port takes (interface specification,
  // DMA port: W beat count): up to an early WLAST, never past beat AWLEN
  function automatic int dma_w_sent(input dma_cmd_t c);
    return (c.w_beats > 0) ? c.w_beats : int'(c.len) + 1;
  endfunction

  function automatic int dma_w_taken(input dma_cmd_t c);
    return (dma_w_sent(c) < int'(c.len) + 1) ? dma_w_sent(c) : int'(c.len) + 1;
  endfunction

  // Lines a burst touches
  function automatic void dma_lines(input dma_cmd_t c, ref u64 lines[$]);
    lines = {};
    for (int i = 0; i <= int'(c.len); i++) begin
      u64 line = dma_beat_addr(c, i) >> 6;
      logic seen = 1'b0;
      foreach (lines[k]) if (lines[k] == line) seen = 1'b1;
      if (!seen) lines.push_back(line);
    end
  endfunction

  // Runs of consecutive beats in one line: a WRAP burst that leaves a line and comes back may
  // make two line operations of it
  function automatic int dma_line_runs(input dma_cmd_t c);
    int runs = 1;
    for (int i = 1; i <= int'(c.len); i++) if ((dma_beat_addr(c, i) >> 6) != (dma_beat_addr(c, i - 1) >> 6)) runs++;
    return runs;
  endfunction

  // Queue one burst; returns its operation id (result: value[1:0] last response,
  // value[63:32] SLVERR beats of a read)
  function automatic int dma_push(input logic write, input int id, input u64 addr, input int beats, input int size,
                                  input int burst, input int data_seed = 0, input logic random_strobes = 1'b0);
    dma_cmd_t c = '0;
    c.write = write;
    c.id = DMA_ID_BITS'(id);
    c.addr = addr;
    c.len = 8'(beats - 1);
    c.size = 3'(size);
    c.burst = 2'(burst);
    c.data_seed = data_seed;
    c.random_strobes = random_strobes;
    return dma_push_cmd(c);
  endfunction

  function automatic int dma_push_cmd(input dma_cmd_t c);
    c.opid = ++next_op_id;
    results[c.opid] = '0;
    dma_cmds[c.opid] = c;
    dma_q.push_back(c);
    return c.opid;
  endfunction

  function automatic int op_push(input int client, input op_t op);
    op.id = ++next_op_id;
    results[op.id] = '0;
    dq[client].push_back(op);
    return op.id;
  endfunction

  // ---------------------------------------------------------------------------
  // Error logs (interface specification, registers: error logs). Tests tell the model which
  // errors they made; errors made close together go in as candidates for the logged first
  // error, and counts are kept as bounds where a clearing write meets errors in flight.
  // ---------------------------------------------------------------------------
  localparam int ELOG_CE = 0;
  localparam int ELOG_UE = 1;
  localparam int ERRK_DATA_CE = 1, ERRK_DATA_UE = 2, ERRK_TAG_PARITY = 3, ERRK_MEM_READ = 4;
  localparam int ERRK_MEM_WRITE = 5, ERRK_PROTOCOL = 6, ERRK_POISON_IN = 7;
  localparam int IRQ_CE = 0, IRQ_UE = 1, IRQ_PROTOCOL = 2, IRQ_CMO_DONE = 3, IRQ_CMO_ERR = 4;

  typedef struct packed {
    int kind;
    int client;  // -1: not checked
    int bank;  // -1: not checked
    int set;  // -1: not checked
    logic has_addr;  // line checked (and set), else both must read 0 when no_addr
    logic no_addr;  // the kind has no address: SET and ADDR read 0
    u64 line;
    int source;  // -1: not checked
  } err_rec_t;

  err_rec_t elog_cands[2][$];  // errors any of which may be the logged one
  logic elog_filled[2] = '{default: 0};  // the log holds one of the candidates for sure
  int elog_more[2] = '{default: 0};  // MORE: 0, 1, or 2 = either
  longint elog_count_lo[2] = '{default: 0};
  longint elog_count_hi[2] = '{default: 0};
  logic [4:0] irq_sure = '0;  // IRQ_STATUS bits that must be set
  logic [4:0] irq_maybe = '0;  // bits that may be set

  function automatic int irq_bit_of(input int kind);
    if (kind == ERRK_DATA_CE) return IRQ_CE;
    if (kind == ERRK_PROTOCOL) return IRQ_PROTOCOL;
    return IRQ_UE;
  endfunction

  function automatic err_rec_t err_rec(input int kind, input int client, input int bank, input int set,
                                       input logic has_addr, input u64 line);
    err_rec_t r = '0;
    r.kind = kind;
    r.client = client;
    r.bank = bank;
    r.set = set;
    r.has_addr = has_addr;
    r.line = line;
    r.source = -1;
    return r;
  endfunction

  // Protocol error of an A or C message: its client, and the line's bank, set and address
  function automatic err_rec_t err_at_line(input int kind, input int client, input u64 line);
    return err_rec(kind, client, bank_of(line), set_of(line), 1'b1, line);
  endfunction

  function automatic void elog_reset();
    for (int k = 0; k < 2; k++) begin
      elog_cands[k] = {};
      elog_filled[k] = 1'b0;
      elog_more[k] = 0;
      elog_count_lo[k] = 0;
      elog_count_hi[k] = 0;
    end
    irq_sure = '0;
    irq_maybe = '0;
  endfunction

  // One error made. A later error than a settled first one sets MORE for sure; errors
  // made before the log settled are candidates, and with two of them MORE is unknown
  // (they may share a cycle) until the test says they came in different cycles.
  function automatic void elog_add(input err_rec_t r);
    int k = (r.kind == ERRK_DATA_CE) ? ELOG_CE : ELOG_UE;
    int b = irq_bit_of(r.kind);
    elog_count_lo[k]++;
    elog_count_hi[k]++;
    irq_sure[b] = 1'b1;
    irq_maybe[b] = 1'b1;
    if (elog_filled[k]) elog_more[k] = 1;
    else begin
      elog_cands[k].push_back(r);
      if (elog_cands[k].size() > 1 && elog_more[k] == 0) elog_more[k] = 2;
    end
  endfunction

  // An error that may or may not be counted (made while a clearing write was in flight)
  function automatic void elog_add_maybe(input int kind);
    int k = (kind == ERRK_DATA_CE) ? ELOG_CE : ELOG_UE;
    elog_count_hi[k]++;
    irq_maybe[irq_bit_of(kind)] = 1'b1;
  endfunction

  // The errors made so far have reached the log (the test waited past the 16-cycle limit)
  function automatic void elog_settle();
    for (int k = 0; k < 2; k++) if (elog_cands[k].size() != 0) elog_filled[k] = 1'b1;
  endfunction

  // The errors made so far came in at least two different cycles
  function automatic void elog_spread(input int k);
    if (elog_cands[k].size() > 1) elog_more[k] = 1;
  endfunction

  // W1C of VALID clears the whole log; whether COUNT goes with it the test settles by
  // writing COUNT next, so until then it is only bounded above.
  function automatic void elog_clear_info(input int k);
    elog_cands[k] = {};
    elog_filled[k] = 1'b0;
    elog_more[k] = 0;
    elog_count_lo[k] = 0;
  endfunction

  function automatic void elog_clear_count(input int k);
    elog_count_lo[k] = 0;
    elog_count_hi[k] = 0;
  endfunction

  function automatic void irq_clear(input logic [4:0] bits);
    irq_sure &= ~bits;
    irq_maybe &= ~bits;
  endfunction

  function automatic logic rec_matches(input err_rec_t r, input logic [31:0] info, input logic [31:0] set_v,
                                       input u64 addr);
    if (int'(info[3:0]) != r.kind) return 1'b0;
    if (r.client >= 0 && int'(info[7:4]) != r.client) return 1'b0;
    if (r.bank >= 0 && int'(info[10:8]) != r.bank) return 1'b0;
    if (r.source >= 0 && int'(info[13:12]) != r.source) return 1'b0;
    if (r.set >= 0 && int'(set_v[14:0]) != r.set) return 1'b0;
    if (r.has_addr && addr != (r.line << 6)) return 1'b0;
    if (r.no_addr && (set_v != 0 || addr != 0)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string rec_str(input err_rec_t r);
    return $sformatf("{kind %0d client %0d bank %0d set %0d addr %h}", r.kind, r.client, r.bank, r.set,
                     r.has_addr ? (r.line << 6) : 0);
  endfunction

  // Compare one log's registers with the model; empty string when they agree
  function automatic string elog_compare(input int k, input logic [31:0] info, input logic [31:0] set_v,
                                         input logic [31:0] addr_lo, input logic [31:0] addr_hi,
                                         input logic [31:0] count);
    u64 addr = {u64'(addr_hi), addr_lo};
    string what = (k == ELOG_CE) ? "CE" : "UE";
    logic valid_exp = elog_filled[k] || elog_cands[k].size() != 0;
    if (u64'(count) < u64'(elog_count_lo[k]) || u64'(count) > u64'(elog_count_hi[k]))
      return $sformatf("%s COUNT %0d, expected %0d..%0d (INFO %h SET %h ADDR %h)", what, count, elog_count_lo[k],
                       elog_count_hi[k], info, set_v, addr);
    if (info[29:20] != 0 || info[15:14] != 0 || info[11] != 0 || set_v[31:15] != 0 || addr_lo[5:0] != 0)
      return $sformatf("%s log reserved bits set: INFO %h SET %h ADDR_LO %h", what, info, set_v, addr_lo);
    if (!info[31]) begin
      if (elog_filled[k]) return $sformatf("%s INFO %h not VALID, expected one of %0d errors", what, info,
                                           elog_cands[k].size());
      if (!valid_exp && (info != 0 || set_v != 0 || addr != 0))
        return $sformatf("%s log not VALID but INFO %h SET %h ADDR %h not cleared", what, info, set_v, addr);
      return "";
    end
    if (!valid_exp) return $sformatf("%s INFO %h VALID with no error made", what, info);
    if (elog_more[k] != 2 && int'(info[30]) != elog_more[k])
      return $sformatf("%s INFO %h MORE %0d, expected %0d", what, info, info[30], elog_more[k]);
    foreach (elog_cands[k][i]) if (rec_matches(elog_cands[k][i], info, set_v, addr)) return "";
    return $sformatf("%s log INFO %h SET %h ADDR %h matches none of %0d errors made (first: %s)", what, info,
                     set_v, addr, elog_cands[k].size(), rec_str(elog_cands[k][0]));
  endfunction

  function automatic string irq_compare(input logic [31:0] status);
    if (status[31:5] != 0) return $sformatf("IRQ_STATUS %h has reserved bits set", status);
    if ((status[4:0] & irq_sure) != irq_sure || (status[4:0] & ~irq_maybe) != 0)
      return $sformatf("IRQ_STATUS %h, expected bits %b set and nothing outside %b", status, irq_sure, irq_maybe);
    return "";
  endfunction

  // ---------------------------------------------------------------------------
  // Port monitor (bound to pyl2_top): grant sinks and E per client, read events and irq_o
  // ---------------------------------------------------------------------------
  longint mon_grants[NCL] = '{default: 0};  // Grant/GrantData not denied, at the last beat
  logic [SINK_BITS-1:0] mon_last_sink[NCL] = '{default: 0};
  longint mon_last_grant_cycle[NCL] = '{default: 0};
  longint mon_e_count[NCL] = '{default: 0};
  longint mon_last_e_cycle[NCL] = '{default: 0};
  longint mon_data_msgs = '0;  // GrantData and AtomicAck messages (each may read the array)
  longint mon_mem_writes = '0;  // AW bursts on both memory ports
  u64 mon_mem_write_lines[$];  // their lines, in order
  longint mon_probes[NCL] = '{default: 0};  // B messages per client
  logic mon_irq = '0;
  int port_monitors = '0;

  function automatic void mon_reset();
    for (int c = 0; c < NCL; c++) begin
      mon_grants[c] = 0;
      mon_e_count[c] = 0;
      mon_probes[c] = 0;
    end
    mon_data_msgs = 0;
    mon_mem_writes = 0;
    mon_mem_write_lines = {};
  endfunction

  // ---------------------------------------------------------------------------
  // Fill and grant order per line (interface specification, secondary misses): acquires in
  // the order their A was accepted, the first-valid cycle of each grant, memory reads, and
  // the sink of every grant not yet acknowledged. Merged grants are legal; these check that
  // they come in order, each with its own sink, and from one memory read.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    int client;
    int source;
    logic is_store;
    longint accepted;  // A handshake
    longint first_valid;  // first cycle the grant's first beat was valid at the port
    logic granted;
    logic [1:0] cap;
    logic denied;
  } macq_t;

  macq_t macq[u64][$];  // acquires of each line in acceptance order
  longint fill_ar_at[u64];  // last memory read (AR) of the line
  longint fill_r_at[u64];  // first R beat of that read (-1 until it comes)
  longint line_excuse_at[u64];  // last ProbeI, Release or memory write of the line
  int sink_owner[int];  // sink -> client holding that grant unacknowledged
  logic order_check = '0;  // acquires accepted order_slack cycles apart are granted in order
  int order_slack = 16;
  logic fill_read_check = '0;  // no second AR while an acquire waits on the line's fill
  int fill_read_errors = '0;

  typedef struct packed {
    u64 line;
    int client;
    logic is_store;
    longint accepted;
    longint first_valid;
    logic [1:0] cap;
  } grant_rec_t;
  grant_rec_t grant_log[$];  // every grant while grant_log_on, for the benchmarks
  logic grant_log_on = '0;

  function automatic void merge_reset();
    macq.delete();
    fill_ar_at.delete();
    fill_r_at.delete();
    line_excuse_at.delete();
    sink_owner.delete();
    grant_log = {};
    probe_log = {};
    sink_peak = 0;
  endfunction

  // A client's acquire of a line was accepted on A
  function automatic void merge_note_accept(input int client, input int source, input u64 line, input logic is_store);
    macq_t a = '0;
    a.client = client;
    a.source = source;
    a.is_store = is_store;
    a.accepted = cycle;
    a.first_valid = -1;
    if (!macq.exists(line)) macq[line] = {};
    // drop acquires granted long ago so the lists stay short
    while (macq[line].size() > 0 && macq[line][0].granted && cycle - macq[line][0].first_valid > 20000)
      void'(macq[line].pop_front());
    macq[line].push_back(a);
  endfunction

  // The first beat of a Grant or GrantData was taken; first_valid is when it was first offered
  function automatic void merge_note_grant(input int client, input int source, input u64 line, input longint first_valid,
                                           input logic [1:0] cap, input logic denied, input int sink);
    int k = -1;
    macq_t me;
    if (!denied) begin
      if (sink_owner.exists(sink))
        tb_error($sformatf("client %0d granted line %h with sink %h, which client %0d has not acknowledged yet", client,
                           line, sink, sink_owner[sink]));
      sink_owner[sink] = client;
      if (sink_owner.size() > sink_peak) sink_peak = sink_owner.size();
    end
    if (macq.exists(line))
      foreach (macq[line][i])
        if (macq[line][i].client == client && macq[line][i].source == source && !macq[line][i].granted) begin
          k = i;
          break;
        end
    if (k < 0) return;  // accepted before the records were reset
    me = macq[line][k];
    me.granted = 1'b1;
    me.first_valid = first_valid;
    me.cap = cap;
    me.denied = denied;
    macq[line][k] = me;
    if (grant_log_on) begin
      grant_rec_t g;
      g.line = line;
      g.client = client;
      g.is_store = me.is_store;
      g.accepted = me.accepted;
      g.first_valid = first_valid;
      g.cap = cap;
      grant_log.push_back(g);
    end
    // H4 and secondary misses: a later arrival is never granted before an earlier one
    if (order_check && !denied)
      foreach (macq[line][i]) begin
        macq_t o = macq[line][i];
        if (i == k || !o.granted || o.denied || o.client == client) continue;
        if (me.accepted + longint'(order_slack) < o.accepted && o.first_valid < first_valid)
          tb_error($sformatf("line %h: client %0d (A at %0d) granted at %0d, after client %0d (A at %0d, granted at %0d)",
                             line, client, me.accepted, first_valid, o.client, o.accepted, o.first_valid));
      end
  endfunction

  // E with this sink was sent
  function automatic void merge_note_ack(input int sink);
    if (sink_owner.exists(sink)) sink_owner.delete(sink);
  endfunction

  // Events after which the line may leave L2 and need a new memory read
  function automatic void merge_note_excuse(input u64 line);
    line_excuse_at[line] = cycle;
  endfunction

  // Memory read of a line (AR handshake): not while an acquire accepted before the previous
  // read's data still waits and nothing could have taken the line out of L2 since
  function automatic void merge_note_ar(input u64 line);
    if (fill_read_check && fill_ar_at.exists(line) && fill_r_at[line] >= 0 && macq.exists(line) &&
        !(line_excuse_at.exists(line) && line_excuse_at[line] >= fill_ar_at[line]))
      foreach (macq[line][i]) begin
        macq_t a = macq[line][i];
        if (a.granted || a.accepted >= fill_r_at[line]) continue;
        fill_read_errors++;
        tb_error($sformatf("second memory read of line %h (first at %0d, data at %0d) while client %0d's acquire of %0d waits on it",
                           line, fill_ar_at[line], fill_r_at[line], a.client, a.accepted));
        break;
      end
    fill_ar_at[line] = cycle;
    fill_r_at[line] = -1;
  endfunction

  function automatic void merge_note_r(input u64 line);
    if (fill_ar_at.exists(line) && fill_r_at[line] < 0) fill_r_at[line] = cycle;
  endfunction

  // Probes received by the client models, for tests that count them per line and kind
  typedef struct packed {
    int client;
    u64 line;
    logic [1:0] opcode;
    longint at;
  } probe_ev_t;
  probe_ev_t probe_log[$];
  int sink_peak = '0;  // most grants unacknowledged at one time

  function automatic void merge_note_probe(input int client, input u64 line, input logic [1:0] opcode);
    probe_ev_t e;
    e.client = client;
    e.line = line;
    e.opcode = opcode;
    e.at = cycle;
    probe_log.push_back(e);
    if (probe_log.size() > 100000) void'(probe_log.pop_front());
  endfunction

  // Probes of a line of one kind since a cycle, to one client or (client < 0) to any
  function automatic int probes_of(input u64 line, input logic [1:0] opcode, input int client, input longint since);
    int n = 0;
    foreach (probe_log[i])
      if (probe_log[i].line == line && probe_log[i].opcode == opcode && probe_log[i].at >= since &&
          (client < 0 || probe_log[i].client == client))
        n++;
    return n;
  endfunction

  // Acquires of a line accepted at or after a cycle, in acceptance order
  function automatic void merge_acquires(input u64 line, input longint since, ref macq_t out[$]);
    out = {};
    if (!macq.exists(line)) return;
    foreach (macq[line][i]) if (macq[line][i].accepted >= since) out.push_back(macq[line][i]);
  endfunction

endpackage
