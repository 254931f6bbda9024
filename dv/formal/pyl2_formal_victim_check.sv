// Formal checker bound into pyl2_pipe: at every S2 victim choice, is the outcome the same
// without the ways of the same-set ops in S3 and S4 (ahead_ways), that is with the lock cam's
// set_locked_ways and claimed_ways alone? A failure is a trace for the planted fault
// victim_ignores_ahead.

module pyl2_formal_victim_check
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 op_valid,
    input op_kind_e             op_kind,
    input outcome_e             outcome_kind,
    input logic                 any_parity_err,
    input logic                 hit,
    input logic                 locked,
    input logic                 wb_match,
    input way_mask_t            part_ways,
    input way_mask_t            ahead_ways,
    input way_mask_t            set_locked_ways,
    input way_mask_t            claimed_ways,
    input way_mask_t            candidates,
    input way_mask_t            valid_ways,
    input logic      [PLRU_W-1:0] plru,
    input way_t                 victim_way
);
  // An acquire or atomic reaches the choice when it misses unlocked (OUT_MISS or OUT_PARK_SET;
  // a hit parked on its claimed way ends OUT_PARK_SET too, with no claim, before any choice);
  // a prefetch when nothing else drops it
  logic choice;
  assign choice = op_valid && ((((op_kind == OPK_ACQUIRE) || (op_kind == OPK_ATOMIC)) && !hit &&
                                ((outcome_kind == OUT_MISS) || (outcome_kind == OUT_PARK_SET))) ||
                               ((op_kind == OPK_PREFETCH) && !any_parity_err && !hit && !locked &&
                                !wb_match));

  // The same choice without the ahead term (the planted fault victim_ignores_ahead)
  way_mask_t cam_candidates;
  way_mask_t cam_invalid;
  way_t cam_invalid_way;
  logic cam_plru_any;
  way_t cam_plru_way;
  way_mask_t cam_plru_onehot;
  way_t cam_victim_way;
  always_comb begin
    cam_candidates = part_ways & ~set_locked_ways & ~claimed_ways;
    cam_invalid = cam_candidates & ~valid_ways;
    cam_invalid_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) if (cam_invalid[w]) cam_invalid_way = way_t'(w);
  end

  pyl2_plru_pick #(
      .WAYS(WAYS)
  ) u_cam_pick (
      .plru_i(plru),
      .cand_i(cam_candidates),
      .any_o(cam_plru_any),
      .way_o(cam_plru_way),
      .way_onehot_o(cam_plru_onehot)
  );
  assign cam_victim_way = (cam_invalid != '0) ? cam_invalid_way : cam_plru_way;

  logic ahead_adds_ways;  // the ahead term takes a way out of the candidates
  logic decision_differs;  // ... and changes the outcome or the victim way
  assign ahead_adds_ways = choice &&
      ((part_ways & ahead_ways & ~set_locked_ways & ~claimed_ways) != '0);
  assign decision_differs = ahead_adds_ways &&
      (((candidates == '0) != (cam_candidates == '0)) ||
       ((candidates != '0) && (victim_way != cam_victim_way)));

  logic unused_pick;
  assign unused_pick = ^{cam_plru_any, cam_plru_onehot};

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      victim_same_without_ahead : assert (!decision_differs);
      cover_ahead_adds_ways : cover (ahead_adds_ways);
    end
  end

endmodule

bind pyl2_pipe pyl2_formal_victim_check u_formal_victim_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .op_valid(op_s2.valid),
    .op_kind(op_s2.kind),
    .outcome_kind(mshr.outcome.kind),
    .any_parity_err(u_decide.any_parity_err),
    .hit(u_decide.hit),
    .locked(u_decide.locked),
    .wb_match(mshr.cam_result.wb_match),
    .part_ways(u_decide.part_ways),
    .ahead_ways(u_decide.ahead_ways),
    .set_locked_ways(mshr.cam_result.set_locked_ways),
    .claimed_ways(mshr.cam_result.claimed_ways),
    .candidates(u_decide.candidates),
    .valid_ways(u_decide.valid_ways),
    .plru(row_s2.plru),
    .victim_way(u_decide.victim_way)
);
