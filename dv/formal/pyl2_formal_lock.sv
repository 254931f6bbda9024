// Formal harness for one MSHR per line: the MSHR file, line-lock cam and work issue of one bank,
// with the pipe reduced to its S0..S2 timing and its lock rule (a locked op never becomes a
// holder). Every other input is free.

module pyl2_formal_lock
  import pyl2_pkg::*;
(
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
    input wb_id_t       out_wb_id,
    input logic         gack_take,
    input gack_entry_t  gack_entry_take,

    // MSHR events from the probe engine, fill queue, writeback buffer and DMA
    input logic     [MSHRS-1:0] probe_done,
    input logic     [MSHRS-1:0] wake,
    input logic     [MSHRS-1:0] set_hit,
    input logic                 gack_freed,
    input logic     [MSHRS-1:0] last_beat,
    input logic     [MSHRS-1:0] written,
    input logic                 vdone_valid,
    input mshr_id_t             vdone_mshr,
    input logic     [MSHRS-1:0] dma_free,
    input logic                 rd_credit,
    input logic                 rd_ready,
    input logic     [      5:0] pf_threshold,

    // fill sources of the work register
    input logic       [FILLQ-1:0] fill_ready,
    input line_t      [FILLQ-1:0] fill_line,
    input way_t       [FILLQ-1:0] fill_way,
    input dir_entry_t [FILLQ-1:0] fill_dir,
    input logic                   wb_free_any,
    input wb_id_t                 wb_free_id,

    // other lock holders (fill entries, grant-ack entries, writeback buffer)
    input logic         [       FILLQ-1:0] fill_live,
    input logic         [       FILLQ-1:0] fill_merge_ok,
    input logic         [       FILLQ-1:0] fill_keeps_way,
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
  logic        [MSHRS-1:0][MSHRS-1:0] mshr_older;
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

  always_comb begin
    for (int i = 0; i < MSHRS; i++) mshr_line[i] = mshr_req[i].line;
  end

  pyl2_mshr_file u_file (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pf_threshold_i(pf_threshold),
      .can_alloc_o(can_alloc),
      .can_alloc_pf_o(can_alloc_pf),
      .alloc_id_o(alloc_id),
      .alloc_valid_i(alloc_valid),
      .alloc_req_i(alloc_req),
      .out_valid_i(out_valid),
      .outcome_i(outcome),
      .gack_take_i(gack_take),
      .probe_start_valid_o(),
      .probe_start_mshr_o(),
      .probe_start_msg_o(),
      .probe_done_i(probe_done),
      .wake_i(wake),
      .set_hit_i(set_hit),
      .gack_freed_i(gack_freed),
      .park_line_o(),
      .park_set_o(),
      .retry_o(),
      .last_beat_i(last_beat),
      .written_i(written),
      .handoff_o(),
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
      .older_o(mshr_older),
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
      .work_valid_o(work_valid),
      .work_o(work),
      .work_ready_i(work_ready),
      .replay_load_o(replay_load),
      .victim_load_o(victim_load),
      .fill_load_o(),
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
      .older_i(mshr_older),
      .mshr_lead_i('0),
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
    mshr_id_t mshr;
    line_t    line;
  } stage_t;

  stage_t s0_op;
  stage_t s1_q;
  stage_t s2_q;
  logic [1:0] ahead_holds_q;  // the ops now in S3 and S4 became holders of their lines
  line_t [1:0] ahead_line_q;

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
    end else begin
      s1_q <= s0_op;
      s2_q <= s1_q;
      ahead_holds_q <= {ahead_holds_q[0], out_valid && holding_kind};
      ahead_line_q <= {ahead_line_q[0], outcome.line};
    end
  end

  assign cam_valid = s1_q.valid;
  assign cam_line = s1_q.line;
  assign cam_is_replay = s1_q.replay;
  assign cam_mshr = s1_q.mshr;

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
    if (in_s1 != '0 && s1_q.line != mshr_line[s1_q.mshr]) flight_bad = 1'b1;
    if (in_s2 != '0 && s2_q.line != mshr_line[s2_q.mshr]) flight_bad = 1'b1;
    if (s1_q.replay && !s1_q.has_mshr) flight_bad = 1'b1;
    if (s2_q.replay && !s2_q.has_mshr) flight_bad = 1'b1;
    if (in_work != '0 && work.req.line != work.line) flight_bad = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      ops_in_flight_match_file : assert (!flight_bad);
      one_mshr_per_request_line : assert (!two_holders);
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
    end
  end

endmodule
