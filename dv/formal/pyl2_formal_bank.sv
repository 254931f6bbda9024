// Formal harness around one pyl2_bank: two client models that keep the client rules of the
// interface specification (section 3.4), a fabric that delivers D oldest first and serializes C
// and E, and a memory that answers within a bound. Free inputs choose every client and memory move.

module pyl2_formal_bank
  import pyl2_pkg::*;
#(
    parameter int unsigned MEM_WAIT = 4,  // memory: an idle port serves a waiting beat or B within this
    parameter int unsigned CLIENT_WAIT = 4,  // client: probe answer, E, D ready and B ready within this
    parameter int unsigned DONE_BOUND = 48,  // every accepted A gets its D, every Release its ReleaseAck
    parameter int unsigned A_BUDGET = 0,  // A messages per client in a trace, 1..7 (0: no limit)
    parameter int unsigned C_BUDGET = 0,  // voluntary releases per client in a trace (0: no limit)
    // cut for deep BMC: from this cycle on the last client sends no new A or Release (0: never)
    parameter int unsigned QUIET_AFTER = 0,
    parameter int unsigned LINES_USED = 4,  // lines the clients may request, from line 0
    parameter bit ATOMICS = 1'b1,  // clients may send Atomic
    parameter bit COVER_DEEP = 1'b0,  // also the covers of flows past about 20 cycles
    parameter bit INCLUSION = 1'b1,  // check directory_includes_holders
    parameter int unsigned REACH = 0,  // 1, 2: refill covers as an assertion (failure = cover hit)
    parameter bit CMO_OPS = 1'b0,  // maintenance operations by address, as the engine sends them
    // four lines: three in set 0, so two ways must evict, and one in set 1
    localparam int unsigned LINES = 4,
    localparam int unsigned LINE_ID_W = 2,
    localparam int unsigned MEM_TABLE = MSHRS,  // reads, and writes, in flight at most
    localparam int unsigned MEM_TABLE_W = $clog2(MEM_TABLE)
) (
    input logic clk_i,

    // client moves, one set per client
    input logic [  CLIENTS-1:0]                a_new,          // send an A
    input logic [  CLIENTS-1:0][LINE_ID_W-1:0] a_new_line,
    input logic [  CLIENTS-1:0][          1:0] a_new_kind,     // acq_kind_e
    input logic                                silent,         // one silent move a cycle (C8)
    input logic                                silent_dirty,   // 1 E to M, 0 drop of a clean line
    input logic [ CLIENT_W-1:0]                silent_client,
    input logic [LINE_ID_W-1:0]                silent_line,
    input logic [  CLIENTS-1:0]                d_ready,

    // C channel: the next message the fabric passes to the bank
    input logic                 c_pick,
    input logic [ CLIENT_W-1:0] c_pick_client,
    input logic [LINE_ID_W-1:0] c_pick_line,
    input logic                 c_pick_release, // 1 voluntary release, 0 probe answer

    // E channel
    input logic e_pick,  // send the first owed E now

    input logic b_ready,

    // memory
    input logic                 rd_ready,
    input logic                 wr_ready,
    input logic                 w_ready,
    input logic [MEM_PORTS-1:0] r_pick,    // the port presents its first waiting beat now
    input logic [MEM_PORTS-1:0] b_pick,    // the port answers its first finished write now

    // maintenance engine (CMO_OPS): the next operation by address
    input logic                 cmo_new = 1'b0,
    input logic [LINE_ID_W-1:0] cmo_new_line = '0,
    input logic [          1:0] cmo_new_kind = '0  // cmo_op_e
);
  localparam int unsigned AGE_W = 8;  // DONE_BOUND up to 255
  typedef logic [LINE_ID_W-1:0] line_id_t;
  typedef logic [AGE_W-1:0] age_t;

  typedef enum logic [1:0] {
    ACQ_S   = 2'd0,  // AcquireS
    ACQ_MI  = 2'd1,  // AcquireM fromI
    ACQ_MS  = 2'd2,  // AcquireM fromS
    ACQ_AMO = 2'd3   // Atomic ADD.D at offset 0
  } acq_kind_e;

  function automatic line_t line_addr(input line_id_t id);
    tag_t tag;
    set_t set;
    tag = (id == 2'd3) ? tag_t'(0) : tag_t'(id);
    set = (id == 2'd3) ? set_t'(1) : set_t'(0);
    return line_of_tag(bank_t'(0), tag, set);
  endfunction

  function automatic logic line_known(input line_t line);
    logic known = 1'b0;
    for (int l = 0; l < LINES; l++) if (line == line_addr(line_id_t'(l))) known = 1'b1;
    return known;
  endfunction

  function automatic line_id_t line_id(input line_t line);
    line_id_t id = '0;
    for (int l = 0; l < LINES; l++) if (line == line_addr(line_id_t'(l))) id = line_id_t'(l);
    return id;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset: low in the first cycle only
  // ---------------------------------------------------------------------------
  logic out_of_reset_q = 1'b0;
  logic rst_ni;
  always_ff @(posedge clk_i) out_of_reset_q <= 1'b1;
  assign rst_ni = out_of_reset_q;

  localparam int unsigned CYCLE_W = 7;
  logic [CYCLE_W-1:0] cycle_q;  // cycles since reset, saturating
  logic quiet;  // the last client sends no new A or Release
  always_ff @(posedge clk_i) begin
    if (!rst_ni) cycle_q <= '0;
    else if (cycle_q != '1) cycle_q <= cycle_q + 1'b1;
  end
  assign quiet = (QUIET_AFTER != 0) && (32'(cycle_q) >= QUIET_AFTER);

  // ---------------------------------------------------------------------------
  // Bank
  // ---------------------------------------------------------------------------
  pyl2_acand_if acand ();
  pyl2_c_if c_in ();
  pyl2_e_if e_in ();
  pyl2_b_if b_out ();
  pyl2_dslot_if #(.SLOTS(DSLOTS)) d_out ();
  pyl2_mem_if mem ();
  pyl2_dma_if dma ();  // no DMA requests in the harness

  assign dma.req_valid = 1'b0;
  assign dma.req = '0;
  assign dma.wr_data = '0;
  assign dma.wr_strb = '0;

  cfg_t cfg;
  evt_t evt;
  err_rpt_t [BANK_ERR_SRCS-1:0] err;
  logic bank_ready;
  logic injected;

  always_comb begin
    cfg = '0;
    for (int c = 0; c < CLIENTS; c++) cfg.part_mask[c] = '1;
    cfg.pf_threshold = 6'(MSHRS);
  end

  // Maintenance operations by address, as pyl2_cmo issues them: an offer held until S0 takes
  // it, at most max(MSHRS / 2, 1) in flight, each ended by the bank's done
  localparam int unsigned CMO_LIMIT = (MSHRS / 2 > 1) ? MSHRS / 2 : 1;
  logic cmo_offer_q;
  req_t cmo_req_q;
  logic [2:0] cmo_inflight_q;
  logic [1:0] cmo_done_q;
  logic cmo_valid;
  logic cmo_take;
  logic [1:0] cmo_done;
  assign cmo_valid = CMO_OPS && cmo_offer_q && (32'(cmo_inflight_q) < CMO_LIMIT);
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmo_offer_q <= 1'b0;
      cmo_req_q <= '0;
      cmo_inflight_q <= '0;
      cmo_done_q <= '0;
    end else begin
      cmo_done_q <= cmo_done;
      cmo_inflight_q <= cmo_inflight_q + 3'(cmo_take) - 3'(cmo_done_q[0]) - 3'(cmo_done_q[1]);
      if (cmo_take) cmo_offer_q <= 1'b0;
      if ((!cmo_offer_q || cmo_take) && CMO_OPS && cmo_new && (32'(cmo_new_line) < LINES_USED) &&
          (cmo_new_kind != 2'd3)) begin
        cmo_offer_q <= 1'b1;
        cmo_req_q <= '0;
        cmo_req_q.line <= line_addr(cmo_new_line);
        case (cmo_op_e'(cmo_new_kind))
          CMO_OP_CLEAN: cmo_req_q.kind <= REQ_CMO_CLEAN;
          CMO_OP_INVAL: cmo_req_q.kind <= REQ_CMO_INVAL;
          default: cmo_req_q.kind <= REQ_CMO_FLUSH;
        endcase
      end
    end
  end

  pyl2_bank u_bank (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_id_i(bank_t'(0)),
      .cfg_i(cfg),
      .acand(acand),
      .c_in(c_in),
      .e_in(e_in),
      .b_out(b_out),
      .d_out(d_out),
      .mem(mem),
      .dma(dma),
      .cmo_valid_i(cmo_valid),
      .cmo_req_i(cmo_req_q),
      .cmo_take_o(cmo_take),
      .cmo_done_o(cmo_done),
      .cmo_row_valid_o(),
      .cmo_row_o(),
      .cmo_err_o(),
      .evt_o(evt),
      .err_o(err),
      .ready_o(bank_ready),
      .injected_o(injected)
  );

  // ---------------------------------------------------------------------------
  // Client state, per client and line
  // ---------------------------------------------------------------------------
  mesi_e     [CLIENTS-1:0][LINES-1:0] state_q;
  logic      [CLIENTS-1:0][LINES-1:0] a_out_q;  // A sent, D not yet received
  logic      [CLIENTS-1:0][LINES-1:0] a_taken_q;  // ... and accepted by the bank
  acq_kind_e [CLIENTS-1:0][LINES-1:0] a_kind_q;
  age_t      [CLIENTS-1:0][LINES-1:0] a_age_q;
  logic      [CLIENTS-1:0][LINES-1:0] probe_q;  // probe received, not yet answered
  b_opcode_e [CLIENTS-1:0][LINES-1:0] probe_op_q;
  age_t      [CLIENTS-1:0][LINES-1:0] probe_wait_q;
  logic      [CLIENTS-1:0][LINES-1:0] e_owed_q;
  sink_t     [CLIENTS-1:0][LINES-1:0] e_sink_q;
  age_t      [CLIENTS-1:0][LINES-1:0] e_wait_q;
  logic      [CLIENTS-1:0]            rel_q;  // one Release per client awaits its ReleaseAck
  line_id_t  [CLIENTS-1:0]            rel_line_q;
  age_t      [CLIENTS-1:0]            rel_age_q;
  logic      [CLIENTS-1:0]            head_q;  // the client's A at the head of its bank queue
  logic      [CLIENTS-1:0][      2:0] a_count_q;  // A messages sent, saturating
  logic      [CLIENTS-1:0][      2:0] rel_count_q;  // releases sent, saturating
  line_id_t  [CLIENTS-1:0]            head_line_q;

  // A: a new A is legal under C1 and the state it grows from (C5: fromS only from S)
  logic      [CLIENTS-1:0]            a_send;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      automatic line_id_t l = a_new_line[c];
      automatic logic state_ok;
      case (acq_kind_e'(a_new_kind[c]))
        ACQ_MS:  state_ok = (state_q[c][l] == MESI_S);
        default: state_ok = (state_q[c][l] == MESI_I);
      endcase
      a_send[c] = a_new[c] && (32'(l) < LINES_USED) && (ATOMICS || a_new_kind[c] != ACQ_AMO) &&
          (A_BUDGET == 0 || 32'(a_count_q[c]) < A_BUDGET) && !(quiet && c == CLIENTS - 1) &&
          !head_q[c] && !a_out_q[c][l] &&
          !e_owed_q[c][l] && !(rel_q[c] && rel_line_q[c] == l) && state_ok;
    end
  end

  always_comb begin
    acand.valid = '0;
    acand.req   = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      automatic line_id_t l = head_line_q[c];
      acand.valid[c] = head_q[c];
      acand.req[c].client = client_t'(c);
      acand.req[c].source = source_t'(l);  // source = line: one A per line per client (C1)
      acand.req[c].line = line_addr(l);
      case (a_kind_q[c][l])
        ACQ_S:  acand.req[c].kind = REQ_ACQUIRE_S;
        ACQ_MI: acand.req[c].kind = REQ_ACQUIRE_M;
        ACQ_MS: begin
          acand.req[c].kind   = REQ_ACQUIRE_M;
          acand.req[c].from_s = 1'b1;
        end
        default: begin
          acand.req[c].kind = REQ_ATOMIC;
          acand.req[c].amo_op = AMO_ADD;
          acand.req[c].amo_double = 1'b1;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // C: one message at a time into the bank (the fabric keeps beats together)
  // ---------------------------------------------------------------------------
  logic   c_busy_q;
  c_hdr_t c_hdr_q;
  beat_t  c_beat_q;
  logic   c_start;
  logic   c_probe_start;
  logic   c_release_start;
  c_hdr_t c_start_hdr;
  mesi_e  c_new_state;

  always_comb begin
    automatic mesi_e held = state_q[c_pick_client][c_pick_line];
    automatic logic  is_probe = probe_q[c_pick_client][c_pick_line];
    automatic logic  probe_i = probe_op_q[c_pick_client][c_pick_line] == B_PROBE_I;
    c_probe_start = !c_busy_q && c_pick && !c_pick_release && (32'(c_pick_client) < CLIENTS) &&
        is_probe;
    // Release: not while its A is outstanding (C5) and one at a time per client
    c_release_start = !c_busy_q && c_pick && c_pick_release && (32'(c_pick_client) < CLIENTS) &&
        (held != MESI_I) && !a_out_q[c_pick_client][c_pick_line] && !rel_q[c_pick_client] &&
        !(a_send[c_pick_client] && a_new_line[c_pick_client] == c_pick_line) &&  // nor as its A goes
        (C_BUDGET == 0 || 32'(rel_count_q[c_pick_client]) < C_BUDGET) &&
        !(quiet && 32'(c_pick_client) == CLIENTS - 1);
    c_start = c_probe_start || c_release_start;
    c_start_hdr = '0;
    c_start_hdr.client = client_t'(c_pick_client);
    c_start_hdr.line = line_addr(c_pick_line);
    c_start_hdr.param = held;
    c_new_state = held;
    if (c_probe_start) begin
      c_start_hdr.opcode = (held == MESI_M) ? C_PROBE_ACK_DATA : C_PROBE_ACK;
      c_new_state = probe_i ? MESI_I : ((held == MESI_I) ? MESI_I : MESI_S);  // section 3.5
    end else begin
      c_start_hdr.opcode = (held == MESI_M) ? C_RELEASE_DATA : C_RELEASE;
      c_new_state = MESI_I;  // C4
    end
  end

  assign c_in.valid = c_busy_q;
  assign c_in.hdr = c_hdr_q;
  assign c_in.data = '0;
  assign c_in.corrupt = 1'b0;
  assign c_in.last = (c_hdr_q.opcode == C_PROBE_ACK) || (c_hdr_q.opcode == C_RELEASE) ||
      (c_beat_q == beat_t'(BEATS - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_busy_q <= 1'b0;
      c_hdr_q  <= '0;
      c_beat_q <= '0;
    end else if (c_busy_q) begin
      if (c_in.ready) begin
        c_beat_q <= c_beat_q + 1'b1;
        if (c_in.last) c_busy_q <= 1'b0;
      end
    end else if (c_start) begin
      c_busy_q <= 1'b1;
      c_hdr_q  <= c_start_hdr;
      c_beat_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // E: one a cycle, the bank always sinks it
  // ---------------------------------------------------------------------------
  logic e_send;
  client_t e_pick_client;
  line_id_t e_pick_line;
  always_comb begin
    e_send = 1'b0;
    e_pick_client = '0;
    e_pick_line = '0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      for (int l = LINES - 1; l >= 0; l--) begin
        if (e_owed_q[c][l]) begin
          e_send = e_pick;
          e_pick_client = client_t'(c);
          e_pick_line = line_id_t'(l);
        end
      end
    end
  end
  assign e_in.valid  = e_send;
  assign e_in.client = client_t'(e_pick_client);
  assign e_in.entry  = gack_id_t'(e_sink_q[e_pick_client][e_pick_line]);

  // ---------------------------------------------------------------------------
  // B: the fabric takes a multicast whole
  // ---------------------------------------------------------------------------
  logic b_take;
  line_id_t b_line;
  age_t b_wait_q;
  assign b_out.ready = b_ready;
  assign b_take = b_out.valid && b_ready;
  assign b_line = line_id(b_out.msg.line);

  // ---------------------------------------------------------------------------
  // D: per client, the oldest slot addressed to it, beats in order, done with the last
  // ---------------------------------------------------------------------------
  logic [DSLOTS-1:0][DSLOTS-1:0] older_q;  // [i][j]: slot i became valid before slot j
  logic [DSLOTS-1:0] valid_q;
  logic [CLIENTS-1:0] d_busy_q;
  d_hdr_t [CLIENTS-1:0] d_hdr_q;  // header of the message being sent
  logic [DSLOTS-1:0][BEATS-1:0] beat_seen_q;  // beat valid since the last cycle
  logic [CLIENTS-1:0][DSLOT_W-1:0] d_slot_q;
  beat_t [CLIENTS-1:0] d_beat_q;
  age_t [CLIENTS-1:0] d_wait_q;
  logic [CLIENTS-1:0] d_beat_go;
  logic [CLIENTS-1:0] d_last_go;
  logic [CLIENTS-1:0] d_pick;
  logic [CLIENTS-1:0][DSLOT_W-1:0] d_pick_slot;

  always_comb begin
    d_out.done = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      // done from registered state only: the bank may show a new slot on a lane freed by done
      d_beat_go[c] = d_busy_q[c] && d_ready[c] && beat_seen_q[d_slot_q[c]][d_beat_q[c]];
      d_last_go[c] = d_beat_go[c] && (32'(d_beat_q[c]) == d_beats(d_hdr_q[c].opcode) - 1);
      if (d_last_go[c]) d_out.done[d_slot_q[c]] = 1'b1;
      d_pick[c] = 1'b0;
      d_pick_slot[c] = '0;
      for (int s = 0; s < DSLOTS; s++) begin
        automatic logic oldest = d_out.valid[s] && (32'(d_out.hdr[s].client) == c);
        for (int t = 0; t < DSLOTS; t++) begin
          if (t != s && d_out.valid[t] && valid_q[t] && (32'(d_out.hdr[t].client) == c) &&
              older_q[t][s])
            oldest = 1'b0;
        end
        if (oldest && valid_q[s] && !d_pick[c]) begin
          d_pick[c] = 1'b1;
          d_pick_slot[c] = DSLOT_W'(s);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      older_q <= '0;
      valid_q <= '0;
      beat_seen_q <= '0;
      d_hdr_q <= '0;
      d_busy_q <= '0;
      d_slot_q <= '0;
      d_beat_q <= '0;
    end else begin
      valid_q <= d_out.valid & ~d_out.done;
      for (int j = 0; j < DSLOTS; j++) begin
        beat_seen_q[j] <= (d_out.valid[j] && !d_out.done[j]) ? d_out.beat_valid[j] : '0;
      end
      for (int j = 0; j < DSLOTS; j++) begin
        if (d_out.valid[j] && !valid_q[j]) begin
          for (int i = 0; i < DSLOTS; i++) begin
            older_q[i][j] <= (i != j) && valid_q[i];
            older_q[j][i] <= 1'b0;
          end
        end
      end
      for (int c = 0; c < CLIENTS; c++) begin
        if (d_busy_q[c]) begin
          if (d_beat_go[c]) d_beat_q[c] <= d_beat_q[c] + 1'b1;
          if (d_last_go[c]) d_busy_q[c] <= 1'b0;
        end else if (d_pick[c]) begin
          d_busy_q[c] <= 1'b1;
          d_slot_q[c] <= d_pick_slot[c];
          d_hdr_q[c]  <= d_out.hdr[d_pick_slot[c]];
          d_beat_q[c] <= '0;
        end
      end
    end
  end

  // A grant of line l to client c not yet acknowledged: in a D slot, or E owed (H2)
  function automatic logic grant_open(input int c, input line_id_t l);
    logic open = e_owed_q[c][l];
    for (int s = 0; s < DSLOTS; s++) begin
      if (d_out.valid[s] && (32'(d_out.hdr[s].client) == c) && (d_out.hdr[s].source == source_t'(l)) &&
          ((d_out.hdr[s].opcode == D_GRANT_DATA) || (d_out.hdr[s].opcode == D_GRANT)))
        open = 1'b1;
    end
    return open;
  endfunction

  // ---------------------------------------------------------------------------
  // Client state updates
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= '0;
      a_out_q <= '0;
      a_taken_q <= '0;
      a_kind_q <= '0;
      a_age_q <= '0;
      probe_q <= '0;
      probe_op_q <= '0;
      probe_wait_q <= '0;
      e_owed_q <= '0;
      e_sink_q <= '0;
      e_wait_q <= '0;
      rel_q <= '0;
      rel_line_q <= '0;
      rel_age_q <= '0;
      head_q <= '0;
      head_line_q <= '0;
      a_count_q <= '0;
      rel_count_q <= '0;
      b_wait_q <= '0;
      d_wait_q <= '0;
    end else begin
      b_wait_q <= (b_out.valid && !b_ready) ? b_wait_q + 1'b1 : '0;
      for (int c = 0; c < CLIENTS; c++) begin
        d_wait_q[c]  <= (d_busy_q[c] && !d_ready[c]) ? d_wait_q[c] + 1'b1 : '0;
        rel_age_q[c] <= rel_q[c] ? rel_age_q[c] + 1'b1 : '0;
        for (int l = 0; l < LINES; l++) begin
          a_age_q[c][l] <= a_taken_q[c][l] ? a_age_q[c][l] + 1'b1 : '0;
          // counts only cycles in which the client could have answered and did not
          probe_wait_q[c][l] <= (probe_q[c][l] && !c_busy_q && !c_start) ? probe_wait_q[c][l] + 1'b1 : '0;
          e_wait_q[c][l] <= (e_owed_q[c][l] && !e_send) ? e_wait_q[c][l] + 1'b1 : '0;
          // silent moves (C8); never the line of a pending upgrade (C5)
          if (silent && 32'(silent_client) == c && 32'(silent_line) == l) begin
            if (silent_dirty) begin
              if (state_q[c][l] == MESI_E) state_q[c][l] <= MESI_M;
            end else if ((state_q[c][l] == MESI_S || state_q[c][l] == MESI_E) &&
                         !(a_out_q[c][l] && a_kind_q[c][l] == ACQ_MS) &&
                         !(a_send[c] && a_new_line[c] == line_id_t'(l) &&
                           acq_kind_e'(a_new_kind[c]) == ACQ_MS))  // nor as its upgrade is sent
              state_q[c][l] <= MESI_I;
          end
        end

        // A out, and taken by S0
        if (a_send[c]) begin
          if (a_count_q[c] != 3'd7) a_count_q[c] <= a_count_q[c] + 1'b1;
          head_q[c] <= 1'b1;
          head_line_q[c] <= a_new_line[c];
          a_out_q[c][a_new_line[c]] <= 1'b1;
          a_kind_q[c][a_new_line[c]] <= acq_kind_e'(a_new_kind[c]);
        end
        if (acand.take[c]) begin
          head_q[c] <= 1'b0;
          a_taken_q[c][head_line_q[c]] <= 1'b1;
        end

        // B received
        if (b_take && b_out.msg.targets[c]) begin
          probe_q[c][b_line] <= 1'b1;
          probe_op_q[c][b_line] <= b_out.msg.opcode;
        end

        // E sent
        if (e_send && 32'(e_pick_client) == c) e_owed_q[c][e_pick_line] <= 1'b0;

        // D message complete
        if (d_last_go[c]) begin
          automatic d_hdr_t   h = d_hdr_q[c];
          automatic line_id_t l = line_id_t'(h.source);
          case (h.opcode)
            D_GRANT_DATA, D_GRANT: begin
              state_q[c][l]   <= h.param;
              a_out_q[c][l]   <= 1'b0;
              a_taken_q[c][l] <= 1'b0;
              if (!h.denied) begin
                e_owed_q[c][l] <= 1'b1;
                e_sink_q[c][l] <= h.sink;
              end
            end
            D_ATOMIC_ACK: begin
              a_out_q[c][l]   <= 1'b0;
              a_taken_q[c][l] <= 1'b0;
            end
            default: rel_q[c] <= 1'b0;  // ReleaseAck
          endcase
        end
      end

      // C message started: the client's state moves when it sends the answer
      if (c_start) begin
        state_q[c_pick_client][c_pick_line] <= c_new_state;
        if (c_probe_start) probe_q[c_pick_client][c_pick_line] <= 1'b0;
        if (c_release_start) begin
          if (rel_count_q[c_pick_client] != 3'd7)
            rel_count_q[c_pick_client] <= rel_count_q[c_pick_client] + 1'b1;
          rel_q[c_pick_client] <= 1'b1;
          rel_line_q[c_pick_client] <= c_pick_line;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory: reads answered on the line's port, writes answered on B
  // ---------------------------------------------------------------------------
  logic [MEM_TABLE-1:0] rd_live_q;
  logic [MEM_TABLE-1:0][MEM_TAG_W-1:0] rd_tag_q;
  line_t [MEM_TABLE-1:0] rd_line_q;
  beat_t [MEM_TABLE-1:0] rd_beat_q;
  age_t [MEM_TABLE-1:0] rd_wait_q;
  logic [MEM_TABLE-1:0] wr_live_q;
  logic [MEM_TABLE-1:0] wr_data_q;  // all W beats in
  logic [MEM_TABLE-1:0][MEM_TAG_W-1:0] wr_tag_q;
  line_t [MEM_TABLE-1:0] wr_line_q;
  age_t [MEM_TABLE-1:0] wr_wait_q;
  logic [MEM_TABLE-1:0][MEM_TABLE-1:0] wr_older_q;  // W beats go to the oldest write without data
  beat_t w_beat_q;
  age_t rd_stall_q;
  age_t wr_stall_q;
  age_t w_stall_q;

  logic [MEM_PORTS-1:0] r_busy_q;
  logic [MEM_PORTS-1:0][MEM_TABLE_W-1:0] r_entry_q;
  logic rd_take;
  logic wr_take;
  logic w_take;
  logic [MEM_TABLE_W-1:0] rd_free;
  logic [MEM_TABLE_W-1:0] wr_free;
  logic rd_full;
  logic wr_full;
  logic [MEM_TABLE_W-1:0] w_entry;
  logic w_entry_found;
  logic rd_tag_dup;
  logic rd_line_busy;
  logic wr_tag_dup;
  logic wr_line_busy;
  logic [MEM_PORTS-1:0] r_start;
  logic [MEM_PORTS-1:0] b_send;
  logic [MEM_PORTS-1:0][MEM_TABLE_W-1:0] r_pick_entry;
  logic [MEM_PORTS-1:0][MEM_TABLE_W-1:0] b_pick_entry;

  always_comb begin
    rd_full = &rd_live_q;
    wr_full = &wr_live_q;
    rd_free = '0;
    wr_free = '0;
    for (int i = MEM_TABLE - 1; i >= 0; i--) begin
      if (!rd_live_q[i]) rd_free = MEM_TABLE_W'(i);
      if (!wr_live_q[i]) wr_free = MEM_TABLE_W'(i);
    end
    rd_tag_dup = 1'b0;
    rd_line_busy = 1'b0;
    wr_tag_dup = 1'b0;
    wr_line_busy = 1'b0;
    w_entry = '0;
    w_entry_found = 1'b0;
    for (int i = 0; i < MEM_TABLE; i++) begin
      if (rd_live_q[i] && rd_tag_q[i] == mem.rd_tag) rd_tag_dup = 1'b1;
      if (rd_live_q[i] && rd_line_q[i] == mem.rd_line) rd_line_busy = 1'b1;
      if (wr_live_q[i] && wr_line_q[i] == mem.rd_line) rd_line_busy = 1'b1;
      if (wr_live_q[i] && wr_tag_q[i] == mem.wr_tag) wr_tag_dup = 1'b1;
      if (rd_live_q[i] && rd_line_q[i] == mem.wr_line) wr_line_busy = 1'b1;
      if (wr_live_q[i] && wr_line_q[i] == mem.wr_line) wr_line_busy = 1'b1;
      if (wr_live_q[i] && !wr_data_q[i]) begin
        automatic logic oldest = 1'b1;
        for (int j = 0; j < MEM_TABLE; j++)
        if (j != i && wr_live_q[j] && !wr_data_q[j] && wr_older_q[j][i]) oldest = 1'b0;
        if (oldest) begin
          w_entry = MEM_TABLE_W'(i);
          w_entry_found = 1'b1;
        end
      end
    end
    // each port serves its lowest waiting entry; bursts interleave as entries come and go
    for (int p = 0; p < MEM_PORTS; p++) begin
      r_start[p] = 1'b0;
      b_send[p] = 1'b0;
      r_pick_entry[p] = '0;
      b_pick_entry[p] = '0;
      for (int i = MEM_TABLE - 1; i >= 0; i--) begin
        if (rd_live_q[i] && (mem_port_of(rd_line_q[i]) == 1'(p))) begin
          r_start[p] = !r_busy_q[p] && r_pick[p];
          r_pick_entry[p] = MEM_TABLE_W'(i);
        end
        if (wr_live_q[i] && wr_data_q[i] && (mem_port_of(wr_line_q[i]) == 1'(p))) begin
          b_send[p] = b_pick[p];
          b_pick_entry[p] = MEM_TABLE_W'(i);
        end
      end
    end
  end

  assign mem.rd_ready = rd_ready && !rd_full;
  assign mem.wr_ready = wr_ready && !wr_full;
  assign mem.w_ready = w_ready && w_entry_found;
  assign rd_take = mem.rd_valid && mem.rd_ready;
  assign wr_take = mem.wr_valid && mem.wr_ready;
  assign w_take = mem.w_valid && mem.w_ready;

  always_comb begin
    for (int p = 0; p < MEM_PORTS; p++) begin
      mem.r_valid[p] = r_busy_q[p];
      mem.r_tag[p] = rd_tag_q[r_entry_q[p]];
      mem.r_data[p] = '0;
      mem.r_poison[p] = 1'b0;
      mem.r_error[p] = 1'b0;
      mem.r_last[p] = (rd_beat_q[r_entry_q[p]] == beat_t'(BEATS - 1));
      mem.b_valid[p] = b_send[p];
      mem.b_tag[p] = wr_tag_q[b_pick_entry[p]];
      mem.b_error[p] = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_live_q  <= '0;
      rd_tag_q   <= '0;
      rd_line_q  <= '0;
      rd_beat_q  <= '0;
      rd_wait_q  <= '0;
      wr_live_q  <= '0;
      wr_data_q  <= '0;
      wr_tag_q   <= '0;
      wr_line_q  <= '0;
      wr_wait_q  <= '0;
      wr_older_q <= '0;
      w_beat_q   <= '0;
      r_busy_q   <= '0;
      r_entry_q  <= '0;
      rd_stall_q <= '0;
      wr_stall_q <= '0;
      w_stall_q  <= '0;
    end else begin
      rd_stall_q <= (mem.rd_valid && !rd_ready && !rd_full) ? rd_stall_q + 1'b1 : '0;
      wr_stall_q <= (mem.wr_valid && !wr_ready && !wr_full) ? wr_stall_q + 1'b1 : '0;
      w_stall_q  <= (mem.w_valid && !w_ready && w_entry_found) ? w_stall_q + 1'b1 : '0;
      for (int i = 0; i < MEM_TABLE; i++) begin
        automatic logic port = mem_port_of(rd_line_q[i]);
        automatic logic wport = mem_port_of(wr_line_q[i]);
        automatic logic serving = r_busy_q[port] && (32'(r_entry_q[port]) == i);
        rd_wait_q[i] <= (rd_live_q[i] && !r_busy_q[port] && !r_start[port]) ? rd_wait_q[i] + 1'b1 : '0;
        wr_wait_q[i] <= (wr_live_q[i] && wr_data_q[i] && !b_send[wport]) ? wr_wait_q[i] + 1'b1 : '0;
        if (serving && mem.r_ready[port]) begin
          rd_beat_q[i] <= rd_beat_q[i] + 1'b1;
          if (mem.r_last[port]) rd_live_q[i] <= 1'b0;
        end
      end
      for (int p = 0; p < MEM_PORTS; p++) begin
        if (r_busy_q[p]) begin
          if (mem.r_ready[p]) r_busy_q[p] <= 1'b0;  // pick again: bursts may interleave
        end else if (r_start[p]) begin
          r_busy_q[p]  <= 1'b1;
          r_entry_q[p] <= r_pick_entry[p];
        end
        if (b_send[p]) wr_live_q[b_pick_entry[p]] <= 1'b0;
      end
      if (rd_take) begin
        rd_live_q[rd_free] <= 1'b1;
        rd_tag_q[rd_free]  <= mem.rd_tag;
        rd_line_q[rd_free] <= mem.rd_line;
        rd_beat_q[rd_free] <= '0;
      end
      if (w_take) begin
        w_beat_q <= mem.w_last ? '0 : w_beat_q + 1'b1;
        if (mem.w_last) wr_data_q[w_entry] <= 1'b1;
      end
      if (wr_take) begin
        wr_live_q[wr_free] <= 1'b1;
        wr_data_q[wr_free] <= 1'b0;
        wr_tag_q[wr_free]  <= mem.wr_tag;
        wr_line_q[wr_free] <= mem.wr_line;
        for (int i = 0; i < MEM_TABLE; i++) begin
          wr_older_q[i][wr_free] <= wr_live_q[i] && !(b_send[0] && 32'(b_pick_entry[0]) == i) &&
              !(b_send[1] && 32'(b_pick_entry[1]) == i);
          wr_older_q[wr_free][i] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment bounds (assumptions): each counts only cycles in which the
  // environment alone could have acted, so no bank behaviour is ruled out
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      assume (b_wait_q < age_t'(CLIENT_WAIT));
      assume (rd_stall_q < age_t'(MEM_WAIT));
      assume (wr_stall_q < age_t'(MEM_WAIT));
      assume (w_stall_q < age_t'(MEM_WAIT));
      for (int c = 0; c < CLIENTS; c++) begin
        assume (d_wait_q[c] < age_t'(CLIENT_WAIT));
        for (int l = 0; l < LINES; l++) begin
          assume (probe_wait_q[c][l] < age_t'(CLIENT_WAIT));
          assume (e_wait_q[c][l] < age_t'(CLIENT_WAIT));
        end
      end
      for (int i = 0; i < MEM_TABLE; i++) begin
        assume (rd_wait_q[i] < age_t'(MEM_WAIT));
        assume (wr_wait_q[i] < age_t'(MEM_WAIT));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties at the ports: violation flags, then one labelled assertion each
  // ---------------------------------------------------------------------------
  logic two_writers;  // (a) single writer, as the clients hold the lines
  logic acquire_late;  // (c) bounded completion
  logic release_late;
  logic d_denied;
  logic d_unexpected;  // a D that answers nothing outstanding, or the wrong kind
  logic grant_cap_bad;
  logic grant_to_non_sharer;  // H5
  logic probe_bad_line;
  logic probe_twice;  // H2: at most one probe per line and client
  logic probe_open_grant;  // H2: none while a grant of the line is not acknowledged
  logic d_header_moved;  // a slot's header changed while its message was being sent

  always_comb begin
    two_writers = 1'b0;
    acquire_late = 1'b0;
    release_late = 1'b0;
    d_denied = 1'b0;
    d_unexpected = 1'b0;
    grant_cap_bad = 1'b0;
    grant_to_non_sharer = 1'b0;
    probe_bad_line = b_out.valid && !line_known(b_out.msg.line);
    probe_twice = 1'b0;
    probe_open_grant = 1'b0;
    d_header_moved = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      automatic d_hdr_t   h = d_hdr_q[c];
      automatic line_id_t hl = line_id_t'(h.source);
      if (d_busy_q[c] && (!d_out.valid[d_slot_q[c]] || d_out.hdr[d_slot_q[c]] != d_hdr_q[c]))
        d_header_moved = 1'b1;
      for (int l = 0; l < LINES; l++) begin
        for (int o = 0; o < CLIENTS; o++) begin
          if (o != c && (state_q[c][l] == MESI_E || state_q[c][l] == MESI_M) &&
              state_q[o][l] != MESI_I)
            two_writers = 1'b1;
        end
        if (a_age_q[c][l] >= age_t'(DONE_BOUND)) acquire_late = 1'b1;
      end
      if (rel_age_q[c] >= age_t'(DONE_BOUND)) release_late = 1'b1;
      if (d_last_go[c]) begin
        if (h.denied) d_denied = 1'b1;
        case (h.opcode)
          D_GRANT_DATA: begin
            if (!a_taken_q[c][hl] || a_kind_q[c][hl] == ACQ_AMO) d_unexpected = 1'b1;
            if (a_kind_q[c][hl] == ACQ_S) begin
              if (h.param != MESI_S && h.param != MESI_E) grant_cap_bad = 1'b1;
            end else if (h.param != MESI_M) grant_cap_bad = 1'b1;
          end
          D_GRANT: begin
            if (!a_taken_q[c][hl] || a_kind_q[c][hl] != ACQ_MS) d_unexpected = 1'b1;
            if (state_q[c][hl] != MESI_S) grant_to_non_sharer = 1'b1;
            if (h.param != MESI_M) grant_cap_bad = 1'b1;
          end
          D_ATOMIC_ACK: begin
            if (!a_taken_q[c][hl] || a_kind_q[c][hl] != ACQ_AMO) d_unexpected = 1'b1;
          end
          default: begin
            if (!rel_q[c]) d_unexpected = 1'b1;
          end
        endcase
      end
      if (b_out.valid && b_out.msg.targets[c]) begin
        if (probe_q[c][b_line]) probe_twice = 1'b1;
        if (grant_open(c, b_line)) probe_open_grant = 1'b1;
      end
    end
  end

  // Inclusion: every client holding a line is a sharer in the directory, or in the image of a
  // live fill entry of the line (its grant may go before its FILL pass). The directory is taken
  // as the rows written (the array returns what was written; reset clears every row)
  tag_row_t [SETS-1:0] dir_rows_q;
  logic inclusion_bad;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) dir_rows_q <= '0;
    else if (u_bank.tagdir_bus.wr_valid) dir_rows_q[u_bank.tagdir_bus.wr_set] <= u_bank.tagdir_bus.wr_row;
  end
  always_comb begin
    inclusion_bad = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      for (int l = 0; l < LINES; l++) begin
        automatic line_t line = line_addr(line_id_t'(l));
        automatic tag_row_t row = dir_rows_q[set_of(line)];
        automatic logic covered = 1'b0;
        for (int w = 0; w < WAYS; w++) begin
          if (row.ways[w].state != L2_INVALID && row.ways[w].tag == tag_of(line) &&
              row.ways[w].sharers[c])
            covered = 1'b1;
        end
        for (int f = 0; f < FILLQ; f++) begin
          if (u_bank.u_mshr.fill_live[f] && u_bank.u_mshr.fill_line[f] == line &&
              u_bank.u_mshr.fill_dir[f].sharers[c])
            covered = 1'b1;
        end
        if (state_q[c][l] != MESI_I && !covered) inclusion_bad = 1'b1;
      end
    end
  end

  // memory side: unique tags, at most one burst per line (interface section 5), W framing
  logic rd_bad_line;
  logic wr_bad_line;
  logic w_last_bad;
  assign rd_bad_line = mem.rd_valid && !line_known(mem.rd_line);
  assign wr_bad_line = mem.wr_valid && !line_known(mem.wr_line);
  assign w_last_bad  = mem.w_valid && (mem.w_last != (w_beat_q == beat_t'(BEATS - 1)));

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      single_writer : assert (!two_writers);
      if (INCLUSION) directory_includes_holders : assert (!inclusion_bad);
      acquire_done_in_bound : assert (!acquire_late);
      release_acked_in_bound : assert (!release_late);
      d_not_denied : assert (!d_denied);
      d_slot_stable_until_done : assert (!d_header_moved);
      d_answers_an_outstanding_request : assert (!d_unexpected);
      grant_cap_legal : assert (!grant_cap_bad);
      grant_only_to_sharer : assert (!grant_to_non_sharer);
      probe_line_known : assert (!probe_bad_line);
      one_probe_per_line_and_client : assert (!probe_twice);
      no_probe_against_open_grant : assert (!probe_open_grant);
      read_line_known : assert (!rd_bad_line);
      read_tag_unique : assert (!(mem.rd_valid && rd_tag_dup));
      read_line_single_burst : assert (!(mem.rd_valid && rd_line_busy));
      write_line_known : assert (!wr_bad_line);
      write_tag_unique : assert (!(mem.wr_valid && wr_tag_dup));
      write_line_single_burst : assert (!(mem.wr_valid && wr_line_busy));
      w_last_on_last_beat : assert (!w_last_bad);
    end
  end

  // ---------------------------------------------------------------------------
  // Covers: the assumptions leave the flows the properties are about reachable
  // ---------------------------------------------------------------------------
  logic grant_seen;
  logic upgrade_seen;
  logic atomic_seen;
  logic release_ack_seen;
  always_comb begin
    grant_seen = 1'b0;
    upgrade_seen = 1'b0;
    atomic_seen = 1'b0;
    release_ack_seen = 1'b0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (d_last_go[c] && d_hdr_q[c].opcode == D_GRANT_DATA) grant_seen = 1'b1;
      if (d_last_go[c] && d_hdr_q[c].opcode == D_GRANT) upgrade_seen = 1'b1;
      if (d_last_go[c] && d_hdr_q[c].opcode == D_ATOMIC_ACK) atomic_seen = 1'b1;
      if (d_last_go[c] && d_hdr_q[c].opcode == D_RELEASE_ACK) release_ack_seen = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_bank_ready : cover (bank_ready);
      cover_a_taken : cover (acand.take != '0);
      cover_read : cover (mem.rd_valid);
      cover_d_valid : cover (d_out.valid != '0);
      cover_grant_data : cover (grant_seen);
    end
  end

  if (LINES_USED >= 2) begin : g_cover_two_lines
    always_ff @(posedge clk_i) if (rst_ni) cover_two_reads : cover (rd_live_q[0] && rd_live_q[1]);
  end

  if (COVER_DEEP) begin : g_cover_deep
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover_release_ack : cover (release_ack_seen);
        cover_probe : cover (b_take);
        cover_probe_ack_data :
        cover (c_in.valid && c_in.ready && c_in.hdr.opcode == C_PROBE_ACK_DATA);
        cover_grant_upgrade : cover (upgrade_seen);
        cover_shared_by_both : cover (state_q[0][0] == MESI_S && state_q[1][0] == MESI_S);
      end
    end
    if (ATOMICS) begin : g_atomic
      always_ff @(posedge clk_i) if (rst_ni) cover_atomic_ack : cover (atomic_seen);
    end
    if (LINES_USED >= 3) begin : g_evict
      // Miss, eviction, writeback and refill sequences: a line written back (memory B), read
      // again, and granted from that read; the first GrantData after the reread closes one
      logic [LINES-1:0] written_back_q;  // line written back, not yet read again
      logic [LINES-1:0] reread_q;  // line read again after its writeback, not yet granted
      logic [2:0] writebacks_q;
      logic [2:0] refills_q;
      logic [CLIENTS-1:0] refill_done;
      logic [LINES-1:0] wb_line_done;
      always_comb begin
        wb_line_done = '0;
        for (int p = 0; p < MEM_PORTS; p++)
        if (b_send[p]) wb_line_done[line_id(wr_line_q[b_pick_entry[p]])] = 1'b1;
        for (int c = 0; c < CLIENTS; c++) begin
          refill_done[c] = d_last_go[c] && (d_hdr_q[c].opcode == D_GRANT_DATA) &&
              reread_q[line_id_t'(d_hdr_q[c].source)];
        end
      end
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          written_back_q <= '0;
          reread_q <= '0;
          writebacks_q <= '0;
          refills_q <= '0;
        end else begin
          for (int l = 0; l < LINES; l++) begin
            // a grant that ends as its line is read again was served before the read
            for (int c = 0; c < CLIENTS; c++)
            if (refill_done[c] && line_id_t'(d_hdr_q[c].source) == line_id_t'(l))
              reread_q[l] <= 1'b0;
            if (wb_line_done[l]) written_back_q[l] <= 1'b1;
            if (rd_take && line_id(mem.rd_line) == line_id_t'(l) && written_back_q[l]) begin
              written_back_q[l] <= wb_line_done[l];
              reread_q[l] <= 1'b1;
            end
          end
          if ((b_send != '0) && writebacks_q != 3'd7)
            writebacks_q <= writebacks_q + 3'(b_send[0]) + 3'(b_send[1]);
          // both clients may finish grants of the two reread lines in one cycle
          if ((refill_done != '0) && refills_q != 3'd7)
            refills_q <= refills_q + 3'(refill_done[0]) + 3'(refill_done[1]);
        end
      end

      always_ff @(posedge clk_i) begin
        if (rst_ni) begin
          cover_writeback : cover (wr_take);
          cover_one_evict_refill : cover (refills_q >= 3'd1);
          cover_two_evict_refills : cover (refills_q >= 3'd2);
        end
      end
      // the same as an assertion that a trace breaks, for abc bmc3, which has no cover mode: the
      // step of the failure is the cover's depth
      if (REACH != 0) begin : g_reach
        always_ff @(posedge clk_i) begin
          if (rst_ni) reach_evict_refills : assert (!(refills_q >= 3'(REACH)));
        end
      end
    end
  end

endmodule
