// Line-lock cam of one bank: compares the S1 op's line with every lock holder
// (MSHR request and victim lines, fill entries, grant-ack entries), the parked
// waiters and the writeback buffer; the answer is registered for S2.
// This cycle's S2 outcome and grant-ack take are bypassed in, so only the op one
// stage ahead is left to the pipe.

module pyl2_mshr_lock
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // S1 cam
    input  logic        cam_valid_i,
    input  line_t       cam_line_i,
    input  logic        cam_is_replay_i,
    input  mshr_id_t    cam_mshr_i,
    output cam_result_t cam_result_o,

    // MSHRs
    input line_t [MSHRS-1:0] mshr_line_i,
    input line_t [MSHRS-1:0] mshr_vline_i,
    input way_t [MSHRS-1:0] mshr_way_i,
    input logic [MSHRS-1:0] mshr_holds_i,  // holds its request line
    input logic [MSHRS-1:0] mshr_waylock_i,  // keeps its way (probe, miss, retry)
    input logic [MSHRS-1:0] mshr_waits_i,  // parked or woken waiter of its line
    input logic [MSHRS-1:0] mshr_vheld_i,  // holds its victim line (evicting)
    input logic [MSHRS-1:0] mshr_probing_i,  // probes out for its request line
    input logic [MSHRS-1:0] mshr_vprobing_i,  // probes out for its victim line
    input b_opcode_e [MSHRS-1:0] mshr_probe_op_i,  // request-line probes; a victim's are ProbeI
    input logic [MSHRS-1:0][MSHRS-1:0] arrived_i,  // [i][j]: i took its place at its line first
    input logic [MSHRS-1:0] mshr_lead_i,  // a miss that can still take secondaries
    input way_mask_t [MSHRS-1:0] mshr_claim_ways_i,  // ways a parked waiter keeps (or none)
    input logic [MSHRS-1:0] mshr_claim_ordered_i,  // a set waiter: kept from ops behind it only

    // fill entries
    input logic [FILLQ-1:0] fill_live_i,
    input logic [FILLQ-1:0] fill_merge_ok_i,
    input logic [FILLQ-1:0] fill_keeps_way_i,  // a DMA read's entry holds no way
    input line_t [FILLQ-1:0] fill_line_i,
    input way_t [FILLQ-1:0] fill_way_i,
    input client_mask_t [FILLQ-1:0] fill_sharers_i,  // each entry's directory image
    output logic [FILLQ-1:0] fill_cam_hit_o,  // this cycle: the cam line may merge here

    // grant-ack entries
    input logic        [GACK_ENTRIES-1:0] gack_live_i,
    input gack_entry_t [GACK_ENTRIES-1:0] gack_entry_i,

    // writeback buffer
    input logic  [WB_ENTRIES-1:0] wb_match_ok_i,
    input line_t [WB_ENTRIES-1:0] wb_line_i,

    // bypass of this cycle's S2 reports
    input logic        out_valid_i,
    input outcome_t    outcome_i,
    input logic        gack_take_i,
    input gack_entry_t gack_entry_take_i
);
  logic [MSHRS-1:0] req_eq;
  logic [MSHRS-1:0] set_eq;
  logic [MSHRS-1:0] vic_eq;
  logic [MSHRS-1:0] self;
  logic [MSHRS-1:0] ahead_of_self;
  logic self_in_line;
  logic [FILLQ-1:0] fill_eq;
  logic [FILLQ-1:0] fill_set_eq;
  logic [GACK_ENTRIES-1:0] gack_eq;
  logic [GACK_ENTRIES-1:0] gack_set_eq;
  logic [WB_ENTRIES-1:0] wb_eq;
  set_t cam_set;

  assign cam_set = set_of(cam_line_i);
  // a replay that holds or waits on its line keeps its place there; any other op arrives now
  assign self_in_line = mshr_holds_i[cam_mshr_i] || mshr_waits_i[cam_mshr_i];

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      req_eq[i] = (mshr_line_i[i] == cam_line_i);
      set_eq[i] = (set_of(mshr_line_i[i]) == cam_set);  // a victim shares its request's set
      vic_eq[i] = (mshr_vline_i[i] == cam_line_i);
      self[i] = cam_is_replay_i && (cam_mshr_i == mshr_id_t'(i));
      ahead_of_self[i] = !self_in_line || arrived_i[i][cam_mshr_i];
    end
    for (int f = 0; f < FILLQ; f++) begin
      fill_eq[f] = fill_live_i[f] && (fill_line_i[f] == cam_line_i);
      fill_set_eq[f] = fill_keeps_way_i[f] && (set_of(fill_line_i[f]) == cam_set);
    end
    for (int g = 0; g < GACK_ENTRIES; g++) begin
      gack_eq[g] = gack_live_i[g] && (gack_entry_i[g].line == cam_line_i);
      gack_set_eq[g] = gack_live_i[g] && (set_of(gack_entry_i[g].line) == cam_set);
    end
    for (int e = 0; e < WB_ENTRIES; e++) begin
      wb_eq[e] = wb_match_ok_i[e] && (wb_line_i[e] == cam_line_i);
    end
  end

  assign fill_cam_hit_o = cam_valid_i ? (fill_eq & fill_merge_ok_i) : '0;

  // this cycle's outcome: the op one stage ahead becomes a holder or waiter now
  logic out_holds;
  logic out_waylock;
  logic out_waits;
  logic out_self;
  logic bypass_locked;
  way_mask_t bypass_ways;
  // this cycle's miss sends ProbeI to its victim's sharers: a C message of that line one
  // stage behind already crosses the probe (its MSHR shows V_PROBE only from next cycle)
  logic bypass_probe;

  always_comb begin
    out_holds = out_valid_i && ((outcome_i.kind == OUT_MISS) || (outcome_i.kind == OUT_PROBE) ||
                                (outcome_i.kind == OUT_DMA_WRITE));
    out_waylock = out_holds || (out_valid_i && (outcome_i.kind == OUT_RETRY));
    out_waits = out_valid_i && ((outcome_i.kind == OUT_PARK) || (outcome_i.kind == OUT_PARK_SET) ||
                                (outcome_i.kind == OUT_RETRY));
    out_self = cam_is_replay_i && (outcome_i.mshr == cam_mshr_i);
    bypass_locked = 1'b0;
    bypass_ways = '0;
    bypass_probe = out_valid_i && (outcome_i.kind == OUT_MISS) && outcome_i.victim_valid &&
        (outcome_i.probe_mask != '0) && (outcome_i.victim_line == cam_line_i);
    // A waiter that parks now takes a place behind every replay in line, unless it keeps an
    // earlier place on this line, which its MSHR state already shows
    if (!out_self && (outcome_i.line == cam_line_i)) begin
      if (out_holds) bypass_locked = 1'b1;
      if (out_waits && (!cam_is_replay_i || !self_in_line)) bypass_locked = 1'b1;
    end
    if (out_holds && outcome_i.victim_valid && (outcome_i.victim_line == cam_line_i)) begin
      bypass_locked = 1'b1;
    end
    if (gack_take_i && (gack_entry_take_i.line == cam_line_i)) bypass_locked = 1'b1;
    if (out_waylock && !out_self && (set_of(outcome_i.line) == cam_set)) begin
      bypass_ways[outcome_i.way] = 1'b1;
    end
    if (gack_take_i && (set_of(gack_entry_take_i.line) == cam_set)) begin
      bypass_ways[gack_entry_take_i.way] = 1'b1;
    end
  end

  // Ways claimed against this op (no victim choice there, no new hold): a set waiter's
  // partition if it took its place before the op (a new op is behind every waiter), a parked
  // set/way operation's way against every op. This cycle's outcome replaces its MSHR's claim.
  way_mask_t claimed;
  always_comb begin
    logic out_claim_ahead;
    claimed = '0;
    for (int i = 0; i < MSHRS; i++) begin
      if (set_eq[i] && !self[i] && !(out_valid_i && (outcome_i.mshr == mshr_id_t'(i))) &&
          (!mshr_claim_ordered_i[i] || !cam_is_replay_i || ahead_of_self[i])) begin
        claimed = claimed | mshr_claim_ways_i[i];
      end
    end
    // a set waiter parking now is ahead of a replay in line only if it keeps an earlier place
    out_claim_ahead = (outcome_i.kind != OUT_PARK_SET) || !cam_is_replay_i || !self_in_line ||
        ((mshr_holds_i[outcome_i.mshr] || mshr_waits_i[outcome_i.mshr]) &&
         arrived_i[outcome_i.mshr][cam_mshr_i]);
    if (out_valid_i && !out_self && (set_of(outcome_i.line) == cam_set) && out_claim_ahead) begin
      claimed = claimed | outcome_i.claim_ways;
    end
  end

  cam_result_t result;
  always_comb begin
    logic [MSHRS-1:0] blockers;
    logic [MSHRS-1:0] probers;
    blockers = cam_is_replay_i ?
        ((req_eq & mshr_holds_i) | (req_eq & mshr_waits_i & ahead_of_self)) & ~self :
        (req_eq & (mshr_holds_i | mshr_waits_i));
    blockers = blockers | (vic_eq & mshr_vheld_i & ~self);
    probers = (req_eq & mshr_probing_i) | (vic_eq & mshr_vprobing_i);

    result = '0;
    result.line_locked = (blockers != '0) || (fill_eq != '0) || (gack_eq != '0) || bypass_locked;

    result.set_locked_ways = bypass_ways;
    for (int i = 0; i < MSHRS; i++) begin
      if (mshr_waylock_i[i] && set_eq[i] && !self[i]) result.set_locked_ways[mshr_way_i[i]] = 1'b1;
    end
    for (int f = 0; f < FILLQ; f++) begin
      if (fill_set_eq[f]) result.set_locked_ways[fill_way_i[f]] = 1'b1;
    end
    for (int g = 0; g < GACK_ENTRIES; g++) begin
      if (gack_set_eq[g]) result.set_locked_ways[gack_entry_i[g].way] = 1'b1;
    end

    result.probe_match = (probers != '0) || bypass_probe;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (probers[i]) begin
        result.probe_mshr = mshr_id_t'(i);
        result.probe_op   = (req_eq[i] && mshr_probing_i[i]) ? mshr_probe_op_i[i] : B_PROBE_I;
      end
    end
    // no MSHR probes a line that a miss takes as victim (the victim choice skips held lines)
    if (bypass_probe && (probers == '0)) begin
      result.probe_mshr = outcome_i.mshr;
      result.probe_op   = B_PROBE_I;
    end
    result.fill_match = ((fill_eq & fill_merge_ok_i) != '0);
    for (int f = FILLQ - 1; f >= 0; f--) begin
      if (fill_eq[f] && fill_merge_ok_i[f]) begin
        result.fill_id = fill_id_t'(f);
        result.fill_holders = fill_sharers_i[f];
      end
    end
    // a join needs the line's miss as lead and no waiter of the line but the op itself
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (req_eq[i] && mshr_lead_i[i]) begin
        result.lead_match = 1'b1;
        result.lead_mshr  = mshr_id_t'(i);
      end
    end
    result.line_waiters = ((req_eq & mshr_waits_i & ~self) != '0) || (out_waits && !out_self && (outcome_i.line == cam_line_i));
    // a replay that already holds its way (a holder, or a retry keeping its way) takes no new one
    result.claimed_ways = (cam_is_replay_i && (mshr_holds_i[cam_mshr_i] ||
                                               mshr_waylock_i[cam_mshr_i])) ? '0 : claimed;
    result.wb_match = (wb_eq != '0);
    for (int e = WB_ENTRIES - 1; e >= 0; e--) begin
      if (wb_eq[e]) result.wb_id = wb_id_t'(e);
    end
  end

  // the outcome's probe, grant and forwarding fields and the taker's client play no part
  logic unused_fields;
  assign unused_fields = ^{outcome_i, gack_entry_take_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cam_result_o <= '0;
    end else begin
      cam_result_o <= cam_valid_i ? result : '0;
    end
  end

endmodule
