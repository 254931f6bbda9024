// Bound checker for pyl2_fillq: credits account for every entry, a read starts only with one,
// so memory R and the forward lane are never held off; the per-MSHR last-beat bit matches the
// entry's count; merged grants: one per joined MSHR, S only, the FILL pass's sharers cover them.

module pyl2_fillq_sva
  import pyl2_pkg::*;
#(
    parameter int unsigned LANES = MEM_PORTS + 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [$clog2(FILLQ+1)-1:0] credits,
    input logic [          FILLQ-1:0] live,
    input logic                       rd_credit,
    input logic                       rd_credit_take,
    input logic                       fwd_credit,
    input logic                       fwd_credit_take,
    input logic [          LANES-1:0] first_beat,       // a lane took a new entry
    input logic [      MEM_PORTS-1:0] r_valid,
    input logic [      MEM_PORTS-1:0] r_ready,
    input logic                       fwd_valid,
    input logic                       fwd_ready,

    // last beat: the per-MSHR bit read by the lane's tag, and the entries' counts
    input logic [LANES-1:0]                      lane_valid,
    input logic [LANES-1:0]                      lane_last,
    input logic [LANES-1:0][          FILLQ-1:0] cont_hit,
    input logic [FILLQ-1:0][$clog2(BEATS+1)-1:0] beats,

    // merged grants
    input logic         [FILLQ-1:0]            grant,
    input logic         [FILLQ-1:0][MSHRS-1:0] members,
    input mesi_e        [FILLQ-1:0]            lead_cap,
    input mesi_e        [FILLQ-1:0]            cap,
    input client_t      [FILLQ-1:0]            client,
    input client_mask_t [FILLQ-1:0]            sharers,
    input logic         [FILLQ-1:0]            gdone,
    input logic         [FILLQ-1:0]            d_done,
    input logic         [FILLQ-1:0]            d_done_in,
    input logic         [FILLQ-1:0]            d_valid,
    input logic         [FILLQ-1:0]            free_onehot,
    input logic         [FILLQ-1:0]            work_load,
    input dir_entry_t   [FILLQ-1:0]            dir,
    input logic         [FILLQ-1:0]            rel_hit,
    input client_t                             rel_client,
    input logic         [MSHRS-1:0]            join_start,
    input client_t      [MSHRS-1:0]            mshr_client
);
  localparam int unsigned COUNT_W = $clog2(FILLQ + LANES + 2);

  // reads started whose first beat has not arrived yet
  logic [COUNT_W-1:0] reserved_q;
  logic [COUNT_W-1:0] live_count;
  logic [COUNT_W-1:0] first_count;

  always_comb begin
    live_count = '0;
    for (int f = 0; f < FILLQ; f++) live_count = live_count + COUNT_W'(live[f]);
    first_count = '0;
    for (int l = 0; l < LANES; l++) first_count = first_count + COUNT_W'(first_beat[l]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + COUNT_W'(rd_credit_take) + COUNT_W'(fwd_credit_take) - first_count;
    end
  end

  fill_credits_account_for_every_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (COUNT_W'(credits) + reserved_q + live_count) == COUNT_W'(FILLQ));
  fill_first_beat_was_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_count <= reserved_q);
  rd_credit_taken_only_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_credit_take |-> rd_credit);
  fwd_credit_taken_only_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_credit_take |-> fwd_credit);
  fwd_credit_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_credit_take && fwd_credit_take |-> (credits >= 2));

  // every beat has a place: RREADY never needs to drop (wait-freedom of memory R)
  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_port
    memory_r_never_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid[p] |-> r_ready[p]);
  end
  forward_never_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid |-> fwd_ready);

  // last_beat_o uses lane_last with no entry compare and no accept: it is right while the
  // two rules above and this one hold
  localparam int unsigned BEAT_COUNT_W = $clog2(BEATS + 1);
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic last_by_count;
    always_comb begin
      last_by_count = 1'b0;
      for (int f = 0; f < FILLQ; f++) begin
        if (cont_hit[l][f] && (beats[f] == BEAT_COUNT_W'(BEATS - 1))) last_by_count = 1'b1;
      end
    end
    lane_last_by_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lane_valid[l] |-> (lane_last[l] == last_by_count));
  end

  // ---------------------------------------------------------------------------
  // merged grants
  // ---------------------------------------------------------------------------
  // one grant per joined MSHR: each is a member of one entry and starts once, from it
  logic [MSHRS-1:0] member_any;
  logic member_twice;
  always_comb begin
    member_any   = '0;
    member_twice = 1'b0;
    for (int f = 0; f < FILLQ; f++) begin
      if (live[f]) begin
        if ((member_any & members[f]) != '0) member_twice = 1'b1;
        member_any = member_any | members[f];
      end
    end
  end

  joined_mshr_in_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !member_twice);
  join_start_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(join_start));
  join_start_only_for_a_member :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (join_start == '0) || ((join_start & member_any) == join_start));

  // The sharer image the checker keeps: every requester once its grant is in the D slot
  // or still to come, minus merged Releases of granted ones
  client_mask_t [FILLQ-1:0] granted_q;
  logic [FILLQ-1:0] live_prev_q;
  logic [FILLQ-1:0] live_rise;  // a new entry: its image starts empty
  always_ff @(posedge clk_i) begin
    if (!rst_ni) live_prev_q <= '0;
    else live_prev_q <= live;
  end
  assign live_rise = live & ~live_prev_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      for (int f = 0; f < FILLQ; f++) begin
        if (d_done_in[f]) granted_q[f][client[f]] <= 1'b1;
        if (rel_hit[f]) granted_q[f][rel_client] <= 1'b0;
        if (live_rise[f]) granted_q[f] <= '0;
      end
    end
  end


  for (genvar f = 0; f < FILLQ; f++) begin : g_merge
    client_mask_t to_grant;
    always_comb begin
      to_grant = '0;
      for (int i = 0; i < MSHRS; i++) begin
        if (members[f][i]) to_grant[mshr_client[i]] = 1'b1;
      end
      if (grant[f] && !gdone[f] && !d_done[f]) to_grant[client[f]] = 1'b1;
    end

    // no S grant of a fill beside an E or M grant of that line
    joins_only_under_an_s_lead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     live[f] && (members[f] != '0) |-> grant[f] && (lead_cap[f] == MESI_S));
    s_grant_only_under_an_s_lead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     d_valid[f] && (cap[f] == MESI_S) |-> (lead_cap[f] == MESI_S));
    exclusive_grant_is_the_lead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     d_valid[f] && (cap[f] != MESI_S) |-> (cap[f] == lead_cap[f]) &&
                     (members[f] == '0));
    // an entry frees only once every merged grant is done
    freed_with_no_grant_left :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     free_onehot[f] |-> (members[f] == '0) && !gdone[f]);
    // the FILL pass's sharers cover every requester granted or still to be granted
    fill_sharers_cover_requesters :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     work_load[f] |-> ((dir[f].sharers & (to_grant | granted_q[f])) ==
                                       (to_grant | granted_q[f])));
    live_sharers_cover_requesters :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     live[f] |-> ((sharers[f] & to_grant) == to_grant));
    // owned only for a sole E or M grant
    fill_owned_only_for_a_sole_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     work_load[f] && dir[f].owned |-> $onehot(
        dir[f].sharers
    ) && (lead_cap[f] != MESI_S) && (members[f] == '0));
  end

endmodule

bind pyl2_fillq pyl2_fillq_sva u_fillq_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .credits(credits_q),
    .live(live_q),
    .rd_credit(rd_credit_o),
    .rd_credit_take(rd_credit_take_i),
    .fwd_credit(fwd_credit_o),
    .fwd_credit_take(fwd_credit_take_i),
    .first_beat(accept & got),
    .r_valid(r_valid_i),
    .r_ready(r_ready_o),
    .fwd_valid(fwd_valid_i),
    .fwd_ready(fwd_ready_o),
    .lane_valid(lane_valid),
    .lane_last(lane_last),
    .cont_hit(cont_hit),
    .beats(beats_q),
    .grant(grant_q),
    .members(members_q),
    .lead_cap(lead_cap_q),
    .cap(cap_q),
    .client(client_q),
    .sharers(sharers_q),
    .gdone(gdone_q),
    .d_done(d_done_q),
    .d_done_in(d_done_i),
    .d_valid(d_valid_o),
    .free_onehot(free_onehot),
    .work_load(work_load_i),
    .dir(dir_o),
    .rel_hit(rel_hit),
    .rel_client(rel_client_i),
    .join_start(join_start_o),
    .mshr_client(mshr_client_i)
);
