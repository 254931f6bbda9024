// Formal harness for one MSHR per line (request and victim lines): the MSHR file, line-lock cam
// and work issue of one bank, with the pipe reduced to its S0..S2 timing, its lock rule and its
// victim choice over an abstract tag array, and an abstract fill queue. Every other input is free.

module pyl2_formal_lock
  import pyl2_pkg::*;
#(
    // assume-guarantee completion (PROGRESS): the completions this harness leaves free come
    // within these bounds of their request, and every allocated MSHR frees within DONE_BOUND
    parameter bit PROGRESS = 1'b0,
    parameter int unsigned S0_WAIT = 1,  // S0 takes the work register within this
    parameter int unsigned WAKE_WAIT = 4,  // a parked or retrying entry is woken within this
    parameter int unsigned PROBE_WAIT = 4,  // probe answers of a request or victim line
    parameter int unsigned READ_WAIT = 4,  // last R beat after the miss
    parameter int unsigned WB_WAIT = 4,  // a writeback entry frees; once free it stays free
    parameter int unsigned PASS_WAIT = 4,  // a VICTIM pass's done after its issue
    parameter int unsigned FILL_WAIT = 4,  // fill written after the handoff; entry freed after
    parameter int unsigned DMA_WAIT = 4,  // DMA write's B or error done
    parameter int unsigned PASSES = 4  // S2 outcomes per allocation (the pipe's outcomes are free)
) (
    input logic clk_i,

    // S0: 0 idle, 1 an A-side allocation, 2 the work register, 3 an op without an MSHR
    input logic  [1:0] s0_pick,
    input req_t        alloc_req,
    input line_t       other_line,

    // S2 outcome of the op in S2, when it has an MSHR
    input outcome_e     out_kind,
    input line_t        out_reline,        // OUT_RELINE: the line found by set/way
    input way_t         out_way,
    input b_opcode_e    out_probe_op,
    input client_mask_t out_probe_mask,
    input logic         out_victim_valid,
    input line_t        out_victim_line,
    input mesi_e        out_cap,
    input logic         out_wb_hit,
    input logic         out_drop,          // OUT_DONE: the op invalidated its line (CMO)
    input wb_id_t       out_wb_id,
    input logic         gack_take,
    input gack_entry_t  gack_entry_take,

    // the partition masks that the pipe reads at S2 (a set waiter's claim)
    input way_mask_t [CLIENTS-1:0] part_mask,

    // MSHR events from the probe engine, fill queue, writeback buffer and DMA
    input logic     [MSHRS-1:0] probe_done,
    input logic     [MSHRS-1:0] wake,
    input logic     [MSHRS-1:0] set_hit,
    input logic     [MSHRS-1:0] last_beat,
    input logic     [MSHRS-1:0] written,
    input logic                 vdone_valid,
    input mshr_id_t             vdone_mshr,
    input logic     [MSHRS-1:0] dma_free,
    input logic                 rd_credit,
    input logic                 rd_ready,
    input logic     [      5:0] pf_threshold,

    // fill queue moves: an entry offers its FILL pass, a filled (or DMA) entry frees
    input logic       [FILLQ-1:0] fill_offer,
    input logic       [FILLQ-1:0] fill_free,
    input dir_entry_t [FILLQ-1:0] fill_dir,
    input logic                   wb_free_any,
    input wb_id_t                 wb_free_id,

    // other lock holders (grant-ack entries, writeback buffer) and fill-entry fields
    input logic         [       FILLQ-1:0] fill_merge_ok,
    input client_mask_t [       FILLQ-1:0] fill_sharers,
    input logic         [GACK_ENTRIES-1:0] gack_live,
    input gack_entry_t  [GACK_ENTRIES-1:0] gack_entry,
    input logic         [  WB_ENTRIES-1:0] wb_match_ok,
    input line_t        [  WB_ENTRIES-1:0] wb_line
);
  localparam logic [1:0] PICK_ALLOC = 2'd1;
  localparam logic [1:0] PICK_WORK = 2'd2;
  localparam logic [1:0] PICK_OTHER = 2'd3;

  // reset low in the first cycle only
  logic out_of_reset_q = 1'b0;
  logic rst_ni;
  always_ff @(posedge clk_i) out_of_reset_q <= 1'b1;
  assign rst_ni = out_of_reset_q;

  // ---------------------------------------------------------------------------
  // MSHR file, work issue and lock cam as pyl2_mshr connects them
  // ---------------------------------------------------------------------------
  logic                               can_alloc;
  logic                               can_alloc_pf;
  mshr_id_t                           alloc_id;
  logic                               alloc_valid;
  logic                               out_valid;
  outcome_t                           outcome;
  req_t        [MSHRS-1:0]            mshr_req;
  line_t       [MSHRS-1:0]            mshr_line;
  line_t       [MSHRS-1:0]            mshr_vline;
  way_t        [MSHRS-1:0]            mshr_way;
  logic        [MSHRS-1:0]            mshr_holds;
  logic        [MSHRS-1:0]            mshr_waylock;
  logic        [MSHRS-1:0]            mshr_waits;
  logic        [MSHRS-1:0]            mshr_vheld;
  logic        [MSHRS-1:0]            mshr_probing;
  logic        [MSHRS-1:0]            mshr_vprobing;
  b_opcode_e   [MSHRS-1:0]            mshr_probe_op;
  logic        [MSHRS-1:0][MSHRS-1:0] mshr_arrived;
  way_mask_t   [MSHRS-1:0]            mshr_claim_ways;
  logic        [MSHRS-1:0]            mshr_claim_ordered;
  logic        [MSHRS-1:0]            mshr_claim_blocked;
  logic                               claim_freed_valid;
  line_t                              claim_freed_line;
  logic        [MSHRS-1:0]            replay_ready;
  logic        [MSHRS-1:0]            victim_ready;
  logic        [MSHRS-1:0]            replay_load;
  logic        [MSHRS-1:0]            victim_load;
  logic                               work_valid;
  work_t                              work;
  logic                               work_ready;
  logic                               cam_valid;
  line_t                              cam_line;
  logic                               cam_is_replay;
  mshr_id_t                           cam_mshr;
  cam_result_t                        cam_result;

  logic        [MSHRS-1:0]            handoff;
  logic        [FILLQ-1:0]            fill_load;
  logic        [FILLQ-1:0]            fill_ready;
  logic        [FILLQ-1:0]            fill_live;
  logic        [FILLQ-1:0]            fill_keeps_way;
  line_t       [FILLQ-1:0]            fill_line;
  way_t        [FILLQ-1:0]            fill_way;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) mshr_line[i] = mshr_req[i].line;
  end

  logic [MSHRS-1:0] replay_missed;  // MSHRs whose replay follows their own miss

  // the pipe sends an allocation's request from its S1 register
  req_t alloc_req_s1;
  always_ff @(posedge clk_i) alloc_req_s1 <= alloc_req;

  pyl2_mshr_file u_file (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pf_threshold_i(pf_threshold),
      .can_alloc_o(can_alloc),
      .can_alloc_pf_o(can_alloc_pf),
      .alloc_id_o(alloc_id),
      .alloc_valid_i(alloc_valid),
      .alloc_req_i(alloc_req_s1),
      .alloc_s1_valid_o(),  // read inside the file (alloc_s1_q) by the flight invariant
      .alloc_s1_id_o(),
      .out_valid_i(out_valid),
      .outcome_i(outcome),
      .out_locked_ways_i(cam_result.set_locked_ways),
      .missed_o(replay_missed),
      .gack_take_i(gack_take),
      .probe_start_valid_o(),
      .probe_start_mshr_o(),
      .probe_start_msg_o(),
      .probe_done_i(probe_done),
      .wake_i(wake),
      .set_hit_i(set_hit),
      .park_line_o(),
      .park_set_o(),
      .retry_o(),
      .retry_woken_o(),
      .last_beat_i(last_beat),
      .written_i(written),
      .handoff_o(handoff),
      .grant_o(),
      .fill_replay_o(),
      .cap_o(),
      .first_beat_i('0),
      .join_start_i('0),
      .lead_o(),
      .join_members_o(),
      .join_clients_o(),
      .vdone_valid_i(vdone_valid),
      .vdone_mshr_i(vdone_mshr),
      .dma_free_i(dma_free),
      .replay_ready_o(replay_ready),
      .victim_ready_o(victim_ready),
      .replay_load_i(replay_load),
      .victim_load_i(victim_load),
      .rd_credit_i(rd_credit),
      .rd_credit_take_o(),
      .rd_valid_o(),
      .rd_ready_i(rd_ready),
      .rd_line_o(),
      .rd_tag_o(),
      .fwd_req_valid_o(),
      .fwd_req_mshr_o(),
      .fwd_req_id_o(),
      .req_o(mshr_req),
      .vline_o(mshr_vline),
      .way_o(mshr_way),
      .holds_o(mshr_holds),
      .waylock_o(mshr_waylock),
      .waits_o(mshr_waits),
      .vheld_o(mshr_vheld),
      .probing_o(mshr_probing),
      .vprobing_o(mshr_vprobing),
      .probe_op_o(mshr_probe_op),
      .older_o(),
      .arrived_o(mshr_arrived),
      .claim_ways_o(mshr_claim_ways),
      .claim_ordered_o(mshr_claim_ordered),
      .claim_blocked_o(mshr_claim_blocked),
      .claim_freed_valid_o(claim_freed_valid),
      .claim_freed_line_o(claim_freed_line),
      .ev_done_valid_o(),
      .ev_done_line_o(),
      .ev_victim_valid_o(),
      .ev_victim_line_o(),
      .cmo_done_o()
  );

  pyl2_mshr_work u_work (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .replay_ready_i(replay_ready),
      .victim_ready_i(victim_ready),
      .req_i(mshr_req),
      .vline_i(mshr_vline),
      .way_i(mshr_way),
      .fill_ready_i(fill_ready),
      .fill_line_i(fill_line),
      .fill_way_i(fill_way),
      .fill_dir_i(fill_dir),
      .wb_free_any_i(wb_free_any),
      .wb_free_id_i(wb_free_id),
      .missed_i(replay_missed),
      .work_valid_o(work_valid),
      .work_o(work),
      .work_ready_i(work_ready),
      .replay_load_o(replay_load),
      .victim_load_o(victim_load),
      .fill_load_o(fill_load),
      .wb_rsv_valid_o(),
      .wb_rsv_line_o()
  );

  pyl2_mshr_lock u_lock (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cam_valid_i(cam_valid),
      .cam_line_i(cam_line),
      .cam_is_replay_i(cam_is_replay),
      .cam_mshr_i(cam_mshr),
      .cam_result_o(cam_result),
      .mshr_line_i(mshr_line),
      .mshr_vline_i(mshr_vline),
      .mshr_way_i(mshr_way),
      .mshr_holds_i(mshr_holds),
      .mshr_waylock_i(mshr_waylock),
      .mshr_waits_i(mshr_waits),
      .mshr_vheld_i(mshr_vheld),
      .mshr_probing_i(mshr_probing),
      .mshr_vprobing_i(mshr_vprobing),
      .mshr_probe_op_i(mshr_probe_op),
      .arrived_i(mshr_arrived),
      .mshr_lead_i('0),
      .mshr_claim_ways_i(mshr_claim_ways),
      .mshr_claim_ordered_i(mshr_claim_ordered),
      .fill_live_i(fill_live),
      .fill_merge_ok_i(fill_merge_ok),
      .fill_keeps_way_i(fill_keeps_way),
      .fill_line_i(fill_line),
      .fill_way_i(fill_way),
      .fill_sharers_i(fill_sharers),
      .fill_cam_hit_o(),
      .gack_live_i(gack_live),
      .gack_entry_i(gack_entry),
      .wb_match_ok_i(wb_match_ok),
      .wb_line_i(wb_line),
      .out_valid_i(out_valid),
      .outcome_i(outcome),
      .gack_take_i(gack_take),
      .gack_entry_take_i(gack_entry_take)
  );

  // ---------------------------------------------------------------------------
  // Pipe: S0 takes one op, its cam runs in S1, its outcome comes in S2
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic     valid;
    logic     has_mshr;  // an allocation or a replay: gives an outcome in S2
    logic     replay;
    logic     fill;      // a FILL pass: writes its line into its way at S2
    fill_id_t fill_id;
    way_t     way;
    mshr_id_t mshr;
    line_t    line;
  } stage_t;

  stage_t s0_op;
  stage_t s1_q;
  stage_t s2_q;
  logic [1:0] ahead_holds_q;  // the ops now in S3 and S4 became holders of their lines
  line_t [1:0] ahead_line_q;
  logic [1:0] ahead_way_valid_q;  // ... or keep a way of their set
  set_t [1:0] ahead_set_q;
  way_t [1:0] ahead_way_q;
  set_t s2_set;
  logic s2_hit;  // the abstract tag array holds the S2 op's line (below)
  way_t s2_hit_way;
  logic out_keeps_way;
  logic s2_dma;
  req_kind_e s2_kind;
  logic s2_hit_holds;  // an acquire or atomic hit that holds its way after S2
  logic s2_keeps_way;  // a replay that holds its line or keeps its way already

  logic holding_kind;
  assign holding_kind = (out_kind == OUT_MISS) || (out_kind == OUT_PROBE) ||
      (out_kind == OUT_DMA_WRITE) || (out_kind == OUT_CMO_WB);

  assign alloc_valid = (s0_pick == PICK_ALLOC) && can_alloc;
  assign work_ready = (s0_pick == PICK_WORK);

  always_comb begin
    s0_op = '0;
    if (alloc_valid) begin
      s0_op.valid = 1'b1;
      s0_op.has_mshr = 1'b1;
      s0_op.mshr = alloc_id;
      s0_op.line = alloc_req.line;
    end else if (work_ready && work_valid) begin
      s0_op.valid = 1'b1;
      s0_op.has_mshr = (work.kind == WORK_REPLAY);
      s0_op.replay = (work.kind == WORK_REPLAY);
      s0_op.fill = (work.kind == WORK_FILL);
      s0_op.fill_id = work.fill_id;
      s0_op.way = work.way;
      s0_op.mshr = work.mshr;
      s0_op.line = work.line;
    end else if (s0_pick == PICK_OTHER) begin
      s0_op.valid = 1'b1;
      s0_op.line  = other_line;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      ahead_holds_q <= '0;
      ahead_way_valid_q <= '0;
    end else begin
      s1_q <= s0_op;
      s2_q <= s1_q;
      ahead_holds_q <= {ahead_holds_q[0], out_valid && holding_kind};
      ahead_line_q <= {ahead_line_q[0], outcome.line};
      ahead_way_valid_q <= {ahead_way_valid_q[0], out_keeps_way};
      ahead_set_q <= {ahead_set_q[0], s2_set};
      ahead_way_q <= {ahead_way_q[0], out_way};
    end
  end

  assign cam_valid = s1_q.valid;
  assign cam_line = s1_q.line;
  assign cam_is_replay = s1_q.replay;
  assign cam_mshr = s1_q.mshr;

  // the park claims of pyl2_pipe_decide: a set waiter (a miss) keeps its requester's partition
  // (all ways for an empty mask), flagged blocked when a way was unlocked but claimed ahead; a
  // hit parked on the set because its way is claimed keeps nothing and is blocked; a parked
  // set/way operation keeps its way
  way_mask_t part_ways;
  way_mask_t ahead_ways;  // ways kept by the ops in S3 and S4
  logic s2_by_way;
  always_comb begin
    part_ways = part_mask[mshr_req[s2_q.mshr].client];
    if (part_ways == '0) part_ways = '1;
    ahead_ways = '0;
    for (int k = 0; k < 2; k++) begin
      if (ahead_way_valid_q[k] && (ahead_set_q[k] == s2_set)) ahead_ways[ahead_way_q[k]] = 1'b1;
    end
    s2_by_way = is_cmo(s2_kind) && mshr_req[s2_q.mshr].cmo_by_way;
  end

  assign out_valid = s2_q.valid && s2_q.has_mshr;
  always_comb begin
    outcome = '0;
    outcome.mshr = s2_q.mshr;
    outcome.kind = out_kind;
    outcome.line = (out_kind == OUT_RELINE) ? out_reline : s2_q.line;
    outcome.way = out_way;
    outcome.probe_op = out_probe_op;
    outcome.probe_mask = out_probe_mask;
    outcome.victim_valid = out_victim_valid;
    outcome.victim_line = out_victim_line;
    outcome.grant_cap = out_cap;
    outcome.wb_hit = out_wb_hit;
    outcome.wb_id = out_wb_id;
    if ((out_kind == OUT_PARK_SET) && s2_hit) begin
      outcome.claim_blocked = 1'b1;
    end else if (out_kind == OUT_PARK_SET) begin
      outcome.claim_ways = part_ways;
      outcome.claim_blocked = ((part_ways & ~cam_result.set_locked_ways & ~ahead_ways) != '0);
    end
    if ((out_kind == OUT_PARK_WAY) || ((out_kind == OUT_PARK) && s2_by_way))
      outcome.claim_ways = way_mask_t'(1) << mshr_req[s2_q.mshr].way;
  end

  // the pipe covers the ops one and two ahead of S2 itself (pyl2_pipe_decide, ahead locks);
  // only their holding outcomes are kept here, so this pipe locks no more often than the RTL's
  logic ahead_locked;
  always_comb begin
    ahead_locked = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (ahead_holds_q[k] && (ahead_line_q[k] == s2_q.line)) ahead_locked = 1'b1;
    end
  end

  // the pipe's rules: legal opcodes; a locked op parks, so it holds nothing; a grant-ack entry
  // only for a clean hit
  always_comb begin
    if (rst_ni) begin
      assume (out_kind <= OUT_PARK_WAY);
      if (out_valid && (cam_result.line_locked || ahead_locked)) assume (!holding_kind);
      if (gack_take) assume (out_valid && (out_kind == OUT_DONE));
    end
  end

  // ---------------------------------------------------------------------------
  // Abstract tag array: only which line is in which way. Lines enter at a FILL pass and leave
  // at a VICTIM pass (a CMO clean keeps its line), at a miss that drops a clean unshared
  // victim, or at an unlocked CMO that invalidates; no other op changes a tag
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic  valid;
    line_t line;
  } tag_slot_t;

  tag_slot_t [SETS-1:0][WAYS-1:0] tag_q;
  logic ahead_way_taken;
  logic [MSHRS-1:0] v_pass;  // VICTIM pass issued, done not yet in

  function automatic logic in_tags(input tag_slot_t [SETS-1:0][WAYS-1:0] tags, input line_t line);
    logic found = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (tags[set_of(line)][w].valid && tags[set_of(line)][w].line == line) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic is_dma_kind(input req_kind_e kind);
    return (kind == REQ_DMA_READ) || (kind == REQ_DMA_WRITE);
  endfunction

  assign s2_set = set_of(s2_q.line);
  assign s2_kind = mshr_req[s2_q.mshr].kind;
  assign s2_dma = is_dma_kind(s2_kind);
  // probe (an atomic's recall too), retry or grant-ack take; an atomic without sharers holds
  // nothing (OUT_DONE)
  assign s2_hit_holds = out_valid && s2_hit && ((s2_kind == REQ_ACQUIRE_S) ||
      (s2_kind == REQ_ACQUIRE_M) || (s2_kind == REQ_ATOMIC)) &&
      ((out_kind == OUT_PROBE) || (out_kind == OUT_RETRY) || gack_take);
  assign s2_keeps_way = s2_q.replay && (mshr_holds[s2_q.mshr] || mshr_waylock[s2_q.mshr]);
  // the outcomes after which the pipe's S3 and S4 cover the op's way (lock way_valid)
  assign out_keeps_way = gack_take || (out_valid && ((out_kind == OUT_PROBE) ||
      (out_kind == OUT_RETRY) || (out_kind == OUT_CMO_WB) || ((out_kind == OUT_MISS) && !s2_dma)));

  always_comb begin
    s2_hit = 1'b0;
    s2_hit_way = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (tag_q[s2_set][w].valid && tag_q[s2_set][w].line == s2_q.line) begin
        s2_hit = 1'b1;
        s2_hit_way = way_t'(w);
      end
    end
    ahead_way_taken = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (ahead_way_valid_q[k] && ahead_set_q[k] == s2_set && ahead_way_q[k] == out_way)
        ahead_way_taken = 1'b1;
    end
    // the file takes a VICTIM pass's done in V_PASS only (encoding of pyl2_mshr_file)
    for (int i = 0; i < MSHRS; i++) v_pass[i] = mshr_vheld[i] && (u_file.vstate_q[i] == 2'd3);
  end

  // the pipe's tag compare and victim choice (invalid or PLRU way among the unlocked ones)
  always_comb begin
    if (rst_ni && out_valid) begin
      if ((out_kind == OUT_PROBE) || (out_kind == OUT_CMO_WB))
        assume (s2_hit && out_way == s2_hit_way);
      if (out_kind == OUT_RETRY) assume (s2_hit);  // the RTL carries the hit way; any way here
      // outcomes by request kind: only a CMO writes back by itself, only a DMA write misses
      // without a fill, and a CMO never misses
      if (out_kind == OUT_CMO_WB) assume (is_cmo(s2_kind) && s2_kind != REQ_CMO_INVAL);
      if (out_kind == OUT_DMA_WRITE) assume (s2_kind == REQ_DMA_WRITE);
      if (out_kind == OUT_MISS) assume (!is_cmo(s2_kind) && s2_kind != REQ_DMA_WRITE);
      if (out_kind == OUT_DMA_WRITE) assume (!s2_hit);
      if (out_kind == OUT_MISS) begin
        assume (!s2_hit);
        if (s2_dma) begin
          assume (!out_victim_valid);
        end else begin
          assume (!cam_result.set_locked_ways[out_way] && !ahead_way_taken &&
                  !cam_result.claimed_ways[out_way]);
          if (out_victim_valid)
            assume (tag_q[s2_set][out_way].valid && out_victim_line == tag_q[s2_set][out_way].line);
        end
      end
      if (out_drop)
        assume ((out_kind == OUT_DONE) && s2_hit && !cam_result.line_locked && !ahead_locked);
      // a claimed way takes no new holder: such a hit parks on the set (OUT_PARK_SET) instead
      if (s2_hit_holds) assume (!cam_result.claimed_ways[s2_hit_way]);
    end
    if (rst_ni && !out_valid) assume (!out_drop);
  end

  // ---------------------------------------------------------------------------
  // Abstract fill queue: an entry takes the MSHR's line and way at its handoff, in the cycle of
  // the last R beat or later (the RTL's entry is live from the first beat, which only adds locks
  // on what the MSHR holds already; it is marked handed over at that same edge), offers
  // one FILL pass unless it is a DMA read's, and frees only after that pass
  // ---------------------------------------------------------------------------
  logic [FILLQ-1:0] fq_live_q;
  logic [FILLQ-1:0] fq_keeps_q;
  logic [FILLQ-1:0] fq_issued_q;
  logic [FILLQ-1:0] fq_filled_q;
  line_t [FILLQ-1:0] fq_line_q;
  way_t [FILLQ-1:0] fq_way_q;
  logic [MSHRS-1:0] fq_got;
  fill_id_t [MSHRS-1:0] fq_slot;

  always_comb begin
    automatic logic [FILLQ-1:0] taken = fq_live_q;
    for (int i = 0; i < MSHRS; i++) begin
      fq_got[i]  = 1'b0;
      fq_slot[i] = '0;
      if (handoff[i]) begin
        for (int f = FILLQ - 1; f >= 0; f--) begin
          if (!taken[f]) begin
            fq_got[i]  = 1'b1;
            fq_slot[i] = fill_id_t'(f);
          end
        end
        taken[fq_slot[i]] = 1'b1;
      end
    end
  end

  // the read credit reserves an entry before the read starts
  always_comb if (rst_ni) assume ((handoff & ~fq_got) == '0);

  assign fill_live = fq_live_q;
  assign fill_keeps_way = fq_live_q & fq_keeps_q;
  assign fill_line = fq_line_q;
  assign fill_way = fq_way_q;
  assign fill_ready = fill_offer & fq_live_q & fq_keeps_q & ~fq_issued_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q <= '0;
      fq_live_q <= '0;
      fq_keeps_q <= '0;
      fq_issued_q <= '0;
      fq_filled_q <= '0;
    end else begin
      // tags
      if (out_valid && (out_kind == OUT_MISS) && !s2_dma && !out_victim_valid)
        tag_q[s2_set][out_way].valid <= 1'b0;
      if (out_drop) tag_q[s2_set][s2_hit_way].valid <= 1'b0;
      if (vdone_valid && v_pass[vdone_mshr] && (mshr_req[vdone_mshr].kind != REQ_CMO_CLEAN))
        tag_q[set_of(mshr_vline[vdone_mshr])][mshr_way[vdone_mshr]].valid <= 1'b0;
      if (s2_q.valid && s2_q.fill) begin
        tag_q[s2_set][s2_q.way]   <= '{valid: 1'b1, line: s2_q.line};
        fq_filled_q[s2_q.fill_id] <= 1'b1;
      end
      // fill entries
      for (int f = 0; f < FILLQ; f++) begin
        if (fill_load[f]) fq_issued_q[f] <= 1'b1;
        if (fill_free[f] && fq_live_q[f] && (fq_filled_q[f] || !fq_keeps_q[f]))
          fq_live_q[f] <= 1'b0;
      end
      for (int i = 0; i < MSHRS; i++) begin
        if (handoff[i]) begin
          fq_live_q[fq_slot[i]] <= 1'b1;
          fq_keeps_q[fq_slot[i]] <= !is_dma_kind(mshr_req[i].kind);
          fq_issued_q[fq_slot[i]] <= 1'b0;
          fq_filled_q[fq_slot[i]] <= 1'b0;
          fq_line_q[fq_slot[i]] <= mshr_line[i];
          fq_way_q[fq_slot[i]] <= mshr_way[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic two_holders;
  always_comb begin
    two_holders = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (mshr_holds[i] && mshr_holds[j] && (mshr_line[i] == mshr_line[j])) two_holders = 1'b1;
      end
    end
  end

  // victim lines too: no MSHR's victim line is another's request or victim line
  logic victim_held_twice;
  always_comb begin
    victim_held_twice = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = 0; j < MSHRS; j++) begin
        if (i != j && mshr_vheld[i]) begin
          if (mshr_holds[j] && (mshr_vline[i] == mshr_line[j])) victim_held_twice = 1'b1;
          if (mshr_vheld[j] && (mshr_vline[i] == mshr_vline[j])) victim_held_twice = 1'b1;
        end
      end
    end
  end

  // strengthening: an op in S2 that the cam found unlocked meets no other holder of its line
  logic s2_meets_holder;
  always_comb begin
    s2_meets_holder = 1'b0;
    for (int j = 0; j < MSHRS; j++) begin
      if ((mshr_id_t'(j) != s2_q.mshr) && mshr_holds[j] && (mshr_line[j] == s2_q.line))
        s2_meets_holder = 1'b1;
    end
  end

  // strengthening: the harness pipe and the file agree; each entry in M_PIPE has exactly one op
  // in flight (work register, S1 or S2), which carries its request line
  localparam logic [3:0] M_PIPE = 4'd1;
  logic [MSHRS-1:0] in_work;
  logic [MSHRS-1:0] in_s1;
  logic [MSHRS-1:0] in_s2;
  logic flight_bad;
  always_comb begin
    in_work = '0;
    in_s1   = '0;
    in_s2   = '0;
    if (work_valid && (work.kind == WORK_REPLAY)) in_work[work.mshr] = 1'b1;
    if (s1_q.valid && s1_q.has_mshr) in_s1[s1_q.mshr] = 1'b1;
    if (s2_q.valid && s2_q.has_mshr) in_s2[s2_q.mshr] = 1'b1;
    flight_bad = ((in_work & in_s1) != '0) || ((in_work & in_s2) != '0) || ((in_s1 & in_s2) != '0);
    for (int i = 0; i < MSHRS; i++) begin
      if ((u_file.state_q[i] == M_PIPE) != (in_work[i] || in_s1[i] || in_s2[i])) flight_bad = 1'b1;
    end
    if (in_work != '0 && work.line != mshr_line[work.mshr]) flight_bad = 1'b1;
    // an allocation's request reaches the file at S1 and is written at the end of it
    if (in_s1 != '0 && s1_q.line != (s1_q.replay ? mshr_line[s1_q.mshr] : alloc_req_s1.line))
      flight_bad = 1'b1;
    if (u_file.alloc_s1_q != (s1_q.valid && s1_q.has_mshr && !s1_q.replay)) flight_bad = 1'b1;
    if (u_file.alloc_s1_q && (u_file.alloc_s1_id_q != s1_q.mshr)) flight_bad = 1'b1;
    if (in_s2 != '0 && s2_q.line != mshr_line[s2_q.mshr]) flight_bad = 1'b1;
    if (s1_q.replay && !s1_q.has_mshr) flight_bad = 1'b1;
    if (s2_q.replay && !s2_q.has_mshr) flight_bad = 1'b1;
    if (in_work != '0 && work.req.line != work.line) flight_bad = 1'b1;
  end

  // strengthening on the tag and fill models: where each holder's line and way stand
  localparam logic [3:0] M_READY = 4'd5;
  localparam logic [3:0] M_MISS = 4'd7;
  localparam logic [3:0] M_FILLWAIT = 4'd8;
  localparam logic [3:0] M_CMO_WB = 4'd9;
  localparam logic [3:0] M_DMA = 4'd10;
  logic tag_bad;  // a tag in the wrong set, or one line in two ways
  logic holder_way_bad;  // a holder's line in the array sits in the way it keeps
  logic victim_way_bad;  // a held victim is still in the way its MSHR keeps
  logic miss_way_bad;  // a miss's line is not in the array and its way is empty or its victim
  logic [6:0] miss_rule_broken;  // one bit per rule below, to read a failing trace
  assign miss_way_bad = (miss_rule_broken != '0);
  logic fill_bad;  // an entry's way is empty until its FILL pass, then holds its line
  logic way_twice;  // misses, writebacks and fill entries keep different ways
  logic fill_flight_bad;  // a FILL pass in flight belongs to a live, loaded, unwritten entry
  always_comb begin
    tag_bad = 1'b0;
    holder_way_bad = 1'b0;
    victim_way_bad = 1'b0;
    miss_rule_broken = '0;
    fill_bad = 1'b0;
    way_twice = 1'b0;
    fill_flight_bad = 1'b0;
    for (int t = 0; t < SETS; t++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (tag_q[t][w].valid && set_of(tag_q[t][w].line) != set_t'(t)) tag_bad = 1'b1;
        for (int x = w + 1; x < WAYS; x++) begin
          if (tag_q[t][w].valid && tag_q[t][x].valid && tag_q[t][w].line == tag_q[t][x].line)
            tag_bad = 1'b1;
        end
      end
    end
    for (int i = 0; i < MSHRS; i++) begin
      automatic set_t t = set_of(mshr_line[i]);
      automatic logic [3:0] st = u_file.state_q[i];
      automatic logic dma = is_dma_kind(mshr_req[i].kind);
      automatic logic misses = (st == M_MISS) && !dma;
      for (int w = 0; w < WAYS; w++) begin
        if (mshr_holds[i] && tag_q[t][w].valid && tag_q[t][w].line == mshr_line[i] &&
            !(mshr_waylock[i] && mshr_way[i] == way_t'(w)))
          holder_way_bad = 1'b1;
      end
      if (mshr_vheld[i] && !(mshr_waylock[i] && set_of(
              mshr_vline[i]
          ) == t && tag_q[t][mshr_way[i]].valid && tag_q[t][mshr_way[i]].line == mshr_vline[i]))
        victim_way_bad = 1'b1;
      if ((st == M_MISS || (st == M_DMA && mshr_holds[i])) && in_tags(tag_q, mshr_line[i]))
        miss_rule_broken[0] = 1'b1;
      if (misses && !mshr_vheld[i] && tag_q[t][mshr_way[i]].valid) miss_rule_broken[1] = 1'b1;
      if (misses && !mshr_waylock[i]) miss_rule_broken[2] = 1'b1;
      // a miss, writeback or fill waiter holds its line; a writeback keeps its way and victim
      if ((st == M_MISS || st == M_CMO_WB || st == M_FILLWAIT) && !mshr_holds[i])
        miss_rule_broken[3] = 1'b1;
      if ((st == M_CMO_WB || st == M_FILLWAIT) && !mshr_waylock[i]) miss_rule_broken[4] = 1'b1;
      if (st == M_CMO_WB && !(mshr_vheld[i] && mshr_vline[i] == mshr_line[i]))
        miss_rule_broken[5] = 1'b1;
      // the request kinds of these states, as the outcomes set them
      if (st == M_MISS && (is_cmo(mshr_req[i].kind) || mshr_req[i].kind == REQ_DMA_WRITE))
        miss_rule_broken[6] = 1'b1;
      if (st == M_CMO_WB && !(is_cmo(mshr_req[i].kind) && mshr_req[i].kind != REQ_CMO_INVAL))
        miss_rule_broken[6] = 1'b1;
      if (st == M_DMA && mshr_holds[i] && mshr_req[i].kind != REQ_DMA_WRITE)
        miss_rule_broken[6] = 1'b1;
      if (dma && st == M_MISS && (mshr_vheld[i] || mshr_waylock[i]))
        miss_rule_broken[6] = 1'b1;  // no way kept
      for (int f = 0; f < FILLQ; f++) begin
        // a miss or DMA write has no fill entry of its line; a fill waiter's is in its way
        if (mshr_holds[i] && (st == M_MISS || st == M_DMA) && fq_live_q[f] &&
            fq_line_q[f] == mshr_line[i])
          fill_bad = 1'b1;
        // only the fill's own MSHR holds a live entry's line: waiting for it, or replaying
        if (mshr_holds[i] && fq_live_q[f] && fq_line_q[f] == mshr_line[i] &&
            !((st == M_FILLWAIT || st == M_READY || st == M_PIPE) &&
              (!fq_keeps_q[f] || (mshr_waylock[i] && fq_way_q[f] == mshr_way[i]))))
          fill_bad = 1'b1;
        if ((misses || st == M_CMO_WB) && fq_live_q[f] && fq_keeps_q[f] && set_of(
                fq_line_q[f]
            ) == t && fq_way_q[f] == mshr_way[i])
          way_twice = 1'b1;
      end
      for (int j = i + 1; j < MSHRS; j++) begin
        automatic logic [3:0] st_j = u_file.state_q[j];
        automatic
        logic
        keeps_j = ((st_j == M_MISS) && !is_dma_kind(
            mshr_req[j].kind
        )) || (st_j == M_CMO_WB);
        if ((misses || st == M_CMO_WB) && keeps_j && set_of(
                mshr_line[j]
            ) == t && mshr_way[j] == mshr_way[i])
          way_twice = 1'b1;
      end
    end
    for (int f = 0; f < FILLQ; f++) begin
      automatic set_t t = set_of(fq_line_q[f]);
      if (fq_live_q[f] && fq_keeps_q[f]) begin
        if (!fq_filled_q[f] && (tag_q[t][fq_way_q[f]].valid || in_tags(tag_q, fq_line_q[f])))
          fill_bad = 1'b1;
        if (fq_filled_q[f] && !(tag_q[t][fq_way_q[f]].valid &&
            tag_q[t][fq_way_q[f]].line == fq_line_q[f]))
          fill_bad = 1'b1;
      end
      if (fq_filled_q[f] && !fq_issued_q[f]) fill_bad = 1'b1;
      for (int g = f + 1; g < FILLQ; g++) begin
        // a line has one live entry (its next miss waits for the entry to free)
        if (fq_live_q[f] && fq_live_q[g] && fq_line_q[g] == fq_line_q[f]) fill_bad = 1'b1;
        if (fq_live_q[f] && fq_keeps_q[f] && fq_live_q[g] && fq_keeps_q[g] && set_of(
                fq_line_q[g]
            ) == t && fq_way_q[g] == fq_way_q[f])
          way_twice = 1'b1;
      end
    end
    // FILL passes in the work register, S1 and S2: one per loaded entry until it is written
    begin
      automatic logic [FILLQ-1:0] fl_work = '0;
      automatic logic [FILLQ-1:0] fl_s1 = '0;
      automatic logic [FILLQ-1:0] fl_s2 = '0;
      if (work_valid && work.kind == WORK_FILL) begin
        fl_work[work.fill_id] = 1'b1;
        if (work.line != fq_line_q[work.fill_id] || work.way != fq_way_q[work.fill_id])
          fill_flight_bad = 1'b1;
      end
      if (s1_q.valid && s1_q.fill) begin
        fl_s1[s1_q.fill_id] = 1'b1;
        if (s1_q.line != fq_line_q[s1_q.fill_id] || s1_q.way != fq_way_q[s1_q.fill_id])
          fill_flight_bad = 1'b1;
      end
      if (s2_q.valid && s2_q.fill) begin
        fl_s2[s2_q.fill_id] = 1'b1;
        if (s2_q.line != fq_line_q[s2_q.fill_id] || s2_q.way != fq_way_q[s2_q.fill_id])
          fill_flight_bad = 1'b1;
      end
      if (((fl_work & fl_s1) | (fl_work & fl_s2) | (fl_s1 & fl_s2)) != '0) fill_flight_bad = 1'b1;
      // FILLQ need not be a power of two: a pass carries the id of an entry that exists
      if (work_valid && work.kind == WORK_FILL && 32'(work.fill_id) >= FILLQ)
        fill_flight_bad = 1'b1;
      if (s1_q.valid && s1_q.fill && 32'(s1_q.fill_id) >= FILLQ) fill_flight_bad = 1'b1;
      if (s2_q.valid && s2_q.fill && 32'(s2_q.fill_id) >= FILLQ) fill_flight_bad = 1'b1;
      if ((s1_q.fill || s2_q.fill) && (s1_q.has_mshr || s2_q.has_mshr) &&
          ((s1_q.fill && s1_q.has_mshr) || (s2_q.fill && s2_q.has_mshr)))
        fill_flight_bad = 1'b1;
      for (int f = 0; f < FILLQ; f++) begin
        automatic logic flying = fl_work[f] || fl_s1[f] || fl_s2[f];
        if (flying != (fq_live_q[f] && fq_keeps_q[f] && fq_issued_q[f] && !fq_filled_q[f]))
          fill_flight_bad = 1'b1;
      end
    end
  end

  // Way claims as this pipe gave them: each MSHR's claim from its last outcome, cleared at its
  // allocation, and whether it is a set waiter's (kept only from the ops that arrived after it)
  way_mask_t [MSHRS-1:0] claim_q;
  logic [MSHRS-1:0] claim_ordered_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claim_q <= '0;
      claim_ordered_q <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (alloc_valid && (alloc_id == mshr_id_t'(i))) begin
          claim_q[i] <= '0;
          claim_ordered_q[i] <= 1'b0;
        end else if (out_valid && (outcome.mshr == mshr_id_t'(i))) begin
          claim_q[i] <= outcome.claim_ways;
          claim_ordered_q[i] <= (out_kind == OUT_PARK_SET);
        end
      end
    end
  end

  // the ways the S2 op must leave: a parked set/way operation's of its set, and those of each
  // set waiter of its set ahead of it. A new op and a replay not in line (neither holding nor
  // waiting on its line) arrive now, behind every waiter; a replay in line is behind the
  // waiters that took their place before its own (the file's arrival order)
  way_mask_t s2_claimed_ahead;
  way_mask_t s2_claimed_any;  // ahead or not (reachability only)
  logic s2_in_line;
  always_comb begin
    s2_in_line = mshr_holds[s2_q.mshr] || mshr_waits[s2_q.mshr];
    s2_claimed_ahead = '0;
    s2_claimed_any = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if ((mshr_id_t'(i) != s2_q.mshr) && (set_of(mshr_line[i]) == s2_set)) begin
        s2_claimed_any = s2_claimed_any | claim_q[i];
        if (!claim_ordered_q[i] || !s2_q.replay || !s2_in_line || mshr_arrived[i][s2_q.mshr])
          s2_claimed_ahead = s2_claimed_ahead | claim_q[i];
      end
    end
  end

  // the wakeup unit is not in this harness (wakeups are free inputs)
  logic unused_claim_wakeup;
  assign unused_claim_wakeup = ^{mshr_claim_blocked, claim_freed_valid, claim_freed_line};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // intended property 1 of the way claims: a miss takes no way claimed ahead of it; a
      // replay that keeps its way already takes no new one, so the cam gives it no claim
      miss_takes_no_claimed_way :
      assert (!(out_valid && (out_kind == OUT_MISS) && !s2_dma && !s2_keeps_way &&
                s2_claimed_ahead[out_way]));
      // nor does a hit that becomes a new holder
      hit_holds_no_claimed_way :
      assert (!(s2_hit_holds && !s2_keeps_way && s2_claimed_ahead[s2_hit_way]));
      claims_match_file :
      assert ((mshr_claim_ways == claim_q) && (mshr_claim_ordered == claim_ordered_q));
      ops_in_flight_match_file : assert (!flight_bad);
      one_mshr_per_request_line : assert (!two_holders);
      one_mshr_per_victim_line : assert (!victim_held_twice);
      tags_consistent : assert (!tag_bad);
      holder_in_its_way : assert (!holder_way_bad);
      victim_in_its_way : assert (!victim_way_bad);
      miss_line_absent : assert (!miss_way_bad);
      fill_entry_consistent : assert (!fill_bad);
      kept_ways_distinct : assert (!way_twice);
      fill_in_flight_consistent : assert (!fill_flight_bad);
      s2_unlocked_meets_no_holder :
      assert (!(out_valid && !cam_result.line_locked && !ahead_locked && s2_meets_holder));
    end
  end


  // reachability: a waiter parks behind a holder of its line; every entry holds a line
  logic waiter_behind_holder;
  always_comb begin
    waiter_behind_holder = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = 0; j < MSHRS; j++) begin
        if ((i != j) && mshr_holds[i] && mshr_waits[j] && (mshr_line[i] == mshr_line[j]))
          waiter_behind_holder = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover_waiter_behind_holder : cover (waiter_behind_holder);
      cover_all_entries_hold : cover (mshr_holds == '1);
      // victims: one evicting while another entry holds a line of the same set; a refill
      cover_victim_held : cover (mshr_vheld != '0);
      cover_victim_beside_holder :
      cover (mshr_vheld[0] && mshr_holds[1] && set_of(mshr_vline[0]) == set_of(mshr_line[1]));
      cover_fill_written : cover (s2_q.valid && s2_q.fill);
      // way claims: a miss beside a claim it must leave; a replay in line taking a way that a
      // set waiter behind it claims
      cover_miss_beside_claim :
      cover (out_valid && (out_kind == OUT_MISS) && !s2_dma && !s2_keeps_way &&
             (s2_claimed_ahead != '0));
      cover_miss_before_waiter :
      cover (out_valid && (out_kind == OUT_MISS) && !s2_dma && !s2_keeps_way &&
             s2_claimed_any[out_way]);
      // a hit parked on its claimed way; a hit holding a way claimed by a set waiter behind it
      cover_hit_parks_on_claim :
      cover (out_valid && s2_hit && (out_kind == OUT_PARK_SET) && s2_claimed_ahead[s2_hit_way]);
      cover_hit_before_waiter : cover (s2_hit_holds && !s2_keeps_way && s2_claimed_any[s2_hit_way]);
    end
  end

  // ---------------------------------------------------------------------------
  // Assume-guarantee completion (PROGRESS): each completion this harness leaves free comes
  // within its bound of the request, each allocation gets at most PASSES S2 outcomes, and
  // then every allocated MSHR frees within DONE_BOUND. The work-register arbitration, the
  // MSHR file's sequencing and the victim, handoff and writeback rules are the RTL's
  // ---------------------------------------------------------------------------
  if (PROGRESS) begin : g_progress
    localparam int unsigned SOURCES = FILLQ + MSHRS;  // work-register arbiter inputs
    // bounds (exclusive) on the cycles an entry spends in a state, and on one pass: from an S2
    // outcome (or the allocation) to the next outcome
    localparam int unsigned READY_BOUND = SOURCES * S0_WAIT + 1;
    localparam int unsigned VREADY_BOUND = WB_WAIT + READY_BOUND;
    localparam int unsigned PIPE_BOUND = S0_WAIT + 2;
    localparam int unsigned MISS_BOUND = READ_WAIT + PROBE_WAIT + VREADY_BOUND + PASS_WAIT;
    localparam int unsigned CMO_WB_BOUND = VREADY_BOUND + PASS_WAIT;
    localparam int unsigned WAIT_BOUND = WAKE_WAIT + PROBE_WAIT + MISS_BOUND + FILL_WAIT + DMA_WAIT;
    localparam int unsigned SEG_BOUND = WAIT_BOUND + READY_BOUND + PIPE_BOUND;
    localparam int unsigned DONE_BOUND = (PASSES + 1) * SEG_BOUND;
    localparam int unsigned CNT_W = 10;
    typedef logic [CNT_W-1:0] cnt_t;

    localparam logic [3:0] S_PIPE = 4'd1;
    localparam logic [3:0] S_PARK_LINE = 4'd2;
    localparam logic [3:0] S_PARK_SET = 4'd3;
    localparam logic [3:0] S_RETRY = 4'd4;
    localparam logic [3:0] S_READY = 4'd5;
    localparam logic [3:0] S_PROBE = 4'd6;
    localparam logic [3:0] S_MISS = 4'd7;
    localparam logic [3:0] S_FILLWAIT = 4'd8;
    localparam logic [3:0] S_CMO_WB = 4'd9;
    localparam logic [3:0] S_DMA = 4'd10;
    localparam logic [1:0] VS_PROBE = 2'd1;
    localparam logic [1:0] VS_READY = 2'd2;
    localparam logic [1:0] VS_PASS = 2'd3;

    logic [MSHRS-1:0][3:0] prev_state_q;
    logic [MSHRS-1:0][1:0] prev_vstate_q;
    cnt_t [MSHRS-1:0] run_q;  // cycles in the state, less one, as of the last cycle
    cnt_t [MSHRS-1:0] vrun_q;
    cnt_t [MSHRS-1:0] dwell;  // cycles the entry has already spent in its state
    cnt_t [MSHRS-1:0] vdwell;
    cnt_t [MSHRS-1:0] seg_q;  // cycles since the allocation or the last outcome
    cnt_t [MSHRS-1:0] age_q;  // cycles since the allocation
    logic [MSHRS-1:0][3:0] passes_q;  // outcomes since the allocation
    cnt_t work_wait_q;
    cnt_t wb_low_q;
    logic wb_free_q;
    logic vload_q;
    logic [MSHRS-1:0] alloc_now;
    logic [MSHRS-1:0] out_now;
    logic [MSHRS-1:0] vdone_now;

    always_comb begin
      for (int i = 0; i < MSHRS; i++) begin
        dwell[i] = (u_file.state_q[i] == prev_state_q[i]) ? run_q[i] + 1'b1 : '0;
        vdwell[i] = (u_file.vstate_q[i] == prev_vstate_q[i]) ? vrun_q[i] + 1'b1 : '0;
        alloc_now[i] = alloc_valid && (alloc_id == mshr_id_t'(i));
        out_now[i] = out_valid && (outcome.mshr == mshr_id_t'(i));
        vdone_now[i] = vdone_valid && (vdone_mshr == mshr_id_t'(i));
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        prev_state_q <= '0;
        prev_vstate_q <= '0;
        run_q <= '0;
        vrun_q <= '0;
        seg_q <= '0;
        age_q <= '0;
        passes_q <= '0;
        work_wait_q <= '0;
        wb_low_q <= '0;
        wb_free_q <= 1'b0;
        vload_q <= 1'b0;
      end else begin
        work_wait_q <= (work_valid && !work_ready) ? work_wait_q + 1'b1 : '0;
        wb_low_q <= wb_free_any ? '0 : wb_low_q + 1'b1;
        wb_free_q <= wb_free_any;
        vload_q <= (victim_load != '0);
        for (int i = 0; i < MSHRS; i++) begin
          prev_state_q[i] <= u_file.state_q[i];
          prev_vstate_q[i] <= u_file.vstate_q[i];
          run_q[i] <= (u_file.state_q[i] == prev_state_q[i]) ? run_q[i] + 1'b1 : '0;
          vrun_q[i] <= (u_file.vstate_q[i] == prev_vstate_q[i]) ? vrun_q[i] + 1'b1 : '0;
          if (alloc_now[i]) begin
            seg_q[i] <= '0;
            age_q[i] <= '0;
            passes_q[i] <= '0;
          end else begin
            seg_q[i] <= out_now[i] ? '0 : seg_q[i] + 1'b1;
            age_q[i] <= age_q[i] + 1'b1;
            if (out_now[i]) passes_q[i] <= passes_q[i] + 1'b1;
          end
        end
      end
    end

    // the environment's bounds
    always_comb begin
      if (rst_ni) begin
        if (work_valid && (32'(work_wait_q) + 1 >= S0_WAIT)) assume (work_ready);
        if (!wb_free_any) assume (32'(wb_low_q) + 1 < WB_WAIT);
        if (wb_free_q && !vload_q) assume (wb_free_any);  // only a VICTIM pass takes an entry
        assume (fill_offer == '1);
        for (int f = 0; f < FILLQ; f++) begin
          if (fq_live_q[f] && (fq_filled_q[f] || !fq_keeps_q[f])) assume (fill_free[f]);
        end
        for (int i = 0; i < MSHRS; i++) begin
          automatic logic [3:0] st = u_file.state_q[i];
          automatic logic [1:0] vst = u_file.vstate_q[i];
          automatic logic due = (32'(dwell[i]) + 1 >= WAKE_WAIT);
          if ((st == S_PARK_LINE || st == S_PARK_SET || st == S_RETRY) && due) assume (wake[i]);
          if (st == S_PROBE && (32'(dwell[i]) + 1 >= PROBE_WAIT)) assume (probe_done[i]);
          if (st == S_MISS && vst == VS_PROBE && (32'(vdwell[i]) + 1 >= PROBE_WAIT))
            assume (probe_done[i]);
          if (st == S_MISS && !u_file.r_done_q[i] && (32'(dwell[i]) + 1 >= READ_WAIT))
            assume (last_beat[i]);
          if (st == S_FILLWAIT && (32'(dwell[i]) + 1 >= FILL_WAIT)) assume (written[i]);
          if (vst == VS_PASS && (32'(vdwell[i]) + 1 >= PASS_WAIT)) assume (vdone_now[i]);
          if (st == S_DMA && (32'(dwell[i]) + 1 >= DMA_WAIT)) assume (dma_free[i]);
          // the last outcome an allocation may get ends it
          if (out_now[i] && (32'(passes_q[i]) + 1 >= PASSES)) begin
            assume ((out_kind == OUT_DONE) || (out_kind == OUT_CMO_WB) ||
                    (out_kind == OUT_DMA_WRITE) || (out_kind == OUT_DMA_ERR) ||
                    ((out_kind == OUT_MISS) && (u_file.frees_at_handoff[i])));
          end
        end
      end
    end

    // the guarantees, and the invariants that make them inductive
    logic [MSHRS-1:0] late;  // not freed within DONE_BOUND
    logic [MSHRS-1:0][5:0] state_late;  // a state held past its bound: [0] READY, [1] PIPE,
    // [2] MISS or CMO_WB, [3] wait states, [4] victim steps, [5] passes and ops in flight
    logic [MSHRS-1:0] seg_bad;  // a pass's time not accounted for by its states
    logic [MSHRS-1:0] age_bad;  // the age beyond the passes made
    always_comb begin
      for (int i = 0; i < MSHRS; i++) begin
        automatic logic [3:0] st = u_file.state_q[i];
        automatic logic [1:0] vst = u_file.vstate_q[i];
        automatic logic live = (st != 4'd0);
        automatic int unsigned d = 32'(dwell[i]);
        automatic int unsigned s = 32'(seg_q[i]);
        late[i] = live && (32'(age_q[i]) >= DONE_BOUND);
        state_late[i] = '0;
        if (st == S_READY && d >= READY_BOUND) state_late[i][0] = 1'b1;
        if (st == S_PIPE && d >= PIPE_BOUND) state_late[i][1] = 1'b1;
        if (st == S_MISS && d >= MISS_BOUND) state_late[i][2] = 1'b1;
        if (st == S_CMO_WB && d >= CMO_WB_BOUND) state_late[i][2] = 1'b1;
        if ((st == S_PARK_LINE || st == S_PARK_SET || st == S_RETRY) && d >= WAKE_WAIT)
          state_late[i][3] = 1'b1;
        if (st == S_PROBE && d >= PROBE_WAIT) state_late[i][3] = 1'b1;
        if (st == S_FILLWAIT && d >= FILL_WAIT) state_late[i][3] = 1'b1;
        if (st == S_DMA && d >= DMA_WAIT) state_late[i][3] = 1'b1;
        if ((st == S_MISS || st == S_CMO_WB) && vst == VS_READY && 32'(vdwell[i]) >= VREADY_BOUND)
          state_late[i][4] = 1'b1;
        if (live && 32'(passes_q[i]) > PASSES) state_late[i][5] = 1'b1;
        // after the last outcome only the states that end without another pass
        if (live && 32'(passes_q[i]) >= PASSES &&
            !((st == S_MISS && u_file.frees_at_handoff[i]) || st == S_CMO_WB || st == S_DMA))
          state_late[i][5] = 1'b1;
        // within a state: the op in flight, and the victim's steps of a miss or writeback
        if (in_work[i] && d != 32'(work_wait_q)) state_late[i][5] = 1'b1;
        if (in_s1[i] && d > S0_WAIT) state_late[i][5] = 1'b1;
        if (in_s2[i] && d > S0_WAIT + 1) state_late[i][5] = 1'b1;
        if (st == S_MISS) begin
          automatic int unsigned vd = 32'(vdwell[i]);
          if (vst == VS_PROBE && d != vd) state_late[i][2] = 1'b1;
          if (vst == VS_READY && d > PROBE_WAIT + vd) state_late[i][2] = 1'b1;
          if (vst == VS_PASS && d > PROBE_WAIT + VREADY_BOUND + vd) state_late[i][2] = 1'b1;
        end
        if (st == S_CMO_WB) begin
          automatic int unsigned vd = 32'(vdwell[i]);
          if (vst == VS_READY && d != vd) state_late[i][2] = 1'b1;
          if (vst == VS_PASS && d > VREADY_BOUND + vd) state_late[i][2] = 1'b1;
          if (vst != VS_READY && vst != VS_PASS) state_late[i][2] = 1'b1;
        end
        if (vst == VS_PASS && 32'(vdwell[i]) >= PASS_WAIT) state_late[i][4] = 1'b1;
        if (vst == VS_PROBE && 32'(vdwell[i]) >= PROBE_WAIT) state_late[i][4] = 1'b1;
        seg_bad[i] = 1'b0;
        if (live) begin
          case (st)
            S_PIPE: if (s > WAIT_BOUND + READY_BOUND + d) seg_bad[i] = 1'b1;
            S_READY: if (s > WAIT_BOUND + d) seg_bad[i] = 1'b1;
            S_FILLWAIT: if (s > MISS_BOUND + d) seg_bad[i] = 1'b1;
            default: if (s != d) seg_bad[i] = 1'b1;
          endcase
          if (s >= SEG_BOUND) seg_bad[i] = 1'b1;
        end
        age_bad[i] = live && (32'(age_q[i]) > 32'(passes_q[i]) * SEG_BOUND + s);
      end
    end

    logic [5:0] late_any;
    always_comb begin
      late_any = '0;
      for (int i = 0; i < MSHRS; i++) late_any = late_any | state_late[i];
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        mshr_ready_in_bound : assert (!late_any[0]);
        mshr_pipe_in_bound : assert (!late_any[1]);
        mshr_miss_in_bound : assert (!late_any[2]);
        mshr_waits_in_bound : assert (!late_any[3]);
        mshr_victim_in_bound : assert (!late_any[4]);
        mshr_flight_in_bound : assert (!late_any[5]);
        mshr_pass_in_bound : assert (seg_bad == '0);
        mshr_age_by_passes : assert (age_bad == '0);
        mshr_freed_in_bound : assert (late == '0);
        no_joined_entry : assert (u_file.joined_q == '0);  // this harness gives no OUT_JOIN
        cover_mshr_three_passes : cover (passes_q[0] >= 4'd3);
        cover_mshr_old : cover (32'(age_q[0]) >= 30);
      end
    end
  end

endmodule
