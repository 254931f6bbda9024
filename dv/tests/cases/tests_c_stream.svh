// C of several clients offered at one bank beside one client's stream of ReleaseDatas (interface
// specification, home rule H1: C is always sunk): the wait of every C message at the client
// ports, against a stated bound, with the released data checked through the L2 and memory.

// The specification gives no bound for a C message. H1 lets c_ready be low only while the fabric
// takes another client's message to the same bank or while a Release at the bank's C head waits
// for a D-pool slot; no D is held here, so a slot frees within a few cycles, and a message served
// in turn waits for about one message of each other client: tens of cycles, some hundreds on the
// crowd build (15 other clients, 4-beat messages). The bound is the specification's only wait
// figure (performance targets, worst wait); the streamer offers C for longer without a gap, so a
// client served only when the streamer pauses fails it.
localparam int CS_BOUND = 2000;
localparam int CS_SPAN = 6000;  // cycles of traffic per round
// The streamer holds enough Modified lines that its C queue, released at once, cannot empty in
// 1.5 bounds even if the bank took its beats on every cycle (a ReleaseData takes NBEATS cycles)
localparam int CS_STREAM_LINES = (3 * CS_BOUND + 2 * NBEATS - 1) / (2 * NBEATS);
localparam int CS_RELEASE_LINES = 3;  // lines each other client acquires and releases
localparam int CS_PROBE_LINES = 2;  // lines of each other client that DMA reads and writes probe
localparam int CS_PAUSE = 40;  // other clients and the DMA: random pause before each step

// Port monitor of C (fed each cycle by tb_top): per client, the head message's first offered
// cycle, beats taken, and waits of the messages to the bank under test
static logic cs_on = 1'b0;
static int cs_bank = 0;
static longint cs_since[NCL];
static int cs_beat[NCL];
static logic cs_flagged[NCL];
static int cs_passed[NCL];  // other clients' messages taken at the bank while this head waited
static longint cs_worst[NCL];
static longint cs_sum[NCL];
static longint cs_kind_count[NCL][4];  // by C opcode
static longint cs_kind_worst[4];
static int cs_passed_worst;
static longint cs_offered[NCL];  // cycles with C offered to the bank
static longint cs_run[NCL];
static longint cs_longest_run[NCL];  // most consecutive cycles with C offered
static longint cs_shared_cycles;  // two or more clients offered C to the bank
static longint cs_stalled_cycles;  // C offered to the bank, no C beat taken there

function void cs_reset();
  for (int c = 0; c < NCL; c++) begin
    cs_since[c] = -1;
    cs_beat[c] = 0;
    cs_flagged[c] = 1'b0;
    cs_passed[c] = 0;
    cs_worst[c] = 0;
    cs_sum[c] = 0;
    for (int k = 0; k < 4; k++) cs_kind_count[c][k] = 0;
    cs_offered[c] = 0;
    cs_run[c] = 0;
    cs_longest_run[c] = 0;
  end
  for (int k = 0; k < 4; k++) cs_kind_worst[k] = 0;
  cs_passed_worst = 0;
  cs_shared_cycles = 0;
  cs_stalled_cycles = 0;
endfunction

static function void c_stream_sample(input logic [NCL-1:0] valid, input logic [NCL-1:0] ready,
                                     input logic [NCL-1:0][1:0] opcode, input logic [NCL-1:0][ABITS-1:0] address);
  int offering = 0;
  logic taken = 1'b0;
  logic [NCL-1:0] first_taken = '0;
  if (!cs_on) return;
  for (int c = 0; c < NCL; c++) begin
    logic here = valid[c] && bank_of(u64'(address[c]) >> 6) == cs_bank;
    if (!here) begin
      cs_run[c] = 0;
      continue;
    end
    offering++;
    cs_offered[c]++;
    if (++cs_run[c] > cs_longest_run[c]) cs_longest_run[c] = cs_run[c];
    if (cs_since[c] < 0) begin
      cs_since[c] = cycle;
      cs_passed[c] = 0;
    end
    if (!ready[c]) begin
      if (cycle - cs_since[c] > CS_BOUND && !cs_flagged[c]) begin
        tb_error($sformatf("client %0d C opcode %0d line %h offered at %0d not taken in %0d cycles", c, opcode[c],
                           u64'(address[c]) >> 6, cs_since[c], CS_BOUND));
        cs_flagged[c] = 1'b1;
      end
      continue;
    end
    taken = 1'b1;
    if (cs_beat[c] == 0) first_taken[c] = 1'b1;
    if (++cs_beat[c] == ((opcode[c] == C_PROBE_ACK_DATA || opcode[c] == C_RELEASE_DATA) ? NBEATS : 1)) begin
      longint wait_cycles = cycle - cs_since[c];
      if (wait_cycles > cs_worst[c]) cs_worst[c] = wait_cycles;
      if (wait_cycles > cs_kind_worst[opcode[c]]) cs_kind_worst[opcode[c]] = wait_cycles;
      cs_sum[c] += wait_cycles;
      cs_kind_count[c][opcode[c]]++;
      cs_beat[c] = 0;
      cs_since[c] = -1;
      cs_flagged[c] = 1'b0;
    end
  end
  if (offering > 1) cs_shared_cycles++;
  if (offering > 0 && !taken) cs_stalled_cycles++;
  // messages that went ahead of a head still waiting for its first beat
  for (int c = 0; c < NCL; c++)
    if (cs_since[c] >= 0 && cs_beat[c] == 0 && !first_taken[c]) begin
      for (int o = 0; o < NCL; o++) if (o != c && first_taken[o]) cs_passed[c]++;
      if (cs_passed[c] > cs_passed_worst) cs_passed_worst = cs_passed[c];
    end
endfunction

// Traffic slots. Stream line: the streamer releases it, acquires it again by a store, and so on.
// Release line: its client acquires it (store or load, so ReleaseData or Release), releases it.
// Probe line: its client acquires it (M or E), a DMA read takes it to S (ProbeS: ProbeAckData or
// ProbeAck E), a DMA write to I (ProbeI: ProbeAck S). The DMA holds no line, so no probe goes to
// the streamer, whose B waits while its C queue is long (the client model).
typedef enum int {
  CS_STREAM,
  CS_RELEASE,
  CS_PROBE
} cs_kind_e;

typedef struct {
  cs_kind_e kind;
  int client;
  u64 line;
  int step;  // next step of the slot's cycle
  int op;  // operation in flight, 0: none
  longint next_at;
} cs_slot_t;

cs_slot_t cs_slots[$];
longint cs_releases[NCL];  // releases pushed in the round, each one C message
longint cs_value = 0;

function int cs_store(input int client, input u64 line);
  cs_value++;
  return push(client, OP_STORE, line, 8 * int'(cs_value % 8), 8,
              64'hC5A0_0000_0000_0000 | (u64'(client) << 40) | cs_value);
endfunction

function int cs_acquire(input int client, input u64 line);
  return ($urandom_range(1) != 0) ? cs_store(client, line) : push(client, OP_LOAD, line, 0);
endfunction

// One 16-byte DMA burst into the line
function int cs_dma(input logic write, input int slot, input u64 line);
  cs_value++;
  return dma_push(write, slot % 16, (line << 6) + u64'(16 * (cs_value % 4)), 1, 4, DMA_INCR, int'(cs_value));
endfunction

function int cs_release(input int client, input u64 line);
  cs_releases[client]++;
  return push(client, OP_RELEASE, line);
endfunction

// One cycle of the traffic: slots whose operation is done move on; new ones only while issuing
function void cs_step(input int streamer, input logic issuing);
  foreach (cs_slots[k]) begin
    cs_slot_t s = cs_slots[k];
    int steps = (s.kind == CS_PROBE) ? 3 : 2;
    if (s.op != 0) begin
      if (!results[s.op].done) continue;
      s.op = 0;
      s.step = (s.step + 1) % steps;
      // the other clients and the DMA pause before each step, the streamer never
      s.next_at = cycle + ((s.kind == CS_STREAM) ? 0 : $urandom_range(CS_PAUSE));
    end
    if (issuing && cycle >= s.next_at) begin
      case (s.kind)
        CS_STREAM: s.op = (s.step == 0) ? cs_release(streamer, s.line) : cs_store(streamer, s.line);
        CS_RELEASE: s.op = (s.step == 0) ? cs_release(s.client, s.line) : cs_acquire(s.client, s.line);
        default:
          case (s.step)
            0: s.op = cs_dma(1'b0, k, s.line);
            1: s.op = cs_dma(1'b1, k, s.line);
            default: s.op = cs_acquire(s.client, s.line);
          endcase
      endcase
    end
    cs_slots[k] = s;
  end
endfunction

function logic cs_slots_idle();
  foreach (cs_slots[k]) if (cs_slots[k].op != 0 && !results[cs_slots[k].op].done) return 1'b0;
  return 1'b1;
endfunction

// Lines of the test: one in every set of the bank before a set gets a second
function u64 cs_next_line(input int bank, inout int count);
  u64 line = line_in_set(bank, count % NSETS, 40 + count / NSETS);
  count++;
  return line;
endfunction

function void cs_add(input cs_kind_e kind, input int client, input u64 line);
  cs_slot_t s;
  s.kind = kind;
  s.client = client;
  s.line = line;
  s.step = 0;
  s.op = 0;
  s.next_at = 0;
  cs_slots.push_back(s);
endfunction

// ---------------------------------------------------------------------------------------
// c_stream_wait: per round, one client (client 0, then the last client, in turn) releases
// CS_STREAM_LINES Modified lines of one bank at once and re-acquires each by a store as its
// ReleaseAck comes, so its C is offered without a gap for longer than the bound and the bank's C
// stalls with messages offered (counted at the ports); every other client releases lines of that bank (Release and
// ReleaseData) and answers the probes of DMA reads and writes of its probe lines (ProbeAck and
// ProbeAckData) at random times beside it, for CS_SPAN cycles. Checked: every C message to the
// bank taken within CS_BOUND cycles of its first offer (port monitor), every operation done,
// C messages per client equal to its releases and probes, every grant's data golden (client
// model), ReleaseAcks in order, memory golden after a whole-cache flush, every line read back.
// ---------------------------------------------------------------------------------------
task t_c_stream_wait();
  int rounds = (len > 0) ? len : 2;
  int bank = NBANKS - 1;
  int line_count = 0;
  longint worst_all = 0, msgs_all = 0;
  longint stalled_all = 0, shared_all = 0;
  int passed_all = 0;
  longint kind_worst_all[4] = '{default: 0};
  longint kind_count_all[4] = '{default: 0};
  longint shortest_stream_run = -1;
  u64 stream_lines[$];
  u64 other_lines[$];  // CS_RELEASE_LINES then CS_PROBE_LINES for each client but the streamer
  if (NCL < 2) begin
    tb_error("needs two clients");
    return;
  end
  // every round on the same lines, a way of each set left free, so no line is ever evicted
  if (CS_STREAM_LINES + (NCL - 1) * (CS_RELEASE_LINES + CS_PROBE_LINES) > (NWAYS - 1) * NSETS)
    tb_error("case not formed: the lines do not fit in all but one way of the bank");
  for (int i = 0; i < CS_STREAM_LINES; i++) stream_lines.push_back(cs_next_line(bank, line_count));
  for (int i = 0; i < (NCL - 1) * (CS_RELEASE_LINES + CS_PROBE_LINES); i++)
    other_lines.push_back(cs_next_line(bank, line_count));
  l1_capacity = CS_STREAM_LINES + 64;
  silent_pct = 0;
  for (int round = 0; round < rounds; round++) begin
    int streamer = (round % 2 == 0) ? 0 : NCL - 1;
    int ids[$];
    int j = 0;
    longint probes0[NCL];
    longint n;
    string what = $sformatf("round %0d (streamer %0d, bank %0d)", round, streamer, bank);
    cs_slots = {};
    foreach (stream_lines[i]) cs_add(CS_STREAM, streamer, stream_lines[i]);
    for (int c = 0; c < NCL; c++) begin
      if (c == streamer) continue;
      for (int i = 0; i < CS_RELEASE_LINES; i++) cs_add(CS_RELEASE, c, other_lines[j++]);
      for (int i = 0; i < CS_PROBE_LINES; i++) cs_add(CS_PROBE, c, other_lines[j++]);
    end
    // every slot starts with its line held: by the streamer (stream lines) or by its client
    foreach (cs_slots[k])
      ids.push_back((cs_slots[k].kind == CS_STREAM) ? cs_store(streamer, cs_slots[k].line) :
                                                      cs_acquire(cs_slots[k].client, cs_slots[k].line));
    foreach (ids[i]) wait_op(ids[i], 20000);
    wait_all_idle();
    tick(20);
    for (int c = 0; c < NCL; c++) begin
      cs_releases[c] = 0;
      probes0[c] = mon_probes[c];
    end
    cs_reset();
    cs_bank = bank;
    cs_on = 1'b1;
    repeat (CS_SPAN) begin
      cs_step(streamer, 1'b1);
      tick(1);
    end
    n = 0;
    while (!cs_slots_idle() && n < 20000) begin
      cs_step(streamer, 1'b0);
      tick(1);
      n++;
    end
    if (!cs_slots_idle()) begin
      foreach (cs_slots[k])
        if (cs_slots[k].op != 0 && !results[cs_slots[k].op].done)
          tb_error($sformatf("%s: slot %0d (kind %0d, client %0d, step %0d) on line %h not done %0d cycles %s", what,
                             k, cs_slots[k].kind, cs_slots[k].client, cs_slots[k].step, cs_slots[k].line, n,
                             "after the traffic stopped"));
    end
    wait_all_idle();
    tick(20);
    cs_on = 1'b0;
    // every release and every probe answer is one C message, all to this bank
    for (int c = 0; c < NCL; c++) begin
      longint got = 0;
      for (int k = 0; k < 4; k++) got += cs_kind_count[c][k];
      if (got != cs_releases[c] + (mon_probes[c] - probes0[c]))
        tb_error($sformatf("%s: client %0d: %0d C messages taken, for %0d releases and %0d probes", what, c, got,
                           cs_releases[c], mon_probes[c] - probes0[c]));
      if (c != streamer && (cs_kind_count[c][C_RELEASE] + cs_kind_count[c][C_RELEASE_DATA] == 0 ||
                            cs_kind_count[c][C_PROBE_ACK] + cs_kind_count[c][C_PROBE_ACK_DATA] == 0))
        tb_error($sformatf("%s: case not formed: client %0d sent %0d releases and %0d probe answers", what, c,
                           cs_kind_count[c][C_RELEASE] + cs_kind_count[c][C_RELEASE_DATA],
                           cs_kind_count[c][C_PROBE_ACK] + cs_kind_count[c][C_PROBE_ACK_DATA]));
      if (cs_worst[c] > worst_all) worst_all = cs_worst[c];
      for (int k = 0; k < 4; k++) kind_count_all[k] += cs_kind_count[c][k];
      msgs_all += got;
      if (debug)
        $display("%0d %s: client %0d %0d C messages, mean wait %0d, worst %0d, offered %0d cycles, longest run %0d",
                 cycle, what, c, got, (got > 0) ? cs_sum[c] / got : 0, cs_worst[c], cs_offered[c], cs_longest_run[c]);
    end
    // a client served only when the streamer pauses would wait past the bound: the stream must
    // offer C without a gap for longer than the bound
    if (cs_longest_run[streamer] < 3 * CS_BOUND / 2)
      tb_error($sformatf("%s: case not formed: longest unbroken C offer of the streamer %0d cycles, under %0d", what,
                         cs_longest_run[streamer], 3 * CS_BOUND / 2));
    if (shortest_stream_run < 0 || cs_longest_run[streamer] < shortest_stream_run)
      shortest_stream_run = cs_longest_run[streamer];
    for (int k = 0; k < 4; k++) if (cs_kind_worst[k] > kind_worst_all[k]) kind_worst_all[k] = cs_kind_worst[k];
    if (cs_passed_worst > passed_all) passed_all = cs_passed_worst;
    stalled_all += cs_stalled_cycles;
    shared_all += cs_shared_cycles;
    if (cs_stalled_cycles == 0)
      tb_error($sformatf("%s: case not formed: the bank's C never stalled with C offered", what));
    // L1s emptied: the next round uses the same lines
    ids = {};
    for (int c = 0; c < NCL; c++) ids.push_back(push(c, OP_FLUSH, 0));
    foreach (ids[i]) wait_op(ids[i], 50000);
    wait_all_idle();
  end
  // the released data in memory: whole-cache flush, then memory against the golden model
  cmo_run(CMO_FLUSH, SCOPE_ALL, 0, 32'h0, 1'b0, "flush_all", 100000);
  foreach (stream_lines[i]) expect_mem_latest(stream_lines[i], "after the whole-cache flush");
  foreach (other_lines[i]) expect_mem_latest(other_lines[i], "after the whole-cache flush");
  details = {details, $sformatf("rounds=%0d c_msgs=%0d worst_wait=%0d (ProbeAck %0d ProbeAckData %0d Release %0d ",
                                rounds, msgs_all, worst_all, kind_worst_all[0], kind_worst_all[1], kind_worst_all[2]),
             $sformatf("ReleaseData %0d) ", kind_worst_all[3])};
  details = {details, $sformatf("msgs_by_opcode=%0d/%0d/%0d/%0d most_passed=%0d stream_run=%0d shared=%0d stalled=%0d ",
                                kind_count_all[0], kind_count_all[1], kind_count_all[2], kind_count_all[3], passed_all,
                                shortest_stream_run, shared_all, stalled_all)};
  end_check();
endtask

task run_c_stream_test(input string name, output logic found);
  found = 1'b1;
  case (name)
    "c_stream_wait": t_c_stream_wait();
    default: found = 1'b0;
  endcase
endtask
