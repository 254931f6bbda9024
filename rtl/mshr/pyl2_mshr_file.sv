// MSHR file of one bank: MSHRS entries reserved at S0, sequenced by their S2 outcome (park,
// retry, probe then replay, miss with AR and victim eviction, CMO writeback, join or adopt of
// a miss in flight), with allocation and line-arrival age matrices and the memory read queue.

module pyl2_mshr_file
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [5:0] pf_threshold_i,  // a prefetch needs more free MSHRs than this

    // S0 reservation
    output logic     can_alloc_o,
    output logic     can_alloc_pf_o,
    output mshr_id_t alloc_id_o,
    input  logic     alloc_valid_i,
    input  req_t     alloc_req_i,       // a cycle after alloc_valid_i
    output logic     alloc_s1_valid_o,  // req_o of alloc_s1_id_o is written at the end of
    output mshr_id_t alloc_s1_id_o,     // this cycle: its line is alloc_req_i now

    // S2 outcome
    input logic      out_valid_i,
    input outcome_t  outcome_i,
    input way_mask_t out_locked_ways_i,  // held ways of the outcome's set (its op's cam answer)
    input logic      gack_take_i,

    // probe engine
    output logic                 probe_start_valid_o,
    output mshr_id_t             probe_start_mshr_o,
    output b_msg_t               probe_start_msg_o,
    input  logic     [MSHRS-1:0] probe_done_i,

    // wakeup
    input  logic [MSHRS-1:0] wake_i,
    input  logic [MSHRS-1:0] set_hit_i,
    output logic [MSHRS-1:0] park_line_o,
    output logic [MSHRS-1:0] park_set_o,
    output logic [MSHRS-1:0] retry_o,
    output logic [MSHRS-1:0] retry_woken_o, // left M_RETRY, its S2 outcome not yet in

    // fill queue
    input  logic  [MSHRS-1:0] last_beat_i,
    input  logic  [MSHRS-1:0] written_i,
    output logic  [MSHRS-1:0] handoff_o,
    output logic  [MSHRS-1:0] grant_o,        // the fill entry grants
    output logic  [MSHRS-1:0] fill_replay_o,  // the MSHR replays once the fill is written
    output mesi_e [MSHRS-1:0] cap_o,

    // merging: a miss takes secondaries until its first R beat (outcome_i.lead)
    input  logic         [MSHRS-1:0]            first_beat_i,    // its fill entry took beat 0
    input  logic         [MSHRS-1:0]            join_start_i,    // a joined grant started
    output logic         [MSHRS-1:0]            lead_o,          // mergeable miss (no beat yet)
    output logic         [MSHRS-1:0][MSHRS-1:0] join_members_o,  // [lead]: its joined MSHRs
    output client_mask_t [MSHRS-1:0]            join_clients_o,  // [lead]: their clients

    // VICTIM pass done
    input logic     vdone_valid_i,
    input mshr_id_t vdone_mshr_i,

    // DMA done sent for an MSHR in M_DMA
    input logic [MSHRS-1:0] dma_free_i,

    // work
    output logic [MSHRS-1:0] replay_ready_o,
    output logic [MSHRS-1:0] missed_o,  // counted as a miss: its replays are no hits
    output logic [MSHRS-1:0] victim_ready_o,
    input logic [MSHRS-1:0] replay_load_i,
    input logic [MSHRS-1:0] victim_load_i,

    // memory reads, each started with a fill credit
    input  logic                  rd_credit_i,
    output logic                  rd_credit_take_o,
    output logic                  rd_valid_o,
    input  logic                  rd_ready_i,
    output line_t                 rd_line_o,
    output logic  [MEM_TAG_W-1:0] rd_tag_o,

    // read-after-evict forwarding request
    output logic     fwd_req_valid_o,
    output mshr_id_t fwd_req_mshr_o,
    output wb_id_t   fwd_req_id_o,

    // state for the lock cam, wakeup and work payloads
    output req_t [MSHRS-1:0] req_o,
    output line_t [MSHRS-1:0] vline_o,
    output way_t [MSHRS-1:0] way_o,
    output logic [MSHRS-1:0] holds_o,
    output logic [MSHRS-1:0] waylock_o,  // keeps way_o of its set (probe, miss, retry)
    output logic [MSHRS-1:0] waits_o,
    output logic [MSHRS-1:0] vheld_o,
    output logic [MSHRS-1:0] probing_o,
    output logic [MSHRS-1:0] vprobing_o,
    output b_opcode_e [MSHRS-1:0] probe_op_o,  // opcode of the request line's probes
    output logic [MSHRS-1:0][MSHRS-1:0] older_o,
    output logic [MSHRS-1:0][MSHRS-1:0] arrived_o,  // [i][j]: i took its place at its line first
    output way_mask_t [MSHRS-1:0] claim_ways_o,  // ways a parked waiter keeps from other ops
    output logic [MSHRS-1:0] claim_ordered_o,  // a set waiter's claim: ops behind it only
    output logic [MSHRS-1:0] claim_blocked_o,  // parked on the set for a claim ahead, not a holder
    // a claim shrank or ended: waiters parked for it may find a way now
    output logic claim_freed_valid_o,
    output line_t claim_freed_line_o,

    // lock releases: an MSHR freed at OUT_DONE with no grant-ack entry taking over
    // (or giving up a locked way),
    // and a victim line whose eviction is done
    output logic  ev_done_valid_o,
    output line_t ev_done_line_o,
    output logic  ev_victim_valid_o,
    output line_t ev_victim_line_o,

    // CMO line operations ended: [0] at an S2 outcome, [1] with a writeback's VICTIM pass
    output logic [1:0] cmo_done_o
);
  typedef enum logic [3:0] {
    M_FREE      = 4'd0,
    M_PIPE      = 4'd1,  // op in S0..S2, outcome expected
    M_PARK_LINE = 4'd2,
    M_PARK_SET  = 4'd3,
    M_RETRY     = 4'd4,  // waits for a grant-ack entry
    M_READY     = 4'd5,  // replay wanted
    M_PROBE     = 4'd6,  // probes out, replay when all acks are in
    M_MISS      = 4'd7,  // AR sent, victim evicting, fill arriving
    M_FILLWAIT  = 4'd8,  // fill handed over; replay once it is written and its entry freed,
                         // or (joined) free once its grant starts from the lead's fill entry
    M_CMO_WB    = 4'd9,  // CMO: VICTIM pass of its Dirty line, done when it is issued
    M_DMA       = 4'd10  // DMA write miss until B, or a DMA error: the done frees it
  } mshr_state_e;

  typedef enum logic [1:0] {
    V_NONE  = 2'd0,  // no victim, or its eviction is done
    V_PROBE = 2'd1,  // ProbeI to its sharers out
    V_READY = 2'd2,  // VICTIM pass wanted
    V_PASS  = 2'd3   // VICTIM pass issued
  } victim_state_e;

  localparam int unsigned COUNT_W = $clog2(MSHRS + 1);

  mshr_state_e   [MSHRS-1:0]            state_q;
  victim_state_e [MSHRS-1:0]            vstate_q;
  logic          [MSHRS-1:0]            holds_q;
  logic          [MSHRS-1:0]            waits_q;
  logic          [MSHRS-1:0]            waylock_q;
  logic          [MSHRS-1:0]            pend_set_q;
  logic          [MSHRS-1:0]            retry_woken_q;  // left M_RETRY, replay not yet at S2
  logic          [MSHRS-1:0]            rd_pend_q;
  logic          [MSHRS-1:0]            r_done_q;
  logic          [MSHRS-1:0]            started_q;  // M_MISS: the fill took its first beat
  logic          [MSHRS-1:0]            joined_q;  // M_FILLWAIT as a joined secondary
  logic          [MSHRS-1:0][MSHRS-1:0] join_members_q;
  client_mask_t  [MSHRS-1:0]            join_clients_q;
  logic          [MSHRS-1:0][MSHRS-1:0] older_q;
  logic          [MSHRS-1:0][MSHRS-1:0] arrived_q;
  req_t          [MSHRS-1:0]            req_q;
  line_t         [MSHRS-1:0]            vline_q;
  way_t          [MSHRS-1:0]            way_q;
  mesi_e         [MSHRS-1:0]            cap_q;
  b_opcode_e     [MSHRS-1:0]            probe_op_q;

  logic                                 can_alloc_q;
  logic                                 can_alloc_pf_q;
  mshr_id_t                             alloc_id_q;
  logic                                 alloc_s1_q;
  mshr_id_t                             alloc_s1_id_q;

  // ---------------------------------------------------------------------------
  // decoded inputs
  // ---------------------------------------------------------------------------
  logic          [MSHRS-1:0]            alloc_onehot;
  logic          [MSHRS-1:0]            out_onehot;
  logic          [MSHRS-1:0]            vdone_onehot;
  logic          [MSHRS-1:0]            free_now;
  logic          [MSHRS-1:0]            grants;
  logic          [MSHRS-1:0]            frees_at_handoff;
  logic          [MSHRS-1:0]            is_dma;
  logic                                 join_now;
  logic                                 adopt_now;
  req_t                                 out_req;

  always_comb begin
    alloc_onehot = '0;
    if (alloc_valid_i) alloc_onehot[alloc_id_q] = 1'b1;
    out_onehot = '0;
    if (out_valid_i) out_onehot[outcome_i.mshr] = 1'b1;
    vdone_onehot = '0;
    if (vdone_valid_i) vdone_onehot[vdone_mshr_i] = 1'b1;
    join_now  = out_valid_i && (outcome_i.kind == OUT_JOIN);
    adopt_now = out_valid_i && (outcome_i.kind == OUT_ADOPT);
    out_req   = req_q[outcome_i.mshr];
    for (int i = 0; i < MSHRS; i++) begin
      free_now[i] = (state_q[i] == M_FREE);
      grants[i] = (req_q[i].kind == REQ_ACQUIRE_S) || (req_q[i].kind == REQ_ACQUIRE_M);
      is_dma[i] = (req_q[i].kind == REQ_DMA_READ) || (req_q[i].kind == REQ_DMA_WRITE);
      // a DMA read miss leaves the line to its fill entry, which sends the beats
      frees_at_handoff[i] = grants[i] || (req_q[i].kind == REQ_PREFETCH) ||
          (req_q[i].kind == REQ_DMA_READ);
    end
  end

  // ---------------------------------------------------------------------------
  // allocation: next entry and free count precomputed from the free mask
  // ---------------------------------------------------------------------------
  // S0's alloc_valid comes late in the cycle, so both answers are prepared and it
  // only selects: with no allocation the lowest free entry, with one the lowest
  // other than the entry it takes (alloc_id_q is free whenever it is offered).
  // An entry handed off this cycle is free next cycle and offered to S0 at once. The
  // last R beat arrives late (memory port, fill queue), so its hand-offs take their
  // own encoder and are offered only when no entry free from registered state is;
  // prefetch admission counts them a cycle later.
  logic [MSHRS-1:0] handoff_frees;
  logic [MSHRS-1:0] free_early;
  logic [MSHRS-1:0] free_early_other;
  logic [MSHRS-1:0] free_late;
  mshr_id_t pick_any;
  mshr_id_t pick_other;
  mshr_id_t pick_late;
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] free_count_after;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      handoff_frees[i] = (state_q[i] == M_MISS) && (vstate_q[i] == V_NONE) && frees_at_handoff[i];
    end
    free_early = free_now | (handoff_frees & r_done_q);
    free_early_other = free_early;
    free_early_other[alloc_id_q] = 1'b0;
    // alloc_id_q is M_FREE when taken, so it is never among the late bits
    free_late = handoff_frees & last_beat_i;
    pick_any = '0;
    pick_other = '0;
    pick_late = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (free_early[i]) pick_any = mshr_id_t'(i);
      if (free_early_other[i]) pick_other = mshr_id_t'(i);
      if (free_late[i]) pick_late = mshr_id_t'(i);
    end
    free_count = '0;
    for (int i = 0; i < MSHRS; i++) free_count = free_count + COUNT_W'(free_early[i]);
    free_count_after = free_count - COUNT_W'(1);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      can_alloc_q <= 1'b0;
      can_alloc_pf_q <= 1'b0;
      alloc_id_q <= '0;
    end else if (alloc_valid_i) begin
      can_alloc_q <= (free_early_other != '0) || (free_late != '0);
      can_alloc_pf_q <= (32'(free_count_after) > 32'(pf_threshold_i));
      alloc_id_q <= (free_early_other != '0) ? pick_other : pick_late;
    end else begin
      can_alloc_q <= (free_early != '0) || (free_late != '0);
      can_alloc_pf_q <= (32'(free_count) > 32'(pf_threshold_i));
      alloc_id_q <= (free_early != '0) ? pick_any : pick_late;
    end
  end

  assign can_alloc_o = can_alloc_q;
  assign can_alloc_pf_o = can_alloc_pf_q;
  assign alloc_id_o = alloc_id_q;

  // The request arrives from the pipe's S1 register; req_q of an MSHR in M_PIPE is read first at
  // S2 (outcome, lock releases, CMO ends)
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_s1_q <= 1'b0;
      alloc_s1_id_q <= '0;
    end else begin
      alloc_s1_q <= alloc_valid_i;
      alloc_s1_id_q <= alloc_id_q;
    end
  end

  assign alloc_s1_valid_o = alloc_s1_q;
  assign alloc_s1_id_o = alloc_s1_id_q;

  // ---------------------------------------------------------------------------
  // memory reads: straight from the outcome when the request register is free
  // and a fill credit is there, else queued and picked round-robin
  // ---------------------------------------------------------------------------
  logic new_read;
  logic rd_slot_free;
  logic rd_valid_q;
  line_t rd_line_q;
  mshr_id_t rd_mshr_q;
  logic [MSHRS-1:0] rd_grant;
  mshr_id_t rd_grant_index;
  logic rd_load_queued;
  logic rd_load_new;
  logic [MSHRS-1:0] rd_queue;

  assign new_read = out_valid_i && (outcome_i.kind == OUT_MISS) && !outcome_i.wb_hit;
  assign rd_slot_free = !rd_valid_q || rd_ready_i;
  assign rd_load_queued = rd_slot_free && rd_credit_i && (rd_pend_q != '0);
  assign rd_load_new = rd_slot_free && rd_credit_i && (rd_pend_q == '0) && new_read;
  assign rd_credit_take_o = rd_load_queued || rd_load_new;
  always_comb begin
    rd_queue = '0;
    if (new_read && !rd_load_new) rd_queue[outcome_i.mshr] = 1'b1;
  end

  pyl2_rr_arb #(
      .N(MSHRS)
  ) u_rd_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(rd_pend_q),
      .advance_i(rd_load_queued),
      .grant_o(rd_grant),
      .grant_index_o(rd_grant_index)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_mshr_q  <= '0;
    end else begin
      if (rd_load_queued) begin
        rd_valid_q <= 1'b1;
        rd_mshr_q  <= rd_grant_index;
      end else if (rd_load_new) begin
        rd_valid_q <= 1'b1;
        rd_mshr_q  <= outcome_i.mshr;
      end else if (rd_ready_i) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load_queued) rd_line_q <= req_q[rd_grant_index].line;
    else if (rd_load_new) rd_line_q <= outcome_i.line;
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_line_o = rd_line_q;
  assign rd_tag_o = MEM_TAG_W'(rd_mshr_q);  // {0, MSHR}

  assign fwd_req_valid_o = out_valid_i && (outcome_i.kind == OUT_MISS) && outcome_i.wb_hit;
  assign fwd_req_mshr_o = outcome_i.mshr;
  assign fwd_req_id_o = outcome_i.wb_id;

  // ---------------------------------------------------------------------------
  // probes: one outcome a cycle, so one start a cycle
  // ---------------------------------------------------------------------------
  always_comb begin
    probe_start_valid_o = 1'b0;
    probe_start_mshr_o = outcome_i.mshr;
    probe_start_msg_o = '{
        opcode: outcome_i.probe_op,
        line: outcome_i.line,
        targets: outcome_i.probe_mask
    };
    if (out_valid_i && (outcome_i.probe_mask != '0)) begin
      if (outcome_i.kind == OUT_PROBE) probe_start_valid_o = 1'b1;
      if ((outcome_i.kind == OUT_MISS) && outcome_i.victim_valid) begin
        probe_start_valid_o = 1'b1;
        probe_start_msg_o = '{
            opcode: B_PROBE_I,
            line: outcome_i.victim_line,
            targets: outcome_i.probe_mask
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // entry state
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      // in the cycle of the last R beat when the victim is already done
      handoff_o[i] = (state_q[i] == M_MISS) && (r_done_q[i] || last_beat_i[i]) &&
          (vstate_q[i] == V_NONE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= {MSHRS{M_FREE}};
      vstate_q <= {MSHRS{V_NONE}};
      holds_q <= '0;
      waits_q <= '0;
      waylock_q <= '0;
      pend_set_q <= '0;
      retry_woken_q <= '0;
      rd_pend_q <= '0;
      r_done_q <= '0;
      started_q <= '0;
      joined_q <= '0;
      join_members_q <= '0;
      join_clients_q <= '0;
      older_q <= '0;
    end else begin
      rd_pend_q <= (rd_pend_q & ~(rd_load_queued ? rd_grant : '0)) | rd_queue;
      for (int i = 0; i < MSHRS; i++) begin
        // in the pipe: remember frees that the op's cam could not see
        if (state_q[i] == M_PIPE) begin
          if (set_hit_i[i]) pend_set_q[i] <= 1'b1;
        end

        unique case (state_q[i])
          M_FREE:  ;
          M_PIPE: begin
            if (out_onehot[i]) begin
              retry_woken_q[i] <= 1'b0;
              holds_q[i] <= 1'b0;
              waits_q[i] <= 1'b0;
              waylock_q[i] <= (outcome_i.kind == OUT_PROBE) || (outcome_i.kind == OUT_RETRY) ||
                  (outcome_i.kind == OUT_CMO_WB) || ((outcome_i.kind == OUT_MISS) && !is_dma[i]);
              unique case (outcome_i.kind)
                OUT_DONE: state_q[i] <= M_FREE;
                // a set/way CMO on a held valid way waits on its way's line but is woken on
                // the set, as it must meet whatever the way's holders leave there
                OUT_PARK: begin
                  state_q[i] <= req_q[i].cmo_by_way ? M_PARK_SET : M_PARK_LINE;
                  waits_q[i] <= 1'b1;
                end
                OUT_PARK_SET: begin
                  state_q[i] <= M_PARK_SET;
                  waits_q[i] <= 1'b1;
                end
                // set/way CMO behind the holder of its way: its line is a placeholder,
                // so it is no waiter of that line
                OUT_PARK_WAY: state_q[i] <= M_PARK_SET;
                OUT_RETRY: begin
                  state_q[i] <= M_RETRY;
                  waits_q[i] <= 1'b1;
                  way_q[i]   <= outcome_i.way;
                end
                OUT_PROBE: begin
                  state_q[i] <= (outcome_i.probe_mask != '0) ? M_PROBE : M_READY;
                  holds_q[i] <= 1'b1;
                  way_q[i] <= outcome_i.way;
                  probe_op_q[i] <= outcome_i.probe_op;
                end
                OUT_MISS: begin
                  state_q[i] <= M_MISS;
                  holds_q[i] <= 1'b1;
                  way_q[i] <= outcome_i.way;
                  vline_q[i] <= outcome_i.victim_line;
                  cap_q[i] <= outcome_i.grant_cap;
                  r_done_q[i] <= 1'b0;
                  started_q[i] <= 1'b0;
                  join_members_q[i] <= '0;
                  join_clients_q[i] <= '0;
                  if (!outcome_i.victim_valid) vstate_q[i] <= V_NONE;
                  else if (outcome_i.probe_mask != '0) vstate_q[i] <= V_PROBE;
                  else vstate_q[i] <= V_READY;
                end
                // by address now (req_q below); still first among the line's waiters
                OUT_RELINE: begin
                  state_q[i] <= M_READY;
                  waits_q[i] <= waits_q[i] && (outcome_i.line == req_q[i].line);
                end
                OUT_CMO_WB: begin
                  state_q[i] <= M_CMO_WB;
                  vstate_q[i] <= V_READY;
                  holds_q[i] <= 1'b1;
                  way_q[i] <= outcome_i.way;
                  vline_q[i] <= outcome_i.line;
                end
                OUT_DMA_WRITE: begin
                  state_q[i] <= M_DMA;
                  holds_q[i] <= 1'b1;
                end
                OUT_DMA_ERR: state_q[i] <= M_DMA;
                // granted from the lead's fill entry, which takes it at its first beat
                OUT_JOIN: begin
                  state_q[i]  <= M_FILLWAIT;
                  joined_q[i] <= 1'b1;
                end
                // the request moved into the lead, which now misses for it
                OUT_ADOPT: state_q[i] <= M_FREE;
                default: state_q[i] <= M_FREE;
              endcase
            end
          end
          M_PARK_LINE, M_PARK_SET: begin
            if (wake_i[i] || pend_set_q[i]) state_q[i] <= M_READY;
          end
          M_RETRY: begin
            if (wake_i[i]) begin
              state_q[i] <= M_READY;
              retry_woken_q[i] <= 1'b1;
            end
          end
          M_READY: begin
            if (replay_load_i[i]) begin
              state_q[i] <= M_PIPE;
              pend_set_q[i] <= 1'b0;
            end
          end
          M_PROBE: begin
            if (probe_done_i[i]) state_q[i] <= M_READY;
          end
          M_MISS: begin
            if (last_beat_i[i]) r_done_q[i] <= 1'b1;
            if (first_beat_i[i]) started_q[i] <= 1'b1;
            unique case (vstate_q[i])
              V_NONE:  ;
              V_PROBE: if (probe_done_i[i]) vstate_q[i] <= V_READY;
              V_READY: if (victim_load_i[i]) vstate_q[i] <= V_PASS;
              V_PASS:  if (vdone_onehot[i]) vstate_q[i] <= V_NONE;
              default: ;
            endcase
            if (handoff_o[i]) begin
              if (frees_at_handoff[i]) begin
                state_q[i]   <= M_FREE;
                holds_q[i]   <= 1'b0;
                waylock_q[i] <= 1'b0;
              end else begin
                state_q[i] <= M_FILLWAIT;
              end
            end
          end
          M_FILLWAIT: begin
            if (joined_q[i]) begin
              if (join_start_i[i]) begin
                state_q[i]  <= M_FREE;
                joined_q[i] <= 1'b0;
              end
            end else if (written_i[i]) begin
              state_q[i] <= M_READY;
            end
          end
          M_CMO_WB: begin
            unique case (vstate_q[i])
              V_READY: if (victim_load_i[i]) vstate_q[i] <= V_PASS;
              V_PASS: begin
                if (vdone_onehot[i]) begin
                  state_q[i]   <= M_FREE;
                  vstate_q[i]  <= V_NONE;
                  holds_q[i]   <= 1'b0;
                  waylock_q[i] <= 1'b0;
                end
              end
              default: ;
            endcase
          end
          M_DMA: begin
            if (dma_free_i[i]) begin
              state_q[i] <= M_FREE;
              holds_q[i] <= 1'b0;
            end
          end
          default: state_q[i] <= M_FREE;
        endcase

        // the lead of a join grants S to all; an adopter's cap replaces the prefetch's
        if (join_now && (outcome_i.lead == mshr_id_t'(i))) begin
          cap_q[i] <= MESI_S;
          join_members_q[i][outcome_i.mshr] <= 1'b1;
          join_clients_q[i][out_req.client] <= 1'b1;
        end
        if (adopt_now && (outcome_i.lead == mshr_id_t'(i))) begin
          cap_q[i] <= (out_req.kind == REQ_ACQUIRE_S) ? MESI_E : MESI_M;
        end

        if (alloc_onehot[i]) begin
          state_q[i] <= M_PIPE;
          vstate_q[i] <= V_NONE;
          holds_q[i] <= 1'b0;
          waits_q[i] <= 1'b0;
          waylock_q[i] <= 1'b0;
          pend_set_q[i] <= 1'b0;
          retry_woken_q[i] <= 1'b0;
          r_done_q[i] <= 1'b0;
          joined_q[i] <= 1'b0;
          // every live entry is older than the new one
          for (int j = 0; j < MSHRS; j++) begin
            older_q[j][i] <= (j != i) && !free_now[j];
            older_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_s1_q) req_q[alloc_s1_id_q] <= alloc_req_i;
    if (adopt_now) req_q[outcome_i.lead] <= out_req;
    if (out_valid_i && (outcome_i.kind == OUT_RELINE)) begin
      req_q[outcome_i.mshr].line <= outcome_i.line;
      req_q[outcome_i.mshr].cmo_by_way <= 1'b0;
    end
    if (out_valid_i && (outcome_i.kind == OUT_PARK) && req_q[outcome_i.mshr].cmo_by_way) begin
      req_q[outcome_i.mshr].line <= outcome_i.line;  // the held way's line
    end
  end

  // An atomic that missed replays after its fill: HITS must not count it again
  logic [MSHRS-1:0] missed_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      missed_q <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (alloc_onehot[i]) begin
          missed_q[i] <= 1'b0;
        end else if (out_onehot[i] && (outcome_i.kind == OUT_MISS)) begin
          missed_q[i] <= 1'b1;
        end
      end
    end
  end
  assign missed_o = missed_q;

  // Arrival at the line: an outcome that makes its MSHR a holder or waiter of a line puts it
  // behind every MSHR in line then, unless it was already in line for that line (a woken waiter
  // or a holder that replays and holds or parks again keeps its place). Only MSHRs in line for
  // one line are compared, so the row and column of an entry out of line need no clearing.
  logic out_takes_place;
  logic out_keeps_place;
  assign out_takes_place = out_valid_i && ((outcome_i.kind == OUT_PARK) ||
                                           (outcome_i.kind == OUT_PARK_SET) ||
                                           (outcome_i.kind == OUT_RETRY) ||
                                           (outcome_i.kind == OUT_PROBE) ||
                                           (outcome_i.kind == OUT_MISS) ||
                                           (outcome_i.kind == OUT_CMO_WB) ||
                                           (outcome_i.kind == OUT_DMA_WRITE));
  assign out_keeps_place = (holds_q[outcome_i.mshr] || waits_q[outcome_i.mshr]) &&
      (outcome_i.line == out_req.line);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else if (out_takes_place && !out_keeps_place) begin
      for (int i = 0; i < MSHRS; i++) begin
        if (out_onehot[i]) begin
          for (int j = 0; j < MSHRS; j++) begin
            arrived_q[j][i] <= (j != i);
            arrived_q[i][j] <= 1'b0;
          end
        end
      end
    end
  end

  // Way claims of parked waiters, from each outcome until the next: a set waiter keeps its
  // partition's ways from the ops behind it, so a way that frees goes to the first waiter that
  // may take it; a parked set/way operation keeps its way from every op
  way_mask_t [MSHRS-1:0] claim_ways_q;
  logic [MSHRS-1:0] claim_ordered_q;
  logic [MSHRS-1:0] claim_blocked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claim_ways_q <= '0;
      claim_ordered_q <= '0;
      claim_blocked_q <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (alloc_onehot[i]) begin
          claim_ways_q[i] <= '0;
          claim_ordered_q[i] <= 1'b0;
          claim_blocked_q[i] <= 1'b0;
        end else if (out_onehot[i]) begin
          claim_ways_q[i] <= outcome_i.claim_ways;
          claim_ordered_q[i] <= (outcome_i.kind == OUT_PARK_SET);
          claim_blocked_q[i] <= (outcome_i.kind == OUT_PARK_SET) && outcome_i.claim_blocked;
        end
      end
    end
  end

  assign claim_ways_o = claim_ways_q;
  assign claim_ordered_o = claim_ordered_q;
  assign claim_blocked_o = claim_blocked_q;
  // Only a dropped way that is free now can serve a waiter parked for the claim: a held one
  // wakes the set when it frees, and the way a miss takes frees with its victim or fill
  way_mask_t claim_taken;
  assign claim_taken = (outcome_i.kind == OUT_MISS) ? (way_mask_t'(1) << outcome_i.way) : '0;
  assign claim_freed_valid_o = out_valid_i && ((claim_ways_q[outcome_i.mshr] &
                                                ~outcome_i.claim_ways & ~out_locked_ways_i &
                                                ~claim_taken) != '0);
  assign claim_freed_line_o = out_req.line;

  // ---------------------------------------------------------------------------
  // outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      park_line_o[i] = (state_q[i] == M_PARK_LINE);
      park_set_o[i] = (state_q[i] == M_PARK_SET);
      retry_o[i] = (state_q[i] == M_RETRY);
      replay_ready_o[i] = (state_q[i] == M_READY);
      victim_ready_o[i] = ((state_q[i] == M_MISS) || (state_q[i] == M_CMO_WB)) &&
          (vstate_q[i] == V_READY);
      vheld_o[i] = ((state_q[i] == M_MISS) || (state_q[i] == M_CMO_WB)) && (vstate_q[i] != V_NONE);
      probing_o[i] = (state_q[i] == M_PROBE);
      vprobing_o[i] = (state_q[i] == M_MISS) && (vstate_q[i] == V_PROBE);
      lead_o[i] = (state_q[i] == M_MISS) && !started_q[i] &&
          ((req_q[i].kind == REQ_ACQUIRE_S) || (req_q[i].kind == REQ_PREFETCH));
    end
  end

  // the grant-ack table keeps a free entry for a woken retry waiter until its S2 outcome
  assign retry_woken_o = retry_woken_q;

  assign join_members_o = join_members_q;
  assign join_clients_o = join_clients_q;

  assign grant_o = grants;
  assign fill_replay_o = ~frees_at_handoff;
  assign cap_o = cap_q;
  assign probe_op_o = probe_op_q;
  assign req_o = req_q;
  assign vline_o = vline_q;
  assign way_o = way_q;
  assign holds_o = holds_q;
  assign waylock_o = waylock_q;
  assign waits_o = waits_q;
  assign older_o = older_q;
  assign arrived_o = arrived_q;

  // a set/way CMO that waited on its way's line and leaves that line's waiters without
  // holding it passes the wakeup on to the next waiter
  logic by_way_leaves_line;
  assign by_way_leaves_line = waits_q[outcome_i.mshr] && req_q[outcome_i.mshr].cmo_by_way &&
      !(((outcome_i.kind == OUT_PARK) || (outcome_i.kind == OUT_RELINE)) &&
        (outcome_i.line == req_q[outcome_i.mshr].line));

  // also when a retrying hit parks or merges and so gives up its way (set waiters may use
  // it); a set/way CMO that found its way invalid held no line, and a dropped prefetch held
  // nothing
  assign ev_done_valid_o = out_valid_i &&
      (((outcome_i.kind == OUT_DONE) && !gack_take_i && !req_q[outcome_i.mshr].cmo_by_way &&
        (req_q[outcome_i.mshr].kind != REQ_PREFETCH)) ||
       (waylock_q[outcome_i.mshr] && ((outcome_i.kind == OUT_PARK) ||
                                      (outcome_i.kind == OUT_PARK_SET) ||
                                      (outcome_i.kind == OUT_JOIN) ||
                                      (outcome_i.kind == OUT_ADOPT))) ||
       by_way_leaves_line);
  assign ev_done_line_o = req_q[outcome_i.mshr].line;
  assign ev_victim_valid_o = vdone_valid_i && (vstate_q[vdone_mshr_i] == V_PASS);
  assign ev_victim_line_o = vline_q[vdone_mshr_i];

  assign cmo_done_o[0] = out_valid_i && (outcome_i.kind == OUT_DONE) && is_cmo(
      req_q[outcome_i.mshr].kind
  );
  assign cmo_done_o[1] = vdone_valid_i && (state_q[vdone_mshr_i] == M_CMO_WB);

endmodule
