// Behavioral L1 on one client port: MESI state and data per line, bounded capacity, loads,
// stores, atomics, releases, probe answers and checks of the L2's rules. The model is a class
// (one copy of its code for every client); module tb_l1 connects it to the pins.

package tb_l1_pkg;
  import tb_pkg::*;
  import tb_test_pkg::tb_runner;

  class tb_l1_model;
    // pins: inputs sampled at the clock edge, outputs driven after it
    logic  rst_n;
    logic                  a_valid;
    logic                  a_ready;
    logic [          2:0] a_opcode;
    logic [          3:0] a_param;
    logic [          1:0] a_size;
    logic [    SBITS-1:0] a_source;
    logic [    ABITS-1:0] a_address;
    logic [         63:0] a_data;
    logic              b_valid;
    logic              b_ready;
    logic [      1:0] b_opcode;
    logic [ABITS-1:0] b_address;
    logic              c_valid;
    logic              c_ready;
    logic [      1:0] c_opcode;
    logic [      1:0] c_param;
    logic [ABITS-1:0] c_address;
    logic [DBITS-1:0] c_data;
    logic              c_corrupt;
    logic                  d_valid;
    logic                  d_ready;
    logic [          1:0] d_opcode;
    logic [          1:0] d_param;
    logic [    SBITS-1:0] d_source;
    logic [SINK_BITS-1:0] d_sink;
    logic                  d_denied;
    logic                  d_corrupt;
    logic [    DBITS-1:0] d_data;
    logic                  e_valid;
    logic                  e_ready;
    logic [SINK_BITS-1:0] e_sink;
    logic dumped;

  typedef struct packed {
    logic [1:0] st;
    logic acq;  // acquire outstanding
    logic amo;  // atomic outstanding
    logic upg;  // AcquireM fromS outstanding: keep the line
    logic rel;  // released, ReleaseAck pending
    logic gack;  // grant received, E not yet sent
    logic probe_open;  // probe answered, answer not yet sent on C
    logic drop_after_e;  // final check: drop once E is sent
    logic [7:0] poison;  // per 64-bit word
  } l1e_t;

  typedef enum logic [2:0] {
    K_LOAD,
    K_STORE,
    K_AMO,
    K_RAW,
    K_CHECK
  } kind_e;

  typedef struct packed {
    logic valid;
    kind_e kind;
    u64 line;
    int opid;
    int off;
    int nbytes;
    logic [63:0] value;
    int rop_id;
    logic from_s;
    logic raw_atomic;
    longint t_valid;
    longint t_accept;
    logic d_seen;
  } src_t;

  typedef struct packed {
    logic [2:0] opcode;
    logic [3:0] param;
    logic [1:0] size;
    logic [SBITS-1:0] source;
    u64 addr;
    logic [63:0] data;
  } a_msg_t;

  typedef struct packed {
    logic [1:0] opcode;
    logic [1:0] param;
    u64 line;
    line_data_t data;
    logic [7:0] corrupt;
    int beats;
    logic probe_ack;
    int opid;
    longint not_before;  // probe answers: held back by the probe-delay knob
  } c_msg_t;

  typedef struct packed {
    logic [SINK_BITS-1:0] sink;
    u64 line;
    logic raw;
    int opid;
    longint not_before;
  } e_msg_t;

  typedef struct packed {
    u64 line;
    int opid;
  } rel_t;

  int ID;

  l1e_t tab[u64];
  line_data_t ldata[u64];  // data of the lines in tab
  src_t srcs[NSRC];
  a_msg_t aq[$];
  c_msg_t cq[$];
  e_msg_t eq[$];
  rel_t relq[8][$];
  int c_beat;
  int n_out;

  // D message in progress
  logic d_busy;
  int d_beat;
  logic [1:0] d_cur_op;
  logic [SBITS-1:0] d_cur_src;
  logic d_cur_denied;
  logic [1:0] d_cur_param;
  logic [SINK_BITS-1:0] d_cur_sink;
  line_data_t d_buf;
  logic [7:0] d_corr;
  longint d_head_since;  // first cycle the head D beat was valid (grant order checks)

  int d_stall, b_stall;
  int last_debug_op;
  logic b_seen;
  op_t rnd_op;
  logic rnd_held;
  int rnd_tries;
  longint stream_next;

  // ---------------------------------------------------------------------------
  function l1e_t entry(input u64 line);
    l1e_t e = '0;
    if (tab.exists(line)) e = tab[line];
    return e;
  endfunction

  function line_data_t data_of(input u64 line);
    return ldata.exists(line) ? ldata[line] : '0;
  endfunction

  function void put(input u64 line, input l1e_t e);
    if (e.st == ST_I && !e.acq && !e.amo && !e.upg && !e.rel && !e.gack && !e.probe_open) begin
      if (tab.exists(line)) tab.delete(line);
      if (ldata.exists(line)) ldata.delete(line);
    end else tab[line] = e;
  endfunction

  function int occupancy();
    int n = 0;
    foreach (tab[l]) if (tab[l].st != ST_I || (tab[l].acq && !tab[l].amo)) n++;
    return n;
  endfunction

  function logic idle();
    for (int b = 0; b < 8; b++) if (relq[b].size() != 0) return 1'b0;
    return n_out == 0 && aq.size() == 0 && cq.size() == 0 && eq.size() == 0 && !d_busy;
  endfunction

  function int free_source();
    if (n_out >= max_outstanding) return -1;
    for (int s = 0; s < NSRC; s++) if (!srcs[s].valid) return s;
    return -1;
  endfunction

  function void finish_op(input int opid, input logic denied, input logic corrupt, input logic [1:0] cap,
                                    input logic [1:0] dop, input logic [63:0] value);
    op_result_t r;
    if (opid == 0) return;
    r = results[opid];
    r.done = 1'b1;
    r.denied = denied;
    r.corrupt = corrupt;
    r.cap = cap;
    r.d_opcode = dop;
    r.value = value;
    r.done_cycle = cycle;
    results[opid] = r;
  endfunction

  function logic [7:0] corrupt_beats_of(input logic [7:0] poison);
    logic [7:0] cb = '0;
    for (int b = 0; b < NBEATS; b++) if (|(poison & beat_words(b))) cb[b] = 1'b1;
    return cb;
  endfunction

  function logic [7:0] words_of_beats(input logic [7:0] beats);
    logic [7:0] w = '0;
    for (int b = 0; b < NBEATS; b++) if (beats[b]) w |= beat_words(b);
    return w;
  endfunction

  // Send a line's data on C (ProbeAckData, ReleaseData): poisoned words mark their beat
  // corrupt, and the L2 stores that beat poisoned in every word.
  function void push_c_data(input logic [1:0] opcode, input u64 line, inout l1e_t e,
                                      input logic probe_ack, input int opid);
    c_msg_t m = '0;
    m.opcode = opcode;
    m.param = ST_M;
    m.line = line;
    m.data = data_of(line);
    // a test may mark beats of the next data message corrupt (an L1 copy gone bad, C7)
    m.corrupt = corrupt_beats_of(e.poison) | tb_runner::c_corrupt_next[ID];
    tb_runner::c_corrupt_next[ID] = '0;
    m.beats = NBEATS;
    m.probe_ack = probe_ack;
    m.opid = opid;
    cq.push_back(m);
    if (m.corrupt != 0) begin
      e.poison |= words_of_beats(m.corrupt);
      ref_poison_beats(line, m.corrupt);
    end
  endfunction

  function void push_c(input logic [1:0] opcode, input logic [1:0] param, input u64 line,
                                 input logic probe_ack, input int opid);
    c_msg_t m = '0;
    m.opcode = opcode;
    m.param = param;
    m.line = line;
    m.beats = 1;
    m.probe_ack = probe_ack;
    m.opid = opid;
    cq.push_back(m);
  endfunction

  // Voluntary release of a held line
  function void release_line(input u64 line, input int opid);
    l1e_t e = entry(line);
    rel_t r;
    if (e.st == ST_M) push_c_data(C_RELEASE_DATA, line, e, 1'b0, 0);
    else push_c(C_RELEASE, e.st, line, 1'b0, 0);
    e.st = ST_I;
    e.rel = 1'b1;
    r.line = line;
    r.opid = opid;
    relq[bank_of(line)].push_back(r);
    ref_set_state(ID, line, ST_I);
    merge_note_excuse(line);
    put(line, e);
  endfunction

  function logic evictable(input l1e_t e);
    return e.st != ST_I && !e.acq && !e.amo && !e.upg && !e.rel && !e.gack && !e.probe_open;
  endfunction

  // Make room for one more line: random victim, dirty ones released with data
  function logic make_room();
    u64 cands[$];
    u64 victim;
    l1e_t e;
    foreach (tab[l]) if (evictable(tab[l])) cands.push_back(l);
    if (cands.size() == 0) return 1'b0;
    victim = cands[$urandom_range(cands.size() - 1)];
    e = tab[victim];
    if (e.st != ST_M && $urandom_range(99) < silent_pct) begin
      e.st = ST_I;
      ref_set_state(ID, victim, ST_I);
      put(victim, e);
    end else release_line(victim, 0);
    return 1'b1;
  endfunction

  function logic send_acquire(input kind_e kind, input op_t op, input logic [2:0] opcode,
                                        input logic from_s);
    l1e_t e = entry(op.line);
    int s = free_source();
    a_msg_t m;
    if (s < 0) return 1'b0;
    if (e.st == ST_I && occupancy() >= l1_capacity) begin
      if (!make_room()) return 1'b0;
      e = entry(op.line);
    end
    e.acq = 1'b1;
    e.upg = from_s;
    put(op.line, e);
    srcs[s] = '0;
    srcs[s].valid = 1'b1;
    srcs[s].kind = kind;
    srcs[s].line = op.line;
    srcs[s].opid = op.id;
    srcs[s].off = op.off;
    srcs[s].nbytes = op.nbytes;
    srcs[s].value = op.value;
    srcs[s].from_s = from_s;
    srcs[s].t_valid = -1;
    n_out++;
    m = '0;
    m.opcode = opcode;
    m.param = {3'b0, from_s};
    m.source = SBITS'(s);
    m.addr = op.line << 6;
    aq.push_back(m);
    touch(op.line);
    return 1'b1;
  endfunction

  function void store_local(inout l1e_t e, input u64 line, input int off, input int nbytes,
                                      input logic [63:0] v);
    ldata[line] = put_bytes(data_of(line), off, nbytes, v);
    for (int w = 0; w < 8; w++) if (off <= 8 * w && off + nbytes >= 8 * w + 8) e.poison[w] = 1'b0;
    ref_store(ID, line, off, nbytes, v);
  endfunction

  function logic issue(input op_t op);
    l1e_t e = entry(op.line);
    logic busy = e.acq || e.amo || e.rel;
    case (op.kind)
      OP_LOAD: begin
        if (e.st != ST_I) begin
          logic [63:0] v = word_at(data_of(op.line), op.off, op.nbytes);
          ref_load(ID, op.line, op.off, op.nbytes, v, e.poison);
          finish_op(op.id, 1'b0, 1'b0, e.st, 2'd0, v);
          return 1'b1;
        end
        if (busy) return 1'b0;
        return send_acquire(K_LOAD, op, A_ACQUIRE_S, 1'b0);
      end
      OP_STORE: begin
        if (e.st == ST_M || e.st == ST_E) begin
          if (e.st == ST_E) begin
            e.st = ST_M;  // silent E to M
            ref_set_state(ID, op.line, ST_M);
          end
          store_local(e, op.line, op.off, op.nbytes, op.value);
          put(op.line, e);
          finish_op(op.id, 1'b0, 1'b0, e.st, 2'd0, op.value);
          return 1'b1;
        end
        if (busy) return 1'b0;
        return send_acquire(K_STORE, op, A_ACQUIRE_M, e.st == ST_S);
      end
      OP_AMO: begin
        int s;
        a_msg_t m;
        rop_t r;
        if (busy) return 1'b0;
        s = free_source();
        if (s < 0) return 1'b0;
        e.amo = 1'b1;
        put(op.line, e);
        r = '0;
        r.client = ID;
        r.off = op.off;
        r.nbytes = op.nbytes;
        r.amo_op = op.amo_op;
        r.operand = op.value;
        srcs[s] = '0;
        srcs[s].valid = 1'b1;
        srcs[s].kind = K_AMO;
        srcs[s].line = op.line;
        srcs[s].opid = op.id;
        srcs[s].off = op.off;
        srcs[s].nbytes = op.nbytes;
        srcs[s].rop_id = rop_add(op.line, r);
        srcs[s].t_valid = -1;
        n_out++;
        m = '0;
        m.opcode = A_ATOMIC;
        m.param = 4'(op.amo_op);
        m.size = (op.nbytes == 8) ? 2'd3 : 2'd2;
        m.source = SBITS'(s);
        m.addr = (op.line << 6) | u64'(op.off);
        m.data = op.value;
        aq.push_back(m);
        touch(op.line);
        return 1'b1;
      end
      OP_RELEASE: begin
        if (busy || e.upg || e.gack || e.probe_open) return 1'b0;
        if (e.st == ST_I) begin
          finish_op(op.id, 1'b0, 1'b0, ST_I, 2'd0, 0);
          return 1'b1;
        end
        release_line(op.line, op.id);
        return 1'b1;
      end
      OP_DROP: begin
        if (evictable(e) && e.st != ST_M) begin
          e.st = ST_I;
          ref_set_state(ID, op.line, ST_I);
          put(op.line, e);
        end
        finish_op(op.id, 1'b0, 1'b0, ST_I, 2'd0, 0);
        return 1'b1;
      end
      OP_CHECK: begin
        if (e.st != ST_I) begin
          string why = compare_line(gold_get(op.line), data_of(op.line), corrupt_beats_of(e.poison), '1);
          if (why != "") tb_error($sformatf("client %0d check line %h: %s", ID, op.line, why));
          finish_op(op.id, 1'b0, 1'b0, e.st, 2'd0, 0);
          return 1'b1;
        end
        if (busy) return 1'b0;
        return send_acquire(K_CHECK, op, A_ACQUIRE_S, 1'b0);
      end
      OP_FLUSH: begin
        logic all_done = 1'b1;
        foreach (tab[l]) begin
          if (tab[l].st == ST_I) continue;
          if (evictable(tab[l])) release_line(l, 0);
          else all_done = 1'b0;
        end
        if (all_done) finish_op(op.id, 1'b0, 1'b0, ST_I, 2'd0, 0);
        return all_done;
      end
      OP_RAW_A: begin
        int s = free_source();
        a_msg_t m;
        if (s < 0 || busy) return 1'b0;
        e.amo = 1'b1;  // keeps other requests off the line until the answer
        put(op.line, e);
        srcs[s] = '0;
        srcs[s].valid = 1'b1;
        srcs[s].kind = K_RAW;
        srcs[s].line = op.line;
        srcs[s].opid = op.id;
        srcs[s].raw_atomic = op.raw_opcode == int'(A_ATOMIC);
        srcs[s].t_valid = -1;
        n_out++;
        m = '0;
        m.opcode = 3'(op.raw_opcode);
        m.param = 4'(op.raw_param);
        m.size = 2'(op.raw_size);
        m.source = SBITS'(s);
        m.addr = (op.line << 6) | u64'(op.off);
        m.data = op.value;
        aq.push_back(m);
        return 1'b1;
      end
      OP_RAW_C: begin
        if (op.raw_opcode == int'(C_RELEASE) || op.raw_opcode == int'(C_RELEASE_DATA)) begin
          rel_t r;
          if (busy || e.st != ST_I) return 1'b0;
          e.rel = 1'b1;
          put(op.line, e);
          r.line = op.line;
          r.opid = op.id;
          relq[bank_of(op.line)].push_back(r);
          if (op.raw_opcode == int'(C_RELEASE_DATA)) push_c_data(C_RELEASE_DATA, op.line, e, 1'b0, 0);
          else push_c(2'(op.raw_opcode), 2'(op.raw_param), op.line, 1'b0, 0);
        end else if (op.raw_opcode == int'(C_PROBE_ACK_DATA)) begin
          push_c_data(C_PROBE_ACK_DATA, op.line, e, 1'b0, op.id);  // a whole data message, no probe open
        end else begin
          push_c(2'(op.raw_opcode), 2'(op.raw_param), op.line, 1'b0, op.id);
        end
        return 1'b1;
      end
      OP_RAW_E: begin
        e_msg_t m = '0;
        m.sink = SINK_BITS'(op.raw_param);
        m.raw = 1'b1;
        m.opid = op.id;
        m.not_before = cycle;
        eq.push_back(m);
        return 1'b1;
      end
      OP_WAIT: begin
        if (!idle()) return 1'b0;
        finish_op(op.id, 1'b0, 1'b0, ST_I, 2'd0, 0);
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Probes (interface specification, probe answers)
  // ---------------------------------------------------------------------------
  function void probe_in(input logic [1:0] opcode, input logic [ABITS-1:0] address);
    u64 line = u64'(address) >> 6;
    l1e_t e = entry(line);
    logic [1:0] new_st;
    touch(line);
    if (address[5:0] != 0) tb_error($sformatf("client %0d probe address %h not line aligned", ID, address));
    if (opcode != B_PROBE_S && opcode != B_PROBE_I) tb_error($sformatf("client %0d probe opcode %0d", ID, opcode));
    if (e.probe_open)
      tb_error($sformatf("client %0d second probe of line %h before its answer was sent", ID, line));
    new_st = (opcode == B_PROBE_S && e.st != ST_I) ? ST_S : ST_I;
    if (opcode == B_PROBE_I) merge_note_excuse(line);
    merge_note_probe(ID, line, opcode);
    case (e.st)
      ST_M: push_c_data(C_PROBE_ACK_DATA, line, e, 1'b1, 0);
      default: push_c(C_PROBE_ACK, e.st, line, 1'b1, 0);
    endcase
    cq[cq.size() - 1].not_before = cycle + longint'(tb_runner::probe_delay[ID]);
    if (tb_runner::probe_delay[ID] > 0) note_held_answer(line, cq[cq.size() - 1].not_before);
    if (new_st != e.st) begin
      e.st = new_st;
      ref_set_state(ID, line, new_st);
    end
    e.probe_open = 1'b1;
    put(line, e);
  endfunction

  // ---------------------------------------------------------------------------
  // D messages
  // ---------------------------------------------------------------------------
  function void grant_in();
    int s = int'(d_cur_src);
    src_t r = srcs[s];
    l1e_t e;
    logic is_grant = d_cur_op == D_GRANT_DATA || d_cur_op == D_GRANT;
    if (!r.valid) begin
      tb_error($sformatf("client %0d D opcode %0d for source %0d with no outstanding A", ID, d_cur_op, s));
      return;
    end
    e = entry(r.line);
    touch(r.line);
    srcs[s].valid = 1'b0;
    n_out--;
    if (r.kind == K_AMO || (r.kind == K_RAW && r.raw_atomic)) begin
      if (d_cur_op != D_ATOMIC_ACK) tb_error($sformatf("client %0d atomic answered with D opcode %0d", ID, d_cur_op));
    end else if (!is_grant) tb_error($sformatf("client %0d acquire answered with D opcode %0d", ID, d_cur_op));
    if (r.kind == K_RAW) begin
      if (!d_cur_denied) tb_error($sformatf("client %0d malformed A (line %h) not denied", ID, r.line));
      e.amo = 1'b0;
      put(r.line, e);
      finish_op(r.opid, d_cur_denied, 1'b0, d_cur_param, d_cur_op, 0);
      return;
    end
    if (d_cur_denied) begin
      if (!expect_denied) tb_error($sformatf("client %0d request for line %h denied", ID, r.line));
      e.acq = 1'b0;
      e.amo = 1'b0;
      e.upg = 1'b0;
      put(r.line, e);
      if (r.kind == K_AMO) begin
        int k = rop_find(r.line, r.rop_id);
        if (k >= 0) rop_remove(r.line, k);
      end
      finish_op(r.opid, 1'b1, 1'b0, d_cur_param, d_cur_op, 0);
      return;
    end
    if (r.kind == K_AMO) begin
      if (d_cur_param != 0) tb_error($sformatf("client %0d AtomicAck param %0d", ID, d_cur_param));
      ref_amo_ack(r.line, r.rop_id, d_buf[63:0], d_corr[0], ID);
      e.amo = 1'b0;
      put(r.line, e);
      finish_op(r.opid, 1'b0, d_corr[0], 2'd0, d_cur_op, d_buf[63:0]);
      return;
    end
    // Grant or GrantData
    if (r.kind == K_STORE) begin
      if (d_cur_param != ST_M) tb_error($sformatf("client %0d AcquireM line %h granted cap %0d", ID, r.line, d_cur_param));
    end else if (d_cur_param != ST_S && d_cur_param != ST_E)
      tb_error($sformatf("client %0d AcquireS line %h granted cap %0d", ID, r.line, d_cur_param));
    if (d_cur_op == D_GRANT) begin
      if (!(r.kind == K_STORE && r.from_s))
        tb_error($sformatf("client %0d dataless Grant for line %h without AcquireM fromS", ID, r.line));
      if (e.st != ST_S)
        tb_error($sformatf("client %0d dataless Grant for line %h after losing it (L5)", ID, r.line));
    end else begin
      string why = ref_observe(r.line, d_buf, d_corr, '1);
      if (why != "") tb_error($sformatf("client %0d GrantData line %h: %s", ID, r.line, why));
      ldata[r.line] = d_buf;
      e.poison = words_of_beats(d_corr);
    end
    e.st = d_cur_param;
    e.acq = 1'b0;
    e.upg = 1'b0;
    e.gack = 1'b1;
    ref_set_state(ID, r.line, d_cur_param);
    if (r.kind == K_LOAD) begin
      logic [63:0] v = word_at(data_of(r.line), r.off, r.nbytes);
      ref_load(ID, r.line, r.off, r.nbytes, v, e.poison);
      finish_op(r.opid, 1'b0, |d_corr, d_cur_param, d_cur_op, v);
    end else if (r.kind == K_STORE) begin
      if (e.st == ST_M) store_local(e, r.line, r.off, r.nbytes, r.value);
      finish_op(r.opid, 1'b0, |d_corr, d_cur_param, d_cur_op, r.value);
    end else begin
      e.drop_after_e = 1'b1;
      finish_op(r.opid, 1'b0, |d_corr, d_cur_param, d_cur_op, 0);
    end
    put(r.line, e);
    begin
      e_msg_t m = '0;
      m.sink = d_cur_sink;
      m.line = r.line;
      m.not_before = cycle + longint'(e_delay_min) + longint'($urandom_range(e_delay_max - e_delay_min));
      eq.push_back(m);
    end
    if (measure) grants++;
  endfunction

  function void release_ack_in();
    int bank = (BANK_BITS > 0) ? int'(d_cur_sink >> GACK_BITS) : 0;
    rel_t r;
    l1e_t e;
    if (d_cur_denied) tb_error($sformatf("client %0d ReleaseAck denied", ID));
    if (d_cur_param != 0) tb_error($sformatf("client %0d ReleaseAck param %0d", ID, d_cur_param));
    if ((d_cur_sink & SINK_BITS'((1 << GACK_BITS) - 1)) != 0)
      tb_error($sformatf("client %0d ReleaseAck sink %h has entry bits set", ID, d_cur_sink));
    if (relq[bank].size() == 0) begin
      tb_error($sformatf("client %0d ReleaseAck from bank %0d with no release outstanding", ID, bank));
      return;
    end
    r = relq[bank].pop_front();
    if (debug) $display("%0d L1 %0d ReleaseAck line %h", cycle, ID, r.line);
    touch(r.line);
    e = entry(r.line);
    e.rel = 1'b0;
    put(r.line, e);
    finish_op(r.opid, 1'b0, 1'b0, 2'd0, D_RELEASE_ACK, 0);
  endfunction

  function void d_beat_in();
    int beats;
    if (!d_busy) begin
      d_cur_op = d_opcode;
      d_cur_src = d_source;
      d_cur_denied = d_denied;
      d_cur_param = d_param;
      d_cur_sink = d_sink;
      d_beat = 0;
      d_corr = '0;
      d_buf = '0;
      if ((d_opcode == D_GRANT_DATA || d_opcode == D_GRANT) && srcs[d_source].valid)
        merge_note_grant(ID, int'(d_source), srcs[d_source].line, (d_head_since >= 0) ? d_head_since : cycle, d_param,
                         d_denied, int'(d_sink));
      d_head_since = -1;
      if (d_opcode != D_RELEASE_ACK && srcs[d_source].valid && !srcs[d_source].d_seen) begin
        srcs[d_source].d_seen = 1'b1;
        if (measure && srcs[d_source].t_valid >= 0 && cycle - srcs[d_source].t_valid > worst_wait) begin
          worst_wait = cycle - srcs[d_source].t_valid;
          worst_wait_line = longint'(srcs[d_source].line);
        end
        if (tb_runner::lat_on && srcs[d_source].t_valid >= 0) begin
          longint lat = cycle - srcs[d_source].t_valid;
          if (lat > tb_runner::lat_worst[ID]) tb_runner::lat_worst[ID] = lat;
          tb_runner::lat_sum[ID] += lat;
          tb_runner::lat_count[ID]++;
        end
        if (srcs[d_source].opid != 0) begin
          op_result_t res = results[srcs[d_source].opid];
          res.issue_cycle = srcs[d_source].t_accept;
          results[srcs[d_source].opid] = res;
          hit_latency_last = cycle - srcs[d_source].t_accept;
        end
      end
    end else if (d_opcode != d_cur_op || d_source != d_cur_src || d_denied != d_cur_denied || d_sink != d_cur_sink ||
                 d_param != d_cur_param) begin
      tb_error($sformatf("client %0d D beat %0d of a message changed header (opcode %0d->%0d source %0d->%0d)", ID,
                         d_beat, d_cur_op, d_opcode, d_cur_src, d_source));
    end
    beats = (d_cur_op == D_GRANT_DATA) ? NBEATS : 1;
    d_buf[DBITS*d_beat+:DBITS] = d_data;
    d_corr[d_beat] = d_corrupt;
    if (d_corrupt && d_cur_op != D_GRANT_DATA && d_cur_op != D_ATOMIC_ACK)
      tb_error($sformatf("client %0d corrupt on dataless D opcode %0d", ID, d_cur_op));
    if (d_cur_op == D_GRANT_DATA && measure) d_data_beats[ID]++;
    d_beat++;
    if (d_beat < beats) begin
      d_busy = 1'b1;
      return;
    end
    d_busy = 1'b0;
    if (d_cur_op == D_RELEASE_ACK) release_ack_in();
    else grant_in();
  endfunction

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function op_t random_op();
    op_t op = '0;
    int p = $urandom_range(99);
    int sz;
    if (stream_mode) begin
      op.kind = OP_LOAD;
      op.line = stream_base[ID] + u64'(stream_next * stream_stride);
      op.nbytes = 8;
      return op;
    end
    op.line = footprint[$urandom_range(footprint.size() - 1)];
    do sz = $urandom_range(3); while (!rsize_mask[sz]);
    op.nbytes = 1 << sz;
    op.off = $urandom_range(63) & ~(op.nbytes - 1);
    op.value = {$urandom(), $urandom()};
    if (loads_only) op.kind = OP_LOAD;
    else if (p < pct_amo) begin
      op.kind = OP_AMO;
      op.nbytes = $urandom_range(1) ? 8 : 4;
      op.off = $urandom_range(63) & ~(op.nbytes - 1);
      op.amo_op = $urandom_range(8);
    end else if (p < pct_amo + pct_store) op.kind = OP_STORE;
    else if (p < pct_amo + pct_store + pct_release) op.kind = OP_RELEASE;
    else if (p < pct_amo + pct_store + pct_release + pct_drop) op.kind = OP_DROP;
    else op.kind = OP_LOAD;
    return op;
  endfunction

  // ---------------------------------------------------------------------------

    // one clock edge: handshakes of the cycle that ended, then the outputs of the next one
    function void step(
      input logic  i_rst_n,
      input logic                  i_a_ready,
      input logic              i_b_valid,
      input logic [      1:0] i_b_opcode,
      input logic [ABITS-1:0] i_b_address,
      input logic              i_c_ready,
      input logic                  i_d_valid,
      input logic [          1:0] i_d_opcode,
      input logic [          1:0] i_d_param,
      input logic [    SBITS-1:0] i_d_source,
      input logic [SINK_BITS-1:0] i_d_sink,
      input logic                  i_d_denied,
      input logic                  i_d_corrupt,
      input logic [    DBITS-1:0] i_d_data,
      input logic                  i_e_ready
    );
    rst_n = i_rst_n;
    a_ready = i_a_ready;
    b_valid = i_b_valid;
    b_opcode = i_b_opcode;
    b_address = i_b_address;
    c_ready = i_c_ready;
    d_valid = i_d_valid;
    d_opcode = i_d_opcode;
    d_param = i_d_param;
    d_source = i_d_source;
    d_sink = i_d_sink;
    d_denied = i_d_denied;
    d_corrupt = i_d_corrupt;
    d_data = i_d_data;
    e_ready = i_e_ready;
    if (dump_req && !dumped) begin
      dumped = 1'b1;
      $display("DUMP client %0d: a_valid %0d a_ready %0d b_valid %0d b_ready %0d c_valid %0d c_ready %0d d_valid %0d d_ready %0d e_valid %0d e_ready %0d aq %0d cq %0d eq %0d",
               ID, a_valid, a_ready, b_valid, b_ready, c_valid, c_ready, d_valid, d_ready, e_valid, e_ready, aq.size(),
               cq.size(), eq.size());
      for (int s = 0; s < NSRC; s++)
        if (srcs[s].valid)
          $display("DUMP client %0d source %0d kind %s line %h accepted at %0d (A valid since %0d)", ID, s,
                   srcs[s].kind.name(), srcs[s].line, srcs[s].t_accept, srcs[s].t_valid);
      for (int b = 0; b < 8; b++)
        foreach (relq[b][k]) $display("DUMP client %0d release of line %h to bank %0d unacknowledged", ID, relq[b][k].line, b);
    end
    if (!rst_n) begin
      tab.delete();
      ldata.delete();
      for (int s = 0; s < NSRC; s++) srcs[s] = '0;
      aq.delete();
      cq.delete();
      eq.delete();
      for (int b = 0; b < 8; b++) relq[b].delete();
      c_beat = 0;
      n_out = 0;
      d_busy = 1'b0;
      d_head_since = -1;
      d_stall = 0;
      b_stall = 0;
      b_seen = 1'b0;
      rnd_held = 1'b0;
      stream_next = 0;
      a_valid = 1'b0;
      c_valid = 1'b0;
      e_valid = 1'b0;
      d_ready = 1'b0;
      b_ready = 1'b0;
    end else begin
      // handshakes of the cycle that just ended
      if (a_valid && a_ready) begin
        automatic a_msg_t m = aq.pop_front();
        if (debug) $display("%0d L1 %0d A op %0d param %0d src %0d addr %h", cycle, ID, m.opcode, m.param, m.source, m.addr);
        if (srcs[m.source].valid) srcs[m.source].t_accept = cycle;
        if (srcs[m.source].valid && (m.opcode == A_ACQUIRE_S || m.opcode == A_ACQUIRE_M) && srcs[m.source].kind != K_RAW)
          merge_note_accept(ID, int'(m.source), srcs[m.source].line, m.opcode == A_ACQUIRE_M);
        touch(m.addr >> 6);
      end
      if (c_valid && c_ready) begin
        c_beat++;
        touch(cq[0].line);
        if (c_beat == cq[0].beats) begin
          automatic c_msg_t m = cq.pop_front();
          c_beat = 0;
          if (m.probe_ack) begin
            automatic l1e_t e = entry(m.line);
            tb_runner::probe_answer_cycle[ID] = cycle;
            if (held_answer.exists(bank_of(m.line) * NSETS + set_of(m.line))) note_held_answer(m.line, cycle);
            e.probe_open = 1'b0;
            put(m.line, e);
          end
          finish_op(m.opid, 1'b0, 1'b0, 2'd0, 2'd0, 0);
        end
      end
      if (e_valid && e_ready) begin
        automatic e_msg_t m = eq.pop_front();
        if (!m.raw) merge_note_ack(int'(m.sink));
        if (!m.raw) begin
          automatic l1e_t e = entry(m.line);
          touch(m.line);
          e.gack = 1'b0;
          if (e.drop_after_e) begin
            e.drop_after_e = 1'b0;
            if (e.st != ST_I && evictable(e)) begin
              e.st = ST_I;
              ref_set_state(ID, m.line, ST_I);
            end
          end
          put(m.line, e);
        end
        finish_op(m.opid, 1'b0, 1'b0, 2'd0, 2'd0, 0);
      end
      if (d_valid && !d_busy && d_head_since < 0) d_head_since = cycle;
      if (d_valid && d_ready) begin
        if (debug) $display("%0d L1 %0d D op %0d param %0d src %0d sink %h den %0d corrupt %0d line %h data %h", cycle, ID,
                            d_opcode, d_param, d_source, d_sink, d_denied, d_corrupt, srcs[d_source].line, d_data);
        d_beat_in();
      end
      if (debug && b_valid && b_ready) $display("%0d L1 %0d B op %0d addr %h", cycle, ID, b_opcode, b_address);
      if (debug && c_valid && c_ready)
        $display("%0d L1 %0d C op %0d param %0d addr %h data %h", cycle, ID, c_opcode, c_param, c_address, c_data);
      if (debug && e_valid && e_ready) $display("%0d L1 %0d E sink %h", cycle, ID, e_sink);
      // L2 rule: no probe while this client holds an unacknowledged grant of the line
      if (b_valid && !b_seen) begin
        automatic l1e_t e = entry(u64'(b_address) >> 6);
        if (e.gack) tb_error($sformatf("client %0d probed for line %h before its grant was acknowledged", ID,
                                       u64'(b_address) >> 6));
      end
      b_seen = b_valid && !b_ready;
      if (b_valid && b_ready) probe_in(b_opcode, b_address);

      // issue one operation: directed first, then random
      if (dq[ID].size() != 0) begin
        if (debug && dq[ID][0].id != last_debug_op) begin
          last_debug_op = dq[ID][0].id;
          $display("%0d L1 %0d op %0d kind %s line %h off %0d n %0d value %h", cycle, ID, dq[ID][0].id,
                   dq[ID][0].kind.name(), dq[ID][0].line, dq[ID][0].off, dq[ID][0].nbytes, dq[ID][0].value);
        end
        if (issue(dq[ID][0])) void'(dq[ID].pop_front());
      end else if (rnd_ops[ID] > 0) begin
        if (!rnd_held && $urandom_range(99) < rnd_issue_pct[ID]) begin
          rnd_op = random_op();
          rnd_held = 1'b1;
          rnd_tries = 0;
        end
        if (rnd_held) begin
          if (issue(rnd_op)) begin
            rnd_held = 1'b0;
            rnd_ops[ID]--;
            if (stream_mode) stream_next++;
          end else if (++rnd_tries > 64 && !stream_mode) rnd_held = 1'b0;
        end
      end
      l1_idle[ID] = idle() && dq[ID].size() == 0 && (rnd_ops[ID] == 0);

      // drive the channels for the next cycle (payload held while valid)
      if (!(a_valid && !a_ready)) begin
        if (aq.size() != 0 && $urandom_range(99) >= a_gap_pct) begin
          a_valid = 1'b1;
          a_opcode = aq[0].opcode;
          a_param = aq[0].param;
          a_size = aq[0].size;
          a_source = aq[0].source;
          a_address = ABITS'(aq[0].addr);
          a_data = aq[0].data;
          if (srcs[aq[0].source].valid && srcs[aq[0].source].t_valid < 0) srcs[aq[0].source].t_valid = cycle + 1;
        end else a_valid = 1'b0;
      end
      if (!(c_valid && !c_ready)) begin
        if (cq.size() != 0 && cq[0].not_before <= cycle && $urandom_range(99) >= c_gap_pct) begin
          c_valid = 1'b1;
          c_opcode = cq[0].opcode;
          c_param = cq[0].param;
          c_address = ABITS'(cq[0].line << 6);
          c_data = cq[0].data[DBITS*c_beat+:DBITS];
          c_corrupt = cq[0].corrupt[c_beat];
        end else c_valid = 1'b0;
      end
      if (!(e_valid && !e_ready)) begin
        if (eq.size() != 0 && eq[0].not_before <= cycle) begin
          e_valid = 1'b1;
          e_sink = eq[0].sink;
        end else e_valid = 1'b0;
      end
      // backpressure: short random stalls only (the client always accepts D)
      if (d_stall > 0) d_stall--;
      else if ($urandom_range(99) < d_stall_pct) d_stall = $urandom_range(1, 4);
      d_ready = d_stall == 0 && !tb_runner::d_hold[ID];
      if (b_stall > 0) b_stall--;
      else if ($urandom_range(99) < b_stall_pct) b_stall = $urandom_range(1, 4);
      b_ready = b_stall == 0 && cq.size() < 4;
    end
  
    endfunction

  endclass

endpackage

module tb_l1
  import tb_pkg::*;
(
    input logic [4:0] client_id,
    input logic clk,
    input logic rst_n,

    output logic                 a_valid,
    input  logic                 a_ready,
    output logic [          2:0] a_opcode,
    output logic [          3:0] a_param,
    output logic [          1:0] a_size,
    output logic [    SBITS-1:0] a_source,
    output logic [    ABITS-1:0] a_address,
    output logic [         63:0] a_data,

    input  logic             b_valid,
    output logic             b_ready,
    input  logic [      1:0] b_opcode,
    input  logic [ABITS-1:0] b_address,

    output logic             c_valid,
    input  logic             c_ready,
    output logic [      1:0] c_opcode,
    output logic [      1:0] c_param,
    output logic [ABITS-1:0] c_address,
    output logic [DBITS-1:0] c_data,
    output logic             c_corrupt,

    input  logic                 d_valid,
    output logic                 d_ready,
    input  logic [          1:0] d_opcode,
    input  logic [          1:0] d_param,
    input  logic [    SBITS-1:0] d_source,
    input  logic [SINK_BITS-1:0] d_sink,
    input  logic                 d_denied,
    input  logic                 d_corrupt,
    input  logic [    DBITS-1:0] d_data,

    output logic                 e_valid,
    input  logic                 e_ready,
    output logic [SINK_BITS-1:0] e_sink
);

  tb_l1_pkg::tb_l1_model model;
  initial model = new();

  always @(posedge clk) begin
    model.ID = int'(client_id);
    model.step(rst_n, a_ready, b_valid, b_opcode, b_address, c_ready, d_valid, d_opcode, d_param, d_source, d_sink, d_denied, d_corrupt, d_data, e_ready);
    a_valid <= model.a_valid;
    a_opcode <= model.a_opcode;
    a_param <= model.a_param;
    a_size <= model.a_size;
    a_source <= model.a_source;
    a_address <= model.a_address;
    a_data <= model.a_data;
    b_ready <= model.b_ready;
    c_valid <= model.c_valid;
    c_opcode <= model.c_opcode;
    c_param <= model.c_param;
    c_address <= model.c_address;
    c_data <= model.c_data;
    c_corrupt <= model.c_corrupt;
    d_ready <= model.d_ready;
    e_valid <= model.e_valid;
    e_sink <= model.e_sink;
  end

endmodule
