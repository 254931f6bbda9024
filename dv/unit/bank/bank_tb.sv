// Bank testbench: plays the fabric and the clients around one pyl2_bank (A candidates, C, E,
// B, D slots), with a memory model, per-client MESI line models, a golden memory of per-line
// versions and the protocol checks of the interface specification. Tests are in bank_tests.svh.

module bank_tb;
  import pyl2_pkg::*;
  import bank_tb_pkg::*;

  localparam int MAX_LINES = 512;
  localparam int NSRC = 1 << SOURCE_BITS;
  localparam int LINE_I_W = 16;
  localparam int USED_SETS = 3;

  typedef logic [LINE_I_W-1:0] line_i_t;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  longint unsigned cycle = 0;
  bank_t bank_id = '0;
  cfg_t cfg;

  pyl2_acand_if acand ();
  pyl2_c_if c_in ();
  pyl2_e_if e_in ();
  pyl2_b_if b_out ();
  pyl2_dslot_if #(.SLOTS(DSLOTS)) d_out ();
  pyl2_mem_if mem ();
  pyl2_dma_if dma ();  // no DMA traffic in this bench

  assign dma.req_valid = 1'b0;
  assign dma.req = '0;
  assign dma.wr_data = '0;
  assign dma.wr_strb = '0;

  evt_t evt;
  err_rpt_t [BANK_ERR_SRCS-1:0] err;
  logic bank_ready;

  // CMO line operations (bank_cmo_tests.svh); the reference bank has no CMO port
  logic cmo_valid = 1'b0;
  req_t cmo_req = '0;
  logic cmo_take;
  logic [1:0] cmo_done;
  logic cmo_err;
  logic [WB_ENTRIES-1:0] wb_await_b;
  logic [WB_ENTRIES-1:0] wb_b_done;
`ifdef BANK_MODEL
  assign cmo_take = 1'b0;
  assign cmo_done = '0;
  assign cmo_err  = 1'b0;
`endif

`ifdef BANK_MODEL
  bank_ref_model u_bank (
`else
  pyl2_bank u_bank (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .bank_id_i(bank_id),
      .cfg_i(cfg),
      .acand(acand),
      .c_in(c_in),
      .e_in(e_in),
      .b_out(b_out),
      .d_out(d_out),
      .mem(mem),
      .dma(dma),
      .evt_o(evt),
      .err_o(err),
`ifndef BANK_MODEL
      .cmo_valid_i(cmo_valid),
      .cmo_req_i(cmo_req),
      .cmo_take_o(cmo_take),
      .cmo_done_o(cmo_done),
      .cmo_err_o(cmo_err),
      .wb_await_b_o(wb_await_b),
      .wb_b_done_o(wb_b_done),
`endif
      .ready_o(bank_ready)
  );

  bank_mem_model u_mem (
      .clk_i(clk),
      .rst_ni(rst_n),
      .bank_id_i(bank_id),
      .mem(mem)
  );

  // ---------------------------------------------------------------------------
  // Knobs (set by the tests)
  // ---------------------------------------------------------------------------
  int b_ready_pct = 70;
  int d_ready_pct = 70;
  int probe_delay_max = 8;
  int e_delay_max = 6;
  int a_hold_max = 3;
  int c_gap_pct = 10;
  longint unsigned max_wait = 20000;  // per acquire or release
  longint unsigned c_stall_max = 2000;  // C valid without ready
  bit trace = 0;  // +trace: print every message at the bank's ports
  // Exploration only, to look past a known failure: +release_gap=N holds a Release until N
  // cycles after the line's grant; +one_per_line keeps one client's A per line in flight
  int release_gap = 0;
  bit one_per_line = 0;
  longint unsigned granted_at[CLIENTS][MAX_LINES];

  // ---------------------------------------------------------------------------
  // Lines: a pool over a few sets of this bank, plus fresh lines for the final flush
  // ---------------------------------------------------------------------------
  line_t line_addr[MAX_LINES];
  int line_set[MAX_LINES];
  int n_lines = 0;
  int pool_lines = 0;  // lines 0..pool_lines-1 take part in the test
  int line_index[line_t];
  int used_set[USED_SETS];
  int flush_tag_next = 1000;

  function automatic int add_line(input int set, input int tag);
    line_t line;
    line = line_of_tag(bank_id, tag_t'(tag), set_t'(set));
    line_addr[n_lines] = line;
    line_set[n_lines] = set;
    line_index[line] = n_lines;
    n_lines++;
    return n_lines - 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Client models and bookkeeping
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OP_LOAD,
    OP_STORE,
    OP_RELEASE,
    OP_DROP,
    OP_BAD,
    OP_WAIT
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    line_i_t line_i;
    logic [2:0] bad_opcode;
    logic [15:0] wait_cycles;
  } op_t;

  typedef enum logic [1:0] {
    ACQ_S,
    ACQ_M,
    ACQ_BAD
  } acq_kind_e;

  typedef struct packed {
    c_opcode_e opcode;
    mesi_e param;
    line_i_t line_i;
    b_opcode_e probe_op;
    line_data_t data;
    beat_mask_t poison;
  } cmsg_t;

  typedef struct packed {
    b_opcode_e opcode;
    line_i_t line_i;
    logic [63:0] arrived;
    logic [63:0] ready_at;
  } probe_t;

  typedef struct packed {
    gack_id_t entry;
    line_i_t line_i;
    logic [63:0] ready_at;
  } epend_t;

  op_t op_q[CLIENTS][$];
  req_t a_q[CLIENTS][$];
  cmsg_t c_q[CLIENTS][$];
  probe_t probe_q[CLIENTS][$];
  epend_t e_q[CLIENTS][$];
  int rel_fifo[CLIENTS][$];  // lines of Releases sent to the bank, in order
  int op_wait[CLIENTS];
  bit probe_hold[CLIENTS];  // a test holds this client's probe answers

  mesi_e l1_state[CLIENTS][MAX_LINES];
  int l1_ver[CLIENTS][MAX_LINES];
  beat_mask_t l1_poison[CLIENTS][MAX_LINES];

  bit acq_busy[CLIENTS][MAX_LINES];
  acq_kind_e acq_kind[CLIENTS][MAX_LINES];
  bit acq_from_s[CLIENTS][MAX_LINES];
  bit acq_store[CLIENTS][MAX_LINES];
  bit acq_taken[CLIENTS][MAX_LINES];
  bit acq_raised[CLIENTS][MAX_LINES];
  int acq_src[CLIENTS][MAX_LINES];
  logic [2:0] acq_bad_opcode[CLIENTS][MAX_LINES];
  longint unsigned acq_start[CLIENTS][MAX_LINES];
  client_mask_t acq_others_seen[CLIENTS][MAX_LINES];

  bit rel_busy[CLIENTS][MAX_LINES];
  longint unsigned rel_start[CLIENTS][MAX_LINES];
  int src_line[CLIENTS][NSRC];

  // Bank-side view
  int gnt_unacked[CLIENTS][MAX_LINES];  // grants raised on D, E not yet delivered
  bit probe_open[CLIENTS][MAX_LINES];  // probe taken on B, ack not yet delivered on C
  b_opcode_e probe_open_op[CLIENTS][MAX_LINES];
  client_mask_t dir_may[MAX_LINES];  // clients the directory may list (superset)

  // Golden memory
  int golden_ver[MAX_LINES];
  beat_mask_t golden_poison[MAX_LINES];
  int l2_ver[MAX_LINES];  // newest version handed to the bank on C
  int mem_ver[MAX_LINES];  // version memory holds

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  int errors = 0;
  int max_errors = 10;
  string test_name = "none";
  int seed = 1;
  int n_grants = 0, n_grant_e = 0, n_grant_s = 0, n_grant_m = 0, n_grant_nodata = 0;
  int n_loads = 0, n_stores = 0, n_releases = 0, n_release_acks = 0, n_drops = 0;
  int n_probes = 0, n_probe_s = 0, n_probe_i = 0, n_probe_data = 0, n_crossings = 0;
  int n_writebacks = 0, n_denied = 0, n_bad = 0, n_upgrade_lost = 0;
  int n_corrupt_beats = 0;
  int n_err_kind[16];
  bit err_allowed[16];
  longint unsigned worst_wait = 0;

  task automatic fail(input string msg);
    errors++;
    $display("[%0d] FAIL %s", cycle, msg);
    if (errors >= max_errors) begin
      $display("bank_tb: too many failures, stopping");
      finish_test();
    end
  endtask

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic string lname(input int i);
    return $sformatf("line %0d (%h, set %0d)", i, line_addr[i], line_set[i]);
  endfunction

  function automatic client_mask_t bit_of(input int c);
    return client_mask_t'(1) << c;
  endfunction

  // ---------------------------------------------------------------------------
  // Fabric-side drive state (every DUT input is driven with nonblocking assignments)
  // ---------------------------------------------------------------------------
  int a_hold[CLIENTS];
  bit a_offered[CLIENTS];

  bit c_active = 0;
  int c_client = 0;
  cmsg_t c_cur;
  int c_beat = 0;
  int c_gap = 0;
  int c_rr = 0;
  longint unsigned c_stall = 0;

  bit e_drv_valid = 0;
  int e_drv_client = 0;
  int e_drv_line = 0;
  int e_rr = 0;

  bit b_prev_valid = 0;
  bit b_prev_ready = 0;
  b_msg_t b_prev_msg;

  // D receivers, one per client (its return arbiter for this bank)
  bit slot_seen[DSLOTS];
  d_hdr_t slot_hdr[DSLOTS];
  longint unsigned slot_seq[DSLOTS];
  bit slot_taken[DSLOTS];
  longint unsigned d_seq = 0;
  bit recv_active[CLIENTS];
  int recv_slot[CLIENTS];
  int recv_beat[CLIENTS];
  bit recv_ready[CLIENTS];  // value in effect this cycle (driven by NBA)
  line_data_t recv_data[CLIENTS];
  beat_mask_t recv_corrupt[CLIENTS];
  logic [DSLOTS-1:0] last_ready;  // a receiver takes this slot's last beat this cycle
  logic [DSLOTS-1:0][BEAT_W-1:0] last_beat;  // that beat's index (driven like last_ready)
  int slot_nbeats[DSLOTS];

  // done pulses with the last beat taken; built only from nonblocking-driven state
  for (genvar s = 0; s < DSLOTS; s++) begin : g_done
    assign d_out.done[s] = last_ready[s] && d_out.beat_valid[s][last_beat[s]];
  end

  // ---------------------------------------------------------------------------
  // Checks shared by several events
  // ---------------------------------------------------------------------------
  // Single writer or many readers, over the client models' states
  task automatic check_holders(input int i);
    int holders, owners;
    holders = 0;
    owners = 0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (l1_state[c][i] != MESI_I) holders++;
      if (l1_state[c][i] == MESI_E || l1_state[c][i] == MESI_M) owners++;
    end
    if (owners > 0 && holders > 1) begin
      string states;
      states = "";
      for (int c = 0; c < CLIENTS; c++) states = {states, $sformatf(" c%0d=%s", c, l1_state[c][i].name())};
      fail($sformatf("single writer broken on %s:%s", lname(i), states));
    end
  endtask

  task automatic do_store(input int c, input int i);
    golden_ver[i]++;
    golden_poison[i] = '0;
    l1_ver[c][i] = golden_ver[i];
    l1_poison[c][i] = '0;
    l1_state[c][i] = MESI_M;
    n_stores++;
    check_holders(i);
  endtask

  task automatic check_load(input int c, input int i);
    n_loads++;
    if (l1_poison[c][i] == '1) return;  // nothing readable
    if (l1_ver[c][i] != golden_ver[i])
      fail($sformatf("client %0d load of %s sees version %0d, latest is %0d", c, lname(i),
                     l1_ver[c][i], golden_ver[i]));
  endtask

  // dir_may gains a client: every open acquire of the line by another client sees it
  task automatic dir_add(input int i, input int c);
    dir_may[i] |= bit_of(c);
    for (int o = 0; o < CLIENTS; o++) begin
      if (o != c && acq_busy[o][i]) acq_others_seen[o][i] |= bit_of(c);
    end
  endtask

  // S when merged (interface specification, secondary misses): another client's AcquireS of
  // the line is open, so it may have joined this fill
  function automatic bit merge_peer(input int c, input int i);
    for (int o = 0; o < CLIENTS; o++) begin
      if (o != c && acq_busy[o][i] && acq_kind[o][i] == ACQ_S) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Client actions
  // ---------------------------------------------------------------------------
  function automatic int free_source(input int c);
    for (int s = 0; s < NSRC; s++) if (src_line[c][s] < 0) return s;
    return -1;
  endfunction

  task automatic issue_a(input int c, input int i, input acq_kind_e kind, input bit from_s,
                         input bit store, input logic [2:0] bad_opcode);
    req_t req;
    int src;
    src = free_source(c);
    src_line[c][src] = i;
    req = '0;
    case (kind)
      ACQ_S: req.kind = REQ_ACQUIRE_S;
      ACQ_M: req.kind = REQ_ACQUIRE_M;
      default: req.kind = REQ_BAD;
    endcase
    req.client = client_t'(c);
    req.source = source_t'(src);
    req.line = line_addr[i];
    req.from_s = from_s;
    req.bad_opcode = a_opcode_e'(bad_opcode);
    a_q[c].push_back(req);
    acq_busy[c][i] = 1;
    acq_kind[c][i] = kind;
    acq_from_s[c][i] = from_s;
    acq_store[c][i] = store;
    acq_taken[c][i] = 0;
    acq_raised[c][i] = 0;
    acq_src[c][i] = src;
    acq_bad_opcode[c][i] = bad_opcode;
    acq_start[c][i] = cycle;
    acq_others_seen[c][i] = dir_may[i] & ~bit_of(c);
    if (kind == ACQ_BAD) n_bad++;
  endtask

  task automatic send_c(input int c, input c_opcode_e opcode, input mesi_e param, input int i,
                        input b_opcode_e probe_op);
    cmsg_t m;
    m.opcode = opcode;
    m.param = param;
    m.line_i = line_i_t'(i);
    m.probe_op = probe_op;
    m.data = pattern(line_addr[i], l1_ver[c][i]);
    m.poison = l1_poison[c][i];
    c_q[c].push_back(m);
  endtask

  task automatic do_release(input int c, input int i);
    if (l1_state[c][i] == MESI_M) send_c(c, C_RELEASE_DATA, MESI_M, i, B_PROBE_S);
    else send_c(c, C_RELEASE, l1_state[c][i], i, B_PROBE_S);
    rel_fifo[c].push_back(i);
    rel_busy[c][i] = 1;
    rel_start[c][i] = cycle;
    l1_state[c][i] = MESI_I;
    n_releases++;
  endtask

  // Probe answers (interface specification, probe answers)
  task automatic answer_probe(input int c, input probe_t p);
    int i;
    mesi_e held;
    i = int'(p.line_i);
    held = l1_state[c][i];
    if (held == MESI_I && rel_start[c][i] >= longint'(p.arrived) && rel_start[c][i] != 0) n_crossings++;
    if (held == MESI_M) begin
      send_c(c, C_PROBE_ACK_DATA, MESI_M, i, p.opcode);
      n_probe_data++;
    end else begin
      send_c(c, C_PROBE_ACK, held, i, p.opcode);
    end
    if (p.opcode == B_PROBE_I) begin
      if (held == MESI_S && acq_busy[c][i] && acq_kind[c][i] == ACQ_M && acq_from_s[c][i])
        n_upgrade_lost++;
      l1_state[c][i] = MESI_I;
    end else if (held != MESI_I) begin
      l1_state[c][i] = MESI_S;
    end
  endtask

  // One op per cycle per client, in order; an op on a line with a transaction open waits
  task automatic client_ops(input int c);
    op_t op;
    int i;
    if (op_wait[c] > 0) begin
      op_wait[c]--;
      return;
    end
    if (op_q[c].size() == 0) return;
    op = op_q[c][0];
    i = int'(op.line_i);
    if (op.kind == OP_WAIT) begin
      op_wait[c] = int'(op.wait_cycles);
      void'(op_q[c].pop_front());
      return;
    end
    if (acq_busy[c][i] || rel_busy[c][i]) return;
    if ((op.kind == OP_RELEASE || op.kind == OP_DROP) && cycle < granted_at[c][i] + release_gap)
      return;
    if (one_per_line && (op.kind == OP_LOAD || op.kind == OP_STORE)) begin
      for (int o = 0; o < CLIENTS; o++) if (o != c && acq_busy[o][i]) return;
    end
    case (op.kind)
      OP_LOAD: begin
        if (l1_state[c][i] != MESI_I) begin
          check_load(c, i);
          void'(op_q[c].pop_front());
        end else if (free_source(c) >= 0) begin
          issue_a(c, i, ACQ_S, 0, 0, 3'd0);
          void'(op_q[c].pop_front());
        end
      end
      OP_STORE: begin
        if (l1_state[c][i] == MESI_M || l1_state[c][i] == MESI_E) begin
          do_store(c, i);
          void'(op_q[c].pop_front());
        end else if (free_source(c) >= 0) begin
          issue_a(c, i, ACQ_M, l1_state[c][i] == MESI_S, 1, 3'd1);
          void'(op_q[c].pop_front());
        end
      end
      OP_RELEASE, OP_DROP: begin
        if (l1_state[c][i] == MESI_M || (op.kind == OP_RELEASE && l1_state[c][i] != MESI_I)) begin
          do_release(c, i);
        end else if (l1_state[c][i] != MESI_I) begin
          l1_state[c][i] = MESI_I;  // silent drop of a clean line
          n_drops++;
        end
        void'(op_q[c].pop_front());
      end
      OP_BAD: begin
        if (free_source(c) >= 0) begin
          issue_a(c, i, ACQ_BAD, 0, 0, op.bad_opcode);
          void'(op_q[c].pop_front());
        end
      end
      default: void'(op_q[c].pop_front());
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Events at the bank's ports
  // ---------------------------------------------------------------------------
  task automatic sample_acand();
    if ($countones(acand.take) > 1) fail($sformatf("take %b is not one-hot", acand.take));
    for (int c = 0; c < ACAND; c++) begin
      if (acand.take[c] && !acand.valid[c]) fail($sformatf("take[%0d] without valid", c));
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (acand.valid[c] && acand.take[c]) begin
        req_t req;
        int i;
        req = a_q[c].pop_front();
        i = line_index[req.line];
        acq_taken[c][i] = 1;
        if (trace) $display("[%0d] A  take c%0d %s src %0d %s", cycle, c, req.kind.name(), req.source, lname(i));
        a_offered[c] = 0;
        a_hold[c] = rand_range(0, a_hold_max);
      end
    end
  endtask

  task automatic deliver_c(input int c, input cmsg_t m);
    int i, version;
    i = int'(m.line_i);
    if (trace) $display("[%0d] C  c%0d %s param %s %s", cycle, c, m.opcode.name(), m.param.name(), lname(i));
    case (m.opcode)
      C_PROBE_ACK, C_PROBE_ACK_DATA: begin
        probe_open[c][i] = 0;
        if (m.probe_op == B_PROBE_I || m.param == MESI_I) dir_may[i] &= ~bit_of(c);
      end
      default: dir_may[i] &= ~bit_of(c);
    endcase
    if (m.opcode == C_PROBE_ACK_DATA || m.opcode == C_RELEASE_DATA) begin
      version = decode_version(line_addr[i], m.data, m.poison);
      if (version > l2_ver[i]) l2_ver[i] = version;
    end
  endtask

  task automatic sample_c();
    if (c_in.valid && !c_in.ready) begin
      c_stall++;
      if (c_stall == c_stall_max) fail($sformatf("C beat not taken for %0d cycles", c_stall));
    end else begin
      c_stall = 0;
    end
    if (c_in.valid && c_in.ready) begin
      if (c_beat == ((c_cur.opcode == C_PROBE_ACK_DATA || c_cur.opcode == C_RELEASE_DATA) ?
                     BEATS - 1 : 0)) begin
        deliver_c(c_client, c_cur);
        c_active = 0;
      end else begin
        c_beat++;
        if (chance(c_gap_pct)) c_gap = rand_range(1, 3);
      end
    end
  endtask

  task automatic check_b();
    bit first;
    int i;
    first = !(b_prev_valid && !b_prev_ready);
    if (b_out.valid) begin
      if (!first && b_out.msg != b_prev_msg) fail("B payload changed while valid");
      if (!line_index.exists(b_out.msg.line)) begin
        fail($sformatf("probe of line %h, not a line of this test", b_out.msg.line));
      end else begin
        i = line_index[b_out.msg.line];
        if (first) begin
          if (b_out.msg.targets == '0) fail($sformatf("probe of %s with no target", lname(i)));
          for (int t = 0; t < CLIENTS; t++) begin
            if (b_out.msg.targets[t]) begin
              if (gnt_unacked[t][i] != 0)
                fail($sformatf("%s to client %0d for %s while its grant is not acknowledged (H2)",
                               b_out.msg.opcode.name(), t, lname(i)));
              if (probe_open[t][i])
                fail($sformatf("second probe of %s to client %0d while one is open (H2)",
                               lname(i), t));
            end
          end
        end
        if (b_out.ready) begin
          if (trace) $display("[%0d] B  %s targets %b %s", cycle, b_out.msg.opcode.name(), b_out.msg.targets, lname(i));
          for (int t = 0; t < CLIENTS; t++) begin
            if (b_out.msg.targets[t]) begin
              probe_t p;
              p.opcode = b_out.msg.opcode;
              p.line_i = line_i_t'(i);
              p.arrived = 64'(cycle);
              p.ready_at = 64'(cycle + longint'(rand_range(0, probe_delay_max)));
              probe_q[t].push_back(p);
              probe_open[t][i] = 1;
              probe_open_op[t][i] = b_out.msg.opcode;
              n_probes++;
              if (b_out.msg.opcode == B_PROBE_S) n_probe_s++;
              else n_probe_i++;
            end
          end
        end
      end
    end else if (!first) begin
      fail("B valid dropped before ready");
    end
    b_prev_valid = b_out.valid;
    b_prev_ready = b_out.ready;
    b_prev_msg = b_out.msg;
  endtask

  task automatic sample_e();
    if (e_drv_valid) begin
      if (trace) $display("[%0d] E  c%0d entry %0d %s", cycle, e_drv_client, e_in.entry, lname(e_drv_line));
      if (gnt_unacked[e_drv_client][e_drv_line] > 0) gnt_unacked[e_drv_client][e_drv_line]--;
      e_drv_valid = 0;
    end
  endtask

  // A D message's header first seen: a grant starts here (H2 and directory bookkeeping)
  task automatic d_raised(input int s);
    d_hdr_t h;
    int c, i;
    h = d_out.hdr[s];
    c = int'(h.client);
    if (trace) $display("[%0d] D  raise slot %0d c%0d %s param %s src %0d sink %h denied %0d", cycle, s, c,
                        h.opcode.name(), h.param.name(), h.source, h.sink, h.denied);
    if (c >= CLIENTS) begin
      fail($sformatf("D slot %0d for client %0d", s, c));
      return;
    end
    if (h.opcode == D_RELEASE_ACK) return;
    i = src_line[c][h.source];
    if (i < 0) begin
      fail($sformatf("D %s to client %0d source %0d, which has no outstanding A", h.opcode.name(),
                     c, h.source));
      return;
    end
    if (!acq_taken[c][i]) fail($sformatf("D %s to client %0d for %s before its A was taken",
                                         h.opcode.name(), c, lname(i)));
    if (acq_raised[c][i])
      fail($sformatf("second D for client %0d source %0d (%s)", c, h.source, lname(i)));
    acq_raised[c][i] = 1;
    if (!h.denied && acq_kind[c][i] != ACQ_BAD &&
        (h.opcode == D_GRANT_DATA || h.opcode == D_GRANT)) begin
      gnt_unacked[c][i]++;
      dir_add(i, c);
    end
  endtask

  task automatic got_release_ack(input int c, input d_hdr_t h);
    int i;
    n_release_acks++;
    if (h.param != MESI_I || h.denied)
      fail($sformatf("ReleaseAck to client %0d with param %0d denied %0d", c, h.param, h.denied));
    if (h.sink != sink_t'({bank_id, GACK_ID_W'(0)}))
      fail($sformatf("ReleaseAck to client %0d with sink %h, expected {bank %0d, 0}", c, h.sink,
                     bank_id));
    if (rel_fifo[c].size() == 0) begin
      fail($sformatf("ReleaseAck to client %0d with no Release outstanding", c));
      return;
    end
    i = rel_fifo[c].pop_front();
    rel_busy[c][i] = 0;
  endtask

  task automatic got_grant(input int c, input d_hdr_t h, input line_data_t data,
                           input beat_mask_t corrupt);
    int i, version;
    acq_kind_e kind;
    i = src_line[c][h.source];
    if (i < 0) return;  // reported when raised
    kind = acq_kind[c][i];
    src_line[c][h.source] = -1;
    acq_busy[c][i] = 0;
    if (cycle - acq_start[c][i] > worst_wait) worst_wait = cycle - acq_start[c][i];

    if (kind == ACQ_BAD) begin
      d_opcode_e want;
      want = (acq_bad_opcode[c][i] == 3'(A_ATOMIC)) ? D_ATOMIC_ACK : D_GRANT;
      if (!h.denied || h.opcode != want || h.param != MESI_I)
        fail($sformatf("bad A (opcode %0d) from client %0d answered %s param %0d denied %0d, expected %s denied",
                       acq_bad_opcode[c][i], c, h.opcode.name(), h.param, h.denied, want.name()));
      else n_denied++;
      return;
    end
    if (h.denied) begin
      fail($sformatf("%s of %s by client %0d denied", kind.name(), lname(i), c));
      return;
    end
    if (h.opcode != D_GRANT_DATA && h.opcode != D_GRANT) begin
      fail($sformatf("%s of %s by client %0d answered %s", kind.name(), lname(i), c,
                     h.opcode.name()));
      return;
    end
    if (BANK_BITS > 0 && (h.sink >> GACK_ID_W) != SINK_W'(bank_id))
      fail($sformatf("grant sink %h does not name bank %0d", h.sink, bank_id));
    n_grants++;

    // Cap (interface specification, grants by directory state)
    if (kind == ACQ_S) begin
      if (h.opcode != D_GRANT_DATA || !(h.param == MESI_S || h.param == MESI_E))
        fail($sformatf("AcquireS of %s by client %0d answered %s cap %s", lname(i), c,
                       h.opcode.name(), h.param.name()));
      else if (h.param == MESI_S && acq_others_seen[c][i] == '0 && !merge_peer(c, i))
        fail($sformatf("AcquireS of %s by client %0d granted S though no other client held it: expected E",
                       lname(i), c));
    end else begin
      if (h.param != MESI_M)
        fail($sformatf("AcquireM of %s by client %0d granted cap %s", lname(i), c, h.param.name()));
      if (h.opcode == D_GRANT && !(acq_from_s[c][i] && l1_state[c][i] == MESI_S))
        fail($sformatf("dataless Grant to client %0d for %s, which is no longer a sharer (H5)", c,
                       lname(i)));
      if (h.opcode == D_GRANT_DATA && acq_from_s[c][i] && l1_state[c][i] == MESI_S)
        fail($sformatf("GrantData to client %0d for %s although it is still a sharer: expected Grant",
                       c, lname(i)));
    end

    // Data
    if (h.opcode == D_GRANT_DATA) begin
      version = decode_version(line_addr[i], data, corrupt);
      n_corrupt_beats += $countones(corrupt);
      if (corrupt != golden_poison[i])
        fail($sformatf("GrantData of %s to client %0d with corrupt beats %b, expected %b", lname(i),
                       c, corrupt, golden_poison[i]));
      if (version == VERSION_BAD)
        fail($sformatf("GrantData of %s to client %0d holds data of no version of the line",
                       lname(i), c));
      else if (version != VERSION_NONE && version != golden_ver[i])
        fail($sformatf("GrantData of %s to client %0d holds version %0d, latest is %0d", lname(i),
                       c, version, golden_ver[i]));
      l1_ver[c][i] = golden_ver[i];
      l1_poison[c][i] = corrupt;
      n_grant_e += (h.param == MESI_E);
      n_grant_s += (h.param == MESI_S);
      n_grant_m += (h.param == MESI_M);
    end else begin
      n_grant_nodata++;
      if (l1_ver[c][i] != golden_ver[i])
        fail($sformatf("Grant to client %0d for %s, whose copy is version %0d, latest %0d", c,
                       lname(i), l1_ver[c][i], golden_ver[i]));
    end
    l1_state[c][i] = h.param;
    granted_at[c][i] = cycle;
    check_holders(i);
    if (acq_store[c][i] && h.param == MESI_M) do_store(c, i);
    else if (kind == ACQ_S) check_load(c, i);

    begin
      epend_t e;
      e.entry = gack_id_t'(h.sink);
      e.line_i = line_i_t'(i);
      e.ready_at = 64'(cycle + longint'(rand_range(0, e_delay_max)));
      e_q[c].push_back(e);
    end
  endtask

  task automatic sample_d();
    bit freed[DSLOTS];
    for (int s = 0; s < DSLOTS; s++) freed[s] = 0;
    // beats taken this edge
    for (int c = 0; c < CLIENTS; c++) begin
      if (recv_active[c] && recv_ready[c]) begin
        int s, nb;
        s = recv_slot[c];
        nb = slot_nbeats[s];
        if (d_out.beat_valid[s][recv_beat[c]]) begin
          recv_data[c][recv_beat[c]*DATA_BITS+:DATA_BITS] = d_out.data[s][recv_beat[c]];
          recv_corrupt[c][recv_beat[c]] = d_out.corrupt[s][recv_beat[c]];
          if (recv_beat[c] == nb - 1) begin
            if (trace) $display("[%0d] D  done slot %0d c%0d %s corrupt %b", cycle, s, c, slot_hdr[s].opcode.name(), recv_corrupt[c]);
            if (!d_out.done[s]) fail("internal: done low with the last beat");
            recv_active[c] = 0;
            slot_seen[s] = 0;
            slot_taken[s] = 0;
            freed[s] = 1;
            if (slot_hdr[s].opcode == D_RELEASE_ACK) got_release_ack(c, slot_hdr[s]);
            else got_grant(c, slot_hdr[s], recv_data[c], nb == 1 ? '0 : recv_corrupt[c]);
          end else begin
            recv_beat[c]++;
          end
        end
      end
    end
    // slot state
    for (int s = 0; s < DSLOTS; s++) begin
      if (slot_seen[s]) begin
        if (!d_out.valid[s]) fail($sformatf("D slot %0d valid dropped before done", s));
        else if (d_out.hdr[s] != slot_hdr[s]) fail($sformatf("D slot %0d header changed", s));
      end else if (d_out.valid[s] && !freed[s]) begin
        slot_seen[s] = 1;
        slot_taken[s] = 0;
        slot_hdr[s] = d_out.hdr[s];
        slot_seq[s] = d_seq++;
        slot_nbeats[s] = d_beats(d_out.hdr[s].opcode);
        d_raised(s);
      end
    end
    // idle receivers take the oldest slot addressed to them
    for (int c = 0; c < CLIENTS; c++) begin
      if (!recv_active[c]) begin
        int pick;
        pick = -1;
        for (int s = 0; s < DSLOTS; s++) begin
          if (slot_seen[s] && !slot_taken[s] && int'(slot_hdr[s].client) == c &&
              (pick < 0 || slot_seq[s] < slot_seq[pick]))
            pick = s;
        end
        if (pick >= 0) begin
          recv_active[c] = 1;
          recv_slot[c] = pick;
          recv_beat[c] = 0;
          recv_corrupt[c] = '0;
          slot_taken[pick] = 1;
        end
      end
    end
  endtask

  // A fill from memory makes the line's latest value what memory returns, poison included
  task automatic track_reads();
    while (u_mem.read_log.size() != 0) begin
      read_rec_t r;
      r = u_mem.read_log.pop_front();
      if (line_index.exists(r.line)) golden_poison[line_index[r.line]] = r.corrupt;
    end
  endtask

  // Writebacks seen by the memory model
  task automatic check_writes();
    while (u_mem.done_writes.size() != 0) begin
      write_rec_t w;
      int i, version;
      w = u_mem.done_writes.pop_front();
      n_writebacks++;
      if (!line_index.exists(w.line)) begin
        fail($sformatf("writeback of line %h, not a line of this test", w.line));
        continue;
      end
      i = line_index[w.line];
      version = decode_version(w.line, w.data, w.poison);
      if (version == VERSION_BAD) begin
        fail($sformatf("writeback of %s holds data of no version of the line", lname(i)));
      end else if (version != VERSION_NONE) begin
        if (version > l2_ver[i] && version > mem_ver[i])
          fail($sformatf("writeback of %s holds version %0d, never given to the bank (newest %0d)",
                         lname(i), version, l2_ver[i]));
        if (version < mem_ver[i])
          fail($sformatf("writeback of %s holds version %0d, older than memory's %0d", lname(i),
                         version, mem_ver[i]));
        mem_ver[i] = version;
      end
      if (w.poison != golden_poison[i] && version == golden_ver[i])
        fail($sformatf("writeback of %s with poison %b, expected %b", lname(i), w.poison,
                       golden_poison[i]));
    end
  endtask

  task automatic check_errors();
    for (int k = 0; k < BANK_ERR_SRCS; k++) begin
      if (err[k].valid) begin
        n_err_kind[err[k].kind]++;
        if (trace) $display("[%0d] ERR src %0d %s client %0d line %h", cycle, k, err[k].kind.name(), err[k].client, err[k].line);
        if (!err_allowed[err[k].kind])
          fail($sformatf("unexpected error report %s from source %0d (client %0d, line %h)",
                         err[k].kind.name(), k, err[k].client, err[k].line));
      end
    end
  endtask

  task automatic check_ages();
    for (int c = 0; c < CLIENTS; c++) begin
      for (int i = 0; i < n_lines; i++) begin
        if (acq_busy[c][i] && cycle - acq_start[c][i] == max_wait) begin
          fail($sformatf("client %0d %s of %s unanswered after %0d cycles (taken %0d)", c,
                         acq_kind[c][i].name(), lname(i), max_wait, acq_taken[c][i]));
          dump_open();  // a hang does not recover: stop here
          finish_test();
        end
        if (rel_busy[c][i] && cycle - rel_start[c][i] == max_wait)
          fail($sformatf("client %0d Release of %s unacknowledged after %0d cycles", c, lname(i),
                         max_wait));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-cycle driver
  // ---------------------------------------------------------------------------
  task automatic drive();
    // A candidates: client c's oldest A, held until taken
    for (int c = 0; c < CLIENTS; c++) begin
      if (!a_offered[c] && a_q[c].size() != 0) begin
        if (a_hold[c] > 0) a_hold[c]--;
        else a_offered[c] = 1;
      end
      acand.valid[c] <= a_offered[c];
      acand.req[c] <= a_offered[c] ? a_q[c][0] : '0;
    end
    acand.valid[CLIENTS] <= 1'b0;
    acand.req[CLIENTS] <= '0;

    // C: one message at a time, beats together, per-client order
    if (!c_active) begin
      for (int k = 0; k < CLIENTS; k++) begin
        int c;
        c = (c_rr + k) % CLIENTS;
        if (c_q[c].size() != 0) begin
          c_cur = c_q[c].pop_front();
          c_client = c;
          c_beat = 0;
          c_active = 1;
          c_rr = (c + 1) % CLIENTS;
          break;
        end
      end
    end
    if (c_gap > 0) begin
      c_gap--;
      c_in.valid <= 1'b0;
    end else begin
      c_in.valid <= c_active;
    end
    c_in.hdr.opcode <= c_cur.opcode;
    c_in.hdr.param <= c_cur.param;
    c_in.hdr.client <= client_t'(c_client);
    c_in.hdr.line <= line_addr[c_cur.line_i];
    c_in.data <= beat_of(c_cur.data, c_beat);
    c_in.corrupt <= c_cur.poison[c_beat] &&
        (c_cur.opcode == C_PROBE_ACK_DATA || c_cur.opcode == C_RELEASE_DATA);
    c_in.last <= (c_cur.opcode == C_PROBE_ACK_DATA || c_cur.opcode == C_RELEASE_DATA) ?
        (c_beat == BEATS - 1) : 1'b1;

    // E: one a cycle, round-robin over clients
    e_drv_valid = 0;
    for (int k = 0; k < CLIENTS; k++) begin
      int c;
      c = (e_rr + k) % CLIENTS;
      if (e_q[c].size() != 0 && e_q[c][0].ready_at <= 64'(cycle)) begin
        epend_t e;
        e = e_q[c].pop_front();
        e_drv_valid = 1;
        e_drv_client = c;
        e_drv_line = int'(e.line_i);
        e_in.client <= client_t'(c);
        e_in.entry <= e.entry;
        e_rr = (c + 1) % CLIENTS;
        break;
      end
    end
    e_in.valid <= e_drv_valid;

    b_out.ready <= chance(b_ready_pct);

    // D receivers
    for (int s = 0; s < DSLOTS; s++) begin
      last_ready[s] <= 1'b0;
      last_beat[s] <= BEAT_W'(slot_nbeats[s] - 1);
    end
    for (int c = 0; c < CLIENTS; c++) begin
      bit ready;
      ready = recv_active[c] && chance(d_ready_pct);
      recv_ready[c] <= ready;
      if (ready && recv_beat[c] == slot_nbeats[recv_slot[c]] - 1) last_ready[recv_slot[c]] <= 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      acand.valid <= '0;
      acand.req <= '0;
      c_in.valid <= 1'b0;
      c_in.hdr <= '0;
      c_in.data <= '0;
      c_in.corrupt <= 1'b0;
      c_in.last <= 1'b0;
      e_in.valid <= 1'b0;
      e_in.client <= '0;
      e_in.entry <= '0;
      b_out.ready <= 1'b0;
      last_ready <= '0;
      last_beat <= '0;
      for (int c = 0; c < CLIENTS; c++) recv_ready[c] <= 1'b0;
    end else begin
      cycle++;
      // order matters: a grant raised, a probe presented and an ack or E delivered at the
      // same edge count as simultaneous (the bank could not have seen the ack or E)
      sample_acand();
      sample_d();
      check_b();
      sample_c();
      sample_e();
      track_reads();
      check_writes();
      check_errors();
      check_ages();
      for (int c = 0; c < CLIENTS; c++) begin
        if (probe_q[c].size() != 0 && probe_q[c][0].ready_at <= 64'(cycle) && !probe_hold[c])
          answer_probe(c, probe_q[c].pop_front());
        client_ops(c);
      end
      random_ops();
      drive();
    end
  end

  // ---------------------------------------------------------------------------
  // Random traffic generator (enabled by random tests)
  // ---------------------------------------------------------------------------
  bit rnd_on = 0;
  int rnd_ops_left = 0;
  int rnd_lines = 0;  // pick from lines 0..rnd_lines-1
  int rnd_hot_lines = 0;  // half of the ops go to lines 0..rnd_hot_lines-1
  int rnd_pct_load = 40, rnd_pct_store = 30, rnd_pct_release = 12, rnd_pct_drop = 12;
  int rnd_pct_bad = 1;
  int rnd_pct_wait = 5;

  task automatic random_ops();
    if (!rnd_on) return;
    for (int c = 0; c < CLIENTS; c++) begin
      if (rnd_ops_left > 0 && op_q[c].size() < 2) begin
        op_t op;
        int roll;
        op = '0;
        op.line_i = line_i_t'((rnd_hot_lines > 0 && chance(50)) ? $urandom % rnd_hot_lines :
                              $urandom % rnd_lines);
        roll = int'($urandom % 100);
        if (roll < rnd_pct_load) op.kind = OP_LOAD;
        else if (roll < rnd_pct_load + rnd_pct_store) op.kind = OP_STORE;
        else if (roll < rnd_pct_load + rnd_pct_store + rnd_pct_release) op.kind = OP_RELEASE;
        else if (roll < rnd_pct_load + rnd_pct_store + rnd_pct_release + rnd_pct_drop)
          op.kind = OP_DROP;
        else if (roll < rnd_pct_load + rnd_pct_store + rnd_pct_release + rnd_pct_drop + rnd_pct_bad)
        begin
          op.kind = OP_BAD;
          op.bad_opcode = chance(50) ? 3'(A_ATOMIC) : 3'(3 + $urandom % 5);
        end else begin
          op.kind = OP_WAIT;
          op.wait_cycles = 16'(rand_range(1, 30));
        end
        op_q[c].push_back(op);
        rnd_ops_left--;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test support
  // ---------------------------------------------------------------------------
  task automatic push_op(input int c, input op_kind_e kind, input int i);
    op_t op;
    op = '0;
    op.kind = kind;
    op.line_i = line_i_t'(i);
    op_q[c].push_back(op);
  endtask

  task automatic push_bad(input int c, input int i, input logic [2:0] bad_opcode);
    op_t op;
    op = '0;
    op.kind = OP_BAD;
    op.line_i = line_i_t'(i);
    op.bad_opcode = bad_opcode;
    op_q[c].push_back(op);
  endtask

  task automatic push_wait(input int c, input int cycles);
    op_t op;
    op = '0;
    op.kind = OP_WAIT;
    op.wait_cycles = 16'(cycles);
    op_q[c].push_back(op);
  endtask

  function automatic bit quiet();
    if (c_active || e_drv_valid || rnd_ops_left > 0) return 0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (op_q[c].size() != 0 || a_q[c].size() != 0 || c_q[c].size() != 0 ||
          probe_q[c].size() != 0 || e_q[c].size() != 0 || rel_fifo[c].size() != 0 ||
          recv_active[c] || op_wait[c] != 0)
        return 0;
      for (int s = 0; s < NSRC; s++) if (src_line[c][s] >= 0) return 0;
    end
    for (int s = 0; s < DSLOTS; s++) if (slot_seen[s]) return 0;
    if (b_out.valid) return 0;
    return u_mem.idle();
  endfunction

  // Wait until every transaction is finished and nothing moved for a while
  task automatic wait_quiet(input int settle = 50);
    int still;
    still = 0;
    while (still < settle) begin
      @(posedge clk);
      if (quiet()) still++;
      else still = 0;
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic int holder_count(input int i);
    int n;
    n = 0;
    for (int c = 0; c < CLIENTS; c++) if (l1_state[c][i] != MESI_I) n++;
    return n;
  endfunction

  function automatic int line_at(input int set_k, input int tag_k);
    return set_k * (pool_lines / USED_SETS) + tag_k;
  endfunction

  // Pool: USED_SETS sets x tags_per_set lines; line_at(set_k, tag_k) indexes it
  task automatic make_pool(input int tags_per_set);
    used_set[0] = 1;
    used_set[1] = 2;
    used_set[2] = (SETS > 8) ? 7 : 3;
    for (int k = 0; k < USED_SETS; k++) begin
      for (int t = 0; t < tags_per_set; t++) void'(add_line(used_set[k], t + 1));
    end
    pool_lines = n_lines;
  endtask

  // Release every line, then read fresh lines through each set until its old lines are
  // evicted, then every pool line must hold its latest version in memory or, if still
  // resident, on a re-read
  task automatic final_check();
    int resident, lost, first_flush;
    rnd_on = 0;
    wait_quiet();
    for (int c = 0; c < CLIENTS; c++)
      for (int i = 0; i < n_lines; i++) if (l1_state[c][i] != MESI_I) push_op(c, OP_RELEASE, i);
    wait_quiet();
    for (int round = 0; round < 2; round++) begin
      first_flush = n_lines;
      for (int k = 0; k < USED_SETS; k++) begin
        for (int t = 0; t < WAYS + 2; t++) begin
          int i;
          i = add_line(used_set[k], flush_tag_next++);
          push_op(0, OP_LOAD, i);
          push_op(0, OP_RELEASE, i);
        end
      end
      wait_quiet(200);
    end
    resident = 0;
    lost = 0;
    for (int i = 0; i < pool_lines; i++) begin
      int version;
      version = decode_version(line_addr[i], u_mem.read_line(line_addr[i]),
                               u_mem.read_poison(line_addr[i]) | golden_poison[i]);
      if (version != golden_ver[i] && !(version == VERSION_NONE)) begin
        resident++;
        push_op(0, OP_LOAD, i);  // got_grant checks the data
        push_op(0, OP_RELEASE, i);
      end
    end
    wait_quiet(100);
    $display("bank_tb: final check: %0d of %0d lines still resident after the flush, re-read",
             resident, pool_lines);
  endtask

  task automatic report();
    $display("bank_tb: %0d cycles; grants %0d (E %0d S %0d M %0d, dataless %0d), loads %0d, stores %0d",
             cycle, n_grants, n_grant_e, n_grant_s, n_grant_m, n_grant_nodata, n_loads, n_stores);
    $display("bank_tb: releases %0d acked %0d, drops %0d, probes %0d (S %0d I %0d, data %0d), crossings %0d, lost upgrades %0d",
             n_releases, n_release_acks, n_drops, n_probes, n_probe_s, n_probe_i, n_probe_data,
             n_crossings, n_upgrade_lost);
    $display("bank_tb: memory reads %0d writes %0d; bad A %0d denied %0d; corrupt beats %0d; worst wait %0d",
             u_mem.reads, u_mem.writes, n_bad, n_denied, n_corrupt_beats, worst_wait);
  endtask

  task automatic finish_test();
    int total;
    total = errors + u_mem.errors;
    report();
    if (total == 0) begin
      $display("bank_tb: TEST %s seed %0d PASSED", test_name, seed);
      $finish;
    end else begin
      $display("bank_tb: TEST %s seed %0d FAILED (%0d failures)", test_name, seed, total);
      $fatal(1, "test failed");
    end
  endtask

  `include "bank_tests.svh"
  `include "bank_cmo_tests.svh"

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  longint unsigned cycle_limit = 200000;

  initial begin
    int bank_arg;
    bit cmo_test_found;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($value$plusargs("release_gap=%d", release_gap));
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    one_per_line = $test$plusargs("one_per_line");
    void'($value$plusargs("dbg_from=%d", dbg_from));
    void'($value$plusargs("dbg_to=%d", dbg_to));
    if ($value$plusargs("bank=%d", bank_arg)) bank_id = bank_t'(bank_arg);
    else bank_id = bank_t'(BANKS - 1);
    void'($urandom(seed));
    for (int c = 0; c < CLIENTS; c++) begin
      for (int s = 0; s < NSRC; s++) src_line[c][s] = -1;
      for (int i = 0; i < MAX_LINES; i++) l1_state[c][i] = MESI_I;
      recv_active[c] = 0;
      a_hold[c] = 0;
      a_offered[c] = 0;
      op_wait[c] = 0;
      probe_hold[c] = 0;
    end
    for (int s = 0; s < DSLOTS; s++) begin
      slot_seen[s] = 0;
      slot_nbeats[s] = 1;
    end
    for (int k = 0; k < 16; k++) begin
      err_allowed[k] = 0;
      n_err_kind[k] = 0;
    end
    cfg = '0;
    for (int c = 0; c < CLIENTS; c++) cfg.part_mask[c] = '1;
    cfg.pf_threshold = 6'd4;
    $display("bank_tb: test %s seed %0d, CLIENTS %0d BANKS %0d WAYS %0d SETS %0d MSHRS %0d BEATS %0d, bank %0d",
             test_name, seed, CLIENTS, BANKS, WAYS, SETS, MSHRS, BEATS, bank_id);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;  // nonblocking: every flop sees reset end at the same edge
    while (!bank_ready) begin
      @(posedge clk);
      if (cycle > 100000) begin
        fail("ready_o never rose");
        finish_test();
      end
    end
    run_cmo_test(test_name, cmo_test_found);
    if (!cmo_test_found) run_test(test_name);
    final_check();
    finish_test();
  end

  int dbg_from = -1, dbg_to = -1;
  always @(posedge clk) begin
    if (int'(cycle) >= dbg_from && int'(cycle) <= dbg_to)
      $display("[%0d] dbg valid %b beat_valid %b done %b r_valid %b r_ready %b r_tag %h/%h r_last %b",
               cycle, d_out.valid, d_out.beat_valid, d_out.done, mem.r_valid, mem.r_ready,
               mem.r_tag[0], mem.r_tag[1], mem.r_last);
  end
  always @(posedge clk) begin
    if (cycle == cycle_limit) begin
      fail($sformatf("watchdog: test still running after %0d cycles", cycle_limit));
      dump_open();
      finish_test();
    end
  end

  task automatic dump_open();
    for (int c = 0; c < CLIENTS; c++) begin
      for (int i = 0; i < n_lines; i++) begin
        if (acq_busy[c][i])
          $display("  open: client %0d %s of %s since %0d, taken %0d, D raised %0d", c,
                   acq_kind[c][i].name(), lname(i), acq_start[c][i], acq_taken[c][i],
                   acq_raised[c][i]);
        if (rel_busy[c][i])
          $display("  open: client %0d Release of %s since %0d", c, lname(i), rel_start[c][i]);
        if (probe_open[c][i]) $display("  open: probe of %s to client %0d", lname(i), c);
      end
    end
  endtask

endmodule
