// Bound checker for pyl2_mshr: one MSHR per line, outcomes, grant-ack
// lifetime, E always sunk, line waiters in arrival order, way claims kept from misses, fill
// grants backed by their entry, no probe against an unacknowledged grant, fill-queue flow
// control, one memory read per line in flight, every joined MSHR owed one grant, and the
// valid/ready rules of B, work and memory.

module pyl2_mshr_sva
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MSHR file
    input line_t     [MSHRS-1:0] mshr_line,
    input line_t     [MSHRS-1:0] mshr_vline,
    input logic      [MSHRS-1:0] mshr_holds,
    input logic      [MSHRS-1:0] mshr_vheld,
    input logic      [MSHRS-1:0] mshr_waits,
    input logic      [MSHRS-1:0] mshr_dma_read,  // a miss of these chooses no way
    input logic      [MSHRS-1:0] mshr_waylock,
    input req_t      [MSHRS-1:0] mshr_req,
    input logic                  can_alloc,
    input mshr_id_t              alloc_id,
    input logic                  alloc_valid,
    input logic                  out_valid,
    input mshr_id_t              out_mshr,
    input outcome_e              out_kind,
    input line_t                 out_line,
    input way_t                  out_way,
    input way_mask_t             out_claim_ways,

    // way claims as the MSHR file keeps them, and its entry states
    input way_mask_t [MSHRS-1:0]      file_claim_ways,
    input logic      [MSHRS-1:0]      file_claim_ordered,
    input logic      [MSHRS-1:0]      file_claim_blocked,
    input logic      [MSHRS-1:0][3:0] file_state,

    // work port
    input logic  work_valid,
    input logic  work_ready,
    input work_t work,

    // grant-ack table
    input logic        [GACK_ENTRIES-1:0] gack_live,
    input gack_entry_t [GACK_ENTRIES-1:0] gack_entry,
    input logic                           gack_avail,
    input logic                           gack_take,
    input way_t                           gack_take_way,
    input logic                           e_valid,
    input client_t                        e_client,
    input gack_id_t                       e_entry,
    input logic                           gack_take_any,  // pipe or fill entry
    input gack_id_t                       gack_take_id,
    input err_rpt_t                       e_err,          // the E error report, a cycle after the E

    // waiter wakeup
    input logic     [MSHRS-1:0] wake,
    input logic     [MSHRS-1:0] park_line,
    input logic     [MSHRS-1:0] set_hit,         // a holder of the MSHR's set freed
    input logic                 alloc_s1_valid,  // an allocation in its S1 cycle
    input mshr_id_t             alloc_s1_id,
    input line_t                alloc_s1_line,   // its request, written at S1's end

    // fill-queue D slots
    input logic   [FILLQ-1:0] fill_d_valid,
    input d_hdr_t [FILLQ-1:0] fill_d_hdr,
    input line_t  [FILLQ-1:0] fill_line,

    // B
    input logic   b_valid,
    input logic   b_ready,
    input b_msg_t b_msg,

    // fill queue and memory
    input logic [FILLQ-1:0] fill_live,
    input logic [MEM_PORTS-1:0] r_valid,
    input logic [MEM_PORTS-1:0] r_ready,
    input logic rd_valid,
    input logic rd_ready,
    input line_t rd_line,
    input logic [MEM_TAG_W-1:0] rd_tag,
    input logic wr_valid,
    input logic wr_ready,
    input line_t wr_line,
    input logic [MEM_TAG_W-1:0] wr_tag,
    input logic w_valid,
    input logic w_ready,
    input beat_data_t w_data,
    input logic w_last,

    // merging
    input logic [MSHRS-1:0] last_beat,
    input logic [MSHRS-1:0] joined,  // waits for its merged grant
    input logic [MSHRS-1:0] lead,
    input logic [MSHRS-1:0][MSHRS-1:0] join_members,  // [lead]
    input logic [FILLQ-1:0][MSHRS-1:0] fill_members
);
  // ---------------------------------------------------------------------------
  // one MSHR per line: no two holders of one line, request or victim
  // ---------------------------------------------------------------------------
  logic two_holders;
  always_comb begin
    two_holders = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = 0; j < MSHRS; j++) begin
        if (i != j) begin
          if (mshr_holds[i] && mshr_holds[j] && (mshr_line[i] == mshr_line[j])) two_holders = 1'b1;
          if (mshr_vheld[i] && mshr_holds[j] && (mshr_vline[i] == mshr_line[j])) two_holders = 1'b1;
        end
      end
    end
  end

  one_mshr_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !two_holders);

  // nor two MSHRs evicting one victim line
  logic two_evictors;
  always_comb begin
    two_evictors = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (mshr_vheld[i] && mshr_vheld[j] && (mshr_vline[i] == mshr_vline[j])) two_evictors = 1'b1;
      end
    end
  end

  one_evictor_per_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !two_evictors);

  // ---------------------------------------------------------------------------
  // every reservation and every replay gets exactly one outcome
  // ---------------------------------------------------------------------------
  logic [MSHRS-1:0] awaiting_q;
  logic replay_taken;
  assign replay_taken = work_valid && work_ready && (work.kind == WORK_REPLAY);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awaiting_q <= '0;
    end else begin
      if (out_valid) awaiting_q[out_mshr] <= 1'b0;
      if (alloc_valid) awaiting_q[alloc_id] <= 1'b1;
      if (replay_taken) awaiting_q[work.mshr] <= 1'b1;
    end
  end

  outcome_for_an_op_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> awaiting_q[out_mshr]);
  alloc_only_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> can_alloc);
  alloc_not_an_mshr_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> !awaiting_q[alloc_id]);
  replay_not_already_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_taken |-> !awaiting_q[work.mshr]);

  // ---------------------------------------------------------------------------
  // grant-ack entries: taken only when offered, freed only by their E
  // ---------------------------------------------------------------------------
  gack_take_only_when_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gack_take |-> gack_avail);

  gack_taken_only_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gack_take_any |-> !gack_live[gack_take_id]);

  // an entry ends only by an E of its own client, and that E always ends it
  for (genvar g = 0; g < GACK_ENTRIES; g++) begin : g_gack
    logic own_e;
    assign own_e = e_valid && (32'(e_entry) == g) && (e_client == gack_entry[g].client);

    gack_freed_only_by_e :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     gack_live[g] && !own_e |=> gack_live[g]);
    gack_freed_by_its_e :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     gack_live[g] && own_e |=> !gack_live[g]);
  end

  // E is always sunk (the interface has no ready): it ends the sender's live entry, or
  // it is logged as a protocol error in the next cycle
  logic e_own_live;
  assign e_own_live = e_valid && (32'(e_entry) < GACK_ENTRIES) && gack_live[e_entry] &&
      (gack_entry[e_entry].client == e_client);

  e_always_sunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e_valid |=> ($past(
      e_own_live
  ) && !gack_live[$past(
      e_entry
  )]) || (e_err.valid && (e_err.kind == ERR_PROTOCOL) && (e_err.client == $past(
      e_client
  ))));

  // ---------------------------------------------------------------------------
  // line waiters are served in arrival order: a waiter parked on a line wakes only
  // when no waiter of that line that arrived there before it stays parked. An MSHR
  // arrives at a line with the outcome that makes it a holder or waiter of the line,
  // and keeps that arrival over later outcomes that keep it there; allocation and
  // any other outcome take it out of line. Arrival is kept here as a cycle count.
  // ---------------------------------------------------------------------------
  longint unsigned now;
  longint unsigned arrival[MSHRS];
  logic [MSHRS-1:0] in_line;
  line_t in_line_of[MSHRS];
  logic out_in_line;

  assign out_in_line = (out_kind == OUT_PARK) || (out_kind == OUT_PARK_SET) ||
      (out_kind == OUT_RETRY) || (out_kind == OUT_PROBE) || (out_kind == OUT_MISS) ||
      (out_kind == OUT_CMO_WB) || (out_kind == OUT_DMA_WRITE);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now <= 0;
      in_line <= '0;
    end else begin
      now <= now + 1;
      if (out_valid) begin
        if (out_in_line) begin
          if (!(in_line[out_mshr] && (in_line_of[out_mshr] == out_line))) arrival[out_mshr] <= now;
          in_line[out_mshr] <= 1'b1;
          in_line_of[out_mshr] <= out_line;
        end else if (!((out_kind == OUT_RELINE) && (in_line_of[out_mshr] == out_line))) begin
          in_line[out_mshr] <= 1'b0;  // a relined op on the same line stays first among its waiters
        end
      end
      if (alloc_valid) in_line[alloc_id] <= 1'b0;
    end
  end

  logic wake_overtakes;
  always_comb begin
    wake_overtakes = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = 0; j < MSHRS; j++) begin
        if ((i != j) && wake[i] && park_line[i] && park_line[j] && !wake[j] &&
            (mshr_line[j] == mshr_line[i]) && in_line[i] && in_line[j] &&
            (arrival[j] < arrival[i])) begin
          wake_overtakes = 1'b1;
        end
      end
    end
  end

  // every parked line waiter has arrived at its line
  parked_waiter_in_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (park_line & ~in_line) == '0);

  line_waiters_in_arrival_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wake_overtakes);

  // ---------------------------------------------------------------------------
  // way claims, kept here from the outcomes: a set waiter (OUT_PARK_SET) claims the ways of its
  // outcome from the misses that arrive after it, a parked set/way operation its way from every
  // miss, each until its MSHR's next outcome. A miss that chooses a way (not a DMA read) takes
  // no way claimed against it; arrival as above (a miss that keeps its place keeps its arrival)
  // ---------------------------------------------------------------------------
  way_mask_t claim_q[MSHRS];
  logic [MSHRS-1:0] claim_ordered_q;  // a set waiter's: only against misses behind it
  logic [MSHRS-1:0] parked_q;  // its last outcome parked it (on the set, or on its way's line)

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < MSHRS; i++) claim_q[i] <= '0;
      claim_ordered_q <= '0;
      parked_q <= '0;
    end else begin
      if (out_valid) begin
        claim_q[out_mshr] <= out_claim_ways;
        claim_ordered_q[out_mshr] <= (out_kind == OUT_PARK_SET);
        parked_q[out_mshr] <= (out_kind == OUT_PARK_SET) || (out_kind == OUT_PARK_WAY) ||
            (out_kind == OUT_PARK);
      end
      if (alloc_valid) begin
        claim_q[alloc_id] <= '0;
        claim_ordered_q[alloc_id] <= 1'b0;
        parked_q[alloc_id] <= 1'b0;
      end
    end
  end

  logic miss_chooses_way;
  logic miss_keeps_place;
  logic miss_in_claim;
  logic claim_in_set;  // some other MSHR of the miss's set claims a way
  logic [MSHRS-1:0] in_miss_set;
  way_mask_t claimed_against;  // ways claimed against the outcome's op
  assign miss_chooses_way = out_valid && (out_kind == OUT_MISS) && !mshr_dma_read[out_mshr];
  assign miss_keeps_place = in_line[out_mshr] && (in_line_of[out_mshr] == out_line);

  always_comb begin
    claim_in_set = 1'b0;
    claimed_against = '0;
    for (int i = 0; i < MSHRS; i++) begin
      in_miss_set[i] = (mshr_id_t'(i) != out_mshr) && (set_of(mshr_line[i]) == set_of(out_line));
      if (in_miss_set[i] && (claim_q[i] != '0)) claim_in_set = 1'b1;
      if (in_miss_set[i] && (!claim_ordered_q[i] || !miss_keeps_place || !in_line[i] ||
                             (arrival[i] < arrival[out_mshr])))
        claimed_against = claimed_against | claim_q[i];
    end
    miss_in_claim = claimed_against[out_way];
  end

  miss_takes_no_claimed_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_chooses_way |-> !miss_in_claim);

  // An acquire or atomic hit that takes a new hold on its way (probes, a retry, a grant-ack
  // entry) does so on no way claimed against it; a replay that holds its way already is free to
  logic op_is_a_side;
  logic hit_takes_hold;
  way_t hold_way;
  assign op_is_a_side = (mshr_req[out_mshr].kind == REQ_ACQUIRE_S) ||
      (mshr_req[out_mshr].kind == REQ_ACQUIRE_M) || (mshr_req[out_mshr].kind == REQ_ATOMIC);
  assign hit_takes_hold = out_valid && op_is_a_side && !mshr_holds[out_mshr] &&
      !mshr_waylock[out_mshr] && (gack_take || (out_kind == OUT_PROBE) || (out_kind == OUT_RETRY));
  assign hold_way = gack_take ? gack_take_way : out_way;

  hit_holds_no_claimed_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hit_takes_hold |-> !claimed_against[hold_way]);

  miss_beside_a_claim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) miss_chooses_way && claim_in_set);

  // the file's claim state: a claim lives only from a park to the MSHR's next outcome (parked,
  // woken or replaying), as that outcome gave it; an ordered claim is a set waiter's, and only a
  // set waiter is blocked by a claim
  localparam logic [3:0] M_PIPE = 4'd1;  // encodings of pyl2_mshr_file
  localparam logic [3:0] M_PARK_SET = 4'd3;
  localparam logic [3:0] M_READY = 4'd5;

  for (genvar i = 0; i < MSHRS; i++) begin : g_claim
    logic parked_state;
    assign parked_state = (file_state[i] == M_PARK_SET) || (file_state[i] == M_READY) ||
        (file_state[i] == M_PIPE);

    claim_only_after_a_park :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (file_claim_ways[i] != '0) |-> parked_q[i] && parked_state);
    claim_as_its_outcome_gave :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (file_claim_ways[i] == claim_q[i]) && (file_claim_ordered[i] == claim_ordered_q[i]));
    ordered_claim_of_a_set_waiter :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        file_claim_ordered[i] |-> mshr_waits[i] && parked_state);
    blocked_only_as_a_set_waiter :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        file_claim_blocked[i] |-> file_claim_ordered[i]);
  end

  // A free flagged for an allocation in its S1 cycle, from the incoming request's line (the
  // wake unit's line bypass); the second where the entry's old line is of another set
  logic alloc_s1_flagged;
  logic alloc_s1_set_moved;
  set_t alloc_s1_old_set;
  set_t alloc_s1_new_set;
  assign alloc_s1_flagged   = alloc_s1_valid && set_hit[alloc_s1_id];
  assign alloc_s1_old_set   = set_of(mshr_line[alloc_s1_id]);
  assign alloc_s1_new_set   = set_of(alloc_s1_line);
  assign alloc_s1_set_moved = (alloc_s1_old_set != alloc_s1_new_set);

  alloc_s1_set_free :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_s1_flagged);

  alloc_s1_set_free_bypassed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) alloc_s1_flagged && alloc_s1_set_moved);

  // a fill's grant is offered only with its grant-ack entry live for that client
  // and line (E can come only after the last beat, which ends the slot)
  for (genvar f = 0; f < FILLQ; f++) begin : g_fill_grant
    gack_id_t entry;
    logic grant;
    assign entry = fill_d_hdr[f].sink[GACK_ID_W-1:0];
    assign grant = fill_d_valid[f] && !fill_d_hdr[f].denied &&
        ((fill_d_hdr[f].opcode == D_GRANT_DATA) || (fill_d_hdr[f].opcode == D_GRANT));

    fill_grant_holds_its_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     grant |-> gack_live[entry] && (gack_entry[entry].client == fill_d_hdr[f].client)
                               && (gack_entry[entry].line == fill_line[f]));
  end

  // ---------------------------------------------------------------------------
  // no probe of line L to client X while X has an unacknowledged grant of L
  // ---------------------------------------------------------------------------
  logic probe_meets_grant;
  always_comb begin
    probe_meets_grant = 1'b0;
    for (int g = 0; g < GACK_ENTRIES; g++) begin
      if (gack_live[g] && (gack_entry[g].line == b_msg.line) &&
          b_msg.targets[gack_entry[g].client]) begin
        probe_meets_grant = 1'b1;
      end
    end
  end

  no_probe_against_open_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> !probe_meets_grant);
  probe_has_targets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid |-> (b_msg.targets != '0));

  // ---------------------------------------------------------------------------
  // fill queue: memory is held off only while no entry is free for a first beat
  // ---------------------------------------------------------------------------
  logic [$clog2(FILLQ+1)-1:0] fill_free_count;
  always_comb begin
    fill_free_count = '0;
    for (int f = 0; f < FILLQ; f++)
    fill_free_count = fill_free_count + {{($clog2(FILLQ + 1) - 1) {1'b0}}, !fill_live[f]};
  end

  r_lane0_held_only_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid[0] && !r_ready[0] |-> (fill_free_count == '0));
  for (genvar p = 1; p < MEM_PORTS; p++) begin : g_lane
    r_lane_held_only_when_short :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     r_valid[p] && !r_ready[p] |-> (fill_free_count <= 1));
  end

  // ---------------------------------------------------------------------------
  // valid/ready rules
  // ---------------------------------------------------------------------------
  pyl2_handshake_sva #(
      .WIDTH($bits(b_msg_t))
  ) u_b_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (b_valid),
      .ready  (b_ready),
      .payload(b_msg)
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

  pyl2_handshake_sva #(
      .WIDTH(LINE_W + MEM_TAG_W)
  ) u_rd_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (rd_valid),
      .ready  (rd_ready),
      .payload({rd_line, rd_tag})
  );

  pyl2_handshake_sva #(
      .WIDTH(LINE_W + MEM_TAG_W)
  ) u_wr_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (wr_valid),
      .ready  (wr_ready),
      .payload({wr_line, wr_tag})
  );

  pyl2_handshake_sva #(
      .WIDTH(DATA_BITS + 1)
  ) u_w_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (w_valid),
      .ready  (w_ready),
      .payload({w_data, w_last})
  );

  // ---------------------------------------------------------------------------
  // merging: one memory read per line in flight (from AR to the last R beat), and
  // every joined MSHR owed its grant by exactly one lead or one fill entry
  // ---------------------------------------------------------------------------
  logic  [MSHRS-1:0] reading_q;
  line_t [MSHRS-1:0] reading_line_q;
  logic              read_of_line_in_flight;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reading_q <= '0;
    end else begin
      reading_q <= reading_q & ~last_beat;
      if (rd_valid && rd_ready) reading_q[mshr_id_t'(rd_tag)] <= 1'b1;
    end
  end
  always_ff @(posedge clk_i) begin
    if (rd_valid && rd_ready) reading_line_q[mshr_id_t'(rd_tag)] <= rd_line;
  end

  always_comb begin
    read_of_line_in_flight = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      if (reading_q[i] && !last_beat[i] && (reading_line_q[i] == rd_line)) begin
        read_of_line_in_flight = 1'b1;
      end
    end
  end

  one_memory_read_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid && rd_ready |-> !read_of_line_in_flight);

  for (genvar i = 0; i < MSHRS; i++) begin : g_joined
    logic [MSHRS+FILLQ-1:0] owed_by;
    always_comb begin
      for (int m = 0; m < MSHRS; m++) owed_by[m] = lead[m] && join_members[m][i];
      for (int f = 0; f < FILLQ; f++) owed_by[MSHRS+f] = fill_live[f] && fill_members[f][i];
    end
    joined_mshr_owed_one_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) joined[i] |-> $onehot(owed_by));
    only_joined_mshrs_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !joined[i] |-> (owed_by == '0));
  end

  // reads carry {0, MSHR}, writebacks {0, entry}, DMA write misses {1, MSHR}
  read_tag_is_an_mshr :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid |-> !rd_tag[MEM_TAG_W-1] && (32'(rd_tag) < MSHRS));
  write_tag_is_an_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_valid |-> (wr_tag[MEM_TAG_W-1] ? (32'(wr_tag[MEM_TAG_W-2:0]) < MSHRS) :
                                 (32'(wr_tag) < WB_ENTRIES)));

endmodule

bind pyl2_mshr pyl2_mshr_sva u_mshr_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mshr_line(mshr_line),
    .mshr_vline(mshr_vline),
    .mshr_holds(mshr_holds),
    .mshr_vheld(mshr_vheld),
    .mshr_waits(mshr_waits),
    .mshr_dma_read(mshr_dma_read),
    .mshr_waylock(mshr_waylock),
    .mshr_req(mshr_req),
    .can_alloc(pipe.can_alloc),
    .alloc_id(pipe.alloc_id),
    .alloc_valid(pipe.alloc_valid),
    .out_valid(pipe.out_valid),
    .out_mshr(pipe.outcome.mshr),
    .out_kind(pipe.outcome.kind),
    .out_line(pipe.outcome.line),
    .out_way(pipe.outcome.way),
    .out_claim_ways(pipe.outcome.claim_ways),
    .file_claim_ways(claim_ways),
    .file_claim_ordered(claim_ordered),
    .file_claim_blocked(claim_blocked),
    .file_state(u_file.state_q),
    .work_valid(pipe.work_valid),
    .work_ready(pipe.work_ready),
    .work(pipe.work),
    .gack_live(gack_live),
    .gack_entry(gack_entry),
    .gack_avail(pipe.gack_avail),
    .gack_take(pipe.gack_take),
    .gack_take_way(pipe.gack_entry.way),
    .e_valid(e_in.valid),
    .e_client(e_in.client),
    .e_entry(e_in.entry),
    .gack_take_any(u_gack.take),
    .gack_take_id(u_gack.free_id_q),
    .e_err(err_o[0]),
    .wake(wake),
    .park_line(park_line),
    .set_hit(set_hit),
    .alloc_s1_valid(alloc_s1_valid),
    .alloc_s1_id(alloc_s1_id),
    .alloc_s1_line(pipe.alloc_req.line),
    .fill_d_valid(fill_d.valid),
    .fill_d_hdr(fill_d.hdr),
    .fill_line(fill_line),
    .b_valid(b_out.valid),
    .b_ready(b_out.ready),
    .b_msg(b_out.msg),
    .fill_live(fill_live),
    .r_valid(mem.r_valid),
    .r_ready(mem.r_ready),
    .rd_valid(mem.rd_valid),
    .rd_ready(mem.rd_ready),
    .rd_line(mem.rd_line),
    .rd_tag(mem.rd_tag),
    .wr_valid(mem.wr_valid),
    .wr_ready(mem.wr_ready),
    .wr_line(mem.wr_line),
    .wr_tag(mem.wr_tag),
    .w_valid(mem.w_valid),
    .w_ready(mem.w_ready),
    .w_data(mem.w_data),
    .w_last(mem.w_last),
    .last_beat(last_beat),
    .joined(u_file.joined_q),
    .lead(u_file.lead_o),
    .join_members(join_members),
    .fill_members(u_fillq.members_q)
);
