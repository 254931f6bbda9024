-- Pyay-L2 client coherence protocol: MESI clients on the five channels and one inclusive L2 bank
-- (line lock, MSHRs, fill queue with secondary-miss merging, grant-ack table, writeback buffer,
-- memory, prefetch, DMA and AMO), checked with rumur for the four invariants and for progress.

const  -- full size; the Makefile checks three reduced configurations (README.rst)
  NUM_CLIENTS: 3;
  NUM_LINES: 2;      -- both lines map to the one set below, so each miss evicts the other
  NUM_MSHRS: 2;
  NUM_FILLQ: 1;
  NUM_GRANTACK: 2;   -- MSHRS entries per bank
  NUM_WB: 2;         -- MSHRS entries per bank
  A_DEPTH: 1;
  B_DEPTH: 1;
  C_DEPTH: 1;
  D_DEPTH: 1;
  E_DEPTH: 1;
  DMA_ON: true;      -- I/O port requests (read, full write, partial write)
  AMO_ON: true;      -- client Atomic on channel A
  PF_ON: true;       -- prefetches: fills with no requester, adopted by a later acquire
  MAX_REQUESTS: 6;   -- client requests (acquire, release, atomic) outstanding at once, all clients

type
  client_t: scalarset(NUM_CLIENTS);
  line_t: scalarset(NUM_LINES);
  mshr_t: scalarset(NUM_MSHRS);
  fill_t: scalarset(NUM_FILLQ);
  ga_t: scalarset(NUM_GRANTACK);
  wb_t: scalarset(NUM_WB);
  value_t: 0..1;

  l1_state_t: enum { L1_I, L1_S, L1_E, L1_M };
  l1_pend_t: enum { P_NONE, P_ACQ_S, P_ACQ_M_I, P_ACQ_M_S, P_REL, P_AMO };

  a_op_t: enum { A_ACQ_S, A_ACQ_M_I, A_ACQ_M_S, A_ATOMIC };
  b_op_t: enum { B_PROBE_S, B_PROBE_I };
  c_op_t: enum { C_PROBE_ACK, C_PROBE_ACK_DATA, C_RELEASE, C_RELEASE_DATA };
  d_op_t: enum { D_GRANT_DATA, D_GRANT, D_RELEASE_ACK, D_ATOMIC_ACK };

  a_msg_t: record op: a_op_t; line: line_t; end;
  b_msg_t: record op: b_op_t; line: line_t; end;
  c_msg_t: record op: c_op_t; line: line_t; had_copy: boolean; data: value_t; end;
  d_msg_t: record op: d_op_t; line: line_t; cap: l1_state_t; data: value_t; sink: ga_t; end;
  e_msg_t: record sink: ga_t; end;

  a_queue_t: record count: 0..A_DEPTH; entry: array[0..A_DEPTH-1] of a_msg_t; end;
  b_queue_t: record count: 0..B_DEPTH; entry: array[0..B_DEPTH-1] of b_msg_t; end;
  c_queue_t: record count: 0..C_DEPTH; entry: array[0..C_DEPTH-1] of c_msg_t; end;
  d_queue_t: record count: 0..D_DEPTH; entry: array[0..D_DEPTH-1] of d_msg_t; end;
  e_queue_t: record count: 0..E_DEPTH; entry: array[0..E_DEPTH-1] of e_msg_t; end;

  l1_line_t: record state: l1_state_t; pend: l1_pend_t; data: value_t; end;
  client_rec_t: record
    line: array[line_t] of l1_line_t;
    a: a_queue_t;  -- client to L2
    b: b_queue_t;  -- L2 to client
    c: c_queue_t;  -- client to L2
    d: d_queue_t;  -- L2 to client
    e: e_queue_t;  -- client to L2
  end;

  -- the one way of the one set: tag, L2 state, directory and the line's data
  way_t: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
    data: value_t;
    sharer: array[client_t] of boolean;
    owned: boolean;  -- one client holds E or M; L2 data may be stale
  end;

  mshr_kind_t: enum { M_FREE, M_ACQ, M_ATOMIC, M_DMA_RD, M_DMA_WR, M_PF };
  mshr_phase_t: enum {
    PH_WAIT,    -- parked behind the line's lock holder
    PH_LOOKUP,  -- owns the line; looks up (again while its set has no free way)
    PH_PROBE,   -- hit: probes of the request line out, acks pending
    PH_READY,   -- hit, acks in: grant, DMA data, DMA merge or AMO read-modify-write
    PH_MISS,    -- miss: victim back-invalidation and memory read in parallel
    PH_MEM_WR,  -- DMA write miss: memory write out, line held until B
    PH_JOINED   -- secondary merged into a live fill: waits for its grant from the fill entry
  };
  victim_state_t: enum { V_NONE, V_PROBE };
  read_state_t: enum { R_NONE, R_MEM, R_FWD, R_DONE };
  mshr_rec_t: record
    kind: mshr_kind_t;
    phase: mshr_phase_t;
    client: client_t;
    line: line_t;
    op: a_op_t;
    probe_op: b_op_t;
    to_probe: array[client_t] of boolean;  -- B not yet sent
    ack_wait: array[client_t] of boolean;  -- C ack not yet sunk
    victim_state: victim_state_t;
    victim: line_t;
    read_state: read_state_t;
    read_data: value_t;
    fill: fill_t;
    dma_partial: boolean;  -- partial DMA write: merged with the old data
    dma_data: value_t;
  end;

  -- fill entry F, taken by the primary's miss: the line's only copy in L2 until its FILL pass
  fill_primary_t: enum { FP_PF, FP_S, FP_M };  -- prefetch not adopted, AcquireS, AcquireM
  fill_rec_t: record
    valid: boolean;
    line: line_t;
    has_data: boolean;     -- R data (or the writeback buffer's line) is in
    data: value_t;
    dirty: boolean;        -- a ReleaseData merged into the entry
    handed: boolean;       -- the miss's MSHR has freed (read and victim done): FILL pass due
    written: boolean;      -- FILL pass done: the line is in its way, joins closed
    primary: fill_primary_t;
    primary_due: boolean;  -- the primary's grant is still to send
    e_fixed: boolean;      -- the primary AcquireS's cap is fixed as E: joins closed
    owned: boolean;        -- a sole E or M grant has gone (until the FILL pass)
    sharer: array[client_t] of boolean;  -- live sharer vector (until the FILL pass)
    count: 0..NUM_CLIENTS;
    req: array[0..NUM_CLIENTS-1] of client_t;       -- grants still to send, primary first
    overtook: array[0..NUM_CLIENTS-1] of boolean;   -- ghost: merged past a parked request
  end;

  grant_ack_rec_t: record valid: boolean; client: client_t; line: line_t; end;

  wb_rec_t: record
    valid: boolean;
    line: line_t;
    data: value_t;
    behind: boolean;  -- an older write of the same line is in flight
  end;

  waiter_queue_t: record count: 0..NUM_MSHRS; entry: array[0..NUM_MSHRS-1] of mshr_t; end;

  dma_op_t: enum { DMA_RD, DMA_WR_FULL, DMA_WR_PART };
  dma_state_t: enum { DMA_IDLE, DMA_QUEUED, DMA_BUSY };

var
  -- in this order in the state (rumur --reorder-fields off): its symmetry heuristic sorts clients
  -- and lines by the fields in state order, and the bank state first ranks them nearly canonically
  fillq: array[fill_t] of fill_rec_t;
  way: way_t;
  mshr: array[mshr_t] of mshr_rec_t;
  grant_ack: array[ga_t] of grant_ack_rec_t;
  wb: array[wb_t] of wb_rec_t;
  waiters: array[line_t] of waiter_queue_t;
  mem: array[line_t] of value_t;
  dma_state: dma_state_t;
  dma_op: dma_op_t;
  dma_line: line_t;
  dma_data: value_t;
  cl: array[client_t] of client_rec_t;
  -- ghost state
  latest: array[line_t] of value_t;                     -- last value in each line's coherence order
  grant_out: array[client_t] of array[line_t] of boolean;  -- grant sent, not yet taken by the client

------------------------------------------------------------------------------------------------
-- channel queues

procedure send_a(c: client_t; op: a_op_t; l: line_t);
begin
  alias q: cl[c].a do
    assert q.count < A_DEPTH "A queue overflow";
    q.entry[q.count].op := op;
    q.entry[q.count].line := l;
    q.count := q.count + 1;
  end;
end;

procedure pop_a(c: client_t);
begin
  alias q: cl[c].a do
    for i: 0..A_DEPTH-1 do if i + 1 < q.count then q.entry[i] := q.entry[i + 1]; end; end;
    undefine q.entry[q.count - 1];
    q.count := q.count - 1;
  end;
end;

procedure send_b(c: client_t; op: b_op_t; l: line_t);
begin
  alias q: cl[c].b do
    assert q.count < B_DEPTH "B queue overflow";
    q.entry[q.count].op := op;
    q.entry[q.count].line := l;
    q.count := q.count + 1;
  end;
end;

procedure pop_b(c: client_t);
begin
  alias q: cl[c].b do
    for i: 0..B_DEPTH-1 do if i + 1 < q.count then q.entry[i] := q.entry[i + 1]; end; end;
    undefine q.entry[q.count - 1];
    q.count := q.count - 1;
  end;
end;

procedure send_c(c: client_t; op: c_op_t; l: line_t; had_copy: boolean; data: value_t; with_data: boolean);
begin
  alias q: cl[c].c do
    assert q.count < C_DEPTH "C queue overflow";
    q.entry[q.count].op := op;
    q.entry[q.count].line := l;
    if op = C_PROBE_ACK | op = C_PROBE_ACK_DATA then
      q.entry[q.count].had_copy := had_copy;
    end;
    if with_data then
      q.entry[q.count].data := data;
    end;
    q.count := q.count + 1;
  end;
end;

procedure pop_c(c: client_t);
begin
  alias q: cl[c].c do
    for i: 0..C_DEPTH-1 do if i + 1 < q.count then q.entry[i] := q.entry[i + 1]; end; end;
    undefine q.entry[q.count - 1];
    q.count := q.count - 1;
  end;
end;

procedure send_d(c: client_t; op: d_op_t; l: line_t);
begin
  alias q: cl[c].d do
    assert q.count < D_DEPTH "D queue overflow";
    q.entry[q.count].op := op;
    q.entry[q.count].line := l;
    q.count := q.count + 1;
  end;
end;

procedure pop_d(c: client_t);
begin
  alias q: cl[c].d do
    for i: 0..D_DEPTH-1 do if i + 1 < q.count then q.entry[i] := q.entry[i + 1]; end; end;
    undefine q.entry[q.count - 1];
    q.count := q.count - 1;
  end;
end;

procedure send_e(c: client_t; g: ga_t);
begin
  alias q: cl[c].e do
    assert q.count < E_DEPTH "E queue overflow";
    q.entry[q.count].sink := g;
    q.count := q.count + 1;
  end;
end;

procedure pop_e(c: client_t);
begin
  alias q: cl[c].e do
    for i: 0..E_DEPTH-1 do if i + 1 < q.count then q.entry[i] := q.entry[i + 1]; end; end;
    undefine q.entry[q.count - 1];
    q.count := q.count - 1;
  end;
end;

------------------------------------------------------------------------------------------------
-- data values relative to the line's latest one: the protocol only copies and compares data, so
-- flipping every copy of one line gives an equivalent state; after each write of latest[l] all
-- copies of l are flipped when latest[l] is 1 (latest is then always 0)

procedure flip(var v: value_t);
begin
  if !isundefined(v) then v := 1 - v; end;
end;

-- a value that is never read again before it is overwritten is left undefined, so states that
-- differ only in it are one: memory's copy once a newer value exists in a cache (it is written
-- back before any read of memory), and the L2's copies once an L1 has stored into its M copy (M
-- is never dropped silently, so the data comes back before the L2 copy is read); a read of such a
-- value would be a stale read and is reported by rumur as a read of an undefined value
procedure memory_stale(l: line_t);
begin
  undefine mem[l];
end;

procedure l2_stale(l: line_t);
begin
  memory_stale(l);
  -- dirty too: the M copy comes back with its data, which sets it, before it is read
  if way.valid & way.line = l then undefine way.data; way.dirty := true; end;
  for f: fill_t do
    if fillq[f].valid & fillq[f].line = l then undefine fillq[f].data; fillq[f].dirty := true; end;
  end;
end;

procedure normalise(l: line_t);
begin
  if latest[l] = 1 then
    for c: client_t do
      flip(cl[c].line[l].data);
      for i: 0..C_DEPTH-1 do
        if i < cl[c].c.count & cl[c].c.entry[i].line = l then flip(cl[c].c.entry[i].data); end;
      end;
      for i: 0..D_DEPTH-1 do
        if i < cl[c].d.count & cl[c].d.entry[i].line = l then flip(cl[c].d.entry[i].data); end;
      end;
    end;
    if way.valid & way.line = l then flip(way.data); end;
    for f: fill_t do
      if fillq[f].valid & fillq[f].line = l then flip(fillq[f].data); end;
    end;
    for w: wb_t do
      if wb[w].valid & wb[w].line = l then flip(wb[w].data); end;
    end;
    for m: mshr_t do
      if mshr[m].kind != M_FREE & mshr[m].line = l then
        flip(mshr[m].read_data);
        flip(mshr[m].dma_data);
      end;
    end;
    if dma_state != DMA_IDLE & dma_line = l then flip(dma_data); end;
    flip(mem[l]);
    latest[l] := 0;
  end;
end;

------------------------------------------------------------------------------------------------
-- bank helpers

function way_holds(l: line_t): boolean;
begin
  return way.valid & way.line = l;
end;

-- a client may start a request: one per line, and at most MAX_REQUESTS in the whole system
function client_idle(c: client_t; l: line_t): boolean;
var n: 0..NUM_CLIENTS * NUM_LINES;
begin
  if cl[c].line[l].pend != P_NONE then return false; end;
  n := 0;
  for d: client_t do
    for k: line_t do
      if cl[d].line[k].pend != P_NONE then n := n + 1; end;
    end;
  end;
  return n < MAX_REQUESTS;
end;

function is_acquire(p: l1_pend_t): boolean;
begin
  return p = P_ACQ_S | p = P_ACQ_M_I | p = P_ACQ_M_S;
end;

-- lock holders of a line: an active MSHR (request line, or victim while evicting), a fill-queue
-- entry, a grant-ack entry; parked waiters and merged secondaries hold nothing
function line_held(l: line_t): boolean;
begin
  for m: mshr_t do
    if mshr[m].kind != M_FREE & mshr[m].phase != PH_WAIT & mshr[m].phase != PH_JOINED then
      if mshr[m].line = l then return true; end;
      if mshr[m].victim_state = V_PROBE & mshr[m].victim = l then return true; end;
    end;
  end;
  for f: fill_t do
    if fillq[f].valid & fillq[f].line = l then return true; end;
  end;
  for g: ga_t do
    if grant_ack[g].valid & grant_ack[g].line = l then return true; end;
  end;
  return false;
end;

function wb_has(l: line_t): boolean;
begin
  return exists w: wb_t do wb[w].valid & wb[w].line = l end;
end;

-- a read of a line in the writeback buffer takes the newest copy from there
function wb_newest(l: line_t): value_t;
begin
  for w: wb_t do
    if wb[w].valid & wb[w].line = l & wb[w].behind then return wb[w].data; end;
  end;
  for w: wb_t do
    if wb[w].valid & wb[w].line = l then return wb[w].data; end;
  end;
  error "no writeback entry for the line";
  return 0;
end;

-- the way is free for a new allocation: no other miss or pending fill owns it and its line is not locked
function way_claimable(m: mshr_t): boolean;
begin
  for n: mshr_t do
    if n != m & mshr[n].kind != M_FREE & mshr[n].phase = PH_MISS &
       (mshr[n].kind = M_ACQ | mshr[n].kind = M_ATOMIC | mshr[n].kind = M_PF) then
      return false;
    end;
  end;
  for f: fill_t do
    if fillq[f].valid & !fillq[f].written then return false; end;
  end;
  if way.valid then
    return !line_held(way.line);
  end;
  return true;
end;

function free_fill_exists(): boolean;
begin
  return exists f: fill_t do !fillq[f].valid end;
end;

function free_ga_exists(): boolean;
begin
  return exists g: ga_t do !grant_ack[g].valid end;
end;

function probes_done(m: mshr_t): boolean;
begin
  return forall t: client_t do !mshr[m].to_probe[t] & !mshr[m].ack_wait[t] end;
end;

procedure clear_mshr(m: mshr_t);
begin
  alias r: mshr[m] do
    r.kind := M_FREE;
    undefine r.phase;
    undefine r.client;
    undefine r.line;
    undefine r.op;
    undefine r.probe_op;
    for t: client_t do
      r.to_probe[t] := false;
      r.ack_wait[t] := false;
    end;
    r.victim_state := V_NONE;
    undefine r.victim;
    r.read_state := R_NONE;
    undefine r.read_data;
    undefine r.fill;
    r.dma_partial := false;
    undefine r.dma_data;
  end;
end;

procedure clear_way();
begin
  way.valid := false;
  undefine way.line;
  way.dirty := false;
  undefine way.data;
  for t: client_t do way.sharer[t] := false; end;
  way.owned := false;
end;

procedure clear_fill(f: fill_t);
begin
  alias e: fillq[f] do
    e.valid := false;
    undefine e.line;
    e.has_data := false;
    undefine e.data;
    e.dirty := false;
    e.handed := false;
    e.written := false;
    undefine e.primary;
    e.primary_due := false;
    e.e_fixed := false;
    e.owned := false;
    for t: client_t do e.sharer[t] := false; end;
    e.count := 0;
    undefine e.req;
    for i: 0..NUM_CLIENTS-1 do e.overtook[i] := false; end;
  end;
end;

procedure fill_push(f: fill_t; c: client_t; overtook: boolean);
begin
  alias e: fillq[f] do
    assert e.count < NUM_CLIENTS "fill requester list overflow";
    e.req[e.count] := c;
    e.overtook[e.count] := overtook;
    e.count := e.count + 1;
  end;
end;

procedure fill_pop(f: fill_t);
begin
  alias e: fillq[f] do
    for i: 0..NUM_CLIENTS-2 do
      if i + 1 < e.count then
        e.req[i] := e.req[i + 1];
        e.overtook[i] := e.overtook[i + 1];
      end;
    end;
    undefine e.req[e.count - 1];
    e.overtook[e.count - 1] := false;
    e.count := e.count - 1;
  end;
end;

-- the grant of an acquire: ghost check of one grant per acquire, grant-ack entry before the first beat
procedure send_grant(c: client_t; l: line_t; op: d_op_t; cap: l1_state_t; data: value_t);
var g: ga_t;
begin
  assert is_acquire(cl[c].line[l].pend) "grant without an outstanding acquire";
  assert !grant_out[c][l] "second grant for one acquire";
  grant_out[c][l] := true;
  undefine g;
  for h: ga_t do
    if isundefined(g) & !grant_ack[h].valid then g := h; end;
  end;
  assert !isundefined(g) "no free grant-ack entry";
  grant_ack[g].valid := true;
  grant_ack[g].client := c;
  grant_ack[g].line := l;
  send_d(c, op, l);
  alias e: cl[c].d.entry[cl[c].d.count - 1] do
    e.cap := cap;
    if op = D_GRANT_DATA then e.data := data; end;
    e.sink := g;
  end;
end;

function probe_line(m: mshr_t): line_t;
begin
  if mshr[m].phase = PH_PROBE then return mshr[m].line; end;
  return mshr[m].victim;
end;

-- one probe into its target's B queue
procedure send_probe(m: mshr_t; t: client_t);
begin
  -- rule (2): never a probe to a client whose grant of this line is unacknowledged
  assert !(exists g: ga_t do grant_ack[g].valid & grant_ack[g].client = t &
                             grant_ack[g].line = probe_line(m) end)
    "probe to a client with an unacknowledged grant";
  send_b(t, mshr[m].probe_op, probe_line(m));
  mshr[m].to_probe[t] := false;
end;

-- the fan-out goes out in the step that decides it: one way means one probing transaction at a
-- time, so every target's B queue is empty here (asserted) and no probe order is lost (README.rst)
procedure send_probes(m: mshr_t);
begin
  for t: client_t do
    if mshr[m].to_probe[t] then
      assert cl[t].b.count < B_DEPTH "probe decided while its target's B queue is busy";
      send_probe(m, t);
    end;
  end;
end;

-- start probing: request line (hit) or victim (miss)
procedure start_hit(m: mshr_t);
var any: boolean;
begin
  alias r: mshr[m] do
    any := false;
    for t: client_t do
      r.to_probe[t] := false;
      if way.sharer[t] then
        if r.kind = M_ACQ then
          if r.op = A_ACQ_S then
            r.to_probe[t] := way.owned & t != r.client;   -- ProbeS to another owner
          else
            r.to_probe[t] := t != r.client;               -- ProbeI to every other sharer
          end;
        elsif r.kind = M_ATOMIC | r.kind = M_DMA_WR then
          r.to_probe[t] := true;                          -- recall every copy, the requester's too
        elsif r.kind = M_DMA_RD then
          r.to_probe[t] := way.owned;                     -- ProbeS to the owner only
        end;
      end;
      r.ack_wait[t] := r.to_probe[t];
      any := any | r.to_probe[t];
    end;
    if r.kind = M_ACQ & r.op = A_ACQ_S | r.kind = M_DMA_RD then
      r.probe_op := B_PROBE_S;
    else
      r.probe_op := B_PROBE_I;
    end;
    if any then
      r.phase := PH_PROBE;
      send_probes(m);
    else
      undefine r.probe_op;
      r.phase := PH_READY;
    end;
  end;
end;

procedure start_miss(m: mshr_t);
var f: fill_t;
begin
  alias r: mshr[m] do
    r.phase := PH_MISS;
    -- AR at once, or the newest copy from the writeback buffer
    if wb_has(r.line) then
      r.read_state := R_FWD;
      r.read_data := wb_newest(r.line);
    else
      r.read_state := R_MEM;
    end;
    if r.kind = M_ACQ | r.kind = M_PF then
      undefine f;
      for x: fill_t do
        if isundefined(f) & !fillq[x].valid then f := x; end;
      end;
      assert !isundefined(f) "no free fill entry at the miss";
      r.fill := f;
      alias e: fillq[f] do
        e.valid := true;
        e.line := r.line;
        if r.kind = M_PF then
          e.primary := FP_PF;
        else
          if r.op = A_ACQ_S then e.primary := FP_S; else e.primary := FP_M; end;
          e.primary_due := true;
          fill_push(f, r.client, false);
        end;
      end;
    end;
    r.victim_state := V_NONE;
    if (r.kind = M_ACQ | r.kind = M_ATOMIC | r.kind = M_PF) & way.valid then
      -- inclusive eviction: back-invalidate every sharer of the victim
      r.victim_state := V_PROBE;
      r.victim := way.line;
      r.probe_op := B_PROBE_I;
      for t: client_t do
        r.to_probe[t] := way.sharer[t];
        r.ack_wait[t] := way.sharer[t];
      end;
      send_probes(m);
    end;
  end;
end;

procedure dma_done();
begin
  dma_state := DMA_IDLE;
  undefine dma_op;
  undefine dma_line;
  undefine dma_data;
end;

-- what a lookup needs: a hit, a claimable way for an allocating miss, no older write for a DMA write
function lookup_ready(m: mshr_t): boolean;
begin
  alias r: mshr[m] do
    return way_holds(r.line) |
           r.kind = M_ACQ & way_claimable(m) & free_fill_exists() |
           r.kind = M_ATOMIC & way_claimable(m) |
           r.kind = M_DMA_RD |
           r.kind = M_DMA_WR & !wb_has(r.line);
  end;
end;

function ready_resources(m: mshr_t): boolean;
begin
  alias r: mshr[m] do
    if r.kind = M_ACQ then
      return free_ga_exists() & cl[r.client].d.count < D_DEPTH;
    elsif r.kind = M_ATOMIC then
      return cl[r.client].d.count < D_DEPTH;
    end;
    return true;
  end;
end;

-- a hit with its acks in: grant from the array (rule 5 for AcquireM fromS), AMO, DMA data or merge
procedure do_ready(m: mshr_t);
var c: client_t; l: line_t; others: boolean;
begin
  alias r: mshr[m] do
    l := r.line;
    assert way_holds(l) "line left the array under its transaction";
    if r.kind = M_ACQ then
      c := r.client;
      others := exists t: client_t do t != c & way.sharer[t] end;
      if r.op = A_ACQ_S then
        if others then
          send_grant(c, l, D_GRANT_DATA, L1_S, way.data);
          way.owned := false;
        else
          send_grant(c, l, D_GRANT_DATA, L1_E, way.data);
          way.owned := true;
        end;
      else
        assert !others "AcquireM granted with other sharers left";
        if r.op = A_ACQ_M_S & way.sharer[c] then
          cover "upgrade granted without data" true;
          send_grant(c, l, D_GRANT, L1_M, 0);
        else
          if r.op = A_ACQ_M_S then cover "upgrade of a lost copy granted with data" true; end;
          send_grant(c, l, D_GRANT_DATA, L1_M, way.data);
        end;
        way.owned := true;
      end;
      way.sharer[c] := true;
    elsif r.kind = M_ATOMIC then
      assert forall t: client_t do !way.sharer[t] end "AMO with copies left in clients";
      assert way.data = latest[l] "AMO read a stale value";
      send_d(r.client, D_ATOMIC_ACK, l);
      cl[r.client].d.entry[cl[r.client].d.count - 1].data := way.data;
      way.data := 1 - way.data;
      way.dirty := true;
      way.owned := false;
      latest[l] := way.data;
      memory_stale(l);
      normalise(l);
    elsif r.kind = M_DMA_RD then
      assert way.data = latest[l] "DMA read returned a stale value";
      dma_done();
    else
      assert forall t: client_t do !way.sharer[t] end "DMA write with copies left in clients";
      if r.dma_partial then
        assert way.data = latest[l] "DMA partial write merged into stale data";
        way.data := 1 - way.data;
      else
        way.data := r.dma_data;
      end;
      way.dirty := true;
      latest[l] := way.data;
      memory_stale(l);
      normalise(l);
      dma_done();
    end;
    clear_mshr(m);
  end;
end;

-- the fill entry's next grant can go: data in, a grant-ack entry and the requester's D slot free
function fill_can_grant(f: fill_t): boolean;
begin
  return fillq[f].valid & fillq[f].has_data & fillq[f].count > 0 & free_ga_exists() &
         cl[fillq[f].req[0]].d.count < D_DEPTH;
end;

-- a miss is done when its victim is gone and its data is in: an acquire or prefetch hands the
-- rest to its fill entry (FILL pass, grants); an AMO fills the way itself and goes on to its
-- read-modify-write
procedure miss_progress(m: mshr_t);
begin
  alias r: mshr[m] do
    if r.victim_state = V_NONE & r.read_state = R_DONE then
      if r.kind = M_ACQ | r.kind = M_PF then
        fillq[r.fill].handed := true;
        clear_mshr(m);
      else
        assert !way.valid "way not free for the fill";
        way.valid := true;
        way.line := r.line;
        way.dirty := false;
        for t: client_t do way.sharer[t] := false; end;
        way.data := r.read_data;
        way.owned := false;
        undefine r.read_data;
        r.read_state := R_NONE;
        r.phase := PH_READY;
        if ready_resources(m) then do_ready(m); end;
      end;
    end;
  end;
end;

-- the S1/S2 lookup of the request's pass through the pipe
procedure do_lookup(m: mshr_t);
begin
  alias r: mshr[m] do
    if way_holds(r.line) then
      start_hit(m);
      if r.phase = PH_READY & ready_resources(m) then do_ready(m); end;
    elsif r.kind = M_DMA_WR then
      -- write memory with strobes; MSHR and line lock held until B
      assert mem[r.line] = latest[r.line] "memory stale for an uncached line";
      if r.dma_partial then
        mem[r.line] := 1 - mem[r.line];
      else
        mem[r.line] := r.dma_data;
      end;
      latest[r.line] := mem[r.line];
      normalise(r.line);
      r.phase := PH_MEM_WR;
    else
      start_miss(m);
    end;
  end;
end;

-- a new request (A or DMA) in its reserved MSHR: merge into a live fill of its line (adopt a
-- prefetch's fill, or join an AcquireS's), park behind the lock holder, or own the line
procedure enter_line(m: mshr_t);
begin
  alias r: mshr[m] do
    r.phase := PH_WAIT;  -- not a holder while it looks
    if r.kind = M_ACQ then
      for f: fill_t do
        alias e: fillq[f] do
          if r.phase = PH_WAIT & e.valid & e.line = r.line & !e.written then
            if e.primary = FP_PF then
              cover "acquire adopts a prefetch's fill" true;
              if r.op = A_ACQ_S then e.primary := FP_S; else e.primary := FP_M; end;
              e.primary_due := true;
              fill_push(f, r.client, false);
              r.phase := PH_JOINED;
              undefine r.op;  -- never read again: the fill entry sends the grant
            elsif e.primary = FP_S & !e.e_fixed & r.op = A_ACQ_S then
              if waiters[r.line].count = 0 then
                cover "AcquireS joins a fill" true;
                if e.handed then cover "join with the FILL pass due" true; end;
                if !e.primary_due then cover "join after the primary's grant" true; end;
                fill_push(f, r.client, waiters[r.line].count > 0);
                r.phase := PH_JOINED;
                undefine r.op;
              else
                cover "AcquireS parks on an open fill: a request waits on the line" true;
              end;
            end;
          end;
          if r.phase = PH_WAIT & e.valid & e.line = r.line & e.written & e.count > 0 then
            cover "request parks on a written fill with grants still to send" true;
          end;
        end;
      end;
    end;
    if r.phase = PH_JOINED then
      -- merged: the fill entry holds the line and sends the grant
    elsif line_held(r.line) | waiters[r.line].count > 0 then
      cover "request parked behind the line lock" true;
      alias q: waiters[r.line] do
        q.entry[q.count] := m;
        q.count := q.count + 1;
      end;
    else
      r.phase := PH_LOOKUP;
    end;
  end;
end;

-- the holder's release wakes the oldest waiter, which re-enters at S0
procedure release_line(l: line_t);
var m: mshr_t;
begin
  if waiters[l].count > 0 & !line_held(l) then
    alias q: waiters[l] do
      m := q.entry[0];
      for i: 0..NUM_MSHRS-1 do if i + 1 < q.count then q.entry[i] := q.entry[i + 1]; end; end;
      undefine q.entry[q.count - 1];
      q.count := q.count - 1;
    end;
    mshr[m].phase := PH_LOOKUP;
    if lookup_ready(m) then do_lookup(m); end;
  end;
end;

-- the victim's probes are acked: it leaves the way, to a writeback entry if dirty
function victim_can_finish(m: mshr_t): boolean;
begin
  return mshr[m].victim_state = V_PROBE & probes_done(m) &
         (!way.dirty | exists w: wb_t do !wb[w].valid end);
end;

procedure victim_done(m: mshr_t);
var w: wb_t; v: line_t; l: line_t;
begin
  alias r: mshr[m] do
    v := r.victim;
    l := r.line;
    assert way_holds(v) "victim left the array";
    assert forall t: client_t do !way.sharer[t] end "victim still has sharers";
    if way.dirty then
      undefine w;
      for x: wb_t do
        if isundefined(w) & !wb[x].valid then w := x; end;
      end;
      wb[w].behind := wb_has(v);
      wb[w].valid := true;
      wb[w].line := v;
      wb[w].data := way.data;
    end;
    clear_way();
    r.victim_state := V_NONE;
    undefine r.victim;
    undefine r.probe_op;
    miss_progress(m);
    release_line(v);
    release_line(l);
  end;
end;

-- one grant from F's D slot: the primary's first (E if it is still alone, else S; M for AcquireM),
-- then each merged secondary's S in arrival order; the secondary's MSHR frees as its grant starts
procedure fill_grant(f: fill_t);
var c: client_t; l: line_t; cap: l1_state_t;
begin
  alias e: fillq[f] do
    c := e.req[0];
    l := e.line;
    assert !e.overtook[0] "merged grant to a request that arrived after a parked one";
    if e.primary_due then
      if e.primary = FP_M then
        cap := L1_M;
      elsif e.count = 1 then
        cap := L1_E;
        e.e_fixed := true;
      else
        cap := L1_S;
      end;
      e.primary_due := false;
    else
      cap := L1_S;
    end;
    if e.written then
      cover "merged grant after the FILL pass" cap = L1_S;
      assert way_holds(l) & way.sharer[c] "grant after the FILL pass to a client the row does not record";
    else
      cover "grant from a fill before its FILL pass" true;
      e.sharer[c] := true;
      if cap != L1_S then e.owned := true; end;
    end;
    send_grant(c, l, D_GRANT_DATA, cap, e.data);
    fill_pop(f);
    for m: mshr_t do
      if mshr[m].kind = M_ACQ & mshr[m].phase = PH_JOINED & mshr[m].client = c &
         mshr[m].line = l then
        clear_mshr(m);
      end;
    end;
    if e.written & e.count = 0 then
      clear_fill(f);
      release_line(l);
    end;
  end;
end;

-- FILL pass: the line and F's live directory image into the way; grants not yet sent are
-- recorded too (the line lock covers them) and the primary's cap is fixed now at the latest
procedure fill_write(f: fill_t);
var l: line_t;
begin
  alias e: fillq[f] do
    l := e.line;
    assert !way.valid "way not free for the fill";
    if e.primary_due & e.primary = FP_S & e.count = 1 then e.e_fixed := true; end;
    way.valid := true;
    way.line := l;
    if isundefined(e.data) then undefine way.data; else way.data := e.data; end;  -- stale copy
    way.dirty := e.dirty;
    for t: client_t do way.sharer[t] := e.sharer[t]; end;
    for i: 0..NUM_CLIENTS-1 do
      if i < e.count then way.sharer[e.req[i]] := true; end;
    end;
    way.owned := e.owned | e.primary_due & (e.primary = FP_M | e.e_fixed);
    e.written := true;
    e.dirty := false;
    e.owned := false;
    e.e_fixed := false;  -- read only before the FILL pass
    for t: client_t do e.sharer[t] := false; end;
    if e.count = 0 then
      clear_fill(f);
      release_line(l);
    end;
  end;
end;

------------------------------------------------------------------------------------------------
-- start state: everything invalid, memory and the coherence order at value 0

startstate "reset"
begin
  for c: client_t do
    for l: line_t do
      cl[c].line[l].state := L1_I;
      cl[c].line[l].pend := P_NONE;
      undefine cl[c].line[l].data;
      grant_out[c][l] := false;
    end;
    cl[c].a.count := 0; undefine cl[c].a.entry;
    cl[c].b.count := 0; undefine cl[c].b.entry;
    cl[c].c.count := 0; undefine cl[c].c.entry;
    cl[c].d.count := 0; undefine cl[c].d.entry;
    cl[c].e.count := 0; undefine cl[c].e.entry;
  end;
  clear_way();
  for m: mshr_t do clear_mshr(m); end;
  for f: fill_t do clear_fill(f); end;
  for g: ga_t do
    grant_ack[g].valid := false;
    undefine grant_ack[g].client;
    undefine grant_ack[g].line;
  end;
  for w: wb_t do
    wb[w].valid := false;
    undefine wb[w].line;
    undefine wb[w].data;
    wb[w].behind := false;
  end;
  for l: line_t do
    waiters[l].count := 0;
    undefine waiters[l].entry;
    mem[l] := 0;
    latest[l] := 0;
  end;
  dma_state := DMA_IDLE;
  undefine dma_op;
  undefine dma_line;
  undefine dma_data;
end;

------------------------------------------------------------------------------------------------
-- clients (L1 with MESI state and data)

ruleset c: client_t; l: line_t do
  alias ln: cl[c].line[l] do

  rule "client sends AcquireS"
    ln.state = L1_I & client_idle(c, l) & cl[c].a.count < A_DEPTH
  ==>
  begin
    send_a(c, A_ACQ_S, l);
    ln.pend := P_ACQ_S;
  end;

  rule "client sends AcquireM"
    (ln.state = L1_I | ln.state = L1_S) & client_idle(c, l) & cl[c].a.count < A_DEPTH
  ==>
  begin
    if ln.state = L1_I then
      send_a(c, A_ACQ_M_I, l);
      ln.pend := P_ACQ_M_I;
    else
      send_a(c, A_ACQ_M_S, l);  -- the S copy is kept until the grant
      ln.pend := P_ACQ_M_S;
    end;
  end;

  rule "client sends Atomic"
    AMO_ON & client_idle(c, l) & cl[c].a.count < A_DEPTH
  ==>
  begin
    send_a(c, A_ATOMIC, l);
    ln.pend := P_AMO;
  end;

  rule "client stores"
    ln.state = L1_E | ln.state = L1_M
  ==>
  begin
    ln.state := L1_M;  -- E to M is silent
    ln.data := 1 - ln.data;
    latest[l] := ln.data;
    l2_stale(l);
    normalise(l);
  end;

  rule "client drops clean line"
    (ln.state = L1_S | ln.state = L1_E) & ln.pend = P_NONE
  ==>
  begin
    ln.state := L1_I;
    undefine ln.data;
  end;

  rule "client sends Release"
    ln.state != L1_I & client_idle(c, l) & cl[c].c.count < C_DEPTH
  ==>
  begin
    if ln.state = L1_M then
      send_c(c, C_RELEASE_DATA, l, true, ln.data, true);
    else
      send_c(c, C_RELEASE, l, true, 0, false);
    end;
    ln.state := L1_I;
    undefine ln.data;
    ln.pend := P_REL;
  end;

  end;
end;

-- probes are answered in every state, also with an acquire or release outstanding
ruleset c: client_t do
  rule "client answers probe"
    cl[c].b.count > 0 & cl[c].c.count < C_DEPTH
  ==>
  var l: line_t; op: b_op_t;
  begin
    l := cl[c].b.entry[0].line;
    op := cl[c].b.entry[0].op;
    pop_b(c);
    alias ln: cl[c].line[l] do
      if is_acquire(ln.pend) then cover "probe answered with an acquire of the line outstanding" true; end;
      if ln.pend = P_REL then cover "probe crosses a release of the line" true; end;
      if ln.state = L1_M then
        send_c(c, C_PROBE_ACK_DATA, l, true, ln.data, true);
      else
        send_c(c, C_PROBE_ACK, l, ln.state != L1_I, 0, false);
      end;
      -- the bank reads had_copy only for a ProbeS (a ProbeI clears the bit anyway)
      if op = B_PROBE_I then undefine cl[c].c.entry[cl[c].c.count - 1].had_copy; end;
      if op = B_PROBE_I | ln.state = L1_I then
        ln.state := L1_I;
        undefine ln.data;
      else
        ln.state := L1_S;
      end;
    end;
  end;

  -- D is always accepted; a grant is followed by its GrantAck on E
  rule "client takes D"
    cl[c].d.count > 0 &
    (cl[c].e.count < E_DEPTH |
     cl[c].d.entry[0].op = D_RELEASE_ACK | cl[c].d.entry[0].op = D_ATOMIC_ACK)
  ==>
  var l: line_t;
  begin
    l := cl[c].d.entry[0].line;
    alias msg: cl[c].d.entry[0]; ln: cl[c].line[l] do
      if msg.op = D_GRANT_DATA | msg.op = D_GRANT then
        assert is_acquire(ln.pend) "grant without an outstanding acquire";
        assert grant_out[c][l] "grant not sent by the bank";
        grant_out[c][l] := false;
        if ln.pend = P_ACQ_S then
          assert msg.cap = L1_S | msg.cap = L1_E "AcquireS granted M";
        else
          assert msg.cap = L1_M "AcquireM not granted M";
        end;
        if msg.op = D_GRANT then
          assert ln.pend = P_ACQ_M_S "dataless Grant to a request that was not an upgrade";
          assert ln.state = L1_S "dataless Grant to a client that holds no copy";
        else
          ln.data := msg.data;
        end;
        ln.state := msg.cap;
        ln.pend := P_NONE;
        send_e(c, msg.sink);
      elsif msg.op = D_RELEASE_ACK then
        assert ln.pend = P_REL "ReleaseAck without a Release";
        ln.pend := P_NONE;
      else
        assert ln.pend = P_AMO "AtomicAck without an Atomic";
        ln.pend := P_NONE;
      end;
    end;
    pop_d(c);
  end;
end;

------------------------------------------------------------------------------------------------
-- bank: C and E sinks (always drain; ReleaseAck needs a D slot, and D always drains)

ruleset c: client_t do
  rule "bank sinks C"
    cl[c].c.count > 0 &
    (cl[c].c.entry[0].op = C_PROBE_ACK | cl[c].c.entry[0].op = C_PROBE_ACK_DATA |
     cl[c].d.count < D_DEPTH)
  ==>
  var l: line_t; found: boolean;
  begin
    alias msg: cl[c].c.entry[0] do
      l := msg.line;
      if msg.op = C_PROBE_ACK | msg.op = C_PROBE_ACK_DATA then
        -- matched by line: unique under the line lock
        found := false;
        for m: mshr_t do
          if mshr[m].kind != M_FREE & !found &
             (mshr[m].phase = PH_PROBE | mshr[m].phase = PH_MISS & mshr[m].victim_state = V_PROBE) then
            if probe_line(m) = l & mshr[m].ack_wait[c] & !mshr[m].to_probe[c] then
              found := true;
              assert way_holds(l) "probed line not in the array";
              if msg.op = C_PROBE_ACK_DATA then
                way.data := msg.data;  -- probe data goes into the line's way before the ack counts
                way.dirty := true;
              end;
              if mshr[m].probe_op = B_PROBE_I | !msg.had_copy then
                way.sharer[c] := false;
              end;
              way.owned := false;
              mshr[m].ack_wait[c] := false;
              -- the victim leaves in the step of its last ack when it can: nothing else reads
              -- the way or the victim's lock in between (README.rst, Reductions)
              if mshr[m].phase = PH_MISS then
                if victim_can_finish(m) then victim_done(m); end;
              elsif probes_done(m) then
                undefine mshr[m].probe_op;
                mshr[m].phase := PH_READY;
                if ready_resources(m) then
                  do_ready(m);
                  release_line(l);
                end;
              end;
            end;
          end;
        end;
        assert found "probe ack without a probe";
      else
        -- Release or ReleaseData: absorbed whether or not the line is locked, ReleaseAck at once
        if line_held(l) then cover "release absorbed by a locked line" true; end;
        found := false;
        for f: fill_t do
          alias e: fillq[f] do
            if e.valid & e.line = l & !e.written then
              -- the line is only in its fill entry: merged into F's data and live sharer vector
              cover "release merged into a live fill" true;
              found := true;
              assert !way_holds(l) "line both in a way and in an unwritten fill";
              assert e.sharer[c] "release from a client not in the fill's sharer vector";
              if msg.op = C_RELEASE_DATA then
                e.data := msg.data;
                e.dirty := true;
              end;
              e.sharer[c] := false;
              e.owned := false;
            end;
          end;
        end;
        if found then
          -- merged into the fill entry
        elsif way_holds(l) then
          assert way.sharer[c] "release from a client not in the directory";
          if msg.op = C_RELEASE_DATA then
            way.data := msg.data;
            way.dirty := true;
          end;
          way.sharer[c] := false;
          way.owned := false;
        else
          error "release of a line the L2 does not hold";
        end;
        send_d(c, D_RELEASE_ACK, l);
      end;
    end;
    pop_c(c);
  end;

  rule "bank sinks E"
    cl[c].e.count > 0
  ==>
  var g: ga_t; l: line_t;
  begin
    g := cl[c].e.entry[0].sink;
    assert grant_ack[g].valid & grant_ack[g].client = c "GrantAck with an unknown sink";
    l := grant_ack[g].line;
    grant_ack[g].valid := false;
    undefine grant_ack[g].client;
    undefine grant_ack[g].line;
    pop_e(c);
    release_line(l);
  end;
end;

------------------------------------------------------------------------------------------------
-- bank: request intake (an MSHR is reserved before an A or DMA request is accepted)

ruleset c: client_t; m: mshr_t do
  rule "bank accepts A"
    cl[c].a.count > 0 & mshr[m].kind = M_FREE
  ==>
  begin
    alias r: mshr[m]; msg: cl[c].a.entry[0] do
      if msg.op = A_ATOMIC then
        r.kind := M_ATOMIC;
      else
        r.kind := M_ACQ;
      end;
      r.client := c;
      r.line := msg.line;
      r.op := msg.op;
    end;
    pop_a(c);
    enter_line(m);
    if mshr[m].phase = PH_LOOKUP & lookup_ready(m) then do_lookup(m); end;
  end;
end;

ruleset m: mshr_t do
  rule "bank accepts DMA"
    DMA_ON & dma_state = DMA_QUEUED & mshr[m].kind = M_FREE
  ==>
  begin
    alias r: mshr[m] do
      if dma_op = DMA_RD then
        r.kind := M_DMA_RD;
      else
        r.kind := M_DMA_WR;
      end;
      r.line := dma_line;
      if dma_op = DMA_WR_FULL then r.dma_data := dma_data; end;
      r.dma_partial := dma_op = DMA_WR_PART;
    end;
    dma_state := DMA_BUSY;
    enter_line(m);
    if mshr[m].phase = PH_LOOKUP & lookup_ready(m) then do_lookup(m); end;
  end;
end;

ruleset l: line_t do
  rule "bank wakes oldest waiter"
    waiters[l].count > 0 & !line_held(l)
  ==>
  begin
    release_line(l);
  end;
end;

------------------------------------------------------------------------------------------------
-- bank: MSHR work

ruleset m: mshr_t do
  alias r: mshr[m] do

  -- retry of a miss that waited for its set's way
  rule "bank lookup"
    r.kind != M_FREE & r.phase = PH_LOOKUP & lookup_ready(m)
  ==>
  begin
    do_lookup(m);
  end;

  rule "bank gets DMA write B"
    r.kind = M_DMA_WR & r.phase = PH_MEM_WR
  ==>
  var l: line_t;
  begin
    l := r.line;
    clear_mshr(m);
    dma_done();
    release_line(l);
  end;

  rule "bank victim done"
    r.kind != M_FREE & r.phase = PH_MISS & victim_can_finish(m)
  ==>
  begin
    victim_done(m);
  end;

  -- R beats land in the miss's fill entry (its credit was taken with the AR)
  rule "memory returns read data"
    r.kind != M_FREE & r.phase = PH_MISS & (r.read_state = R_MEM | r.read_state = R_FWD)
  ==>
  var data: value_t; l: line_t;
  begin
    l := r.line;
    if r.read_state = R_MEM then
      assert !wb_has(l) "memory read overlaps a write of the same line";
      data := mem[l];
    else
      data := r.read_data;
    end;
    if r.kind = M_DMA_RD then
      -- DMA read miss: no allocation
      assert data = latest[l] "DMA read returned a stale value";
      clear_mshr(m);
      dma_done();
    else
      r.read_state := R_DONE;
      if r.kind = M_ACQ | r.kind = M_PF then
        undefine r.read_data;
        fillq[r.fill].has_data := true;
        fillq[r.fill].data := data;
      else
        r.read_data := data;
      end;
      miss_progress(m);
    end;
    release_line(l);
  end;

  -- hit with acks in, when it had to wait for a grant-ack entry or a D slot
  rule "bank finishes hit"
    r.kind != M_FREE & r.phase = PH_READY & ready_resources(m)
  ==>
  var l: line_t;
  begin
    l := r.line;
    do_ready(m);
    release_line(l);
  end;

  end;
end;

------------------------------------------------------------------------------------------------
-- fill queue: grants stream from the entry once its data is in, before or after the FILL pass;
-- the FILL pass once the miss's MSHR has handed over

ruleset f: fill_t do
  rule "fill sends GrantData"
    fill_can_grant(f)
  ==>
  begin
    fill_grant(f);
  end;

  rule "fill writes the line"
    fillq[f].valid & fillq[f].handed & !fillq[f].written
  ==>
  begin
    fill_write(f);
  end;
end;

------------------------------------------------------------------------------------------------
-- prefetcher: a prefetch of an absent, unlocked line not in the writeback buffer takes an MSHR
-- and misses as an acquire does, with no requester (one that meets anything else is dropped)

ruleset m: mshr_t; l: line_t do
  rule "bank issues prefetch"
    PF_ON & mshr[m].kind = M_FREE & !way_holds(l) & !line_held(l) & waiters[l].count = 0 &
    !wb_has(l) & way_claimable(m) & free_fill_exists()
  ==>
  begin
    mshr[m].kind := M_PF;
    mshr[m].line := l;
    start_miss(m);
  end;
end;

------------------------------------------------------------------------------------------------
-- memory writes from the writeback buffer (AW, W and B in one step; entries free on B)

ruleset w: wb_t do
  rule "writeback completes"
    wb[w].valid & !wb[w].behind
  ==>
  begin
    assert !(exists m: mshr_t do mshr[m].kind != M_FREE & mshr[m].read_state = R_MEM &
                                 mshr[m].line = wb[w].line end)
      "memory write overlaps a read of the same line";
    mem[wb[w].line] := wb[w].data;
    for x: wb_t do
      if x != w & wb[x].valid & wb[x].line = wb[w].line then wb[x].behind := false; end;
    end;
    wb[w].valid := false;
    undefine wb[w].line;
    undefine wb[w].data;
    wb[w].behind := false;
  end;
end;

------------------------------------------------------------------------------------------------
-- I/O DMA master: one line operation at a time

ruleset l: line_t do
  rule "DMA issues read"
    DMA_ON & dma_state = DMA_IDLE
  ==>
  begin
    dma_state := DMA_QUEUED;
    dma_op := DMA_RD;
    dma_line := l;
  end;

  rule "DMA issues partial write"
    DMA_ON & dma_state = DMA_IDLE
  ==>
  begin
    dma_state := DMA_QUEUED;
    dma_op := DMA_WR_PART;
    dma_line := l;
  end;
end;

ruleset l: line_t; v: value_t do
  rule "DMA issues full write"
    DMA_ON & dma_state = DMA_IDLE
  ==>
  begin
    dma_state := DMA_QUEUED;
    dma_op := DMA_WR_FULL;
    dma_line := l;
    dma_data := v;
  end;
end;

------
-- invariants

-- an active MSHR that holds the line as request line or as victim
function mshr_holds(m: mshr_t; l: line_t): boolean;
begin
  return mshr[m].kind != M_FREE & mshr[m].phase != PH_WAIT & mshr[m].phase != PH_JOINED &
         (mshr[m].line = l | mshr[m].victim_state = V_PROBE & mshr[m].victim = l);
end;

-- at most one MSHR holds a line; a fill entry and grant-ack entries coexist with it only for its
-- own miss; one fill entry per line (a fill's merged grants may leave several grant-ack entries)
function one_transaction(l: line_t): boolean;
var fills: 0..NUM_FILLQ;
begin
  for m: mshr_t do
    for n: mshr_t do
      if m != n & mshr_holds(m, l) & mshr_holds(n, l) then return false; end;
    end;
    if mshr_holds(m, l) &
       !((mshr[m].kind = M_ACQ | mshr[m].kind = M_PF) & mshr[m].phase = PH_MISS & mshr[m].line = l) then
      if exists f: fill_t do fillq[f].valid & fillq[f].line = l end then return false; end;
      if exists g: ga_t do grant_ack[g].valid & grant_ack[g].line = l end then return false; end;
    end;
  end;
  fills := 0;
  for f: fill_t do
    if fillq[f].valid & fillq[f].line = l then fills := fills + 1; end;
  end;
  return fills <= 1;
end;

-- the directory of a line: its fill entry's live vector until the FILL pass, then the way's row
function dir_has(l: line_t; c: client_t): boolean;
begin
  for f: fill_t do
    if fillq[f].valid & fillq[f].line = l & !fillq[f].written then return fillq[f].sharer[c]; end;
  end;
  return way_holds(l) & way.sharer[c];
end;

ruleset l: line_t do
  invariant "single writer or many readers"
    forall c: client_t do
      (cl[c].line[l].state = L1_E | cl[c].line[l].state = L1_M) ->
        forall d: client_t do d = c | cl[d].line[l].state = L1_I end
    end;

  invariant "every held copy is the latest value"
    forall c: client_t do
      cl[c].line[l].state != L1_I -> cl[c].line[l].data = latest[l]
    end;

  invariant "inclusion: directory covers every holder"
    forall c: client_t do
      cl[c].line[l].state != L1_I -> dir_has(l, c)
    end;

  invariant "grant in flight only for an outstanding acquire"
    forall c: client_t do
      grant_out[c][l] -> is_acquire(cl[c].line[l].pend)
    end;

  invariant "one transaction per line"
    one_transaction(l);

  invariant "L2 holds the latest value of a line no client owns"
    (way_holds(l) & !way.owned) -> way.data = latest[l];

  invariant "a fill entry no client owns holds the latest value"
    forall f: fill_t do
      (fillq[f].valid & fillq[f].line = l & fillq[f].has_data & !fillq[f].owned) ->
        fillq[f].data = latest[l]
    end;
end;

-- progress: from every state the system can drain to no request outstanding (rumur liveness is
-- AG EF), so every acquire, release, atomic and DMA request can still complete
liveness "every request can complete"
  dma_state = DMA_IDLE &
  forall c: client_t do forall l: line_t do cl[c].line[l].pend = P_NONE end end;

-- corner cases the run must reach; those of a feature a configuration leaves out hold trivially
cover "A held back by full MSHRs"
  exists c: client_t do cl[c].a.count > 0 end & forall m: mshr_t do mshr[m].kind != M_FREE end;

cover "hit grant waits for a grant-ack entry or a D slot"
  NUM_LINES = 1 | exists m: mshr_t do mshr[m].kind = M_ACQ & mshr[m].phase = PH_READY end;

cover "miss waits for its set while the victim line is locked"
  NUM_LINES = 1 | exists m: mshr_t do mshr[m].kind != M_FREE & mshr[m].phase = PH_LOOKUP end;

cover "back-invalidation of a line modified in an L1 while another miss waits on the set"
  NUM_LINES = 1 |
  exists m: mshr_t do
    mshr[m].kind != M_FREE & mshr[m].phase = PH_MISS & mshr[m].victim_state = V_PROBE &
    (exists c: client_t do mshr[m].ack_wait[c] & cl[c].line[mshr[m].victim].state = L1_M end) &
    (exists n: mshr_t do n != m & mshr[n].kind != M_FREE end |
     exists c: client_t do cl[c].a.count > 0 end)
  end;

cover "miss reads its line from the writeback buffer"
  NUM_LINES = 1 | exists m: mshr_t do mshr[m].kind != M_FREE & mshr[m].read_state = R_FWD end;

cover "AMO recalls a line shared by three clients"
  !AMO_ON |
  exists m: mshr_t do
    mshr[m].kind = M_ATOMIC & mshr[m].phase = PH_PROBE &
    forall c: client_t do mshr[m].ack_wait[c] end
  end;

cover "partial DMA write to a line dirty in an L1"
  !DMA_ON |
  exists m: mshr_t do
    mshr[m].kind = M_DMA_WR & mshr[m].dma_partial & mshr[m].phase = PH_PROBE &
    exists c: client_t do mshr[m].ack_wait[c] & cl[c].line[mshr[m].line].state = L1_M end
  end;

cover "DMA read of a line dirty in an L1"
  !DMA_ON |
  exists m: mshr_t do
    mshr[m].kind = M_DMA_RD & mshr[m].phase = PH_PROBE &
    exists c: client_t do mshr[m].ack_wait[c] & cl[c].line[mshr[m].line].state = L1_M end
  end;
