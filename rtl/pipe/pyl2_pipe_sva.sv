// Bound checker for pyl2_pipe: handshakes, C sunk within a bound, no double booking of
// tag sub-banks, data cycles or D slots, D-pool beats, one outcome per MSHR-holding op,
// contiguous C messages, scrub and its forced slot rate.

module pyl2_pipe_sva
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // C channel
    input logic       c_valid,
    input logic       c_ready,
    input c_hdr_t     c_hdr,
    input beat_data_t c_data,
    input logic       c_corrupt,
    input logic       c_last,

    // C ingress head at S0
    input logic c_head_valid,
    input logic c_head_take,
    input logic c_head_dslot,  // a Release: needs a D slot for its ReleaseAck
    input logic init_done,

    // A candidates and MSHR work
    input logic     [ACAND-1:0] a_valid,
    input logic     [ACAND-1:0] a_take,
    input logic                 work_valid,
    input logic                 work_ready,
    input work_t                work,
    input logic                 alloc_valid,
    input mshr_id_t             alloc_id,
    input logic                 out_valid,
    input mshr_id_t             outcome_mshr,

    // Tag arrays
    input logic tag_rd_valid,
    input set_t tag_rd_set,
    input logic tag_wr_valid,
    input set_t tag_wr_set,

    // S0 booking
    input logic [BOOK_LEN-1:0] port_busy,
    input logic [BOOK_LEN-1:0] port_book,
    input logic [SUBBANKS-1:0][BOOK_LEN-1:0] subbank_busy,
    input logic [SUBBANKS-1:0][BOOK_LEN-1:0] subbank_mine,
    input logic burst_start,
    input logic burst_running,

    // D pool
    input logic                             dslot_book,
    input logic                             dslot_avail,
    input dpool_id_t                        dslot_book_id,
    input logic      [DPOOL-1:0]            dslot_booked,
    input logic                             dslot_open,
    input logic                             dslot_release,
    input dpool_id_t                        dslot_s2_id,
    input logic                             s2_has_dslot,
    input d_hdr_t                           dslot_hdr,
    input logic                             dslot_dataless,
    input logic                             dslot_beat,
    input dpool_id_t                        dslot_beat_id,
    input beat_t                            dslot_beat_idx,
    input logic      [DPOOL-1:0]            pool_valid,
    input logic      [DPOOL-1:0]            pool_done,
    input logic      [DPOOL-1:0][BEATS-1:0] pool_beat_valid,

    // VICTIM pass
    input logic s2_victim_dirty,
    input logic s2_line_booked,

    // Scrub
    input logic [SCRUB_QUEUE-1:0] scrub_queue_valid,
    input logic scrub_push_ok,
    input logic [SCRUB_QID_W-1:0] scrub_push_id,
    input logic scrub_s2,
    input logic scrub_issue,
    input logic scrub_way_valid,
    input logic scrub_way_locked,
    input logic scrub_row_wr,
    input logic scrub_out_valid,

    // Scrub's forced slot
    input logic scrub_enable,
    input logic [15:0] scrub_interval,
    input logic scrub_valid,
    input logic scrub_due,
    input logic scrub_take,
    input set_t scrub_set,
    input logic s0_valid,
    input pyl2_pipe_pkg::op_src_e s0_src,
    input logic s2_valid,
    input pyl2_pipe_pkg::op_src_e s2_src,
    input logic work_take,
    input logic [SUBBANKS-1:0] higher_tag_reserve,  // C or MSHR work waits: S0 holds these
    input logic higher_data_reserve
);
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  pyl2_handshake_sva #(
      .WIDTH($bits(c_hdr_t) + DATA_BITS + 2)
  ) u_c_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (c_valid),
      .ready  (c_ready),
      .payload({c_hdr, c_data, c_corrupt, c_last})
  );

  pyl2_handshake_sva #(
      .WIDTH($bits(work_t))
  ) u_work_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (work_valid),
      .ready  (work_ready),
      .payload(work)
  );

  a_take_onehot_valid :
  assert property ($onehot0(a_take) && ((a_take & ~a_valid) == '0));
  work_ready_only_when_valid :
  assert property (work_ready |-> work_valid);

  // ---------------------------------------------------------------------------
  // C message beats: a data message is BEATS beats with one header, else one beat
  // ---------------------------------------------------------------------------
  logic   c_in_msg;
  beat_t  c_beat;
  c_hdr_t c_msg_hdr;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_in_msg <= 1'b0;
      c_beat   <= '0;
    end else if (c_valid && c_ready) begin
      c_in_msg <= !c_last;
      c_beat   <= c_last ? '0 : c_beat + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid && c_ready && !c_in_msg) c_msg_hdr <= c_hdr;
  end

  function automatic logic c_has_data(input c_opcode_e opcode);
    return (opcode == C_PROBE_ACK_DATA) || (opcode == C_RELEASE_DATA);
  endfunction

  c_same_header_in_message :
  assert property (c_valid && c_in_msg |-> c_hdr == c_msg_hdr);
  c_last_on_last_beat :
  assert property (c_valid |-> c_last == (!c_has_data(
      c_hdr.opcode
  ) || (c_beat == beat_t'(BEATS - 1))));

  // ---------------------------------------------------------------------------
  // C is always sunk. The head C message has top priority at S0 but for a FILL pass held
  // for a Release and, while it waits, its reservation holds back every later op that would
  // use its tag sub-bank, the data port or a D slot. So it waits for such a FILL (the Releases
  // ahead of it leave S1, S2 and their late acks in BEATS + 1 cycles, then it waits at most
  // BOOK_LEN for data cycles booked before), then for the ops already in S1..S3 on its tag
  // sub-bank (3 cycles) and for data cycles booked before it waited (BOOK_LEN - 1): at most
  // 2 * BOOK_LEN + BEATS + 1 cycles. Cycles in which a Release finds the D pool full are not
  // counted: the pool drains through the fabric's D return, not through S0. The
  // ingress then frees the head's entry at its take (dataless) or once its beats are
  // read (S2 + BEATS), so C is refused for at most C_WAIT_BOUND + BEATS + 3 cycles.
  // ---------------------------------------------------------------------------
  localparam int unsigned C_WAIT_BOUND = 2 * BOOK_LEN + BEATS + 1;
  localparam int unsigned C_READY_BOUND = C_WAIT_BOUND + BEATS + 3;
  localparam int unsigned C_COUNT_W = 8;
  logic [C_COUNT_W-1:0] c_wait;
  logic [C_COUNT_W-1:0] c_refused;
  logic c_pool_full;  // the head waits on a full D pool
  assign c_pool_full = c_head_valid && c_head_dslot && !dslot_avail;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_wait <= '0;
      c_refused <= '0;
    end else begin
      if (!c_head_valid || c_head_take) c_wait <= '0;
      else if (init_done && !c_pool_full && !(&c_wait)) c_wait <= c_wait + 1'b1;
      if (!c_valid || c_ready) c_refused <= '0;
      else if (init_done && !c_pool_full && !(&c_refused)) c_refused <= c_refused + 1'b1;
    end
  end

  c_head_taken_in_bound :
  assert property (c_wait <= C_COUNT_W'(C_WAIT_BOUND));
  c_accepted_in_bound :
  assert property (c_refused <= C_COUNT_W'(C_READY_BOUND));

  // ---------------------------------------------------------------------------
  // Resources
  // ---------------------------------------------------------------------------
  tag_read_never_meets_write :
  assert property (tag_rd_valid && tag_wr_valid |-> subbank_of(
      tag_rd_set
  ) != subbank_of(
      tag_wr_set
  ));

  data_port_single_booking :
  assert property ((port_busy & port_book) == '0);

  for (genvar s = 0; s < SUBBANKS; s++) begin : g_subbank
    data_subbank_single_booking :
    assert property ((subbank_busy[s] & subbank_mine[s]) == '0);
  end

  one_data_burst_at_a_time :
  assert property (!(burst_start && burst_running));

  dslot_booked_only_when_free :
  assert property (dslot_book |-> dslot_avail && !dslot_booked[dslot_book_id]);
  dslot_used_or_released_once :
  assert property (s2_has_dslot |-> (dslot_open != dslot_release) && dslot_booked[dslot_s2_id]);
  dslot_no_open_without_booking :
  assert property (dslot_open |-> s2_has_dslot);

  // D pool: beats are added to a slot only while its message expects them, each once,
  // and done comes after the last. Registered copies instead of $past: Verilator
  // 5.052 reads $past of a generate-block signal from the loop's first iteration.
  localparam int unsigned BEAT_CNT_W = $clog2(BEATS + 1);
  logic [DPOOL-1:0][BEAT_CNT_W-1:0] beats_due;
  logic [DPOOL-1:0][BEATS-1:0] pool_beat_valid_q;
  logic [DPOOL-1:0] pool_live_q;  // valid and not done last cycle

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beats_due <= '0;
      pool_beat_valid_q <= '0;
      pool_live_q <= '0;
    end else begin
      pool_beat_valid_q <= pool_beat_valid;
      pool_live_q <= pool_valid & ~pool_done;
      for (int i = 0; i < DPOOL; i++) begin
        if (dslot_open && (dslot_s2_id == dpool_id_t'(i))) begin
          beats_due[i] <= dslot_dataless ? '0 : BEAT_CNT_W'(d_beats(dslot_hdr.opcode));
        end else if (dslot_beat && (dslot_beat_id == dpool_id_t'(i))) begin
          beats_due[i] <= beats_due[i] - 1'b1;
        end
      end
    end
  end

  dpool_beat_only_while_due :
  assert property (dslot_beat |-> dslot_booked[dslot_beat_id] && (beats_due[dslot_beat_id] != '0)
                   && !pool_done[dslot_beat_id] && !pool_beat_valid[dslot_beat_id][dslot_beat_idx]);
  for (genvar i = 0; i < DPOOL; i++) begin : g_dpool
    dpool_done_after_all_beats :
    assert property (pool_done[i] |-> pool_valid[i] && (beats_due[i] == '0));
    dpool_beats_only_added_until_done :
    assert property (pool_live_q[i] |-> pool_valid[i] &&
                     ((pool_beat_valid[i] & pool_beat_valid_q[i]) == pool_beat_valid_q[i]));
  end

  victim_data_booked :
  assert property (s2_victim_dirty |-> s2_line_booked);

  // ---------------------------------------------------------------------------
  // Scrub: the queue never overwrites an entry; a rewrite only of a valid way no lock
  // holder or op ahead holds; a scrub op writes no row and reports no outcome
  // ---------------------------------------------------------------------------
  scrub_queue_no_overflow :
  assert property (scrub_push_ok |-> !scrub_queue_valid[scrub_push_id]);
  scrub_only_valid_unlocked_way :
  assert property (scrub_issue |-> scrub_way_valid && !scrub_way_locked);
  scrub_no_row_write_or_outcome :
  assert property (scrub_s2 |-> !scrub_row_wr && !scrub_out_valid);

  // ---------------------------------------------------------------------------
  // Forced scrub slot: with SCRUB_EN and SCRUB_INTERVAL n > 0, no max(n, SCRUB_MIN) + 1
  // consecutive S0 cycles pass without a scrub op, unless in the last of them C or MSHR work
  // took S0, waited for it with a hold on the scrub's tag sub-bank or data, or had booked the
  // scrub's slots earlier (as had an earlier scrub op), or scrub was not valid: A and
  // prefetch load never delays it. Armed from the first scrub op after SCRUB_EN, the
  // interval or init changes. A and prefetch ops wait while the slot is due. (That A ops
  // still issue between forced slots is the pipe bench's scrub_forced_rate: their wait also
  // depends on the D return and free MSHRs, which this checker does not see.)
  // ---------------------------------------------------------------------------
  localparam int unsigned SCRUB_GAP_W = 17;
  logic [SCRUB_GAP_W-1:0] scrub_gap;  // S0 cycles since the last scrub op
  logic scrub_armed;
  logic [15:0] scrub_interval_q;
  logic [BOOK_LEN-1:0] higher_port;  // data port and sub-banks booked by C, MSHR work, scrub
  logic [SUBBANKS-1:0][BOOK_LEN-1:0] higher_subbank;
  pyl2_pipe_pkg::op_src_e s3_src;
  logic higher_pick;
  logic [SUBBANK_W-1:0] scrub_subbank;
  logic scrub_passed_over_by_higher;
  logic [15:0] scrub_bound;  // max(n, SCRUB_MIN)

  assign scrub_bound   = (scrub_interval < 16'(SCRUB_MIN)) ? 16'(SCRUB_MIN) : scrub_interval;

  assign higher_pick   = s0_valid && (s0_src != pyl2_pipe_pkg::SRC_A);
  assign scrub_subbank = subbank_of(scrub_set);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_gap <= '0;
      scrub_armed <= 1'b0;
      scrub_interval_q <= '0;
      higher_port <= '0;
      higher_subbank <= '0;
    end else begin
      scrub_interval_q <= scrub_interval;
      if (!init_done || !scrub_enable || (scrub_interval == '0) ||
          (scrub_interval != scrub_interval_q)) begin
        scrub_armed <= 1'b0;
        scrub_gap   <= '0;
      end else if (scrub_take) begin
        scrub_armed <= 1'b1;
        scrub_gap   <= '0;
      end else if (!(&scrub_gap)) begin
        scrub_gap <= scrub_gap + 1'b1;
      end
      higher_port <= (higher_port | (higher_pick ? port_book : '0)) >> 1;
      for (int s = 0; s < SUBBANKS; s++) begin
        higher_subbank[s] <= (higher_subbank[s] | (higher_pick ? subbank_mine[s] : '0)) >> 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid) s3_src <= s2_src;
  end

  // The scrub op reads its tag row at S0, the port at 2 and its sub-bank from 2 to 2 + RMW_LAT
  assign scrub_passed_over_by_higher = c_head_take || work_take ||
      higher_tag_reserve[scrub_subbank] || higher_data_reserve || higher_port[2] ||
      (higher_subbank[scrub_subbank][2+RMW_LAT:2] != '0) ||
      (tag_wr_valid && (subbank_of(
      tag_wr_set
  ) == scrub_subbank) && (s3_src != pyl2_pipe_pkg::SRC_A));

  // the cycle the register changes is left out: armed and gap still count the old interval
  scrub_forced_slot_in_interval :
  assert property (scrub_armed && scrub_valid && (scrub_interval == scrub_interval_q) &&
                   (scrub_gap >= SCRUB_GAP_W'(scrub_bound)) |->
                   scrub_take || scrub_passed_over_by_higher);
  scrub_due_holds_back_a :
  assert property (scrub_due |-> !(s0_valid && (s0_src == pyl2_pipe_pkg::SRC_A)));

  // ---------------------------------------------------------------------------
  // One outcome per MSHR-holding op, two cycles after S0
  // ---------------------------------------------------------------------------
  logic replay_taken;
  assign replay_taken = work_valid && work_ready && (work.kind == WORK_REPLAY);

  outcome_for_every_allocation :
  assert property (alloc_valid |-> ##2 out_valid && (outcome_mshr == $past(alloc_id, 2)));
  outcome_for_every_replay :
  assert property (replay_taken |-> ##2 out_valid && (outcome_mshr == $past(work.mshr, 2)));
  no_outcome_without_op :
  assert property (out_valid |-> $past(alloc_valid, 2) || $past(replay_taken, 2));

endmodule

bind pyl2_pipe pyl2_pipe_sva u_pipe_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .c_valid(c_in.valid),
    .c_ready(c_in.ready),
    .c_hdr(c_in.hdr),
    .c_data(c_in.data),
    .c_corrupt(c_in.corrupt),
    .c_last(c_in.last),
    .c_head_valid(cin_valid),
    .c_head_take(cin_take),
    .c_head_dslot(u_s0.c_needs.dslot),
    .init_done(tagdir.init_done),
    .a_valid(acand.valid),
    .a_take(acand.take),
    .work_valid(mshr.work_valid),
    .work_ready(mshr.work_ready),
    .work(mshr.work),
    .alloc_valid(mshr.alloc_valid),
    .alloc_id(mshr.alloc_id),
    .out_valid(mshr.out_valid),
    .outcome_mshr(mshr.outcome.mshr),
    .tag_rd_valid(tagdir.rd_valid),
    .tag_rd_set(tagdir.rd_set),
    .tag_wr_valid(tagdir.wr_valid),
    .tag_wr_set(tagdir.wr_set),
    .port_busy(u_s0.port_free_busy),
    .port_book(u_s0.port_book),
    .subbank_busy(u_s0.subbank_free_busy),
    .subbank_mine(u_s0.subbank_mine),
    .burst_start(burst_go.valid),
    .burst_running(dpath_busy),
    .dslot_book(dslot_book),
    .dslot_avail(dslot_avail),
    .dslot_book_id(dslot_book_id),
    .dslot_booked(dslot_booked),
    .dslot_open(dslot_open),
    .dslot_release(dslot_release),
    .dslot_s2_id(op_s2.dslot),
    .s2_has_dslot(op_s2.valid && op_s2.has_dslot),
    .dslot_hdr(dslot_hdr),
    .dslot_dataless(dslot_dataless),
    .dslot_beat(dslot_beat),
    .dslot_beat_id(dslot_beat_id),
    .dslot_beat_idx(dslot_beat_idx),
    .pool_valid(d_out.valid),
    .pool_done(d_out.done),
    .pool_beat_valid(d_out.beat_valid),
    .s2_victim_dirty(op_s2.valid && (op_s2.kind == pyl2_pipe_pkg::OPK_VICTIM) &&
                     u_decide.victim_dirty),
    .s2_line_booked(op_s2.line_booked),
    .scrub_queue_valid(scrub_queue_valid),
    .scrub_push_ok(u_scrub.push_ok),
    .scrub_push_id(u_scrub.push_id),
    .scrub_s2(op_s2.valid && (op_s2.kind == pyl2_pipe_pkg::OPK_SCRUB)),
    .scrub_issue(scrub_issue),
    .scrub_way_valid(u_decide.scrub_entry.state != L2_INVALID),
    .scrub_way_locked(mshr.cam_result.set_locked_ways[op_s2.scrub.way] ||
                      u_decide.ahead_ways[op_s2.scrub.way]),
    .scrub_row_wr(row_wr),
    .scrub_out_valid(mshr.out_valid),
    .scrub_enable(cfg_i.scrub_enable),
    .scrub_interval(cfg_i.scrub_interval),
    .scrub_valid(scrub_valid),
    .scrub_due(scrub_sched.due),
    .scrub_take(scrub_take),
    .scrub_set(scrub_pos.set),
    .s0_valid(op_s0.valid),
    .s0_src(op_s0.src),
    .s2_valid(op_s2.valid),
    .s2_src(op_s2.src),
    .work_take(mshr.work_ready),
    .higher_tag_reserve(u_s0.work_reserve.tag),
    .higher_data_reserve(u_s0.work_reserve.data)
);
