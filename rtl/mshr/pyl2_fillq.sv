// Fill queue of one bank: FILLQ lines in flops. A read (AR or writeback-buffer
// forward) starts only with a fill credit, so its first beat always has an entry;
// the entry streams GrantData as beats arrive and writes the line by a FILL pass.
// A DMA read miss's entry sends its beats to the adapter instead and frees without
// a FILL pass. Secondaries joined to the miss are granted S from the entry's D slot
// after the primary, oldest first, each with its own grant-ack entry.

module pyl2_fillq
  import pyl2_pkg::*;
#(
    // FILLQ in the product; fewer only in a reduced-size unit layout
    parameter int unsigned ENTRIES = FILLQ
) (
    input logic  clk_i,
    input logic  rst_ni,
    input bank_t bank_id_i,

    // memory read data, one lane per port
    input  logic       [MEM_PORTS-1:0]                r_valid_i,
    output logic       [MEM_PORTS-1:0]                r_ready_o,
    input  logic       [MEM_PORTS-1:0][MEM_TAG_W-1:0] r_tag_i,
    input  beat_data_t [MEM_PORTS-1:0]                r_data_i,
    input  logic       [MEM_PORTS-1:0]                r_poison_i,
    input  logic       [MEM_PORTS-1:0]                r_error_i,

    // read-after-evict forwarding from the writeback buffer, in beat order
    input  logic       fwd_valid_i,
    output logic       fwd_ready_o,
    input  mshr_id_t   fwd_mshr_i,
    input  beat_data_t fwd_data_i,
    input  logic       fwd_poison_i,

    // fill credits: one per entry neither live nor reserved by a started read
    output logic rd_credit_o,       // a memory read may start this cycle
    input  logic rd_credit_take_i,
    output logic fwd_credit_o,      // a forward may start this cycle (taken first)
    input  logic fwd_credit_take_i,

    // the MSHRs' requests, read at a line's first beat
    input line_t   [MSHRS-1:0] mshr_line_i,
    input way_t    [MSHRS-1:0] mshr_way_i,
    input client_t [MSHRS-1:0] mshr_client_i,
    input source_t [MSHRS-1:0] mshr_source_i,
    input mesi_e   [MSHRS-1:0] mshr_cap_i,
    input logic    [MSHRS-1:0] mshr_grant_i,   // GrantData goes from this entry
    input logic    [MSHRS-1:0] mshr_replay_i,  // the MSHR replays once the fill is written
    input logic    [MSHRS-1:0] mshr_prefetch_i,  // a prefetch: the line is marked prefetched
    input logic    [MSHRS-1:0] mshr_dma_i,     // DMA read: beats to the adapter, no FILL
    input dma_tag_t [MSHRS-1:0] mshr_dma_tag_i,

    // merging: the lead's joined MSHRs, read at its first beat, granted oldest first
    input logic [MSHRS-1:0][MSHRS-1:0] mshr_join_members_i,  // [lead]
    input client_mask_t [MSHRS-1:0] mshr_join_clients_i,  // [lead]
    input logic [MSHRS-1:0][MSHRS-1:0] mshr_older_i,  // [i][j]: i allocated before j
    output logic [MSHRS-1:0] first_beat_o,  // a line's first beat took an entry
    output logic [MSHRS-1:0] join_start_o,  // a joined grant is loaded (frees)

    output logic [MSHRS-1:0] last_beat_o,  // the line's last beat was taken (pulse)
    input  logic [MSHRS-1:0] handoff_i,    // MSHR done with the victim: the entry may write
    output logic [MSHRS-1:0] written_o,    // FILL written and entry freed, for MSHRs that replay

    // grant-ack entry, taken before beat 0 is offered
    output logic        gack_take_o,
    output gack_entry_t gack_entry_o,
    output fill_id_t    gack_fill_o,   // the entry taking it
    input  logic        gack_grant_i,
    input  gack_id_t    gack_id_i,

    // D slots (one per entry)
    output logic       [ENTRIES-1:0]            d_valid_o,
    output d_hdr_t     [ENTRIES-1:0]            d_hdr_o,
    output logic       [ENTRIES-1:0][BEATS-1:0] d_beat_valid_o,
    output beat_data_t [ENTRIES-1:0][BEATS-1:0] d_data_o,
    output logic       [ENTRIES-1:0][BEATS-1:0] d_corrupt_o,
    input  logic       [ENTRIES-1:0]            d_done_i,

    // DMA read beats, one a cycle when granted; the line's last one carries its done
    output logic      dma_rd_valid_o,
    output dma_beat_t dma_rd_o,
    output logic      dma_rd_last_o,
    input  logic      dma_rd_grant_i,

    // FILL work
    output logic       [ENTRIES-1:0] work_ready_o,
    output dir_entry_t [ENTRIES-1:0] dir_o,
    input  logic       [ENTRIES-1:0] work_load_i,   // FILL loaded into the work register
    input  logic                     done_valid_i,  // FILL pass done
    input  fill_id_t                 done_id_i,

    // FILL pass beat reads
    input  fill_id_t   rd_id_i,
    input  beat_t      rd_beat_i,
    output beat_data_t rd_data_o,
    output word_mask_t rd_poison_o,

    // Release(Data) merged into a live entry
    input logic       wr_valid_i,
    input fill_id_t   wr_id_i,
    input beat_t      wr_beat_i,
    input beat_data_t wr_data_i,
    input logic       wr_corrupt_i,
    input logic       rel_valid_i,
    input fill_id_t   rel_id_i,
    input client_t    rel_client_i,
    input logic       rel_dirty_i,

    // lock cam: this cycle's cam line hits these entries (holds their FILL back)
    input  logic  [ENTRIES-1:0] cam_hit_i,
    output logic  [ENTRIES-1:0] live_o,
    output logic  [ENTRIES-1:0] merge_ok_o,   // a Release merges here (FILL not yet written)
    output logic  [ENTRIES-1:0] keeps_way_o,  // the entry holds its victim way (not DMA)
    output line_t [ENTRIES-1:0] line_o,
    output way_t  [ENTRIES-1:0] way_o,

    // one entry freed this cycle (wakes its line)
    output logic     freed_o,
    output line_t    freed_line_o,
    output logic     freed_replay_o,  // its MSHR still holds the line
    output fill_id_t freed_id_o,

    output logic      [MEM_PORTS-1:0] err_valid_o,  // one report per memory lane
    output err_kind_e [MEM_PORTS-1:0] err_kind_o,
    output line_t     [MEM_PORTS-1:0] err_line_o,
    output client_t   [MEM_PORTS-1:0] err_client_o
);
  localparam int unsigned LANES = MEM_PORTS + 1;  // memory ports, then the forward lane
  localparam int unsigned FWD_LANE = MEM_PORTS;
  localparam int unsigned COUNT_W = $clog2(BEATS + 1);
  // A Release that hit an entry in the cam acks by S2+BEATS-1: hold the FILL that long
  localparam int unsigned GUARD_CYCLES = BEATS + 3;
  localparam int unsigned GUARD_W = $clog2(GUARD_CYCLES + 1);
  localparam int unsigned CREDIT_W = $clog2(ENTRIES + 1);

  // entry state
  logic         [ENTRIES-1:0]              live_q;
  logic         [ENTRIES-1:0]              handed_q;
  logic         [ENTRIES-1:0]              loaded_q;
  logic         [ENTRIES-1:0]              written_q;
  logic         [ENTRIES-1:0]              refill_q;
  logic         [ENTRIES-1:0]              rel_hit;
  logic         [ENTRIES-1:0]              gack_held_q;  // the grant in the D slot has its entry
  logic         [ENTRIES-1:0]              gdone_q;  // the D slot's grant is done, next one to load
  logic         [ENTRIES-1:0]              d_done_q;  // every grant of the entry is done
  logic         [ENTRIES-1:0]              dirty_q;
  logic         [ENTRIES-1:0]              grant_q;
  logic         [ENTRIES-1:0]              replay_q;
  logic         [ENTRIES-1:0]              prefetch_q;
  logic         [ENTRIES-1:0]              dma_q;
  logic         [ENTRIES-1:0][  BEATS-1:0] sent_q;  // DMA beats given to the adapter
  dma_tag_t     [ENTRIES-1:0]              dma_tag_q;
  logic         [ENTRIES-1:0][COUNT_W-1:0] beats_q;
  logic         [ENTRIES-1:0][GUARD_W-1:0] guard_q;
  logic         [ENTRIES-1:0][  BEATS-1:0] beat_in_q;
  logic         [ENTRIES-1:0][  BEATS-1:0] poison_q;
  client_mask_t [ENTRIES-1:0]              sharers_q;  // live: granted or to be, minus releases
  logic         [ENTRIES-1:0][  MSHRS-1:0] members_q;  // joined MSHRs not yet granted
  mshr_id_t     [ENTRIES-1:0]              owner_q;
  line_t        [ENTRIES-1:0]              line_q;
  way_t         [ENTRIES-1:0]              way_q;
  client_t      [ENTRIES-1:0]              client_q;  // the D slot's grant
  source_t      [ENTRIES-1:0]              source_q;
  mesi_e        [ENTRIES-1:0]              cap_q;
  mesi_e        [ENTRIES-1:0]              lead_cap_q;  // the primary's cap: S when joined
  gack_id_t     [ENTRIES-1:0]              gack_id_q;
  beat_data_t   [ENTRIES-1:0][  BEATS-1:0] data_q;

  // lanes
  logic         [  LANES-1:0]              lane_valid;
  mshr_id_t     [  LANES-1:0]              lane_tag;
  beat_data_t   [  LANES-1:0]              lane_data;
  logic         [  LANES-1:0]              lane_poison;
  logic         [  LANES-1:0]              lane_error;
  logic         [  LANES-1:0][ENTRIES-1:0] cont_hit;
  logic         [  LANES-1:0]              cont;
  logic         [  LANES-1:0]              got;
  fill_id_t     [  LANES-1:0]              alloc_id;
  logic         [  LANES-1:0]              accept;
  logic         [  LANES-1:0]              lane_last;
  logic         [  LANES-1:0]              lane_prelast;  // the beat leaves one to come
  logic         [ENTRIES-1:0]              last_in;  // the entry's last beat arrives now
  // per MSHR: its fill has all but its last beat in. One read per MSHR is in flight and
  // every beat is taken (credits), so this, read by the R tag, marks the last beat
  // without the entry compares
  logic         [  MSHRS-1:0]              next_last_q;

  always_comb begin
    for (int l = 0; l < MEM_PORTS; l++) begin
      lane_valid[l] = r_valid_i[l];
      lane_tag[l] = mshr_id_t'(r_tag_i[l]);  // {0, MSHR}
      lane_data[l] = r_data_i[l];
      lane_poison[l] = r_poison_i[l] || r_error_i[l];
      lane_error[l] = r_error_i[l];
    end
    lane_valid[FWD_LANE] = fwd_valid_i;
    lane_tag[FWD_LANE] = fwd_mshr_i;
    lane_data[FWD_LANE] = fwd_data_i;
    lane_poison[FWD_LANE] = fwd_poison_i;
    lane_error[FWD_LANE] = 1'b0;
  end

  // A beat continues the receiving entry of its MSHR, or takes a free entry
  always_comb begin
    logic [ENTRIES-1:0] avail;
    avail = ~live_q;
    for (int l = 0; l < LANES; l++) begin
      for (int f = 0; f < ENTRIES; f++) begin
        cont_hit[l][f] = live_q[f] && (beats_q[f] != COUNT_W'(BEATS)) &&
            (owner_q[f] == lane_tag[l]);
      end
      cont[l] = |cont_hit[l];
      got[l] = 1'b0;
      alloc_id[l] = '0;
      if (lane_valid[l] && !cont[l]) begin
        for (int f = ENTRIES - 1; f >= 0; f--) begin
          if (avail[f]) begin
            got[l] = 1'b1;
            alloc_id[l] = fill_id_t'(f);
          end
        end
        if (got[l]) avail[alloc_id[l]] = 1'b0;
      end
      accept[l] = lane_valid[l] && (cont[l] || got[l]);
    end
  end

  always_comb begin
    for (int l = 0; l < MEM_PORTS; l++) r_ready_o[l] = cont[l] || got[l];
    fwd_ready_o  = cont[FWD_LANE] || got[FWD_LANE];
    first_beat_o = '0;
    for (int l = 0; l < LANES; l++) begin
      if (accept[l] && got[l]) first_beat_o[lane_tag[l]] = 1'b1;
    end
  end

  // the beat a lane writes and whether it is the line's last
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_last[l] = 1'b0;
      if (next_last_q[lane_tag[l]]) lane_last[l] = 1'b1;
      lane_prelast[l] = 1'b0;
      for (int f = 0; f < ENTRIES; f++) begin
        if (cont_hit[l][f] && (beats_q[f] == COUNT_W'(BEATS - 2))) lane_prelast[l] = 1'b1;
      end
    end
    last_beat_o = '0;
    last_in = '0;
    for (int l = 0; l < LANES; l++) begin
      // a valid beat is always taken (credits), so no accept here: off the R timing path
      if (lane_valid[l] && lane_last[l]) last_beat_o[lane_tag[l]] = 1'b1;
      for (int f = 0; f < ENTRIES; f++) begin
        if (accept[l] && cont_hit[l][f] && (beats_q[f] == COUNT_W'(BEATS - 1))) last_in[f] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int f = 0; f < ENTRIES; f++) rel_hit[f] = rel_valid_i && (rel_id_i == fill_id_t'(f));
  end

  // grant-ack request: round-robin over entries whose next grant has none yet, so a
  // waiting entry sees at most ENTRIES-1 fill grants before its own (a want holds until granted)
  logic [ENTRIES-1:0] gack_want;
  logic [ENTRIES-1:0] gack_pick_onehot;
  fill_id_t gack_pick;
  assign gack_want = live_q & grant_q & ~gack_held_q & ~gdone_q & ~d_done_q;
  pyl2_rr_arb #(
      .N(ENTRIES)
  ) u_gack_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(gack_want),
      .advance_i(gack_grant_i),
      .grant_o(gack_pick_onehot),
      .grant_index_o(gack_pick)
  );
  assign gack_take_o = |gack_want;
  assign gack_entry_o = '{
          line: line_q[gack_pick],
          way: way_q[gack_pick],
          client: client_q[gack_pick]
      };
  assign gack_fill_o = gack_pick;

  // Next merged grant: one entry a cycle whose grant is done loads its oldest joined
  // MSHR into its D slot; that MSHR then frees
  logic [ENTRIES-1:0] next_want;
  fill_id_t next_pick;
  logic [MSHRS-1:0] next_member;
  mshr_id_t next_mshr;
  always_comb begin
    next_want = live_q & gdone_q;
    next_pick = '0;
    for (int f = ENTRIES - 1; f >= 0; f--) begin
      if (next_want[f]) next_pick = fill_id_t'(f);
    end
    for (int i = 0; i < MSHRS; i++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < MSHRS; j++) begin
        if (members_q[next_pick][j] && mshr_older_i[j][i]) beaten = 1'b1;
      end
      next_member[i] = members_q[next_pick][i] && !beaten;
    end
    next_mshr = '0;
    for (int i = MSHRS - 1; i >= 0; i--) begin
      if (next_member[i]) next_mshr = mshr_id_t'(i);
    end
    join_start_o = '0;
    if (next_want != '0) join_start_o[next_mshr] = 1'b1;
  end

  // DMA beats: round-robin over entries with a beat in and not sent, lowest such beat
  // (beats arrive in order)
  logic [ENTRIES-1:0] dma_want;
  logic [ENTRIES-1:0] dma_pick_onehot;
  fill_id_t dma_pick;
  beat_t dma_beat;
  logic [BEATS-1:0] dma_beat_onehot;

  always_comb begin
    for (int f = 0; f < ENTRIES; f++) begin
      dma_want[f] = live_q[f] && dma_q[f] && ((beat_in_q[f] & ~sent_q[f]) != '0);
    end
  end

  pyl2_rr_arb #(
      .N(ENTRIES)
  ) u_dma_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(dma_want),
      .advance_i(dma_rd_grant_i),
      .grant_o(dma_pick_onehot),
      .grant_index_o(dma_pick)
  );

  always_comb begin
    logic [BEATS-1:0] pending;
    pending  = beat_in_q[dma_pick] & ~sent_q[dma_pick];
    dma_beat = '0;
    for (int k = BEATS - 1; k >= 0; k--) begin
      if (pending[k]) dma_beat = beat_t'(k);
    end
    dma_beat_onehot = BEATS'(1) << dma_beat;
  end

  assign dma_rd_valid_o = (dma_want != '0);
  assign dma_rd_o = '{
          tag: dma_tag_q[dma_pick],
          beat: dma_beat,
          data: data_q[dma_pick][dma_beat],
          error: {WORDS{poison_q[dma_pick][dma_beat]}}
      };
  assign dma_rd_last_o = ((sent_q[dma_pick] | dma_beat_onehot) == '1);

  // freeing: written and its grant (if any) delivered; one per cycle
  logic [ENTRIES-1:0] freeable;
  logic [ENTRIES-1:0] free_onehot;
  fill_id_t free_pick;
  always_comb begin
    // not while a Release that found the entry in the cam may still merge into it
    for (int f = 0; f < ENTRIES; f++) begin
      // a DMA entry frees once its MSHR handed over and every beat went out
      freeable[f] = live_q[f] && (dma_q[f] ? (handed_q[f] && (sent_q[f] == '1)) :
          (written_q[f] && (!grant_q[f] || d_done_q[f]))) &&
          (guard_q[f] == '0) && !cam_hit_i[f] && !rel_hit[f];
    end
    free_pick = '0;
    for (int f = ENTRIES - 1; f >= 0; f--) begin
      if (freeable[f]) free_pick = fill_id_t'(f);
    end
    free_onehot = '0;
    if (freeable != '0) free_onehot[free_pick] = 1'b1;
  end
  assign freed_o = |freeable;
  assign freed_id_o = free_pick;
  assign freed_line_o = line_q[free_pick];
  assign freed_replay_o = replay_q[free_pick];

  // Credits: reads in flight plus live entries never exceed ENTRIES, so memory R is
  // never held off and a partial burst never waits on an entry (design review R13)
  logic [CREDIT_W-1:0] credits_q;

  assign fwd_credit_o = (credits_q != '0);
  assign rd_credit_o  = (credits_q > CREDIT_W'(fwd_credit_take_i));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_q <= CREDIT_W'(ENTRIES);
    end else begin
      credits_q <= credits_q + CREDIT_W'(freed_o) - CREDIT_W'(rd_credit_take_i) -
          CREDIT_W'(fwd_credit_take_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      handed_q <= '0;
      loaded_q <= '0;
      written_q <= '0;
      refill_q <= '0;
      gack_held_q <= '0;
      gdone_q <= '0;
      d_done_q <= '0;
      dirty_q <= '0;
      grant_q <= '0;
      replay_q <= '0;
      prefetch_q <= '0;
      dma_q <= '0;
      sent_q <= '0;
      beats_q <= '0;
      guard_q <= '0;
      beat_in_q <= '0;
      sharers_q <= '0;
      members_q <= '0;
      owner_q <= '0;
      next_last_q <= '0;
    end else begin
      for (int f = 0; f < ENTRIES; f++) begin
        if (free_onehot[f]) live_q[f] <= 1'b0;
        // the MSHR hands off in the cycle of the last beat (or later, when its victim is done)
        if (live_q[f] && !handed_q[f] && handoff_i[owner_q[f]] &&
            ((beats_q[f] == COUNT_W'(BEATS)) || last_in[f])) begin
          handed_q[f] <= 1'b1;
        end
        // A Release merged after the FILL was loaded makes the written line stale
        // (state, sharers): the entry writes it again with the merged data
        if (work_load_i[f]) loaded_q[f] <= 1'b1;
        if (done_valid_i && (done_id_i == fill_id_t'(f))) begin
          if (refill_q[f] || rel_hit[f]) begin
            loaded_q[f] <= 1'b0;
            refill_q[f] <= 1'b0;
          end else begin
            written_q[f] <= 1'b1;
          end
        end else if (rel_hit[f]) begin
          if (written_q[f]) begin
            written_q[f] <= 1'b0;
            loaded_q[f]  <= 1'b0;
          end else if (loaded_q[f]) begin
            refill_q[f] <= 1'b1;
          end
        end
        if (gack_grant_i && gack_pick_onehot[f]) gack_held_q[f] <= 1'b1;
        // grants in order: primary, then each joined MSHR; the last one ends the slot
        if (d_done_i[f]) begin
          if (members_q[f] != '0) gdone_q[f] <= 1'b1;
          else d_done_q[f] <= 1'b1;
        end
        if ((next_want != '0) && (next_pick == fill_id_t'(f))) begin
          gdone_q[f] <= 1'b0;
          gack_held_q[f] <= 1'b0;
          members_q[f][next_mshr] <= 1'b0;
          sharers_q[f][mshr_client_i[next_mshr]] <= 1'b1;  // a grant sets its bit
        end
        if (dma_rd_grant_i && dma_pick_onehot[f]) sent_q[f] <= sent_q[f] | dma_beat_onehot;
        if (cam_hit_i[f]) guard_q[f] <= GUARD_W'(GUARD_CYCLES);
        else if (guard_q[f] != '0) guard_q[f] <= guard_q[f] - 1'b1;
        if (rel_hit[f]) begin
          // a merged Release clears its bit (cleared after any set of the same cycle)
          sharers_q[f][rel_client_i] <= 1'b0;
          if (rel_dirty_i) dirty_q[f] <= 1'b1;
          if (!cam_hit_i[f]) guard_q[f] <= '0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        // BEATS-1 beats in: after a first beat only when BEATS is 2, else after the beat
        // that found BEATS-2 in
        if (accept[l]) next_last_q[lane_tag[l]] <= got[l] ? (BEATS == 2) : lane_prelast[l];
        for (int f = 0; f < ENTRIES; f++) begin
          if (accept[l] && cont_hit[l][f]) begin
            beats_q[f] <= beats_q[f] + 1'b1;
            beat_in_q[f][beats_q[f][BEAT_W-1:0]] <= 1'b1;
          end
        end
        if (accept[l] && got[l]) begin
          live_q[alloc_id[l]] <= 1'b1;
          handed_q[alloc_id[l]] <= 1'b0;
          loaded_q[alloc_id[l]] <= 1'b0;
          written_q[alloc_id[l]] <= 1'b0;
          refill_q[alloc_id[l]] <= 1'b0;
          gack_held_q[alloc_id[l]] <= 1'b0;
          gdone_q[alloc_id[l]] <= 1'b0;
          d_done_q[alloc_id[l]] <= 1'b0;
          dirty_q[alloc_id[l]] <= 1'b0;
          guard_q[alloc_id[l]] <= '0;
          // the requesters are known at the first beat: primary and joined MSHRs
          sharers_q[alloc_id[l]] <= mshr_join_clients_i[lane_tag[l]] |
              (mshr_grant_i[lane_tag[l]] ? (client_mask_t'(1) << mshr_client_i[lane_tag[l]]) : '0);
          members_q[alloc_id[l]] <= mshr_join_members_i[lane_tag[l]];
          grant_q[alloc_id[l]] <= mshr_grant_i[lane_tag[l]];
          replay_q[alloc_id[l]] <= mshr_replay_i[lane_tag[l]];
          prefetch_q[alloc_id[l]] <= mshr_prefetch_i[lane_tag[l]];
          dma_q[alloc_id[l]] <= mshr_dma_i[lane_tag[l]];
          sent_q[alloc_id[l]] <= '0;
          owner_q[alloc_id[l]] <= lane_tag[l];
          beats_q[alloc_id[l]] <= COUNT_W'(1);
          beat_in_q[alloc_id[l]] <= BEATS'(1);
        end
      end
    end
  end

  // payload: meaningful only while live
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < LANES; l++) begin
      for (int f = 0; f < ENTRIES; f++) begin
        if (accept[l] && cont_hit[l][f]) begin
          data_q[f][beats_q[f][BEAT_W-1:0]]   <= lane_data[l];
          poison_q[f][beats_q[f][BEAT_W-1:0]] <= lane_poison[l];
        end
      end
      if (accept[l] && got[l]) begin
        data_q[alloc_id[l]][0] <= lane_data[l];
        poison_q[alloc_id[l]][0] <= lane_poison[l];
        line_q[alloc_id[l]] <= mshr_line_i[lane_tag[l]];
        way_q[alloc_id[l]] <= mshr_way_i[lane_tag[l]];
        client_q[alloc_id[l]] <= mshr_client_i[lane_tag[l]];
        source_q[alloc_id[l]] <= mshr_source_i[lane_tag[l]];
        cap_q[alloc_id[l]] <= mshr_cap_i[lane_tag[l]];
        lead_cap_q[alloc_id[l]] <= mshr_cap_i[lane_tag[l]];
        dma_tag_q[alloc_id[l]] <= mshr_dma_tag_i[lane_tag[l]];
      end
    end
    if (wr_valid_i) begin
      data_q[wr_id_i][wr_beat_i]   <= wr_data_i;
      poison_q[wr_id_i][wr_beat_i] <= wr_corrupt_i;
    end
    if (gack_grant_i) gack_id_q[gack_pick] <= gack_id_i;
    if (next_want != '0) begin
      client_q[next_pick] <= mshr_client_i[next_mshr];
      source_q[next_pick] <= mshr_source_i[next_mshr];
      cap_q[next_pick] <= MESI_S;
    end
  end

  // D slots
  always_comb begin
    for (int f = 0; f < ENTRIES; f++) begin
      d_valid_o[f] = live_q[f] && grant_q[f] && gack_held_q[f] && !gdone_q[f] && !d_done_q[f];
      d_hdr_o[f] = '{
          opcode: D_GRANT_DATA,
          param: cap_q[f],
          client: client_q[f],
          source: source_q[f],
          sink: sink_t'({bank_id_i, gack_id_q[f]}),
          denied: 1'b0
      };
      d_beat_valid_o[f] = beat_in_q[f];
      d_data_o[f] = data_q[f];
      d_corrupt_o[f] = poison_q[f];
    end
  end

  // FILL work: all beats in, handed over, no Release about to merge. A cam hit in
  // the cycle the FILL loads is seen one cycle late; its merge then costs a rewrite.
  always_comb begin
    for (int f = 0; f < ENTRIES; f++) begin
      work_ready_o[f] = live_q[f] && !dma_q[f] && handed_q[f] && !loaded_q[f] && (guard_q[f] == '0);
      dir_o[f] = '{
          tag: tag_of(line_q[f]),
          state: dirty_q[f] ? L2_DIRTY : L2_CLEAN,
          owned: (sharers_q[f] != '0) && ((lead_cap_q[f] == MESI_E) || (lead_cap_q[f] == MESI_M)),
          sharers: sharers_q[f],
          prefetched: prefetch_q[f]
      };
    end
  end

  // Told when the entry frees, not at its FILL: a replay that met the live entry in
  // the cam would park and give up its line lock and way before its own pass
  always_comb begin
    written_o = '0;
    if (freed_o && replay_q[free_pick]) written_o[owner_q[free_pick]] = 1'b1;
  end

  assign rd_data_o = data_q[rd_id_i][rd_beat_i];
  assign rd_poison_o = {WORDS{poison_q[rd_id_i][rd_beat_i]}};

  assign live_o = live_q;
  assign merge_ok_o = live_q & ~written_q & ~dma_q;
  assign keeps_way_o = live_q & ~dma_q;
  assign line_o = line_q;
  assign way_o = way_q;

  // error reports: memory lanes only (forwarded poison was reported when stored)
  always_comb begin
    for (int l = 0; l < MEM_PORTS; l++) begin
      err_valid_o[l]  = accept[l] && lane_poison[l];
      err_kind_o[l]   = lane_error[l] ? ERR_MEM_READ : ERR_POISON_IN;
      err_line_o[l]   = mshr_line_i[lane_tag[l]];
      err_client_o[l] = mshr_client_i[lane_tag[l]];
    end
  end

endmodule
