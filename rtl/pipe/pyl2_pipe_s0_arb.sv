// S0: pick one op (C > MSHR work > round-robin over A candidates and the CMO port > prefetch >
// scrub, with a forced scrub slot above A once per interval), only where its tag sub-bank, data
// port cycles, data sub-bank and D slot are free; book them.
// No structural replays: nothing leaves S0 that can meet a busy resource.

module pyl2_pipe_s0_arb
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // C ingress head
    input  logic    c_valid_i,
    input  c_hdr_t  c_hdr_i,
    input  cin_id_t c_id_i,
    input  logic    c_data_i,
    output logic    c_take_o,

    // MSHR work and allocation
    input logic work_valid_i,
    input work_t work_i,
    output logic work_ready_o,
    input logic fill_hold_i,  // a Release may still merge into a fill entry
    input logic victim_dirty_i,  // the work's MSHR may have a Dirty victim
    input logic hand_back_i,  // the acquire in S2 misses: its later beats are free now
    input logic can_alloc_i,
    input logic can_alloc_pf_i,  // free MSHRs exceed the prefetch threshold
    input mshr_id_t alloc_id_i,
    output logic alloc_valid_o,  // the request goes to the MSHR file from S1 (op_o.req)

    // A candidates, and the CMO engine's next line operation (one more candidate)
    pyl2_acand_if.bank acand,
    input logic cmo_valid_i,
    input req_t cmo_req_i,
    output logic cmo_take_o,

    // Prefetch: below the A candidates, above scrub
    input  logic pf_valid_i,
    input  req_t pf_req_i,
    output logic pf_take_o,

    // Scrub: lowest priority, or above A when a forced slot is due
    input  logic         scrub_valid_i,
    input  scrub_sched_t scrub_sched_i,
    input  scrub_pos_t   scrub_pos_i,
    output logic         scrub_take_o,

    // D pool booking
    input  logic      dslot_avail_i,
    input  dpool_id_t dslot_id_i,
    output logic      dslot_book_o,

    // Tag row written this cycle by the op in S3
    input logic s3_wr_valid_i,
    input set_t s3_wr_set_i,

    // The op in S2 leaves its booked data cycles unused
    input logic                 unbook_i,
    input logic                 unbook_rmw_i,
    input logic                 unbook_line_rmw_i,  // ... of a DMA line merge
    input logic [SUBBANK_W-1:0] unbook_subbank_i,

    // Picked op and its tag read
    output op_t  op_o,
    output logic tag_rd_valid_o,
    output set_t tag_rd_set_o
);
  localparam int unsigned LEN = BOOK_LEN;
  typedef logic [LEN-1:0] book_t;

  // Port and sub-bank use, bit k = k cycles from now
  book_t port_busy;
  book_t [SUBBANKS-1:0] subbank_busy;

  // Booking masks relative to S0
  function automatic book_t line_mask();
    book_t mask = '0;
    for (int unsigned k = 0; k < BEATS; k++) mask[2+k] = 1'b1;
    return mask;
  endfunction
  // A FILL pass writes its beats from S1 (way and data are known at S0)
  function automatic book_t early_mask();
    book_t mask = '0;
    for (int unsigned k = 0; k < BEATS; k++) mask[1+k] = 1'b1;
    return mask;
  endfunction
  function automatic book_t rmw_port_mask();
    book_t mask = '0;
    mask[2] = 1'b1;
    return mask;
  endfunction
  function automatic book_t rmw_subbank_mask();
    book_t mask = '0;
    for (int unsigned k = 0; k <= RMW_LAT; k++) mask[2+k] = 1'b1;
    return mask;
  endfunction

  // A DMA line merge: BEATS reads, each written back RMW_LAT cycles later
  function automatic book_t line_rmw_subbank_mask();
    book_t mask = '0;
    for (int unsigned k = 0; k < BEATS + RMW_LAT; k++) mask[2+k] = 1'b1;
    return mask;
  endfunction

  localparam book_t LINE_MASK = line_mask();
  localparam book_t LINE_RMW_SUBBANK_MASK = line_rmw_subbank_mask();
  localparam book_t EARLY_MASK = early_mask();
  localparam book_t RMW_PORT_MASK = rmw_port_mask();
  localparam book_t RMW_SUBBANK_MASK = rmw_subbank_mask();

  // What an op needs
  typedef struct packed {
    logic tag;
    logic line_data;  // BEATS consecutive accesses
    logic early;  // ... from S1 instead of S2
    logic rmw;  // one RMW access
    logic line_rmw;  // BEATS consecutive RMW accesses (DMA write)
    logic dslot;
    logic [SUBBANK_W-1:0] subbank;
  } needs_t;

  function automatic logic resources_free(
      input needs_t needs, input book_t port_busy_now, input book_t [SUBBANKS-1:0] subbank_busy_now,
      input logic s3_write, input set_t s3_set, input logic dslot_avail);
    book_t sb = subbank_busy_now[needs.subbank];
    logic tag_ok = !needs.tag || !(s3_write && (subbank_of(s3_set) == needs.subbank));
    logic data_ok = !needs.line_data ||
        (((port_busy_now | sb) & (needs.early ? EARLY_MASK : LINE_MASK)) == '0);
    logic rmw_ok = !needs.rmw ||
        (((port_busy_now & RMW_PORT_MASK) == '0) && ((sb & RMW_SUBBANK_MASK) == '0));
    logic line_rmw_ok = !needs.line_rmw ||
        (((port_busy_now & LINE_MASK) == '0) && ((sb & LINE_RMW_SUBBANK_MASK) == '0));
    logic dslot_ok = !needs.dslot || dslot_avail;
    return tag_ok && data_ok && rmw_ok && line_rmw_ok && dslot_ok;
  endfunction

  function automatic needs_t req_needs(input req_kind_e kind, input line_t line);
    needs_t needs;
    needs.tag = (kind != REQ_BAD);
    needs.line_data = (kind == REQ_ACQUIRE_S) || (kind == REQ_ACQUIRE_M);
    needs.early = 1'b0;
    needs.rmw = (kind == REQ_ATOMIC);
    // DMA: a read hit sends its beats to the adapter, a write hit merges them; no D slot
    if (kind == REQ_DMA_READ) needs.line_data = 1'b1;
    needs.line_rmw = (kind == REQ_DMA_WRITE);
    needs.dslot = !is_cmo(kind) && (kind != REQ_DMA_READ) &&
        (kind != REQ_DMA_WRITE);  // a CMO answers no client
    needs.subbank = subbank_of_line(line);
    return needs;
  endfunction

  // Kinds S0 takes from the A side (the prefetcher has its own port)
  function automatic logic req_supported(input req_kind_e kind);
    return (kind == REQ_ACQUIRE_S) || (kind == REQ_ACQUIRE_M) || (kind == REQ_ATOMIC) ||
        (kind == REQ_BAD) || is_cmo(kind) || (kind == REQ_DMA_READ) || (kind == REQ_DMA_WRITE);
  endfunction

  function automatic op_kind_e req_op_kind(input req_kind_e kind);
    case (kind)
      REQ_ATOMIC: return OPK_ATOMIC;
      REQ_PREFETCH: return OPK_PREFETCH;
      REQ_BAD: return OPK_BAD;
      REQ_CMO_CLEAN, REQ_CMO_INVAL, REQ_CMO_FLUSH: return OPK_CMO;
      REQ_DMA_READ, REQ_DMA_WRITE: return OPK_DMA;
      default: return OPK_ACQUIRE;
    endcase
  endfunction

  // Resources held back for a higher-priority op that waits this cycle
  typedef struct packed {
    logic [SUBBANKS-1:0] tag;
    logic data;
    logic dslot;
  } reserve_t;

  // A waiting op keeps every data op back, wherever its beats start: needs.early is
  // not read by the reservation functions
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic reserve_t reserve_of(input logic waiting, input needs_t needs);
    reserve_t res = '0;
    if (waiting) begin
      if (needs.tag) res.tag[needs.subbank] = 1'b1;
      res.data  = needs.line_data || needs.rmw || needs.line_rmw;
      res.dslot = needs.dslot;
    end
    return res;
  endfunction

  function automatic logic clear_of(input reserve_t res, input needs_t needs);
    return !(needs.tag && res.tag[needs.subbank]) &&
        !((needs.line_data || needs.rmw || needs.line_rmw) && res.data)
        && !(needs.dslot && res.dslot);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A missing acquire in S2 hands back its later beat cycles at once (it matches no
  // way, so it reads nothing); an early FILL can take them
  book_t port_free_busy;
  book_t [SUBBANKS-1:0] subbank_free_busy;
  book_t hand_back;

  always_comb begin
    hand_back = '0;
    if (hand_back_i) begin
      for (int unsigned k = 1; k < BEATS; k++) hand_back[k] = 1'b1;
    end
    port_free_busy = port_busy & ~hand_back;
    for (int s = 0; s < SUBBANKS; s++) begin
      subbank_free_busy[s] = subbank_busy[s] &
          ~((unbook_subbank_i == SUBBANK_W'(s)) ? hand_back : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // C
  // ---------------------------------------------------------------------------
  needs_t c_needs;
  logic c_ok;
  reserve_t c_reserve;
  // A FILL pass held for a Release goes before C from then on: Releases of any line hold it
  // (fill_hold_i) and C outranks work, so Releases in a row would keep it out for ever.
  // Registered, to keep the work port off the C take path.
  logic fill_waits_q;

  always_comb begin
    c_needs.tag = 1'b1;
    c_needs.line_data = c_data_i;
    c_needs.early = 1'b0;
    c_needs.rmw = 1'b0;
    c_needs.line_rmw = 1'b0;
    c_needs.dslot = (c_hdr_i.opcode == C_RELEASE) || (c_hdr_i.opcode == C_RELEASE_DATA);
    c_needs.subbank = subbank_of_line(c_hdr_i.line);
  end
  assign c_ok = init_done_i && c_valid_i && !fill_waits_q && resources_free(
      c_needs, port_free_busy, subbank_free_busy, s3_wr_valid_i, s3_wr_set_i, dslot_avail_i
  );
  // Reserved whether or not C goes: nothing below C issues in a cycle that takes it, and the
  // take conditions stay off the A-side path
  assign c_reserve = reserve_of(c_valid_i && !fill_waits_q, c_needs);

  // ---------------------------------------------------------------------------
  // MSHR work
  // ---------------------------------------------------------------------------
  needs_t work_needs;
  logic work_ok;
  reserve_t work_reserve;
  line_t work_line;

  always_comb begin
    if (work_i.kind == WORK_REPLAY) begin
      work_needs = req_needs(work_i.req.kind, work_i.req.line);
      work_line  = work_i.req.line;
    end else begin
      work_needs.tag = 1'b1;
      // A clean victim is only cleared: its pass needs no data cycles
      work_needs.line_data = (work_i.kind == WORK_FILL) || victim_dirty_i;
      work_needs.early = (work_i.kind == WORK_FILL);
      work_needs.rmw = 1'b0;
      work_needs.line_rmw = 1'b0;
      work_needs.dslot = 1'b0;
      work_needs.subbank = subbank_of_line(work_i.line);
      work_line = work_i.line;
    end
  end
  logic work_held;
  logic work_scrub_wait;  // one cycle, so its row write does not meet the forced scrub slot
  assign work_held = fill_hold_i && (work_i.kind == WORK_FILL);
  assign work_ok = init_done_i && work_valid_i && !work_held && !work_scrub_wait && clear_of(
      c_reserve, work_needs
  ) && resources_free(
      work_needs, port_free_busy, subbank_free_busy, s3_wr_valid_i, s3_wr_set_i, dslot_avail_i
  );
  // As for C: A, prefetch and scrub issue only when the work op does not
  assign work_reserve = reserve_of(work_valid_i && !work_held, work_needs) | c_reserve;

  // ---------------------------------------------------------------------------
  // A candidates and the CMO port (last), round-robin over those that can go
  // ---------------------------------------------------------------------------
  localparam int unsigned CANDS = ACAND + 1;
  logic [CANDS-1:0] cand_valid;
  req_t [CANDS-1:0] cand_req;
  needs_t [CANDS-1:0] a_needs;
  logic [CANDS-1:0] a_want;  // offered, of a kind S0 takes, and an MSHR is free
  logic [CANDS-1:0] a_slots_free;  // ... its slots are free
  logic [CANDS-1:0] a_free;  // ... and kept from no forced scrub slot
  logic [CANDS-1:0] a_ok;
  logic [CANDS-1:0] a_grant;
  logic [$clog2(CANDS)-1:0] a_grant_index;
  logic a_pick;
  req_t a_req;

  assign cand_valid = {cmo_valid_i, acand.valid};
  assign cand_req   = {cmo_req_i, acand.req};

  // ---------------------------------------------------------------------------
  // Forced scrub slot: from SCRUB_LEAD cycles before it is due, A and prefetch ops book nothing
  // it will need. A scrub op at S0 in d cycles reads its tag sub-bank then (an op issued now
  // writes its row at S3) and books the port at d + 2 and its data sub-bank from d + 2 to
  // d + 2 + RMW_LAT; ops whose bookings end before d + 2, or lie in other sub-banks, may go.
  // Kept for the next slot (d = to_due, the sub-bank of scrub_pos_i, which the scrub source
  // holds until taken) and the one after it (d = to_next, any sub-bank: its position is not
  // known yet). A due slot may wait for C or MSHR work, so tag writes are kept off for all
  // of d <= 3, and no A or prefetch op issues while it is due. All from registered state.
  // ---------------------------------------------------------------------------
  logic [SUBBANK_W-1:0] scrub_subbank;
  logic [SUBBANKS-1:0] scrub_subbank_mask;
  logic hold_line;  // BEATS port cycles from offset 2, any sub-bank (the port covers d + 2)
  logic [SUBBANKS-1:0] hold_rmw;  // one RMW access, by sub-bank
  logic [SUBBANKS-1:0] hold_line_rmw;  // a DMA line merge, by sub-bank
  logic [SUBBANKS-1:0] hold_tag;  // a tag read that may write its row at S3, by sub-bank

  function automatic logic scrub_within(input scrub_until_t distance, input int unsigned limit);
    return 32'(distance) <= limit;
  endfunction

  assign scrub_subbank = subbank_of(scrub_pos_i.set);
  always_comb begin
    scrub_subbank_mask = '0;
    scrub_subbank_mask[scrub_subbank] = 1'b1;
    hold_line = scrub_within(scrub_sched_i.to_due, BEATS - 1);
    hold_rmw = (scrub_within(scrub_sched_i.to_due, RMW_LAT) ? scrub_subbank_mask : '0) |
        (scrub_within(scrub_sched_i.to_next, RMW_LAT) ? '1 : '0);
    hold_line_rmw = (scrub_within(scrub_sched_i.to_due, SCRUB_LEAD) ? scrub_subbank_mask : '0) |
        (scrub_within(scrub_sched_i.to_due, BEATS - 1) ||
         scrub_within(scrub_sched_i.to_next, SCRUB_LEAD) ? '1 : '0);
    hold_tag = (scrub_within(scrub_sched_i.to_due, 3) ? scrub_subbank_mask : '0) |
        (scrub_within(scrub_sched_i.to_next, 3) ? '1 : '0);
  end
  // MSHR work keeps its place above scrub; only an op whose row write at S3 would take the tag
  // sub-bank in the very cycle the slot is due waits a cycle (it then writes in the next)
  assign work_scrub_wait = work_needs.tag && (work_needs.subbank == scrub_subbank) && scrub_within(
      scrub_sched_i.to_due, 3
  ) && !scrub_within(
      scrub_sched_i.to_due, 2
  );

  // The scrub op needs no D slot, and its reservation covers both start offsets of line data
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic scrub_holds(
      input needs_t needs, input logic line_held, input logic [SUBBANKS-1:0] rmw_held,
      input logic [SUBBANKS-1:0] line_rmw_held, input logic [SUBBANKS-1:0] tag_held);
    return (needs.line_data && line_held) || (needs.rmw && rmw_held[needs.subbank]) ||
        (needs.line_rmw && line_rmw_held[needs.subbank]) || (needs.tag && tag_held[needs.subbank]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < CANDS; i++) begin
      a_needs[i] = req_needs(cand_req[i].kind, cand_req[i].line);
      a_want[i] = init_done_i && cand_valid[i] && req_supported(cand_req[i].kind) && can_alloc_i;
      a_slots_free[i] = clear_of(work_reserve, a_needs[i]) && resources_free(
          a_needs[i], port_free_busy, subbank_free_busy, s3_wr_valid_i, s3_wr_set_i, dslot_avail_i);
      a_free[i] = a_slots_free[i] &&
          !scrub_holds(a_needs[i], hold_line, hold_rmw, hold_line_rmw, hold_tag);
    end
  end

  // Fairness: a candidate skipped SKIP_LIMIT times (its slots were busy while another A
  // candidate or a prefetch issued) becomes urgent; while one is urgent only urgent
  // candidates issue, so a periodic sub-bank pattern cannot starve it. C and MSHR work keep
  // their priority; the forced scrub slot and what it holds back are not skips.
  localparam int unsigned SKIP_LIMIT = 2;
  localparam int unsigned SKIP_W = $clog2(SKIP_LIMIT + 1);
  logic [CANDS-1:0][SKIP_W-1:0] skip_count;
  logic [CANDS-1:0] a_urgent;
  logic any_urgent;
  logic a_class_issue;

  always_comb begin
    for (int i = 0; i < CANDS; i++) a_urgent[i] = (skip_count[i] == SKIP_W'(SKIP_LIMIT));
  end
  assign any_urgent = (a_urgent & a_want) != '0;
  // Scrub: one RMW-slot beat; idle slots (no A candidate wants to go), or above A when due.
  // Near a forced slot an idle slot goes to scrub only once no A or prefetch op has issued
  // for SCRUB_LEAD cycles: the take restarts the interval, and ops that issued against the
  // old one may hold what the next forced slot needs.
  needs_t scrub_needs;
  logic scrub_free;
  logic scrub_due_pick;
  logic scrub_pick;
  logic scrub_idle_ok;
  logic [SCRUB_LEAD-1:0] a_class_recent;  // bit k: an A or prefetch op issued k + 1 cycles ago

  always_comb begin
    scrub_needs = '0;
    scrub_needs.tag = 1'b1;
    scrub_needs.rmw = 1'b1;
    scrub_needs.subbank = subbank_of(scrub_pos_i.set);
  end
  assign scrub_free = init_done_i && scrub_valid_i && clear_of(
      work_reserve, scrub_needs
  ) && resources_free(
      scrub_needs, port_free_busy, subbank_free_busy, s3_wr_valid_i, s3_wr_set_i, dslot_avail_i
  );
  assign scrub_due_pick = !c_ok && !work_ok && scrub_sched_i.due && scrub_free;
  assign scrub_idle_ok = !scrub_within(scrub_sched_i.to_due, SCRUB_LEAD) || (a_class_recent == '0);

  // Prefetch: a tag read and an MSHR (kept back while free MSHRs are at the threshold);
  // never while an A candidate is urgent
  needs_t pf_needs;
  logic   pf_alloc_ok;
  logic   pf_free;
  logic   pf_pick;

  always_comb begin
    pf_needs = '0;
    pf_needs.tag = 1'b1;
    pf_needs.subbank = subbank_of_line(pf_req_i.line);
  end
  assign pf_alloc_ok = can_alloc_i && can_alloc_pf_i;
  assign pf_free = init_done_i && pf_valid_i && pf_alloc_ok && !any_urgent && clear_of(
      work_reserve, pf_needs
  ) && resources_free(
      pf_needs, port_free_busy, subbank_free_busy, s3_wr_valid_i, s3_wr_set_i, dslot_avail_i
  ) && !hold_tag[pf_needs.subbank];

  // A due scrub goes above A whatever is urgent; A and prefetch wait while it is due
  assign a_ok = a_want & a_free & (any_urgent ? a_urgent : '1);
  assign a_pick = !c_ok && !work_ok && !scrub_sched_i.due && (a_ok != '0);
  assign pf_pick = !c_ok && !work_ok && !scrub_sched_i.due && !a_pick && pf_free;
  assign scrub_pick = scrub_due_pick ||
      (!c_ok && !work_ok && (a_want == '0) && !pf_pick && scrub_free && scrub_idle_ok);
  assign a_class_issue = a_pick || pf_pick;
  assign pf_take_o = pf_pick;
  assign scrub_take_o = scrub_pick;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_waits_q <= 1'b0;
    end else begin
      fill_waits_q <= work_valid_i && (work_i.kind == WORK_FILL) && !work_ready_o &&
          (fill_waits_q || work_held);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skip_count <= '0;
      a_class_recent <= '0;
    end else begin
      for (int i = 0; i < CANDS; i++) begin
        if (a_pick && a_grant[i]) begin
          skip_count[i] <= '0;
        end else if (a_class_issue && a_want[i] && !a_slots_free[i] && !a_urgent[i]) begin
          skip_count[i] <= skip_count[i] + 1'b1;
        end
      end
      a_class_recent <= {a_class_recent[SCRUB_LEAD-2:0], a_class_issue};
    end
  end

  pyl2_rr_arb #(
      .N(CANDS)
  ) u_a_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(a_ok),
      .advance_i(a_pick),
      .grant_o(a_grant),
      .grant_index_o(a_grant_index)
  );

  // One-hot select of the granted request
  always_comb begin
    a_req = '0;
    for (int i = 0; i < CANDS; i++) begin
      a_req = a_req | (a_grant[i] ? cand_req[i] : '0);
    end
  end

  assign acand.take = a_pick ? a_grant[ACAND-1:0] : '0;
  assign cmo_take_o = a_pick && a_grant[CANDS-1];

  // ---------------------------------------------------------------------------
  // Picked op
  // ---------------------------------------------------------------------------
  needs_t pick_needs;

  always_comb begin
    op_o = '0;
    pick_needs = '0;
    if (c_ok) begin
      pick_needs = c_needs;
      op_o.valid = 1'b1;
      op_o.src = SRC_C;
      op_o.kind = OPK_C;
      op_o.line = c_hdr_i.line;
      op_o.c_hdr = c_hdr_i;
      op_o.c_entry = c_id_i;
      op_o.c_data = c_data_i;
    end else if (work_ok) begin
      pick_needs = work_needs;
      op_o.valid = 1'b1;
      op_o.src   = SRC_WORK;
      op_o.line  = work_line;
      op_o.work  = work_i;
      op_o.mshr  = work_i.mshr;
      case (work_i.kind)
        WORK_REPLAY: begin
          op_o.kind = req_op_kind(work_i.req.kind);
          op_o.holds_mshr = 1'b1;
          op_o.req = work_i.req;
        end
        WORK_VICTIM: op_o.kind = OPK_VICTIM;
        default: op_o.kind = OPK_FILL;
      endcase
    end else if (a_pick) begin
      pick_needs = req_needs(a_req.kind, a_req.line);
      op_o.valid = 1'b1;
      op_o.src = SRC_A;
      op_o.kind = req_op_kind(a_req.kind);
      op_o.line = a_req.line;
      op_o.holds_mshr = 1'b1;
      op_o.mshr = alloc_id_i;
      op_o.req = a_req;
    end else if (pf_pick) begin
      pick_needs = pf_needs;
      op_o.valid = 1'b1;
      op_o.src = SRC_A;
      op_o.kind = OPK_PREFETCH;
      op_o.line = pf_req_i.line;
      op_o.holds_mshr = 1'b1;
      op_o.mshr = alloc_id_i;
      op_o.req = pf_req_i;
    end else if (scrub_pick) begin
      pick_needs = scrub_needs;
      op_o.valid = 1'b1;
      op_o.src   = SRC_SCRUB;
      op_o.kind  = OPK_SCRUB;
      op_o.line  = line_of_tag('0, '0, scrub_pos_i.set);  // only its set is looked up
      op_o.scrub = scrub_pos_i;
    end
    op_o.has_dslot = op_o.valid && pick_needs.dslot;
    op_o.dslot = dslot_id_i;
    op_o.reads_tag = op_o.valid && pick_needs.tag;
    op_o.line_booked = op_o.valid && (pick_needs.line_data || pick_needs.line_rmw);
  end

  assign c_take_o = c_ok;
  assign work_ready_o = !c_ok && work_ok;
  assign alloc_valid_o = a_pick || pf_pick;
  assign dslot_book_o = op_o.has_dslot;
  assign tag_rd_valid_o = op_o.reads_tag;
  assign tag_rd_set_o = set_of(op_o.line);

  // ---------------------------------------------------------------------------
  // Booking registers
  // ---------------------------------------------------------------------------
  book_t port_book;
  book_t subbank_book;
  book_t unbook_port;
  book_t unbook_subbank;

  always_comb begin
    port_book = '0;
    subbank_book = '0;
    if (op_o.valid && pick_needs.line_data) begin
      port_book = pick_needs.early ? EARLY_MASK : LINE_MASK;
      subbank_book = port_book;
    end else if (op_o.valid && pick_needs.rmw) begin
      port_book = RMW_PORT_MASK;
      subbank_book = RMW_SUBBANK_MASK;
    end else if (op_o.valid && pick_needs.line_rmw) begin
      port_book = LINE_MASK;
      subbank_book = LINE_RMW_SUBBANK_MASK;
    end
    // The op in S2 holds offsets 0.. of its booking; offset 0 is this cycle
    unbook_port = '0;
    unbook_subbank = '0;
    if (unbook_i) begin
      if (unbook_rmw_i) begin
        for (int unsigned k = 1; k <= RMW_LAT; k++) unbook_subbank[k] = 1'b1;
      end else if (unbook_line_rmw_i) begin
        for (int unsigned k = 1; k < BEATS; k++) unbook_port[k] = 1'b1;
        for (int unsigned k = 1; k < BEATS + RMW_LAT; k++) unbook_subbank[k] = 1'b1;
      end else begin
        for (int unsigned k = 1; k < BEATS; k++) begin
          unbook_port[k] = 1'b1;
          unbook_subbank[k] = 1'b1;
        end
      end
    end
  end

  book_t [SUBBANKS-1:0] subbank_mine;
  book_t [SUBBANKS-1:0] subbank_drop;

  always_comb begin
    for (int s = 0; s < SUBBANKS; s++) begin
      subbank_mine[s] = (pick_needs.subbank == SUBBANK_W'(s)) ? subbank_book : '0;
      subbank_drop[s] = (unbook_subbank_i == SUBBANK_W'(s)) ? unbook_subbank : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      port_busy <= '0;
      subbank_busy <= '0;
    end else begin
      port_busy <= ((port_busy & ~unbook_port) | port_book) >> 1;
      for (int s = 0; s < SUBBANKS; s++) begin
        subbank_busy[s] <= ((subbank_busy[s] & ~subbank_drop[s]) | subbank_mine[s]) >> 1;
      end
    end
  end

  logic unused_grant_index;
  assign unused_grant_index = ^a_grant_index;

endmodule
