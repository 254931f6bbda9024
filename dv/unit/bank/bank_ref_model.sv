// Behavioural bank with pyl2_bank's ports, from the interface specification: one transaction
// at a time, directory and data in associative arrays, LRU victims. It checks the testbench;
// +model_bug=N plants a known fault so the testbench's checks can be shown to fire.

module bank_ref_model
  import pyl2_pkg::*;
  import bank_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input bank_t bank_id_i,
    input cfg_t cfg_i,

    pyl2_acand_if.bank acand,
    pyl2_c_if.bank c_in,
    pyl2_e_if.bank e_in,
    pyl2_b_if.bank b_out,
    pyl2_dslot_if.bank d_out,
    pyl2_mem_if.bank mem,
    pyl2_dma_if.bank dma,  // not modelled: takes no DMA requests

    output evt_t evt_o,
    output err_rpt_t [BANK_ERR_SRCS-1:0] err_o,
    output logic ready_o
);
  typedef struct packed {
    logic dirty;
    logic owned;
    client_mask_t sharers;
    line_data_t data;
    beat_mask_t poison;
    logic [63:0] lru;
  } entry_t;

  entry_t dir[line_t];
  longint unsigned stamp = 0;
  int bug = 0;

  // C message assembly and probe bookkeeping
  line_data_t c_data;
  beat_mask_t c_poison;
  int c_beat = 0;
  client_mask_t acks_wanted;
  line_t probe_line;
  b_opcode_e probe_op;

  // D slots
  bit slot_busy[DSLOTS];
  typedef struct packed {
    d_hdr_t hdr;
    line_data_t data;
    beat_mask_t corrupt;
  } dmsg_t;
  dmsg_t release_acks[$];
  bit gack_busy[GACK_ENTRIES];

  err_rpt_t err_q[$];

  assign evt_o = '0;
  assign c_in.ready = 1'b1;
  assign mem.r_ready = '1;

  function automatic bit present(input line_t line);
    return dir.exists(line);
  endfunction

  function automatic void report(input err_kind_e kind, input client_t client, input line_t line);
    err_rpt_t rpt;
    rpt = '0;
    rpt.valid = 1'b1;
    rpt.kind = kind;
    rpt.client = client;
    rpt.line = line;
    rpt.set = set_of(line);
    err_q.push_back(rpt);
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < DSLOTS; s++) if (!slot_busy[s]) return s;
    return -1;
  endfunction

  task automatic raise_slot(input int s, input dmsg_t m);
    slot_busy[s] = 1;
    d_out.valid[s] <= 1'b1;
    d_out.hdr[s] <= m.hdr;
    for (int b = 0; b < BEATS; b++) begin
      d_out.data[s][b] <= beat_of(m.data, b);
      d_out.corrupt[s][b] <= (m.hdr.opcode == D_GRANT_DATA) ? m.corrupt[b] : 1'b0;
      d_out.beat_valid[s][b] <= (b == 0) || (m.hdr.opcode == D_GRANT_DATA);
    end
  endtask

  // C and E are sunk every cycle; D slots free on done; errors leave one a cycle
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      d_out.valid <= '0;
      d_out.beat_valid <= '0;
      for (int s = 0; s < DSLOTS; s++) slot_busy[s] = 0;
      for (int g = 0; g < GACK_ENTRIES; g++) gack_busy[g] = 0;
      release_acks.delete();
      err_q.delete();
      c_beat = 0;
      acks_wanted = '0;
      err_o <= '0;
    end else begin
      for (int s = 0; s < DSLOTS; s++) begin
        if (d_out.done[s]) begin
          slot_busy[s] = 0;
          d_out.valid[s] <= 1'b0;
          d_out.beat_valid[s] <= '0;
        end
      end
      if (e_in.valid) begin
        if (!gack_busy[e_in.entry]) report(ERR_PROTOCOL, e_in.client, '0);
        gack_busy[e_in.entry] = 0;
      end
      if (c_in.valid) begin
        c_data[c_beat*DATA_BITS+:DATA_BITS] = c_in.data;
        c_poison[c_beat] = c_in.corrupt;
        c_beat++;
        if (c_in.last) begin
          c_message(c_in.hdr);
          c_beat = 0;
        end
      end
      if (release_acks.size() != 0 && free_slot() >= 0) begin
        raise_slot(free_slot(), release_acks.pop_front());
      end
      err_o[0] <= (err_q.size() != 0) ? err_q.pop_front() : '0;
    end
  end

  task automatic c_message(input c_hdr_t hdr);
    client_mask_t me;
    bit has_data;
    me = client_mask_t'(1) << hdr.client;
    has_data = (hdr.opcode == C_PROBE_ACK_DATA || hdr.opcode == C_RELEASE_DATA);
    if (hdr.opcode == C_PROBE_ACK || hdr.opcode == C_PROBE_ACK_DATA) begin
      if (!(acks_wanted & me) || hdr.line != probe_line) begin
        report(ERR_PROTOCOL, hdr.client, hdr.line);
        return;
      end
      acks_wanted &= ~me;
      if (present(hdr.line)) begin
        if (probe_op == B_PROBE_I || hdr.param == MESI_I) dir[hdr.line].sharers &= ~me;
        dir[hdr.line].owned = 1'b0;
        if (has_data && bug != 1) begin
          dir[hdr.line].data = c_data;
          dir[hdr.line].poison = c_poison;
          dir[hdr.line].dirty = 1'b1;
        end
      end
    end else begin
      dmsg_t ack;
      if (present(hdr.line) && (dir[hdr.line].sharers & me) != '0) begin
        dir[hdr.line].sharers &= ~me;
        dir[hdr.line].owned = 1'b0;
        if (has_data) begin
          dir[hdr.line].data = c_data;
          dir[hdr.line].poison = c_poison;
          dir[hdr.line].dirty = 1'b1;
        end
      end else begin
        report(ERR_PROTOCOL, hdr.client, hdr.line);
      end
      ack = '0;
      ack.hdr.opcode = D_RELEASE_ACK;
      ack.hdr.client = hdr.client;
      ack.hdr.sink = sink_t'({bank_id_i, GACK_ID_W'(0)});
      release_acks.push_back(ack);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Transactions, one at a time
  // ---------------------------------------------------------------------------
  task automatic send_d(input dmsg_t m);
    while (free_slot() < 0 || release_acks.size() != 0) @(posedge clk_i);
    raise_slot(free_slot(), m);
  endtask

  task automatic probe(input b_opcode_e op, input line_t line, input client_mask_t targets);
    probe_line = line;
    probe_op = op;
    acks_wanted = targets;
    b_out.valid <= 1'b1;
    b_out.msg.opcode <= op;
    b_out.msg.line <= line;
    b_out.msg.targets <= targets;
    do @(posedge clk_i); while (!b_out.ready);
    b_out.valid <= 1'b0;
    while (acks_wanted != '0) @(posedge clk_i);
  endtask

  task automatic writeback(input line_t line);
    mem.wr_valid <= 1'b1;
    mem.wr_line <= line;
    mem.wr_tag <= '0;
    do @(posedge clk_i); while (!mem.wr_ready);
    mem.wr_valid <= 1'b0;
    for (int b = 0; b < BEATS; b++) begin
      mem.w_valid <= 1'b1;
      mem.w_data <= beat_of(dir[line].data, b);
      mem.w_strb <= '1;
      mem.w_poison <= dir[line].poison[b];
      mem.w_last <= (b == BEATS - 1);
      do @(posedge clk_i); while (!mem.w_ready);
    end
    mem.w_valid <= 1'b0;
    while (!(mem.b_valid[mem_port_of(line)] && mem.b_tag[mem_port_of(line)] == '0))
      @(posedge clk_i);
  endtask

  task automatic fill(input line_t line, input client_t client);
    int beat;
    line_data_t data;
    beat_mask_t poison;
    logic port;
    bit error, poisoned;
    port = mem_port_of(line);
    mem.rd_valid <= 1'b1;
    mem.rd_line <= line;
    mem.rd_tag <= '0;
    do @(posedge clk_i); while (!mem.rd_ready);
    mem.rd_valid <= 1'b0;
    beat = 0;
    error = 0;
    poisoned = 0;
    while (beat < BEATS) begin
      @(posedge clk_i);
      if (mem.r_valid[port]) begin
        data[beat*DATA_BITS+:DATA_BITS] = mem.r_data[port];
        poison[beat] = mem.r_poison[port] || mem.r_error[port];
        error |= mem.r_error[port];
        poisoned |= mem.r_poison[port];
        beat++;
      end
    end
    if (error) report(ERR_MEM_READ, client, line);
    if (poisoned) report(ERR_POISON_IN, client, line);
    dir[line] = '0;
    dir[line].data = data;
    dir[line].poison = poison;
  endtask

  task automatic make_room(input line_t line);
    line_t victim;
    int count;
    logic [63:0] oldest;
    count = 0;
    oldest = '1;
    foreach (dir[l]) begin
      if (set_of(l) == set_of(line)) begin
        count++;
        if (dir[l].lru < oldest) begin
          oldest = dir[l].lru;
          victim = l;
        end
      end
    end
    if (count < WAYS) return;
    if (dir[victim].sharers != '0) probe(B_PROBE_I, victim, dir[victim].sharers);
    if (dir[victim].dirty && bug != 2) writeback(victim);
    dir.delete(victim);
  endtask

  task automatic serve(input req_t req);
    client_mask_t me, others;
    dmsg_t m;
    bit dataless;
    int gack;
    me = client_mask_t'(1) << req.client;
    m = '0;
    m.hdr.client = req.client;
    m.hdr.source = req.source;
    if (req.kind == REQ_BAD) begin
      m.hdr.opcode = (req.bad_opcode == A_ATOMIC) ? D_ATOMIC_ACK : D_GRANT;
      m.hdr.denied = 1'b1;  // the fabric logs the protocol error
      send_d(m);
      return;
    end
    if (!present(req.line)) begin
      make_room(req.line);
      fill(req.line, req.client);
    end
    others = dir[req.line].sharers & ~me;
    if (req.kind == REQ_ACQUIRE_S && dir[req.line].owned && others != '0)
      probe(B_PROBE_S, req.line, others);
    if (req.kind == REQ_ACQUIRE_M && others != '0 && bug != 3) probe(B_PROBE_I, req.line, others);
    others = dir[req.line].sharers & ~me;
    dataless = (req.kind == REQ_ACQUIRE_M) && req.from_s && ((dir[req.line].sharers & me) != '0);
    m.hdr.opcode = dataless ? D_GRANT : D_GRANT_DATA;
    if (req.kind == REQ_ACQUIRE_M) m.hdr.param = MESI_M;
    else m.hdr.param = (others != '0 || bug == 4) ? MESI_S : MESI_E;
    gack = 0;
    while (gack_busy[gack]) gack++;
    gack_busy[gack] = 1;
    m.hdr.sink = sink_t'({bank_id_i, gack_id_t'(gack)});
    m.data = dir[req.line].data;
    m.corrupt = dir[req.line].poison;
    if (m.hdr.param == MESI_S) begin
      dir[req.line].sharers |= me;
    end else begin
      dir[req.line].sharers = me;
      dir[req.line].owned = 1'b1;
    end
    dir[req.line].lru = stamp++;
    send_d(m);
    while (gack_busy[gack]) @(posedge clk_i);  // the line stays locked until E
  endtask

  int rr = 0;
  initial begin
    void'($value$plusargs("model_bug=%d", bug));
    acand.take = '0;
    b_out.valid = 1'b0;
    mem.rd_valid = 1'b0;
    mem.wr_valid = 1'b0;
    mem.w_valid = 1'b0;
    dma.req_ready = 1'b0;
    dma.wr_lookup = 1'b0;
    dma.rd_valid = 1'b0;
    dma.done_valid = 1'b0;
    ready_o = 1'b0;
    @(posedge clk_i);
    while (!rst_ni) @(posedge clk_i);
    repeat (10) @(posedge clk_i);
    ready_o <= 1'b1;
    forever begin
      int pick;
      req_t req;
      @(posedge clk_i);
      pick = -1;
      for (int k = 0; k < ACAND; k++) begin
        if (pick < 0 && acand.valid[(rr+k)%ACAND]) pick = (rr + k) % ACAND;
      end
      if (pick >= 0) begin
        req = acand.req[pick];
        acand.take <= ACAND'(1) << pick;
        @(posedge clk_i);
        acand.take <= '0;
        rr = (pick + 1) % ACAND;
        serve(req);
      end
    end
  end

endmodule
