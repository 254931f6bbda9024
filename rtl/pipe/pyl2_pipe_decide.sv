// S2 decision: tag compare, parity, lock check, directory action and victim
// choice for the op in S2, on the row after same-set forwarding. Combinational;
// per-way matches first, then one-hot selects, so no chain runs over MSHRs or ways.

module pyl2_pipe_decide
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input bank_t                         bank_id_i,
    input logic  [CLIENTS-1:0][WAYS-1:0] part_mask_i,

    input op_t         op_i,
    input tag_row_t    row_i,
    input way_mask_t   parity_err_i,
    input cam_result_t cam_i,
    input ahead_lock_t ahead_i     [2],  // ops in S3 and S4
    input logic        gack_avail_i,
    input gack_id_t    gack_id_i,
    input logic        join_ok_i,        // cam_i's lead miss takes a join now
    input logic        adopt_ok_i,       // cam_i's lead prefetch can be adopted now

    // Row write at S3
    output logic     row_wr_o,
    output tag_row_t row_o,

    // MSHR unit
    output logic        out_valid_o,
    output outcome_t    outcome_o,
    output logic        gack_take_o,
    output gack_entry_t gack_entry_o,
    output late_t       late_o,        // ack / work done, issued at S2 + BEATS - 1

    // D slot
    output logic   dslot_open_o,
    output d_hdr_t dslot_hdr_o,
    output logic   dslot_dataless_o,
    output logic   dslot_release_o,

    // Data
    output burst_t burst_o,
    output logic unbook_o,  // booked data cycles are not used
    output logic unbook_rmw_o,
    output logic unbook_line_rmw_o,
    output logic cin_free_o,  // a C data message that writes nothing frees its entry now

    output logic hit_o,  // some way holds the line (before parity and locks)
    output logic miss_dirty_o,  // OUT_MISS: its victim is Dirty now
    output logic c_dirty_mshr_o,  // a C data message landed in a line cam_i.probe_mshr evicts
    output logic scrub_retry_o,  // SCRUB: the way is valid but locked now; a queued beat waits
    output logic scrub_issue_o,  // SCRUB: DATA_SCRUB issued (checker)
    output logic cmo_err_o,  // a CMO line operation or its VICTIM pass met a tag parity error
    output way_mask_t cmo_row_ways_o,  // OUT_ROW: ways the walk visits by set/way
    output ahead_lock_t lock_o,
    output err_rpt_t err_o,
    output evt_t evt_o
);
  // ---------------------------------------------------------------------------
  // Per-way facts
  // ---------------------------------------------------------------------------
  tag_t op_tag;
  set_t op_set;
  way_mask_t valid_ways;
  way_mask_t match_ways;
  logic hit;
  way_t hit_way;
  dir_entry_t hit_entry;
  logic hit_parity_err;
  logic any_parity_err;

  assign op_tag = tag_of(op_i.line);
  assign op_set = set_of(op_i.line);

  always_comb begin
    hit_way   = '0;
    hit_entry = '0;
    for (int w = 0; w < WAYS; w++) begin
      valid_ways[w] = (row_i.ways[w].state != L2_INVALID);
      match_ways[w] = valid_ways[w] && (row_i.ways[w].tag == op_tag);
      // One-hot: a line is in at most one way
      hit_way = hit_way | (match_ways[w] ? way_t'(w) : '0);
      hit_entry = hit_entry | (match_ways[w] ? row_i.ways[w] : '0);
    end
  end
  assign hit = |match_ways;
  assign hit_parity_err = |(match_ways & parity_err_i);
  assign any_parity_err = |parity_err_i;

  // ---------------------------------------------------------------------------
  // Locks: the cam plus the ops one and two ahead
  // ---------------------------------------------------------------------------
  logic ahead_line_locked;
  way_mask_t ahead_ways;
  logic op_is_replay;
  assign op_is_replay = (op_i.src == SRC_WORK);

  always_comb begin
    ahead_line_locked = 1'b0;
    ahead_ways = '0;
    for (int i = 0; i < 2; i++) begin
      // A replay is older than any op that just parked: it queues only behind holders
      if ((ahead_i[i].line_valid && ahead_i[i].line == op_i.line &&
           !(ahead_i[i].line_waits && op_is_replay)) ||
          (ahead_i[i].victim_valid && ahead_i[i].victim_line == op_i.line)) begin
        ahead_line_locked = 1'b1;
      end
      if (ahead_i[i].way_valid && ahead_i[i].set == op_set) begin
        ahead_ways[ahead_i[i].way] = 1'b1;
      end
    end
  end

  logic locked;
  assign locked = cam_i.line_locked || ahead_line_locked;

  // Secondary miss: an acquire meeting a lead miss with nothing parked on the line joins
  // it (AcquireS of an AcquireS) or adopts it (a prefetch); the lead's first R beat closes
  // both, which the MSHR unit reports this cycle
  logic ahead_waits;
  logic merge_base;
  logic merge_join;
  logic merge_adopt;
  always_comb begin
    ahead_waits = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (ahead_i[i].line_valid && ahead_i[i].line_waits && (ahead_i[i].line == op_i.line)) begin
        ahead_waits = 1'b1;
      end
    end
  end
  assign merge_base = (op_i.kind == OPK_ACQUIRE) && cam_i.lead_match && !cam_i.line_waiters &&
      !ahead_waits && !hit;
  assign merge_adopt = merge_base && adopt_ok_i;
  assign merge_join = merge_base && join_ok_i && (op_i.req.kind == REQ_ACQUIRE_S);

  // A FILL pass just ahead put the line in the array: a Release goes there, not
  // into the fill entry the cam still reports
  logic ahead_filled;
  logic fill_match;
  always_comb begin
    ahead_filled = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (ahead_i[i].filled && ahead_i[i].line == op_i.line) ahead_filled = 1'b1;
    end
  end
  assign fill_match = cam_i.fill_match && !ahead_filled;

  // ---------------------------------------------------------------------------
  // Victim choice: invalid first, then PLRU, among unlocked candidates
  // ---------------------------------------------------------------------------
  client_t requester;
  client_mask_t requester_bit;
  way_mask_t part_ways;
  way_mask_t unlocked_ways;  // may take: no holder, no op ahead
  way_mask_t candidates;  // and claimed by no set waiter ahead or parked set/way operation
  way_mask_t invalid_candidates;
  way_t invalid_way;
  logic plru_any;
  way_t plru_way;
  way_mask_t plru_onehot;
  way_t victim_way;
  dir_entry_t victim_entry;
  logic victim_needs_evict;

  assign requester = op_i.req.client;
  assign requester_bit = client_mask_t'(1) << requester;

  always_comb begin
    part_ways = part_mask_i[requester];
    if (part_ways == '0) part_ways = '1;
    unlocked_ways = part_ways & ~cam_i.set_locked_ways & ~ahead_ways;
    candidates = unlocked_ways & ~cam_i.claimed_ways;
    invalid_candidates = candidates & ~valid_ways;
    invalid_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (invalid_candidates[w]) invalid_way = way_t'(w);
    end
  end

  pyl2_plru_pick #(
      .WAYS(WAYS)
  ) u_plru_pick (
      .plru_i(row_i.plru),
      .cand_i(candidates),
      .any_o(plru_any),
      .way_o(plru_way),
      .way_onehot_o(plru_onehot)
  );

  assign victim_way = (invalid_candidates != '0) ? invalid_way : plru_way;
  assign victim_entry = row_i.ways[victim_way];
  assign victim_needs_evict = (victim_entry.state == L2_DIRTY) ||
      ((victim_entry.state == L2_CLEAN) && (victim_entry.sharers != '0));

  // PLRU touch of the way this op uses (hit way or victim way)
  way_t touch_way;
  logic [PLRU_W-1:0] touched_plru;

  pyl2_plru_touch #(
      .WAYS(WAYS)
  ) u_plru_touch (
      .plru_i(row_i.plru),
      .way_i (touch_way),
      .plru_o(touched_plru)
  );

  // ---------------------------------------------------------------------------
  // C message facts
  // ---------------------------------------------------------------------------
  client_t sender;
  client_mask_t sender_bit;
  logic c_is_probe_ack;
  logic c_sender_holds;
  logic c_keeps_bit;  // ProbeAck after ProbeS keeps the sharer bit

  assign sender = op_i.c_hdr.client;
  assign sender_bit = client_mask_t'(1) << sender;
  assign c_is_probe_ack = (op_i.c_hdr.opcode == C_PROBE_ACK) ||
      (op_i.c_hdr.opcode == C_PROBE_ACK_DATA);
  assign c_sender_holds = |(hit_entry.sharers & sender_bit);
  // After ProbeS an owner stays a sharer; one that had dropped the line (param I)
  // holds nothing either way
  assign c_keeps_bit = (cam_i.probe_op == B_PROBE_S) && (op_i.c_hdr.param != MESI_I);

  // SCRUB: the way must be valid with good parity and held by no lock holder
  dir_entry_t scrub_entry;
  logic scrub_way_valid;
  logic scrub_way_ok;
  assign scrub_entry = row_i.ways[op_i.scrub.way];
  assign scrub_way_valid = (scrub_entry.state != L2_INVALID) && !parity_err_i[op_i.scrub.way];
  assign scrub_way_ok = scrub_way_valid && !cam_i.set_locked_ways[op_i.scrub.way] &&
      !ahead_ways[op_i.scrub.way];

  // CMO: the way named by a set/way op, and whom an op by address probes (an owner for
  // clean, every holder for invalidate and flush)
  dir_entry_t cmo_way_entry;
  client_mask_t cmo_probe_mask;
  logic cmo_keeps_line;
  logic cmo_way_held;  // a miss, fill, probe or grant-ack holds the set/way op's way
  assign cmo_way_entry = row_i.ways[op_i.req.way];
  assign cmo_way_held = cam_i.set_locked_ways[op_i.req.way] || ahead_ways[op_i.req.way];
  assign cmo_keeps_line = (op_i.req.kind == REQ_CMO_CLEAN);
  assign cmo_probe_mask = cmo_keeps_line ? (hit_entry.owned ? hit_entry.sharers : '0) :
      hit_entry.sharers;

  // Walk row op: the ways with work (valid for invalidate and flush, Dirty or owned for
  // clean), plus every way a lock holder or an op ahead holds, which may still receive a
  // line granted before the command (R25), and every way with a parity error, which its
  // set/way operation reports
  way_mask_t row_work_ways;
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      row_work_ways[w] = cmo_keeps_line ? ((row_i.ways[w].state == L2_DIRTY) ||
                                           (valid_ways[w] && row_i.ways[w].owned)) :
          valid_ways[w];
    end
  end
  assign cmo_row_ways_o = row_work_ways | cam_i.set_locked_ways | ahead_ways | parity_err_i;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  client_mask_t others;
  assign others = hit_entry.sharers & ~requester_bit;

  // VICTIM pass: the victim is still in its way (inclusion) and Dirty goes to memory
  dir_entry_t work_entry;
  logic victim_dirty;
  assign work_entry   = row_i.ways[op_i.work.way];
  assign victim_dirty = (work_entry.state == L2_DIRTY) && (work_entry.tag == tag_of(op_i.line));

  // A replay after the op's own fill (an atomic's read-modify-write pass) was counted as
  // a miss: it raises no hit and no PF_USEFUL event
  logic counted_miss;
  assign counted_miss = op_is_replay && op_i.work.missed;

  // An acquire hit, or an atomic hit that recalls L1 copies, holds its way after S2
  logic hit_holds_claimed;
  assign hit_holds_claimed = cam_i.claimed_ways[hit_way] &&
      !((op_i.kind == OPK_ATOMIC) && (hit_entry.sharers == '0));

  // An acquire hit must probe other holders first
  logic need_probe;
  assign need_probe = (op_i.req.kind == REQ_ACQUIRE_M) ? (others != '0) :
      (hit_entry.owned && (others != '0));

  // A DMA read probes an owner (ProbeS), a DMA write every holder (ProbeI)
  logic dma_write;
  client_mask_t dma_probe_mask;
  assign dma_write = (op_i.req.kind == REQ_DMA_WRITE);
  assign dma_probe_mask = (dma_write || hit_entry.owned) ? hit_entry.sharers : '0;

  function automatic sink_t sink_of(input bank_t bank, input gack_id_t gack);
    return sink_t'(gack) | (sink_t'(bank) << GACK_ID_W);
  endfunction

  always_comb begin
    row_wr_o = 1'b0;
    row_o = row_i;
    out_valid_o = op_i.valid && op_i.holds_mshr;
    outcome_o = '0;
    outcome_o.mshr = op_i.mshr;
    outcome_o.kind = OUT_DONE;
    outcome_o.line = op_i.line;
    gack_take_o = 1'b0;
    gack_entry_o.line = op_i.line;
    gack_entry_o.way = hit_way;
    gack_entry_o.client = requester;
    late_o = '0;
    dslot_open_o = 1'b0;
    dslot_hdr_o = '0;
    dslot_hdr_o.client = requester;
    dslot_hdr_o.source = op_i.req.source;
    dslot_dataless_o = 1'b1;
    burst_o = '0;
    burst_o.set = op_set;
    burst_o.way = hit_way;
    burst_o.line = op_i.line;
    burst_o.client = requester;
    burst_o.c_entry = op_i.c_entry;
    burst_o.fill_id = op_i.work.fill_id;
    burst_o.dslot = op_i.dslot;
    burst_o.wb_id = op_i.work.wb_id;
    burst_o.amo_beat = beat_t'(op_i.req.offset >> $clog2(DATA_BITS / 8));
    burst_o.amo_double = op_i.req.amo_double;
    burst_o.amo_op = op_i.req.amo_op;
    burst_o.amo_offset = op_i.req.offset;
    burst_o.amo_operand = op_i.req.operand;
    burst_o.scrub_log = 1'b0;
    burst_o.dma_tag = op_i.req.dma_tag;
    cin_free_o = 1'b0;
    lock_o = '0;
    lock_o.line = op_i.line;
    lock_o.set = op_set;
    lock_o.way = hit_way;
    err_o = '0;
    err_o.client = requester;
    err_o.set = op_set;
    err_o.way = hit_way;
    err_o.line = op_i.line;
    evt_o = '0;
    touch_way = hit_way;
    cmo_err_o = 1'b0;

    if (op_i.valid) begin
      case (op_i.kind)
        // -------------------------------------------------------------------
        OPK_BAD: begin
          // Denied; the fabric, which found the message malformed, logs it
          dslot_open_o = 1'b1;
          dslot_hdr_o.opcode = (op_i.req.bad_opcode == A_ATOMIC) ? D_ATOMIC_ACK : D_GRANT;
          dslot_hdr_o.denied = 1'b1;
        end

        // -------------------------------------------------------------------
        OPK_ACQUIRE, OPK_ATOMIC: begin
          if (hit ? hit_parity_err : any_parity_err) begin
            // Denied; the row is left as it is
            dslot_open_o = 1'b1;
            dslot_hdr_o.opcode = (op_i.kind == OPK_ATOMIC) ? D_ATOMIC_ACK : D_GRANT;
            dslot_hdr_o.denied = 1'b1;
            err_o.valid = 1'b1;
            err_o.kind = ERR_TAG_PARITY;
          end else if (locked && merge_adopt) begin
            // Served by the prefetch's fill as if it had missed (PF_USEFUL, and HITS)
            outcome_o.kind = OUT_ADOPT;
            outcome_o.lead = cam_i.lead_mshr;
            lock_o.line_valid = 1'b1;
            evt_o.hit = 1'b1;
            evt_o.pf_useful = 1'b1;
          end else if (locked && merge_join) begin
            // Granted S from the lead's fill after the lead; no memory read, so a hit
            outcome_o.kind = OUT_JOIN;
            outcome_o.lead = cam_i.lead_mshr;
            lock_o.line_valid = 1'b1;
            evt_o.hit = 1'b1;
          end else if (locked) begin
            outcome_o.kind = OUT_PARK;
            lock_o.line_valid = 1'b1;
            lock_o.line_waits = 1'b1;
          end else if (hit && hit_holds_claimed) begin
            // A claimed way takes no new holder, so it drains to the waiter ahead; woken when
            // the claim ends
            outcome_o.kind = OUT_PARK_SET;
            outcome_o.claim_blocked = 1'b1;
            lock_o.line_valid = 1'b1;
            lock_o.line_waits = 1'b1;
          end else if (hit && (op_i.kind == OPK_ATOMIC)) begin
            if (hit_entry.sharers != '0) begin
              // Recall every L1 copy, the requester's too
              outcome_o.kind = OUT_PROBE;
              outcome_o.way = hit_way;
              outcome_o.probe_op = B_PROBE_I;
              outcome_o.probe_mask = hit_entry.sharers;
              lock_o.line_valid = 1'b1;
              lock_o.way_valid = 1'b1;
            end else begin
              // RMW in the pipe; AtomicAck carries the old value from S5
              burst_o.valid = 1'b1;
              burst_o.op = BURST_RMW;
              burst_o.rdest = RDEST_AMO;
              dslot_open_o = 1'b1;
              dslot_dataless_o = 1'b0;
              dslot_hdr_o.opcode = D_ATOMIC_ACK;
              row_wr_o = 1'b1;
              row_o.ways[hit_way].state = L2_DIRTY;
              row_o.ways[hit_way].prefetched = 1'b0;
              row_o.plru = touched_plru;
              evt_o.hit = !counted_miss;
              evt_o.pf_useful = hit_entry.prefetched && !counted_miss;
            end
          end else if (hit) begin
            outcome_o.probe_op = (op_i.req.kind == REQ_ACQUIRE_M) ? B_PROBE_I : B_PROBE_S;
            if (need_probe) begin
              outcome_o.kind = OUT_PROBE;
              outcome_o.way = hit_way;
              outcome_o.probe_mask = others;
              lock_o.line_valid = 1'b1;
              lock_o.way_valid = 1'b1;
            end else if (!gack_avail_i) begin
              outcome_o.kind = OUT_RETRY;
              outcome_o.way = hit_way;  // its MSHR keeps the way while it waits
              lock_o.line_valid = 1'b1;
              lock_o.line_waits = 1'b1;
              lock_o.way_valid = 1'b1;
            end else begin
              // Clean hit: grant from the pipe; the grant-ack entry holds line and way,
              // so no victim choice may probe the grantee before its E
              gack_take_o = 1'b1;
              lock_o.line_valid = 1'b1;
              lock_o.way_valid = 1'b1;
              dslot_open_o = 1'b1;
              dslot_hdr_o.sink = sink_of(bank_id_i, gack_id_i);
              row_wr_o = 1'b1;
              row_o.ways[hit_way].prefetched = 1'b0;
              row_o.plru = touched_plru;
              evt_o.hit = !counted_miss;
              evt_o.pf_useful = hit_entry.prefetched && !counted_miss;
              if (op_i.req.kind == REQ_ACQUIRE_M) begin
                dslot_hdr_o.param = MESI_M;
                row_o.ways[hit_way].sharers = requester_bit;
                row_o.ways[hit_way].owned = 1'b1;
                if (op_i.req.from_s && (hit_entry.sharers[requester])) begin
                  dslot_hdr_o.opcode = D_GRANT;  // rule 5: still a sharer, no data
                end else begin
                  dslot_hdr_o.opcode = D_GRANT_DATA;
                end
              end else begin
                dslot_hdr_o.opcode = D_GRANT_DATA;
                dslot_hdr_o.param = (others != '0) ? MESI_S : MESI_E;
                row_o.ways[hit_way].sharers = hit_entry.sharers | requester_bit;
                row_o.ways[hit_way].owned = (others == '0);
              end
              if (dslot_hdr_o.opcode == D_GRANT_DATA) begin
                dslot_dataless_o = 1'b0;
                burst_o.valid = 1'b1;
                burst_o.op = BURST_READ;
                burst_o.rdest = RDEST_DSLOT;
              end
            end
          end else if (candidates == '0) begin
            // Waits on the set, in arrival order: its partition is kept from every op
            // behind it
            outcome_o.kind = OUT_PARK_SET;
            outcome_o.claim_ways = part_ways;
            outcome_o.claim_blocked = (unlocked_ways != '0);
            lock_o.line_valid = 1'b1;
            lock_o.line_waits = 1'b1;
          end else begin
            // Miss: the MSHR sends AR now and evicts the victim
            outcome_o.kind = OUT_MISS;
            outcome_o.way = victim_way;
            outcome_o.probe_op = B_PROBE_I;
            outcome_o.probe_mask = victim_entry.sharers;
            outcome_o.victim_valid = victim_needs_evict;
            outcome_o.victim_line = line_of_tag(bank_id_i, victim_entry.tag, op_set);
            outcome_o.grant_cap = (op_i.req.kind == REQ_ACQUIRE_S) ? MESI_E : MESI_M;
            outcome_o.wb_hit = cam_i.wb_match;
            outcome_o.wb_id = cam_i.wb_id;
            lock_o.line_valid = 1'b1;
            lock_o.victim_valid = victim_needs_evict;
            lock_o.victim_line = outcome_o.victim_line;
            lock_o.way_valid = 1'b1;
            lock_o.way = victim_way;
            touch_way = victim_way;
            row_wr_o = 1'b1;
            row_o.plru = touched_plru;
            if (!victim_needs_evict) row_o.ways[victim_way] = '0;  // clean, no sharers: drop
            evt_o.miss = 1'b1;
          end
        end

        // -------------------------------------------------------------------
        OPK_CMO: begin
          if (op_i.req.cmo_row) begin
            // Reads the row only: no lock, no row write; the MSHR frees
            outcome_o.kind = OUT_ROW;
          end else if (op_i.req.cmo_by_way) begin
            // The cam saw only the set: a valid way goes on by address on its line
            err_o.way = op_i.req.way;
            if (parity_err_i[op_i.req.way]) begin
              err_o.valid = 1'b1;
              err_o.kind  = ERR_TAG_PARITY;
              cmo_err_o   = 1'b1;
            end else if (cmo_way_held && (cmo_way_entry.state != L2_INVALID)) begin
              // Held valid way: wait as a waiter of its line, so later requests of the
              // line queue behind this op and cannot keep the way held; repeat this pass
              outcome_o.kind = OUT_PARK;
              outcome_o.line = line_of_tag(bank_id_i, cmo_way_entry.tag, op_set);
              outcome_o.claim_ways = way_mask_t'(1) << op_i.req.way;  // no other op takes the way
              lock_o.line = outcome_o.line;
              lock_o.line_valid = 1'b1;
              lock_o.line_waits = 1'b1;
            end else if (cmo_way_held) begin
              // A holder (miss, fill, probe) may bring a line into the way: meet it,
              // so wait for the holder and repeat this first pass
              outcome_o.kind = OUT_PARK_WAY;
              outcome_o.claim_ways = way_mask_t'(1) << op_i.req.way;
            end else if (cmo_way_entry.state != L2_INVALID) begin
              outcome_o.kind = OUT_RELINE;
              outcome_o.line = line_of_tag(bank_id_i, cmo_way_entry.tag, op_set);
              outcome_o.way  = op_i.req.way;
            end
          end else if (hit ? hit_parity_err : (any_parity_err && !locked)) begin
            // A locked line is in flight (its fill names a way): wait for it rather than
            // report another way's bad tag; the replay hits and checks that way only
            err_o.valid = 1'b1;
            err_o.kind  = ERR_TAG_PARITY;
            cmo_err_o   = 1'b1;
          end else if (locked) begin
            outcome_o.kind = OUT_PARK;
            lock_o.line_valid = 1'b1;
            lock_o.line_waits = 1'b1;
          end else if (hit) begin
            if (cmo_probe_mask != '0) begin
              outcome_o.kind = OUT_PROBE;
              outcome_o.way = hit_way;
              outcome_o.probe_op = cmo_keeps_line ? B_PROBE_S : B_PROBE_I;
              outcome_o.probe_mask = cmo_probe_mask;
              lock_o.line_valid = 1'b1;
              lock_o.way_valid = 1'b1;
            end else if ((hit_entry.state == L2_DIRTY) && (op_i.req.kind != REQ_CMO_INVAL)) begin
              // Written back by a VICTIM pass into a writeback entry
              outcome_o.kind = OUT_CMO_WB;
              outcome_o.way = hit_way;
              lock_o.line_valid = 1'b1;
              lock_o.way_valid = 1'b1;
            end else if (!cmo_keeps_line) begin
              row_wr_o = 1'b1;
              row_o.ways[hit_way] = '0;  // invalidate discards dirty data
            end
          end
        end

        // -------------------------------------------------------------------
        OPK_PREFETCH: begin
          // Fills L2 only. Dropped (OUT_DONE, MSHR freed) if the line is present, locked
          // or in the writeback buffer, if every way is locked, or on a parity error in
          // the row, which is left for a demand to find and log
          if (!any_parity_err && !hit && !locked && !cam_i.wb_match && (candidates != '0)) begin
            outcome_o.kind = OUT_MISS;
            outcome_o.way = victim_way;
            outcome_o.probe_op = B_PROBE_I;
            outcome_o.probe_mask = victim_entry.sharers;
            outcome_o.victim_valid = victim_needs_evict;
            outcome_o.victim_line = line_of_tag(bank_id_i, victim_entry.tag, op_set);
            outcome_o.grant_cap = MESI_I;
            lock_o.line_valid = 1'b1;
            lock_o.victim_valid = victim_needs_evict;
            lock_o.victim_line = outcome_o.victim_line;
            lock_o.way_valid = 1'b1;
            lock_o.way = victim_way;
            touch_way = victim_way;
            row_wr_o = 1'b1;
            row_o.plru = touched_plru;
            if (!victim_needs_evict) row_o.ways[victim_way] = '0;  // clean, no sharers: drop
            evt_o.pf_issued = 1'b1;
          end
        end

        // -------------------------------------------------------------------
        OPK_DMA: begin
          // A hit is served from the array once no L1 copy is in the way; a miss goes to
          // memory without allocating. The beats and done of a hit leave from S5.
          if (hit ? hit_parity_err : any_parity_err) begin
            outcome_o.kind = OUT_DMA_ERR;
            err_o.valid = 1'b1;
            err_o.kind = ERR_TAG_PARITY;
            evt_o.dma_read = !dma_write;
            evt_o.dma_write = dma_write;
          end else if (locked) begin
            outcome_o.kind = OUT_PARK;
            lock_o.line_valid = 1'b1;
            lock_o.line_waits = 1'b1;
          end else if (hit && (dma_probe_mask != '0)) begin
            outcome_o.kind = OUT_PROBE;
            outcome_o.way = hit_way;
            outcome_o.probe_op = dma_write ? B_PROBE_I : B_PROBE_S;
            outcome_o.probe_mask = dma_probe_mask;
            lock_o.line_valid = 1'b1;
            lock_o.way_valid = 1'b1;
          end else if (hit) begin
            burst_o.valid = 1'b1;
            burst_o.op = dma_write ? BURST_LINE_RMW : BURST_READ;
            burst_o.rdest = dma_write ? RDEST_MERGE : RDEST_DMA;
            if (dma_write) begin
              row_wr_o = 1'b1;
              row_o.ways[hit_way].state = L2_DIRTY;
            end
            evt_o.dma_read  = !dma_write;
            evt_o.dma_write = dma_write;
          end else begin
            // Write: memory write with the strobes, after any writeback of the line (R4).
            // Read: AR, or the line from the writeback buffer, into a fill entry.
            outcome_o.kind = dma_write ? OUT_DMA_WRITE : OUT_MISS;
            outcome_o.wb_hit = cam_i.wb_match;
            outcome_o.wb_id = cam_i.wb_id;
            lock_o.line_valid = 1'b1;
            evt_o.dma_read = !dma_write;
            evt_o.dma_write = dma_write;
          end
        end

        // -------------------------------------------------------------------
        OPK_C: begin
          burst_o.client = sender;
          err_o.client = sender;
          late_o.ack.client = sender;
          late_o.ack.param = op_i.c_hdr.param;
          late_o.ack.dirty = op_i.c_data;
          if (!c_is_probe_ack) begin
            // Every release gets its ReleaseAck
            dslot_open_o = 1'b1;
            dslot_hdr_o.opcode = D_RELEASE_ACK;
            dslot_hdr_o.client = sender;
            dslot_hdr_o.source = '0;
            dslot_hdr_o.sink = sink_of(bank_id_i, '0);  // {bank, 0}: clients match per bank
          end
          if (c_is_probe_ack) begin
            if (!cam_i.probe_match) begin
              err_o.valid = 1'b1;
              err_o.kind  = ERR_PROTOCOL;
              cin_free_o  = op_i.c_data;
            end else begin
              late_o.ack_valid = 1'b1;
              late_o.ack.kind  = ACK_PROBE;
              late_o.ack.mshr  = cam_i.probe_mshr;
              if (!hit || hit_parity_err) begin
                // Inclusion keeps a probed line present; report and drop the data
                err_o.valid = 1'b1;
                err_o.kind  = hit ? ERR_TAG_PARITY : ERR_PROTOCOL;
                cin_free_o  = op_i.c_data;
              end else begin
                row_wr_o = 1'b1;
                row_o.ways[hit_way].owned = 1'b0;
                if (!c_keeps_bit) row_o.ways[hit_way].sharers = hit_entry.sharers & ~sender_bit;
                if (op_i.c_data) begin
                  row_o.ways[hit_way].state = L2_DIRTY;
                  burst_o.valid = 1'b1;
                  burst_o.op = BURST_WRITE;
                  burst_o.wsrc = WSRC_C;
                end
              end
            end
          end else if (fill_match && !(|(cam_i.fill_holders & sender_bit))) begin
            // A fill entry holds the line for another client: nothing changes
            err_o.valid = 1'b1;
            err_o.kind  = ERR_PROTOCOL;
            cin_free_o  = op_i.c_data;
          end else if (fill_match) begin
            // The line is still in a fill entry the sender holds: merge there
            late_o.ack_valid = 1'b1;
            late_o.ack.kind = ACK_RELEASE_FILL;
            late_o.ack.fill_id = cam_i.fill_id;
            if (op_i.c_data) begin
              burst_o.valid = 1'b1;
              burst_o.op = BURST_MERGE;
              burst_o.wsrc = WSRC_C;
              burst_o.fill_id = cam_i.fill_id;
            end
          end else if (hit && !hit_parity_err && c_sender_holds) begin
            row_wr_o = 1'b1;
            row_o.ways[hit_way].sharers = hit_entry.sharers & ~sender_bit;
            row_o.ways[hit_way].owned = 1'b0;
            if (op_i.c_data) begin
              row_o.ways[hit_way].state = L2_DIRTY;
              burst_o.valid = 1'b1;
              burst_o.op = BURST_WRITE;
              burst_o.wsrc = WSRC_C;
            end
            if (cam_i.probe_match) begin
              late_o.ack_valid = 1'b1;
              late_o.ack.kind  = ACK_RELEASE;
              late_o.ack.mshr  = cam_i.probe_mshr;
            end
          end else begin
            err_o.valid = 1'b1;
            err_o.kind  = (hit && hit_parity_err) ? ERR_TAG_PARITY : ERR_PROTOCOL;
            cin_free_o  = op_i.c_data;
          end
        end

        // -------------------------------------------------------------------
        OPK_VICTIM: begin
          err_o.way = op_i.work.way;
          if (parity_err_i[op_i.work.way]) begin
            err_o.valid = 1'b1;
            err_o.kind  = ERR_TAG_PARITY;
            cmo_err_o   = is_cmo(op_i.work.req.kind);
          end
          row_wr_o = 1'b1;
          if (op_i.work.req.kind == REQ_CMO_CLEAN) begin
            if (victim_dirty) row_o.ways[op_i.work.way].state = L2_CLEAN;  // the line stays
          end else begin
            row_o.ways[op_i.work.way] = '0;
          end
          burst_o.way = op_i.work.way;
          if (victim_dirty && op_i.line_booked) begin
            burst_o.valid = 1'b1;
            burst_o.op = BURST_READ;
            burst_o.rdest = RDEST_WB;
            evt_o.writeback = 1'b1;
          end
          late_o.done_valid = 1'b1;
          late_o.done.kind = WORK_VICTIM;
          late_o.done.mshr = op_i.mshr;
          late_o.done.wb_id = op_i.work.wb_id;
          late_o.done.wb_used = victim_dirty && op_i.line_booked;
        end

        // -------------------------------------------------------------------
        OPK_FILL: begin
          lock_o.filled = 1'b1;
          err_o.way = op_i.work.way;
          row_wr_o = 1'b1;
          row_o.ways[op_i.work.way] = op_i.work.fill_dir;  // its beats went from S1
          late_o.done_valid = 1'b1;
          late_o.done.kind = WORK_FILL;
          late_o.done.mshr = op_i.mshr;
          late_o.done.fill_id = op_i.work.fill_id;
        end

        // -------------------------------------------------------------------
        OPK_SCRUB: begin
          // Only a valid way no lock holder or op ahead holds; else its slots go back
          burst_o.way = op_i.scrub.way;
          burst_o.amo_beat = op_i.scrub.beat;
          burst_o.line = line_of_tag(bank_id_i, scrub_entry.tag, op_set);
          burst_o.client = '0;
          if (scrub_way_ok) begin
            burst_o.valid = 1'b1;
            burst_o.op = BURST_SCRUB;
            burst_o.rdest = RDEST_SCRUB;
            burst_o.scrub_log = op_i.scrub.walk;
          end
        end

        default: ;
      endcase
    end
  end

  assign scrub_retry_o = op_i.valid && (op_i.kind == OPK_SCRUB) && scrub_way_valid && !scrub_way_ok;
  assign scrub_issue_o = op_i.valid && (op_i.kind == OPK_SCRUB) && burst_o.valid;

  assign dslot_release_o = op_i.valid && op_i.has_dslot && !dslot_open_o;

  // Per-MSHR "victim may be Dirty" for the S0 booking of its VICTIM pass
  assign miss_dirty_o = (outcome_o.kind == OUT_CMO_WB) || (victim_entry.state == L2_DIRTY);
  assign hit_o = hit;
  assign c_dirty_mshr_o = op_i.valid && (op_i.kind == OPK_C) && op_i.c_data && cam_i.probe_match &&
      (burst_o.op == BURST_WRITE) && burst_o.valid;

  // Booked data cycles: acquires and line passes book BEATS, atomics one RMW
  logic booked_line;
  logic booked_rmw;
  assign booked_line = op_i.valid && op_i.line_booked && (op_i.kind != OPK_FILL);
  assign booked_rmw = op_i.valid && ((op_i.kind == OPK_ATOMIC) || (op_i.kind == OPK_SCRUB));
  assign unbook_o = (booked_line || booked_rmw) && !burst_o.valid;
  assign unbook_rmw_o = booked_rmw;
  assign unbook_line_rmw_o = (op_i.kind == OPK_DMA) && dma_write;

  // Fields the decision does not read: the op's source and tag-read flag, the
  // victim's owned and prefetched bits and the work entry's directory bits
  logic unused_decide;
  assign unused_decide = ^{plru_any, plru_onehot, op_i.reads_tag, victim_entry.owned,
                           work_entry.owned, work_entry.sharers, scrub_entry.owned,
                           scrub_entry.sharers, cmo_way_entry.owned, cmo_way_entry.sharers,
                           cmo_way_entry.prefetched, victim_entry.prefetched, work_entry.prefetched,
                           scrub_entry.prefetched};

endmodule
