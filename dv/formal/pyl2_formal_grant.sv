// Formal harness for grant delivery: the fill queue, grant-ack table, D pool and D lanes of one
// bank (RTL), driven by memory, MSHR, pipe and client models that act within bounds. Every grant
// of a fill entry and every opened pool slot reaches its client within a bound.

module pyl2_formal_grant
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
#(
    // environment bounds: each is the most cycles a model leaves a pending step undone
    parameter int unsigned BEAT_WAIT = 2,  // memory or forward: the next beat of a started read
    parameter int unsigned HANDOFF_WAIT = 4,  // MSHR handoff after the line's last beat
    parameter int unsigned LOAD_WAIT = 2,  // work register loads a ready FILL pass
    parameter int unsigned POOL_BEAT_WAIT = 4,  // pipe writes a pool slot's next beat (S5)
    parameter int unsigned ASK_WAIT = 2,  // a client's D return asks at least this often
    parameter int unsigned E_WAIT = 2,  // E after the grant's last beat
    parameter int unsigned DMA_WAIT = 2,  // DMA adapter takes an offered beat
    // cover: a fill entry waits this long for a grant-ack entry (nothing is held for it: the
    // grant-ack table's turns and the fill queue's round robin bound the wait)
    parameter int unsigned STARVE_WAIT = 3,
    parameter int unsigned REL_MAX = 2,  // Releases merged into one entry
    parameter int unsigned CAM_MAX = 2,  // cam hits on one entry
    // the guarantees
    parameter int unsigned FILL_BOUND = 100,  // every grant of an entry done, from its first beat
    parameter int unsigned FREE_BOUND = 126,  // the entry freed, from its first beat
    parameter int unsigned POOL_BOUND = 60,  // a pool slot's done, from its open
    // the invariants below (each proved by task lemmas) as assumptions, for the bound proofs
    parameter bit ASSUME_LEMMAS = 1'b0,
    // the bounds checked: [0] fill grants, [1] fill freed, [2] pool slots (none in task lemmas)
    parameter logic [2:0] CHECK_BOUNDS = 3'b111,
    parameter bit CHECK_SAFETY = 1'b1,  // off where task lemmas has proved them: one bound alone
    // the invariants that make pool_done_in_bound inductive with every wait 1 (task pool_ind)
    parameter bit POOL_INVARIANTS = 1'b0,
    parameter bit ASSUME_POOL_INVARIANTS = 1'b0,  // the same, proved there, as assumptions
    // the invariants that make fill_grants_in_bound inductive with every wait 1 (task
    // fill_ind; ages then need 10 bits)
    parameter bit FILL_INVARIANTS = 1'b0,
    parameter int unsigned AGE_W = 7,
    // retry waiters: free input and the woken ones' replays modelled (the table keeps a free
    // entry for each), or none (the fill bounds of the tasks without them)
    parameter bit RETRY_REPLAY = 1'b1,
    // a woken replay books its S0 pool slot, passed over fewer than this many cycles with a
    // free slot; its S2 outcome comes two cycles after the booking
    parameter int unsigned REPLAY_WAIT = 2,
    // a fill entry's wait counted in cycles with a free entry beyond the kept ones (task
    // wait_ind; the bound of pyl2_gack_sva)
    parameter bit WAIT_INVARIANTS = 1'b0
) (
    input logic clk_i,

    // memory and writeback-buffer forward: read starts and beat choices
    input logic                           rd_go,
    input mshr_id_t                       rd_mshr,
    input logic                           rd_port,
    input logic                           fwd_go,
    input mshr_id_t                       fwd_mshr,
    input logic     [MEM_PORTS-1:0]       r_go,
    input mshr_id_t [MEM_PORTS-1:0]       r_pick,
    input logic                           fwd_beat_go,
    input mshr_id_t                       fwd_pick,

    // the MSHRs' requests, read by the fill queue at the first beat
    input line_t        [MSHRS-1:0]            mshr_line,
    input way_t         [MSHRS-1:0]            mshr_way,
    input client_t      [MSHRS-1:0]            mshr_client,
    input source_t      [MSHRS-1:0]            mshr_source,
    input mesi_e        [MSHRS-1:0]            mshr_cap,
    input logic         [MSHRS-1:0]            mshr_grant,
    input logic         [MSHRS-1:0]            mshr_replay,
    input logic         [MSHRS-1:0]            mshr_prefetch,
    input logic         [MSHRS-1:0]            mshr_dma,
    input dma_tag_t     [MSHRS-1:0]            mshr_dma_tag,
    input logic         [MSHRS-1:0][MSHRS-1:0] mshr_join_members,
    input client_mask_t [MSHRS-1:0]            mshr_join_clients,
    input logic         [MSHRS-1:0][MSHRS-1:0] mshr_older,
    input logic         [MSHRS-1:0]            hand_go,

    // FILL passes, Releases merged into entries, cam hits, DMA beats
    input logic     load_go,
    input fill_id_t load_pick,
    input logic     rel_go,
    input fill_id_t rel_pick,
    input client_t  rel_client,
    input logic     rel_dirty,
    input logic     cam_go,
    input fill_id_t cam_pick,
    input logic     dma_go,

    // pipe: S0 booking, S2 open (header, grant-ack entry) or release, S5 beats
    input logic        book_go,
    input logic        open_use,
    input d_opcode_e   open_opcode,
    input mesi_e       open_param,
    input client_t     open_client,
    input source_t     open_source,
    input line_t       open_line,
    input way_t        open_way,
    input logic        pool_beat_go,

    // clients: D return asks, E
    input logic     [CLIENTS-1:0] ask_go,
    input logic                   e_go,
    input gack_id_t               e_pick,

    // MSHR file: some MSHR waits for a grant-ack entry; a woken one's replay books now
    input logic retry_wait,
    input logic replay_go
);
  // waits count to 3 (every wait bound above is at most 4), ages to 2^AGE_W - 1
  localparam int unsigned WAIT_W = 2;
  typedef logic [WAIT_W-1:0] cnt_t;
  typedef logic [AGE_W-1:0] age_t;
  localparam int unsigned PORT_W = (MEM_PORTS > 1) ? $clog2(MEM_PORTS) : 1;

  function automatic cnt_t bump(input cnt_t count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  function automatic age_t older_by_one(input age_t age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  function automatic logic [BEATS-1:0] beats_in(input logic [BEAT_W:0] count);
    logic [BEATS-1:0] mask;
    for (int k = 0; k < BEATS; k++) mask[k] = (32'(count) > k);
    return mask;
  endfunction

  function automatic logic is_grant(input d_opcode_e opcode);
    return (opcode == D_GRANT_DATA) || (opcode == D_GRANT);
  endfunction

  // reset low in the first cycle only
  logic out_of_reset_q = 1'b0;
  logic rst_ni;
  always_ff @(posedge clk_i) out_of_reset_q <= 1'b1;
  assign rst_ni = out_of_reset_q;
  logic settled_q = 1'b0;  // a cycle past reset: registers set from their reset values
  always_ff @(posedge clk_i) settled_q <= out_of_reset_q;

  // ---------------------------------------------------------------------------
  // RTL: fill queue, grant-ack table, D pool, D lanes, as pyl2_mshr, pyl2_pipe, pyl2_bank
  // and pyl2_top connect them
  // ---------------------------------------------------------------------------
  logic       [MEM_PORTS-1:0]                r_valid;
  logic       [MEM_PORTS-1:0]                r_ready;
  logic       [MEM_PORTS-1:0][MEM_TAG_W-1:0] r_tag;
  logic                                      fwd_valid;
  logic                                      fwd_ready;
  mshr_id_t                                  fwd_tag;
  logic                                      rd_credit;
  logic                                      rd_credit_take;
  logic                                      fwd_credit;
  logic                                      fwd_credit_take;
  logic       [    MSHRS-1:0]                first_beat;
  logic       [    MSHRS-1:0]                join_start;
  logic       [    MSHRS-1:0]                last_beat;
  logic       [    MSHRS-1:0]                handoff;
  logic       [    MSHRS-1:0]                written;
  logic                                      fill_gack_take;
  gack_entry_t                               fill_gack_entry;
  fill_id_t                                  fill_gack_fill;
  logic                                      fill_gack_grant;
  logic                                      dma_rd_valid;
  dma_beat_t                                 dma_rd;
  logic                                      dma_rd_last;
  logic                                      dma_rd_grant;
  logic       [    FILLQ-1:0]                work_ready;
  dir_entry_t [    FILLQ-1:0]                fill_dir;
  logic       [    FILLQ-1:0]                work_load;
  logic                                      done_valid;
  fill_id_t                                  done_id;
  logic                                      rel_valid;
  logic       [    FILLQ-1:0]                cam_hit;
  logic       [    FILLQ-1:0]                fill_live;
  logic       [    FILLQ-1:0]                merge_ok;
  logic       [    FILLQ-1:0]                keeps_way;
  line_t      [    FILLQ-1:0]                fill_line;
  way_t       [    FILLQ-1:0]                fill_way;
  logic                                      fill_freed;
  line_t                                     fill_freed_line;
  logic                                      fill_freed_replay;
  fill_id_t                                  fill_freed_id;
  logic       [MEM_PORTS-1:0]                fill_err_valid;
  err_kind_e  [MEM_PORTS-1:0]                fill_err_kind;
  line_t      [MEM_PORTS-1:0]                fill_err_line;
  client_t    [MEM_PORTS-1:0]                fill_err_client;
  beat_data_t                                fill_rd_data;
  word_mask_t                                fill_rd_poison;

  logic                                      gack_avail;
  gack_id_t                                  gack_free_id;
  logic                                      pipe_take;
  gack_entry_t                               pipe_entry;
  logic                                      e_valid;
  client_t                                   e_client;
  gack_id_t                                  e_entry;
  logic       [GACK_ENTRIES-1:0]             gack_live;
  gack_entry_t [GACK_ENTRIES-1:0]            gack_entry;
  logic                                      gack_unchain_open;
  logic                                      gack_freed;
  line_t                                     gack_freed_line;
  logic                                      gack_freed_chained;
  logic                                      gack_err_valid;
  client_t                                   gack_err_client;
  logic                                      retry_wake;
  localparam int unsigned WOKEN_W = $clog2(MSHRS + 1);
  logic       [WOKEN_W-1:0]                  woken_q;  // woken waiters' replays not yet booked
  logic                                      cam_due;  // the S1 op is a woken waiter's replay
  logic [1:0] replay_stage_q;  // the op in S1, S2 is a woken replay
  cnt_t replay_wait_q;  // cycles with a free pool slot that no waiting replay booked
  logic replay_waits;  // some woken replay is not yet booked
  logic replay_late;
  logic replay_book;
  logic replay_s2;
  logic s2_due_last_q;  // the table's s2_due_q last cycle: still kept in its answer now

  pyl2_dslot_if #(.SLOTS(DPOOL)) pool_d ();
  pyl2_dslot_if #(.SLOTS(FILLQ)) fill_d ();
  pyl2_dslot_if #(.SLOTS(DSLOTS)) d_bus ();
  pyl2_dlane_if lanes ();

  pyl2_fillq u_fillq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_id_i('0),
      .r_valid_i(r_valid),
      .r_ready_o(r_ready),
      .r_tag_i(r_tag),
      .r_data_i('0),
      .r_poison_i('0),
      .r_error_i('0),
      .fwd_valid_i(fwd_valid),
      .fwd_ready_o(fwd_ready),
      .fwd_mshr_i(fwd_tag),
      .fwd_data_i('0),
      .fwd_poison_i(1'b0),
      .rd_credit_o(rd_credit),
      .rd_credit_take_i(rd_credit_take),
      .fwd_credit_o(fwd_credit),
      .fwd_credit_take_i(fwd_credit_take),
      .mshr_line_i(mshr_line),
      .mshr_way_i(mshr_way),
      .mshr_client_i(mshr_client),
      .mshr_source_i(mshr_source),
      .mshr_cap_i(mshr_cap),
      .mshr_grant_i(mshr_grant),
      .mshr_replay_i(mshr_replay),
      .mshr_prefetch_i(mshr_prefetch),
      .mshr_dma_i(mshr_dma),
      .mshr_dma_tag_i(mshr_dma_tag),
      .mshr_join_members_i(mshr_join_members),
      .mshr_join_clients_i(mshr_join_clients),
      .mshr_older_i(mshr_older),
      .first_beat_o(first_beat),
      .join_start_o(join_start),
      .last_beat_o(last_beat),
      .handoff_i(handoff),
      .written_o(written),
      .gack_take_o(fill_gack_take),
      .gack_entry_o(fill_gack_entry),
      .gack_fill_o(fill_gack_fill),
      .gack_grant_i(fill_gack_grant),
      .gack_id_i(gack_free_id),
      .d_valid_o(fill_d.valid),
      .d_hdr_o(fill_d.hdr),
      .d_beat_valid_o(fill_d.beat_valid),
      .d_data_o(fill_d.data),
      .d_corrupt_o(fill_d.corrupt),
      .d_done_i(fill_d.done),
      .dma_rd_valid_o(dma_rd_valid),
      .dma_rd_o(dma_rd),
      .dma_rd_last_o(dma_rd_last),
      .dma_rd_grant_i(dma_rd_grant),
      .work_ready_o(work_ready),
      .dir_o(fill_dir),
      .work_load_i(work_load),
      .done_valid_i(done_valid),
      .done_id_i(done_id),
      .rd_id_i('0),
      .rd_beat_i('0),
      .rd_data_o(fill_rd_data),
      .rd_poison_o(fill_rd_poison),
      .wr_valid_i(1'b0),
      .wr_id_i('0),
      .wr_beat_i('0),
      .wr_data_i('0),
      .wr_corrupt_i(1'b0),
      .rel_valid_i(rel_valid),
      .rel_id_i(rel_pick),
      .rel_client_i(rel_client),
      .rel_dirty_i(rel_dirty),
      .cam_hit_i(cam_hit),
      .live_o(fill_live),
      .merge_ok_o(merge_ok),
      .keeps_way_o(keeps_way),
      .line_o(fill_line),
      .way_o(fill_way),
      .freed_o(fill_freed),
      .freed_line_o(fill_freed_line),
      .freed_replay_o(fill_freed_replay),
      .freed_id_o(fill_freed_id),
      .err_valid_o(fill_err_valid),
      .err_kind_o(fill_err_kind),
      .err_line_o(fill_err_line),
      .err_client_o(fill_err_client)
  );

  pyl2_gack u_gack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .avail_o(gack_avail),
      .free_id_o(gack_free_id),
      .pipe_take_i(pipe_take),
      .pipe_entry_i(pipe_entry),
      .fill_take_i(fill_gack_take),
      .fill_entry_i(fill_gack_entry),
      .fill_id_i(fill_gack_fill),
      .fill_grant_o(fill_gack_grant),
      .retry_wait_i(RETRY_REPLAY && retry_wait),
      .cam_due_i(cam_due),
      .retry_wake_o(retry_wake),
      .e_valid_i(e_valid),
      .e_client_i(e_client),
      .e_entry_i(e_entry),
      .live_o(gack_live),
      .entry_o(gack_entry),
      .unchain_valid_i(fill_freed),
      .unchain_fill_i(fill_freed_id),
      .unchain_open_o(gack_unchain_open),
      .freed_o(gack_freed),
      .freed_line_o(gack_freed_line),
      .freed_chained_o(gack_freed_chained),
      .err_valid_o(gack_err_valid),
      .err_client_o(gack_err_client)
  );

  logic       pool_avail;
  dpool_id_t  pool_book_id;
  logic       pool_book;
  logic       pool_open;
  dpool_id_t  pool_open_id;
  d_hdr_t     pool_open_hdr;
  logic       pool_open_dataless;
  logic       pool_release;
  logic       pool_beat;
  dpool_id_t  pool_beat_id;
  beat_t      pool_beat_idx;
  logic [DPOOL-1:0] pool_booked;

  pyl2_pipe_dpool u_dpool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_out(pool_d),
      .avail_o(pool_avail),
      .book_id_o(pool_book_id),
      .book_i(pool_book),
      .open_i(pool_open),
      .open_id_i(pool_open_id),
      .open_hdr_i(pool_open_hdr),
      .open_dataless_i(pool_open_dataless),
      .release_i(pool_release),
      .release_id_i(pool_open_id),
      .beat_i(pool_beat),
      .beat_id_i(pool_beat_id),
      .beat_idx_i(pool_beat_idx),
      .beat_data_i('0),
      .beat_corrupt_i(1'b0),
      .booked_o(pool_booked)
  );

  // D slots: pipe pool below, fill queue above (pyl2_bank)
  assign d_bus.valid = {fill_d.valid, pool_d.valid};
  assign d_bus.hdr = {fill_d.hdr, pool_d.hdr};
  assign d_bus.beat_valid = {fill_d.beat_valid, pool_d.beat_valid};
  assign d_bus.data = {fill_d.data, pool_d.data};
  assign d_bus.corrupt = {fill_d.corrupt, pool_d.corrupt};
  assign pool_d.done = d_bus.done[DPOOL-1:0];
  assign fill_d.done = d_bus.done[DSLOTS-1:DPOOL];

  pyl2_d_lanes u_lanes (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slots(d_bus),
      .lanes(lanes)
  );

  // ---------------------------------------------------------------------------
  // Memory and forward: a read starts with a fill credit for an MSHR without one in flight;
  // its BEATS beats come in order on its lane, each within BEAT_WAIT cycles
  // ---------------------------------------------------------------------------
  logic     [MSHRS-1:0]             busy_q;  // read started, MSHR not free again yet
  logic     [MSHRS-1:0]             rd_q;  // beats to come
  logic     [MSHRS-1:0]             rd_fwd_q;  // on the forward lane
  logic     [MSHRS-1:0][PORT_W-1:0] rd_port_q;
  logic     [MSHRS-1:0][BEAT_W:0]   rd_beats_q;  // beats delivered
  cnt_t     [MSHRS-1:0]             rd_wait_q;  // cycles since the start or the last beat
  logic     [MSHRS-1:0]             lined_q;  // last beat in, not handed off
  cnt_t     [MSHRS-1:0]             hand_wait_q;
  logic     [MSHRS-1:0]             replay_q;  // handed off, waits for its fill to be written
  logic     [MSHRS-1:0]             replays_q;  // recorded at the first beat
  logic     [MSHRS-1:0]             joined_q;  // joined to a lead's fill, not yet loaded
  logic     [MSHRS-1:0]             joined_next;

  logic fill_waited;  // a fill entry has waited STARVE_WAIT cycles for a grant-ack entry
  logic rd_start;
  logic fwd_start;
  logic [MSHRS-1:0] can_start;
  logic [MSHRS-1:0] beat_now;  // a beat of this MSHR's read is delivered this cycle
  logic [MSHRS-1:0] last_now;
  logic [MSHRS-1:0] rd_late;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      can_start[m] = !busy_q[m] && !joined_next[m];  // joined now: it never reads
      rd_late[m] = rd_q[m] && (32'(rd_wait_q[m]) + 1 >= BEAT_WAIT);
    end
    fwd_start = rst_ni && fwd_go && fwd_credit && can_start[fwd_mshr];
    rd_start = rst_ni && rd_go && rd_credit && can_start[rd_mshr] &&
        !(fwd_start && (fwd_mshr == rd_mshr));
  end
  assign fwd_credit_take = fwd_start;
  assign rd_credit_take = rd_start;

  // each lane: the lowest late read on it, else the free pick if it has a beat to come
  always_comb begin
    logic [MSHRS-1:0] on_lane;
    logic found;
    beat_now = '0;
    for (int p = 0; p < MEM_PORTS; p++) begin
      r_valid[p] = 1'b0;
      r_tag[p] = '0;
      found = 1'b0;
      for (int m = 0; m < MSHRS; m++) begin
        on_lane[m] = rd_q[m] && !rd_fwd_q[m] && (32'(rd_port_q[m]) == p);
      end
      for (int m = MSHRS - 1; m >= 0; m--) begin
        if (on_lane[m] && rd_late[m]) begin
          found = 1'b1;
          r_tag[p] = MEM_TAG_W'(m);
        end
      end
      // a late burst already begun goes first (with waits of 1, bursts do not interleave)
      for (int m = MSHRS - 1; m >= 0; m--) begin
        if (on_lane[m] && rd_late[m] && rd_beats_q[m] != '0) r_tag[p] = MEM_TAG_W'(m);
      end
      if (!found && r_go[p] && on_lane[r_pick[p]]) begin
        found = 1'b1;
        r_tag[p] = MEM_TAG_W'(r_pick[p]);
      end
      r_valid[p] = rst_ni && found;
      if (r_valid[p]) beat_now[mshr_id_t'(r_tag[p])] = 1'b1;
    end
    fwd_valid = 1'b0;
    fwd_tag = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (rd_q[m] && rd_fwd_q[m] && rd_late[m]) begin
        fwd_valid = 1'b1;
        fwd_tag = mshr_id_t'(m);
      end
    end
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (rd_q[m] && rd_fwd_q[m] && rd_late[m] && rd_beats_q[m] != '0) fwd_tag = mshr_id_t'(m);
    end
    if (!fwd_valid && fwd_beat_go && rd_q[fwd_pick] && rd_fwd_q[fwd_pick]) begin
      fwd_valid = 1'b1;
      fwd_tag = fwd_pick;
    end
    fwd_valid = fwd_valid && rst_ni;
    if (fwd_valid) beat_now[fwd_tag] = 1'b1;
    for (int m = 0; m < MSHRS; m++) begin
      last_now[m] = beat_now[m] && (32'(rd_beats_q[m]) + 1 == BEATS);
    end
  end

  // handoff: in the cycle of the last beat or later, within HANDOFF_WAIT
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      handoff[m] = rst_ni && (lined_q[m] || last_now[m]) &&
          (hand_go[m] || (32'(hand_wait_q[m]) + 1 >= HANDOFF_WAIT));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= '0;
      rd_q <= '0;
      rd_fwd_q <= '0;
      rd_port_q <= '0;
      rd_beats_q <= '0;
      rd_wait_q <= '0;
      lined_q <= '0;
      hand_wait_q <= '0;
      replay_q <= '0;
      replays_q <= '0;
      joined_q <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if ((rd_start && rd_mshr == mshr_id_t'(m)) || (fwd_start && fwd_mshr == mshr_id_t'(m)))
        begin
          busy_q[m] <= 1'b1;
          rd_q[m] <= 1'b1;
          rd_fwd_q[m] <= fwd_start && (fwd_mshr == mshr_id_t'(m));
          rd_port_q[m] <= PORT_W'(rd_port);
          rd_beats_q[m] <= '0;
          rd_wait_q[m] <= '0;
        end else if (beat_now[m]) begin
          rd_beats_q[m] <= rd_beats_q[m] + 1'b1;
          rd_wait_q[m] <= '0;
          if (last_now[m]) rd_q[m] <= 1'b0;
        end else if (rd_q[m]) begin
          rd_wait_q[m] <= bump(rd_wait_q[m]);
        end
        if (first_beat[m]) replays_q[m] <= mshr_replay[m];
        if (handoff[m]) begin
          lined_q[m] <= 1'b0;
          hand_wait_q[m] <= '0;
          if (replays_q[m]) replay_q[m] <= 1'b1;
          else busy_q[m] <= 1'b0;
        end else if (last_now[m]) begin
          lined_q[m] <= 1'b1;
          hand_wait_q[m] <= '0;
        end else if (lined_q[m]) begin
          hand_wait_q[m] <= bump(hand_wait_q[m]);
        end
        if (replay_q[m] && written[m]) begin
          replay_q[m] <= 1'b0;
          busy_q[m] <= 1'b0;
        end
      end
      joined_q <= joined_next;
    end
  end

  // joined MSHRs: named by their lead's fill at its first beat, free once their grant loads
  always_comb begin
    joined_next = joined_q;
    for (int m = 0; m < MSHRS; m++) begin
      if (first_beat[m]) joined_next = joined_next | mshr_join_members[m];
    end
    joined_next = joined_next & ~join_start;
  end

  // the MSHRs' fields: as pyl2_mshr_file gives them (a lead that grants S may have joined
  // MSHRs, never itself, never one with a read or another join; a DMA read grants nothing;
  // an MSHR replays exactly when it does not free at handoff; the age order is strict)
  always_comb begin
    if (rst_ni) begin
      for (int m = 0; m < MSHRS; m++) begin
        assume (!(mshr_dma[m] && (mshr_grant[m] || mshr_prefetch[m])));
        assume (!(mshr_grant[m] && mshr_prefetch[m]));
        assume (mshr_replay[m] == !(mshr_grant[m] || mshr_prefetch[m] || mshr_dma[m]));
        if (!mshr_grant[m] || (mshr_cap[m] != MESI_S)) assume (mshr_join_members[m] == '0);
        assume (!mshr_join_members[m][m]);
        assume ((mshr_join_members[m] & (busy_q | joined_q)) == '0);
        assume (!mshr_older[m][m]);
        for (int j = 0; j < MSHRS; j++) begin
          if (j != m) assume (mshr_older[m][j] != mshr_older[j][m]);
        end
      end
      // one lead's members at a time
      for (int m = 0; m < MSHRS; m++) begin
        for (int j = 0; j < MSHRS; j++) begin
          if (m != j && first_beat[m] && first_beat[j])
            assume ((mshr_join_members[m] & mshr_join_members[j]) == '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FILL passes: a ready entry is loaded within LOAD_WAIT (the lowest late one first, one a
  // cycle) and its pass is done two cycles later at S2; Releases and cam hits, bounded per
  // entry, on live entries only
  // ---------------------------------------------------------------------------
  cnt_t [FILLQ-1:0] load_wait_q;
  logic [1:0] pass_valid_q;
  fill_id_t [1:0] pass_id_q;
  logic [FILLQ-1:0][1:0] rel_count_q;
  logic [FILLQ-1:0][1:0] cam_count_q;
  logic [FILLQ-1:0] live_seen_q;  // the entry was live last cycle (a new life resets counts)

  always_comb begin
    logic found;
    work_load = '0;
    found = 1'b0;
    for (int f = FILLQ - 1; f >= 0; f--) begin
      if (work_ready[f] && (32'(load_wait_q[f]) + 1 >= LOAD_WAIT)) begin
        found = 1'b1;
        work_load = '0;
        work_load[f] = 1'b1;
      end
    end
    if (!found && load_go && work_ready[load_pick]) work_load[load_pick] = 1'b1;
    if (!rst_ni) work_load = '0;
    rel_valid = rst_ni && rel_go && merge_ok[rel_pick] && (32'(rel_count_q[rel_pick]) < REL_MAX);
    cam_hit = '0;
    if (rst_ni && cam_go && fill_live[cam_pick] && (32'(cam_count_q[cam_pick]) < CAM_MAX))
      cam_hit[cam_pick] = 1'b1;
  end
  assign done_valid = pass_valid_q[1];
  assign done_id = pass_id_q[1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_wait_q <= '0;
      pass_valid_q <= '0;
      pass_id_q <= '0;
      rel_count_q <= '0;
      cam_count_q <= '0;
      live_seen_q <= '0;
    end else begin
      pass_valid_q <= {pass_valid_q[0], work_load != '0};
      pass_id_q[1] <= pass_id_q[0];
      for (int f = 0; f < FILLQ; f++) begin
        if (work_load[f]) pass_id_q[0] <= fill_id_t'(f);
        load_wait_q[f] <= (work_ready[f] && !work_load[f]) ? bump(load_wait_q[f]) : '0;
        live_seen_q[f] <= fill_live[f];
        if (!fill_live[f]) begin
          rel_count_q[f] <= '0;
          cam_count_q[f] <= '0;
        end else begin
          if (rel_valid && rel_pick == fill_id_t'(f)) rel_count_q[f] <= rel_count_q[f] + 1'b1;
          if (cam_hit[f]) cam_count_q[f] <= cam_count_q[f] + 1'b1;
        end
      end
    end
  end

  // DMA adapter: takes an offered beat within DMA_WAIT
  cnt_t dma_wait_q;
  assign dma_rd_grant = rst_ni && dma_rd_valid && (dma_go || (32'(dma_wait_q) + 1 >= DMA_WAIT));
  always_ff @(posedge clk_i) begin
    if (!rst_ni) dma_wait_q <= '0;
    else dma_wait_q <= (dma_rd_valid && !dma_rd_grant) ? bump(dma_wait_q) : '0;
  end

  // ---------------------------------------------------------------------------
  // Pipe: a slot booked at S0 is opened or released at S2, two cycles later; a grant takes its
  // grant-ack entry in the same cycle (a clean hit with none retries instead); a slot with data
  // gets its beats in order, one a cycle over the pool, each within POOL_BEAT_WAIT
  // ---------------------------------------------------------------------------
  logic [1:0] book_valid_q;
  dpool_id_t [1:0] book_id_q;
  logic open_grant;
  logic [DPOOL-1:0] pool_open_q;  // opened with data to come
  logic [DPOOL-1:0][BEAT_W:0] pool_need_q;  // beats of the message
  logic [DPOOL-1:0][BEAT_W:0] pool_next_q;  // beats written
  cnt_t [DPOOL-1:0] pool_wait_q;

  assign pool_book = rst_ni && pool_avail && (book_go || replay_late);
  assign open_grant = is_grant(open_opcode);
  assign pool_open = book_valid_q[1] && open_use && (!open_grant || gack_avail);
  assign pool_release = book_valid_q[1] && !pool_open;
  assign pool_open_id = book_id_q[1];
  assign pool_open_dataless = (open_opcode == D_GRANT) || (open_opcode == D_RELEASE_ACK);
  assign pipe_take = pool_open && open_grant;
  assign pipe_entry = '{line: open_line, way: open_way, client: open_client};
  always_comb begin
    pool_open_hdr = '{
        opcode: open_opcode,
        param: open_param,
        client: open_client,
        source: open_source,
        sink: sink_t'(gack_free_id),
        denied: 1'b0
    };
  end

  // slots waiting for beats, in open order: the head gets its beats, within POOL_BEAT_WAIT
  localparam int unsigned PQ_W = $clog2(DPOOL + 1);
  dpool_id_t [DPOOL-1:0] pq_id_q;
  logic [PQ_W-1:0] pq_count_q;
  logic pq_push;
  logic pq_pop;

  always_comb begin
    pool_beat_id = pq_id_q[0];
    pool_beat = rst_ni && (pq_count_q != '0) &&
        (pool_beat_go || (32'(pool_wait_q[pq_id_q[0]]) + 1 >= POOL_BEAT_WAIT));
    pool_beat_idx = beat_t'(pool_next_q[pool_beat_id]);
    pq_pop = pool_beat && (pool_next_q[pool_beat_id] + 1'b1 == pool_need_q[pool_beat_id]);
    pq_push = pool_open && !pool_open_dataless;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pq_id_q <= '0;
      pq_count_q <= '0;
    end else begin
      automatic dpool_id_t [DPOOL-1:0] ids = pq_id_q;
      automatic logic [PQ_W-1:0] count = pq_count_q;
      if (pq_pop) begin
        for (int k = 0; k < DPOOL - 1; k++) ids[k] = ids[k+1];
        count = count - 1'b1;
      end
      if (pq_push) begin
        ids[count] = pool_open_id;
        count = count + 1'b1;
      end
      pq_id_q <= ids;
      pq_count_q <= count;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      book_valid_q <= '0;
      book_id_q <= '0;
      pool_open_q <= '0;
      pool_need_q <= '0;
      pool_next_q <= '0;
      pool_wait_q <= '0;
    end else begin
      book_valid_q <= {book_valid_q[0], pool_book};
      book_id_q <= {book_id_q[0], pool_book_id};
      for (int s = 0; s < DPOOL; s++) begin
        if (pool_open && pool_open_id == dpool_id_t'(s)) begin
          pool_open_q[s] <= !pool_open_dataless;
          pool_need_q[s] <= (BEAT_W + 1)'(d_beats(open_opcode));
          pool_next_q[s] <= '0;
          pool_wait_q[s] <= '0;
        end else if (pool_beat && pool_beat_id == dpool_id_t'(s)) begin
          pool_next_q[s] <= pool_next_q[s] + 1'b1;
          pool_wait_q[s] <= '0;
          if (pool_next_q[s] + 1'b1 == pool_need_q[s]) pool_open_q[s] <= 1'b0;
        end else if (pool_open_q[s]) begin
          pool_wait_q[s] <= bump(pool_wait_q[s]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MSHR file and work register: retry waiters are free input. A wake (retry_wake_o) takes
  // the first waiter out of M_RETRY (only a wake does) and makes its replay due from the next
  // cycle (retry_woken). Woken replays book a pool slot at S0 as every acquire does, one a
  // cycle, passed over fewer than REPLAY_WAIT cycles with a free slot; a replay is the S1 op
  // (cam_due) the cycle before its S2, where it ends as any op of the pipe model does (a grant
  // takes an entry if gack_avail), and that outcome ends its keep
  // ---------------------------------------------------------------------------
  assign replay_waits = (woken_q != '0);
  assign replay_late = replay_waits && (32'(replay_wait_q) + 1 >= REPLAY_WAIT);
  assign replay_book = pool_book && replay_waits && (replay_go || replay_late);
  assign replay_s2 = book_valid_q[1] && replay_stage_q[1];
  assign cam_due = book_valid_q[0] && replay_stage_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      woken_q <= '0;
      replay_stage_q <= '0;
      replay_wait_q <= '0;
    end else begin
      woken_q <= woken_q + WOKEN_W'(retry_wake) - WOKEN_W'(replay_book);
      replay_stage_q <= {replay_stage_q[0], replay_book};
      if (!replay_waits || replay_book) replay_wait_q <= '0;
      else if (pool_avail) replay_wait_q <= bump(replay_wait_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Clients: each D return asks at least once in ASK_WAIT cycles; a grant's E comes within
  // E_WAIT of its last beat, to the sink in its header, one E a cycle, the lowest late first
  // ---------------------------------------------------------------------------
  cnt_t [CLIENTS-1:0] ask_wait_q;
  logic [GACK_ENTRIES-1:0] owed_q;
  client_t [GACK_ENTRIES-1:0] owed_client_q;
  cnt_t [GACK_ENTRIES-1:0] owed_wait_q;
  logic [GACK_ENTRIES-1:0] owed_new;
  client_t [GACK_ENTRIES-1:0] owed_new_client;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      lanes.ask[c] = rst_ni && (ask_go[c] || (32'(ask_wait_q[c]) + 1 >= ASK_WAIT));
    end
  end

  always_comb begin
    logic found;
    found = 1'b0;
    e_entry = '0;
    for (int g = GACK_ENTRIES - 1; g >= 0; g--) begin
      if (owed_q[g] && (32'(owed_wait_q[g]) + 1 >= E_WAIT)) begin
        found = 1'b1;
        e_entry = gack_id_t'(g);
      end
    end
    if (!found && e_go && (32'(e_pick) < GACK_ENTRIES) && owed_q[e_pick]) begin
      found = 1'b1;
      e_entry = e_pick;
    end
    e_valid = rst_ni && found;
    e_client = owed_client_q[e_entry];
  end

  always_comb begin
    owed_new = '0;
    owed_new_client = '0;
    for (int s = 0; s < DSLOTS; s++) begin
      if (d_bus.done[s] && is_grant(d_bus.hdr[s].opcode)) begin
        owed_new[gack_id_t'(d_bus.hdr[s].sink)] = 1'b1;
        owed_new_client[gack_id_t'(d_bus.hdr[s].sink)] = d_bus.hdr[s].client;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ask_wait_q <= '0;
      owed_q <= '0;
      owed_client_q <= '0;
      owed_wait_q <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) ask_wait_q[c] <= lanes.ask[c] ? '0 : bump(ask_wait_q[c]);
      for (int g = 0; g < GACK_ENTRIES; g++) begin
        if (owed_new[g]) begin
          owed_q[g] <= 1'b1;
          owed_client_q[g] <= owed_new_client[g];
          owed_wait_q[g] <= '0;
        end else if (e_valid && e_entry == gack_id_t'(g)) begin
          owed_q[g] <= 1'b0;
        end else if (owed_q[g]) begin
          owed_wait_q[g] <= bump(owed_wait_q[g]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A fill entry's wait for a grant-ack entry (cover, and an invariant of fill_ind)
  // ---------------------------------------------------------------------------
  cnt_t [FILLQ-1:0] gack_wait_q;
  always_comb begin
    fill_waited = 1'b0;
    for (int f = 0; f < FILLQ; f++) begin
      if (u_fillq.gack_want[f] && 32'(gack_wait_q[f]) >= STARVE_WAIT) fill_waited = 1'b1;
    end
  end
  always_ff @(posedge clk_i) begin
    if (!rst_ni) gack_wait_q <= '0;
    else begin
      for (int f = 0; f < FILLQ; f++) begin
        gack_wait_q[f] <= (u_fillq.gack_want[f] && !(fill_gack_grant && fill_gack_fill == fill_id_t'(f))) ?
            bump(gack_wait_q[f]) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Guarantees
  // ---------------------------------------------------------------------------
  age_t [FILLQ-1:0] fill_age_q;  // cycles since the entry's first beat
  age_t [DPOOL-1:0] pool_age_q;  // cycles since the slot opened

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fill_age_q <= '0;
      pool_age_q <= '0;
    end else begin
      for (int f = 0; f < FILLQ; f++) fill_age_q[f] <= fill_live[f] ? older_by_one(fill_age_q[f]) : '0;
      for (int s = 0; s < DPOOL; s++) begin
        pool_age_q[s] <= (u_dpool.state[s] == 2'd2) ? older_by_one(pool_age_q[s]) : '0;
      end
    end
  end

  logic pool_waited_long;  // cover: a pool slot done 8 or more cycles after its open
  always_comb begin
    pool_waited_long = 1'b0;
    for (int t = 0; t < DPOOL; t++) begin
      if (d_bus.done[t] && pool_age_q[t] >= age_t'(8)) pool_waited_long = 1'b1;
    end
  end

  logic [FILLQ-1:0] fill_grant_late;
  logic [FILLQ-1:0] fill_free_late;
  logic [DPOOL-1:0] pool_late;
  logic [DSLOTS-1:0] grant_sink_bad;
  always_comb begin
    for (int f = 0; f < FILLQ; f++) begin
      fill_grant_late[f] = fill_live[f] && u_fillq.grant_q[f] && !u_fillq.d_done_q[f] &&
          (32'(fill_age_q[f]) >= FILL_BOUND);
      fill_free_late[f] = fill_live[f] && (32'(fill_age_q[f]) >= FREE_BOUND);
    end
    for (int s = 0; s < DPOOL; s++) begin
      pool_late[s] = (u_dpool.state[s] == 2'd2) && (32'(pool_age_q[s]) >= POOL_BOUND);
    end
    // a grant's last beat: its sink names a live grant-ack entry of its client with no E owed
    for (int s = 0; s < DSLOTS; s++) begin
      automatic gack_id_t g = gack_id_t'(d_bus.hdr[s].sink);
      grant_sink_bad[s] = d_bus.done[s] && is_grant(d_bus.hdr[s].opcode) &&
          ((32'(g) >= GACK_ENTRIES) || !gack_live[g] || owed_q[g] ||
           (gack_entry[g].client != d_bus.hdr[s].client));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants: the state of the RTL against the models' records. Proved by k-induction
  // (task lemmas); assumed by the bound proofs, which then need not learn them
  // ---------------------------------------------------------------------------
  localparam logic [1:0] SLOT_BOOKED = 2'd1;
  localparam logic [1:0] SLOT_OPEN = 2'd2;
  localparam int unsigned COUNT_W = $clog2(FILLQ + MSHRS + 1);

  logic credits_match;
  logic [MSHRS-1:0] read_matches;  // a read with beats in has one receiving entry
  logic [FILLQ-1:0] entry_matches;  // a receiving entry's read is in flight
  logic [MSHRS-1:0] handoff_matches;
  logic [GACK_ENTRIES-1:0] gack_matches;  // a live grant-ack entry has one grant: open or owed
  logic [DPOOL-1:0] pool_matches;
  logic [CLIENTS-1:0] lane_matches;
  logic joins_match;
  logic order_strict;
  logic pool_queue_ok;  // the slots waiting for beats are the queue's, only its head begun
  logic [FILLQ-1:0] in_pass;  // a FILL pass of the entry is between its load and its S2

  always_comb begin
    for (int f = 0; f < FILLQ; f++) begin
      in_pass[f] = (pass_valid_q[0] && pass_id_q[0] == fill_id_t'(f)) ||
          (pass_valid_q[1] && pass_id_q[1] == fill_id_t'(f));
    end
  end

  always_comb begin
    automatic logic [COUNT_W-1:0] used = '0;
    for (int f = 0; f < FILLQ; f++) used = used + COUNT_W'(fill_live[f]);
    for (int m = 0; m < MSHRS; m++) used = used + COUNT_W'(rd_q[m] && rd_beats_q[m] == '0);
    credits_match = (COUNT_W'(u_fillq.credits_q) + used == COUNT_W'(FILLQ));

    for (int m = 0; m < MSHRS; m++) begin
      automatic int unsigned receiving = 0;
      automatic int unsigned unhanded = 0;
      for (int f = 0; f < FILLQ; f++) begin
        if (fill_live[f] && u_fillq.owner_q[f] == mshr_id_t'(m) &&
            32'(u_fillq.beats_q[f]) != BEATS)
          receiving++;
        if (fill_live[f] && u_fillq.owner_q[f] == mshr_id_t'(m) && !u_fillq.handed_q[f])
          unhanded++;
      end
      read_matches[m] = (receiving == ((rd_q[m] && rd_beats_q[m] != '0) ? 1 : 0)) &&
          (u_fillq.next_last_q[m] == (rd_q[m] && 32'(rd_beats_q[m]) == BEATS - 1)) &&
          (!rd_q[m] || 32'(rd_beats_q[m]) < BEATS) && (!rd_q[m] || busy_q[m]) &&
          !(rd_q[m] && (lined_q[m] || replay_q[m])) && !(lined_q[m] && replay_q[m]) &&
          (busy_q[m] == (rd_q[m] || lined_q[m] || replay_q[m])) && !(busy_q[m] && joined_q[m]);
      // the MSHR's entry is handed off once: before it, the MSHR waits with its line in
      handoff_matches[m] = (unhanded == ((lined_q[m] || (rd_q[m] && rd_beats_q[m] != '0)) ? 1 : 0));
    end

    for (int f = 0; f < FILLQ; f++) begin
      automatic mshr_id_t o = u_fillq.owner_q[f];
      entry_matches[f] = !fill_live[f] || (
          (u_fillq.beats_q[f] != '0) &&
          ((32'(u_fillq.beats_q[f]) == BEATS) ||
           (rd_q[o] && rd_beats_q[o] == (BEAT_W + 1)'(u_fillq.beats_q[f]))) &&
          (!u_fillq.handed_q[f] || 32'(u_fillq.beats_q[f]) == BEATS) &&
          (u_fillq.handed_q[f] || busy_q[o]) &&
          (!u_fillq.dma_q[f] || !u_fillq.grant_q[f]) &&
          (!u_fillq.d_done_q[f] || u_fillq.grant_q[f]) &&
          (!u_fillq.gack_held_q[f] || u_fillq.grant_q[f]) &&
          (!u_fillq.gdone_q[f] || (u_fillq.members_q[f] != '0 && !u_fillq.d_done_q[f])) &&
          (!u_fillq.d_done_q[f] || u_fillq.members_q[f] == '0) &&
          ((u_fillq.members_q[f] & ~joined_q) == '0) &&
          ((u_fillq.members_q[f] == '0) || (u_fillq.grant_q[f] && !u_fillq.d_done_q[f])) &&
          (u_fillq.beat_in_q[f] == beats_in(u_fillq.beats_q[f])) &&
          (u_fillq.written_q[f] == 1'b0 || u_fillq.handed_q[f]) &&
          (u_fillq.loaded_q[f] == 1'b0 || u_fillq.handed_q[f]) &&
          (!u_fillq.refill_q[f] || u_fillq.loaded_q[f]) &&
          (!u_fillq.written_q[f] || u_fillq.loaded_q[f]) &&
          // a FILL pass in flight is the loaded, unwritten entry's, one at a time
          ((u_fillq.loaded_q[f] && !u_fillq.written_q[f]) == in_pass[f]) &&
          !u_fillq.dma_q[f] || (fill_live[f] && u_fillq.dma_q[f] && !u_fillq.loaded_q[f] &&
          !in_pass[f] && u_fillq.beats_q[f] != '0 && !u_fillq.grant_q[f] &&
          !u_fillq.gack_held_q[f] && !u_fillq.gdone_q[f] && !u_fillq.d_done_q[f] &&
          (u_fillq.members_q[f] == '0) && !u_fillq.written_q[f] &&
          (!u_fillq.handed_q[f] || 32'(u_fillq.beats_q[f]) == BEATS) &&
          ((u_fillq.sent_q[f] & ~u_fillq.beat_in_q[f]) == '0) &&
          (u_fillq.beat_in_q[f] == beats_in(u_fillq.beats_q[f])) &&
          (u_fillq.handed_q[f] || busy_q[o]) &&
          ((32'(u_fillq.beats_q[f]) == BEATS) ||
           (rd_q[o] && rd_beats_q[o] == (BEAT_W + 1)'(u_fillq.beats_q[f])))));
      if (!fill_live[f] && in_pass[f]) entry_matches[f] = 1'b0;
    end
    if (pass_valid_q[0] && pass_valid_q[1] && pass_id_q[0] == pass_id_q[1]) entry_matches = '0;

    joins_match = 1'b1;
    for (int m = 0; m < MSHRS; m++) begin
      automatic int unsigned named = 0;
      for (int f = 0; f < FILLQ; f++) begin
        if (fill_live[f] && u_fillq.members_q[f][m]) named++;
      end
      if (named != (joined_q[m] ? 1 : 0)) joins_match = 1'b0;
    end

    for (int g = 0; g < GACK_ENTRIES; g++) begin
      automatic int unsigned holders = 0;
      automatic logic client_ok = 1'b1;
      for (int s = 0; s < DPOOL; s++) begin
        if (u_dpool.state[s] == SLOT_OPEN && is_grant(u_dpool.hdr[s].opcode) &&
            gack_id_t'(u_dpool.hdr[s].sink) == gack_id_t'(g)) begin
          holders++;
          if (u_dpool.hdr[s].client != u_gack.entry_q[g].client) client_ok = 1'b0;
        end
      end
      for (int f = 0; f < FILLQ; f++) begin
        if (fill_live[f] && u_fillq.gack_held_q[f] && !u_fillq.gdone_q[f] &&
            !u_fillq.d_done_q[f] && u_fillq.gack_id_q[f] == gack_id_t'(g)) begin
          holders++;
          if (u_fillq.client_q[f] != u_gack.entry_q[g].client) client_ok = 1'b0;
        end
      end
      if (owed_q[g]) begin
        holders++;
        if (owed_client_q[g] != u_gack.entry_q[g].client) client_ok = 1'b0;
      end
      gack_matches[g] = (holders == (u_gack.live_q[g] ? 1 : 0)) && client_ok;
    end
    // the table's next free entry is free; a woken replay at S2 sees any free entry, any other
    // op one beyond the kept ones (counting a replay that was at S2 when the op was in S1), off
    // the fill side's turn, which is held only while a fill entry asks; the round robin's mask
    // is ones above its last winner
    if (u_gack.avail_q && u_gack.live_q[u_gack.free_id_q]) gack_matches = '0;
    if (settled_q && (u_gack.avail_o != (u_gack.s2_due_q ? u_gack.avail_q :
        ((32'(u_gack.free_cnt_q) > 32'(u_gack.kept_cnt_q) + 32'(s2_due_last_q)) &&
         !u_gack.fill_turn_q))))
      gack_matches = '0;
    if (u_gack.fill_turn_q && !fill_gack_take) gack_matches = '0;
    // (the mask plus its lowest set bit carries out of the top: all ones above that bit)
    if ((u_fillq.u_gack_arb.priority_mask + (u_fillq.u_gack_arb.priority_mask &
         ~(u_fillq.u_gack_arb.priority_mask - 1'b1))) != '0)
      gack_matches = '0;
    // the free count and its flags
    if ((32'(u_gack.free_cnt_q) != $countones(~u_gack.live_q)) ||
        (u_gack.avail_q != (u_gack.free_cnt_q != '0)))
      gack_matches = '0;

    for (int s = 0; s < DPOOL; s++) begin
      automatic logic in_pipe = (book_valid_q[0] && book_id_q[0] == dpool_id_t'(s)) ||
          (book_valid_q[1] && book_id_q[1] == dpool_id_t'(s));
      automatic logic [BEATS-1:0] want_valid = '0;
      automatic d_opcode_e op = u_dpool.hdr[s].opcode;
      for (int k = 0; k < BEATS; k++) want_valid[k] = (32'(pool_next_q[s]) > k);
      if ((op == D_GRANT) || (op == D_RELEASE_ACK)) want_valid = BEATS'(1);
      pool_matches[s] = ((u_dpool.state[s] == SLOT_BOOKED) == in_pipe) &&
          (u_dpool.state[s] != 2'd3) &&
          (u_dpool.state[s] == SLOT_OPEN ?
              ((u_dpool.beat_valid[s] == want_valid) &&
               (pool_need_q[s] == (BEAT_W + 1)'(d_beats(op))) &&
               (32'(pool_next_q[s]) <= 32'(pool_need_q[s])) &&
               (pool_open_q[s] == (!((op == D_GRANT) || (op == D_RELEASE_ACK)) &&
                                   pool_next_q[s] != pool_need_q[s]))) :
              ((u_dpool.beat_valid[s] == '0) && !pool_open_q[s]));
    end
    if (book_valid_q[0] && book_valid_q[1] && book_id_q[0] == book_id_q[1]) pool_matches = '0;

    for (int c = 0; c < CLIENTS; c++) begin
      automatic int unsigned slot = 32'(u_lanes.prog_slot_q[c]);
      automatic beat_t next = u_lanes.prog_beat_q[c];
      lane_matches[c] = !u_lanes.prog_q[c] || (
          (slot < DSLOTS) && d_bus.valid[slot] && (d_bus.hdr[slot].client == client_t'(c)) &&
          (next != '0) && (32'(next) < d_beats(d_bus.hdr[slot].opcode)) &&
          d_bus.beat_valid[slot][next-1]);
    end

    order_strict = 1'b1;
    for (int i = 0; i < DSLOTS; i++) begin
      for (int j = 0; j < DSLOTS; j++) begin
        automatic logic both = u_lanes.u_d_order.valid_q[i] && !u_lanes.u_d_order.done_q[i] &&
            u_lanes.u_d_order.valid_q[j] && !u_lanes.u_d_order.done_q[j];
        if (i != j && both &&
            (u_lanes.u_d_order.older_q[i][j] == u_lanes.u_d_order.older_q[j][i]))
          order_strict = 1'b0;
        for (int k = 0; k < DSLOTS; k++) begin
          if (both && u_lanes.u_d_order.valid_q[k] && !u_lanes.u_d_order.done_q[k] &&
              u_lanes.u_d_order.older_q[i][j] && u_lanes.u_d_order.older_q[j][k] &&
              !u_lanes.u_d_order.older_q[i][k])
            order_strict = 1'b0;
        end
      end
      // a slot valid and not done last cycle is valid now
      if (u_lanes.u_d_order.valid_q[i] && !u_lanes.u_d_order.done_q[i] && !d_bus.valid[i])
        order_strict = 1'b0;
    end
  end

  // Retry side: the replays' path and the kept entries, one per woken waiter. The kept entries
  // stay free, a woken replay finds an entry at S2 (property a) and any other take takes one
  // beyond the kept ones (b): invariants of the table, so they stand here with the others
  always_ff @(posedge clk_i) begin
    if (!rst_ni) s2_due_last_q <= 1'b0;
    else s2_due_last_q <= u_gack.s2_due_q;
  end

  logic retry_matches;
  logic due_replay_finds_its_entry;
  logic kept_entry_not_taken;
  always_comb begin
    retry_matches = (!replay_stage_q[0] || book_valid_q[0]) &&
        (!replay_stage_q[1] || book_valid_q[1]) && (u_gack.s2_due_q == replay_stage_q[1]) &&
        (s2_due_last_q == 1'b0 || settled_q) &&
        // kept_count_matches_woken, kept_entries_are_free
        (32'(u_gack.kept_cnt_q) == 32'(woken_q) + 32'(replay_stage_q[0]) +
         32'(replay_stage_q[1]) + 32'(u_gack.retry_wake_q)) &&
        (u_gack.free_cnt_q >= u_gack.kept_cnt_q) &&
        (RETRY_REPLAY || (u_gack.kept_cnt_q == '0)) &&
        (32'(replay_wait_q) + 1 <= REPLAY_WAIT) && (replay_waits || replay_wait_q == '0);
    due_replay_finds_its_entry = !replay_s2 || gack_avail;
    kept_entry_not_taken = !(u_gack.take && !(pipe_take && replay_s2)) ||
        (u_gack.free_cnt_q > u_gack.kept_cnt_q);
  end

  logic lemmas_hold;
  assign lemmas_hold = credits_match && (read_matches == '1) && (entry_matches == '1) &&
      (handoff_matches == '1) && (gack_matches == '1) && (pool_matches == '1) &&
      (lane_matches == '1) && joins_match && order_strict && pool_queue_ok && retry_matches &&
      due_replay_finds_its_entry && kept_entry_not_taken;

  if (ASSUME_LEMMAS) begin : g_assume_lemmas
    always_comb if (rst_ni) assume (lemmas_hold);
  end else begin : g_prove_lemmas
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        lemma_credits : assert (credits_match);
        lemma_reads : assert (read_matches == '1);
        lemma_entries : assert (entry_matches == '1);
        lemma_handoff : assert (handoff_matches == '1);
        lemma_gack : assert (gack_matches == '1);
        lemma_pool : assert (pool_matches == '1);
        lemma_lanes : assert (lane_matches == '1);
        lemma_joins : assert (joins_match);
        lemma_order : assert (order_strict);
        lemma_pool_queue : assert (pool_queue_ok);
        lemma_retry : assert (retry_matches);
        retry_replay_finds_its_entry : assert (due_replay_finds_its_entry);
        retry_kept_entry_not_taken : assert (kept_entry_not_taken);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pool bound, with every wait 1: a slot waits for its beats behind the slots opened before it
  // (age plus the beats still owed up to it stays within the pool's beats), then its client is
  // served one beat every cycle, each of a message not younger than it, so its age plus the
  // beats still to send up to it never grows
  // ---------------------------------------------------------------------------
  localparam int unsigned POOL_WAIT_SUM = 2 * DPOOL;  // BEATS beats per slot, one a cycle
  // beats a client can owe: 4 pool slots and the fill slots that hold the other grant-ack
  // entries, BEATS each
  localparam int unsigned FILL_SEND_MAX = BEATS * (DPOOL + GACK_ENTRIES);

  function automatic int unsigned beats_to_send(input int unsigned slot);
    automatic int unsigned count = d_beats(d_bus.hdr[slot].opcode);
    automatic client_t c = d_bus.hdr[slot].client;
    if (u_lanes.prog_q[c] && 32'(u_lanes.prog_slot_q[c]) == slot)
      count = count - 32'(u_lanes.prog_beat_q[c]);
    return count;
  endfunction

  logic pool_beats_ok;
  logic pool_send_ok;
  logic fill_send_ok;
  age_t [FILLQ-1:0] fill_send_age_q;  // cycles the entry's D slot has offered its grant

  always_ff @(posedge clk_i) begin
    if (!rst_ni) fill_send_age_q <= '0;
    else begin
      for (int f = 0; f < FILLQ; f++) begin
        fill_send_age_q[f] <= fill_d.valid[f] ? older_by_one(fill_send_age_q[f]) : '0;
      end
    end
  end
  logic fill_beats_ok;
  logic lanes_flow_ok;
  always_comb begin
    automatic int unsigned owed = 0;
    pool_queue_ok = (32'(pq_count_q) <= DPOOL);
    pool_beats_ok = 1'b1;
    for (int k = 0; k < DPOOL; k++) begin
      if (k < 32'(pq_count_q)) begin
        automatic dpool_id_t id = pq_id_q[k];
        owed = owed + 32'(pool_need_q[id] - pool_next_q[id]);
        if (!pool_open_q[id]) pool_queue_ok = 1'b0;
        for (int j = 0; j < k; j++) if (pq_id_q[j] == id) pool_queue_ok = 1'b0;
        if (32'(pool_age_q[id]) + owed > POOL_WAIT_SUM) pool_beats_ok = 1'b0;
        if (k > 0 && pool_next_q[id] != '0) pool_queue_ok = 1'b0;  // only the head has begun
      end
    end
    for (int t = 0; t < DPOOL; t++) begin
      automatic logic queued = 1'b0;
      for (int k = 0; k < DPOOL; k++) if (k < 32'(pq_count_q) && pq_id_q[k] == dpool_id_t'(t)) queued = 1'b1;
      if (pool_open_q[t] != queued) pool_queue_ok = 1'b0;
    end
    // a slot offered to its client: its age plus what its client still owes up to it
    pool_send_ok = 1'b1;
    for (int t = 0; t < DPOOL; t++) begin
      if (u_dpool.state[t] == SLOT_OPEN && d_bus.valid[t]) begin
        automatic client_t c = d_bus.hdr[t].client;
        automatic int unsigned ahead = 0;
        for (int v = 0; v < DSLOTS; v++) begin
          if (d_bus.valid[v] && d_bus.hdr[v].client == c &&
              (v == t || u_lanes.u_d_order.older[v][t]))
            ahead = ahead + beats_to_send(v);
        end
        if (u_lanes.prog_q[c] && 32'(u_lanes.prog_slot_q[c]) != t &&
            !u_lanes.u_d_order.older[u_lanes.prog_slot_q[c]][t])
          ahead = ahead + beats_to_send(32'(u_lanes.prog_slot_q[c]));
        if (32'(pool_age_q[t]) + ahead > POOL_BOUND - 1) pool_send_ok = 1'b0;
      end
    end
    // the same for a fill entry's D slot, from the cycle it offers its grant
    fill_send_ok = 1'b1;
    for (int f = 0; f < FILLQ; f++) begin
      if (fill_d.valid[f]) begin
        automatic int unsigned t = DPOOL + f;
        automatic client_t c = d_bus.hdr[t].client;
        automatic int unsigned ahead = 0;
        for (int v = 0; v < DSLOTS; v++) begin
          if (d_bus.valid[v] && d_bus.hdr[v].client == c &&
              (v == t || u_lanes.u_d_order.older[v][t]))
            ahead = ahead + beats_to_send(v);
        end
        if (u_lanes.prog_q[c] && 32'(u_lanes.prog_slot_q[c]) != t &&
            !u_lanes.u_d_order.older[u_lanes.prog_slot_q[c]][t])
          ahead = ahead + beats_to_send(32'(u_lanes.prog_slot_q[c]));
        if (32'(fill_send_age_q[f]) + ahead > FILL_SEND_MAX) fill_send_ok = 1'b0;
      end
    end
    // a fill entry's D slot has every beat: a begun burst goes first on its lane
    fill_beats_ok = 1'b1;
    for (int f = 0; f < FILLQ; f++) begin
      if (fill_live[f] && 32'(u_fillq.beats_q[f]) != BEATS && u_fillq.gack_held_q[f])
        fill_beats_ok = 1'b0;
    end
    for (int p = 0; p <= MEM_PORTS; p++) begin
      automatic int unsigned begun = 0;
      for (int m = 0; m < MSHRS; m++) begin
        if (rd_q[m] && rd_beats_q[m] != '0 &&
            ((p == MEM_PORTS) ? rd_fwd_q[m] : (!rd_fwd_q[m] && 32'(rd_port_q[m]) == p)))
          begun++;
      end
      if (begun > 1) fill_beats_ok = 1'b0;
    end
    // a client's message in progress has its next beat written
    lanes_flow_ok = 1'b1;
    for (int c = 0; c < CLIENTS; c++) begin
      if (u_lanes.prog_q[c] && !d_bus.beat_valid[u_lanes.prog_slot_q[c]][u_lanes.prog_beat_q[c]])
        lanes_flow_ok = 1'b0;
    end
  end

  if (POOL_INVARIANTS) begin : g_pool_invariants
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        pool_beats_in_bound : assert (pool_beats_ok);
        pool_send_in_bound : assert (pool_send_ok);
        fill_send_in_bound : assert (fill_send_ok);
        fill_slot_has_its_beats : assert (fill_beats_ok);
        lanes_never_stall : assert (lanes_flow_ok);
      end
    end
  end
  // ---------------------------------------------------------------------------
  // Fill bound, with every wait 1: while a fill entry waits for a grant-ack entry, each cycle
  // either both grant-ack entries are held (their remaining lives shrink), or every free one
  // is kept for a woken replay (the replays' remaining paths shrink), or one is taken: by an
  // entry ahead of it in the fill queue's round robin (each slot ahead once: the pointer passes
  // it), or by the pipe before each fill grant (the table's turn: one take without retry
  // waiters; with them a take that gives the fill side its turn and one woken replay, and the
  // replays kept before the entry asked). While a fill entry asks a wake needs nothing kept
  // and comes only off the fill side's turn: at most two kept spells before each fill grant
  // (one woken at the grant before, one after its replay). The entry's age plus its remaining
  // budget never grows
  // ---------------------------------------------------------------------------
  localparam int unsigned LIFE_MAX = POOL_BOUND + 2;  // a grant-ack entry's life: slot, then E
  localparam int unsigned TAKE_COST = LIFE_MAX + 1;
  localparam int unsigned SEND_BUDGET = FILL_SEND_MAX + 2;
  // takes that can come before an entry's: per other slot its grant and the pipe takes before
  // it, and the pipe takes before its own
  localparam int unsigned ROUND_TAKES = RETRY_REPLAY ? 3 : 2;
  localparam int unsigned TAKES_MAX = ROUND_TAKES * (FILLQ - 1) + 1 + (RETRY_REPLAY ? MSHRS : 0);
  // a kept spell: a wake adds at most this to kept_left (its replay's wait for a free pool
  // slot, which frees within POOL_BOUND + 2 cycles, booked then open, behind the replays
  // already waiting)
  localparam int unsigned POOL_FREE_MAX = POOL_BOUND + 2;
  localparam int unsigned HOLD_MAX = MSHRS * REPLAY_WAIT * (POOL_FREE_MAX + 1) + 3;
  // spells: those kept now (at most MSHRS), one more this round, two per slot ahead
  localparam int unsigned HOLDS_MAX = RETRY_REPLAY ? MSHRS + 1 + 2 * (FILLQ - 1) : 0;
  localparam int unsigned WAIT_MAX = TAKE_COST * TAKES_MAX + GACK_ENTRIES * LIFE_MAX +
      HOLD_MAX * HOLDS_MAX;
  localparam int unsigned GAP = 40;  // above the lower entries' loads between grants
  localparam int unsigned GRANT_BUDGET = GAP + WAIT_MAX + SEND_BUDGET + 1;  // one more grant

  age_t [FILLQ-1:0] want_age_q;  // cycles the entry has asked for a grant-ack entry
  always_ff @(posedge clk_i) begin
    if (!rst_ni) want_age_q <= '0;
    else begin
      for (int f = 0; f < FILLQ; f++) begin
        want_age_q[f] <= (u_fillq.gack_want[f] && !(fill_gack_grant && fill_gack_fill == fill_id_t'(f))) ?
            older_by_one(want_age_q[f]) : '0;
      end
    end
  end

  function automatic int unsigned ones(input logic [MSHRS-1:0] mask);
    automatic int unsigned count = 0;
    for (int m = 0; m < MSHRS; m++) count = count + 32'(mask[m]);
    return count;
  endfunction

  // the fill queue's grant-ack round robin serves masked requests first, lowest first
  function automatic logic rr_ahead(input int unsigned e, input int unsigned f);
    automatic logic [FILLQ-1:0] mask = u_fillq.u_gack_arb.priority_mask;
    return (mask[e] && !mask[f]) || ((mask[e] == mask[f]) && (e < f));
  endfunction

  // cycles the kept entries may still be held, summed over them: a woken waiter's wake cycle
  // HOLD_MAX; replays not yet booked wait for a pool slot (passed over free slots, then the
  // first slot to free: booked ones open in S2, open ones are done within POOL_BOUND of their
  // open), one booking a cycle, then S1 and S2
  int unsigned kept_left;
  always_comb begin
    automatic int unsigned pool_wait_left = 0;
    automatic int unsigned waiting = 32'(woken_q);
    automatic int unsigned passes_left = (REPLAY_WAIT - 1 - 32'(replay_wait_q)) * (POOL_FREE_MAX + 1);
    if (!pool_avail) begin
      pool_wait_left = POOL_FREE_MAX;
      for (int t = 0; t < DPOOL; t++) begin
        automatic int unsigned slot_left = POOL_FREE_MAX;
        if (book_valid_q[1] && book_id_q[1] == dpool_id_t'(t)) slot_left = POOL_BOUND + 1;
        if (u_dpool.state[t] == SLOT_OPEN) slot_left = POOL_BOUND - 32'(pool_age_q[t]);
        if (slot_left < pool_wait_left) pool_wait_left = slot_left;
      end
    end
    kept_left = 32'(replay_stage_q[1]) + 2 * 32'(replay_stage_q[0]) +
        (u_gack.retry_wake_q ? HOLD_MAX : 0) + waiting * (passes_left + pool_wait_left + 3) +
        ((waiting * (waiting - 1)) >> 1) * REPLAY_WAIT * (POOL_FREE_MAX + 1);
  end

  int unsigned gack_left[GACK_ENTRIES];  // cycles left of a live grant-ack entry's life
  logic fill_budget_ok;
  logic gack_life_ok;
  always_comb begin
    automatic int unsigned lives = 0;
    gack_life_ok = 1'b1;
    for (int g = 0; g < GACK_ENTRIES; g++) begin
      gack_left[g] = 0;
      if (u_gack.live_q[g]) begin
        if (owed_q[g]) begin
          gack_left[g] = 2 - 32'(owed_wait_q[g]);
          if (owed_wait_q[g] > cnt_t'(1)) gack_life_ok = 1'b0;
        end
        for (int t = 0; t < DPOOL; t++) begin
          if (u_dpool.state[t] == SLOT_OPEN && is_grant(u_dpool.hdr[t].opcode) &&
              gack_id_t'(u_dpool.hdr[t].sink) == gack_id_t'(g))
            gack_left[g] = POOL_BOUND + 2 - 32'(pool_age_q[t]);
        end
        for (int f = 0; f < FILLQ; f++) begin
          if (fill_live[f] && u_fillq.gack_held_q[f] && !u_fillq.gdone_q[f] &&
              !u_fillq.d_done_q[f] && u_fillq.gack_id_q[f] == gack_id_t'(g))
            gack_left[g] = FILL_SEND_MAX + 2 - 32'(fill_send_age_q[f]);
        end
        lives = lives + gack_left[g];
      end
    end
    if (owed_q[0] && owed_q[1] && owed_wait_q[0] != '0 && owed_wait_q[1] != '0) gack_life_ok = 1'b0;
    for (int f = 0; f < FILLQ; f++) begin
      // an entry's joined MSHRs: never its own, so one at most with two MSHRs
      if (fill_live[f] && u_fillq.members_q[f][u_fillq.owner_q[f]]) gack_life_ok = 1'b0;
      if (fill_live[f] && ones(u_fillq.members_q[f]) > MSHRS - 1) gack_life_ok = 1'b0;
      if (!fill_live[f] && want_age_q[f] != '0) gack_life_ok = 1'b0;
      if (fill_live[f] && !u_fillq.gack_want[f] && want_age_q[f] != '0) gack_life_ok = 1'b0;
      if (32'(gack_wait_q[f]) != ((32'(want_age_q[f]) > 3) ? 3 : 32'(want_age_q[f])))
        gack_life_ok = 1'b0;
    end

    fill_budget_ok = 1'b1;
    for (int f = 0; f < FILLQ; f++) begin
      if (fill_live[f] && u_fillq.grant_q[f] && !u_fillq.d_done_q[f]) begin
        automatic int unsigned members = ones(u_fillq.members_q[f]);
        automatic int unsigned budget = 0;
        if (u_fillq.gdone_q[f]) begin
          // between two grants: lower entries between grants load first, one a cycle
          automatic int unsigned lower = 0;
          for (int e = 0; e < f; e++) begin
            if (fill_live[e]) lower = lower + 32'(u_fillq.gdone_q[e]) + 2 * ones(u_fillq.members_q[e]);
          end
          if (members == 0 || lower >= GAP) fill_budget_ok = 1'b0;
          budget = members * GRANT_BUDGET - GAP + lower;
        end else if (u_fillq.gack_held_q[f]) begin
          budget = FILL_SEND_MAX + 1 - 32'(fill_send_age_q[f]) + members * GRANT_BUDGET;
        end else begin
          // waiting for a grant-ack entry: the lives of the held ones and the takes that can
          // come first: each slot ahead of it in the round robin, live or not, and a pipe
          // take before each fill grant unless the fill side holds the turn
          automatic int unsigned ahead = 0;
          automatic int unsigned owed_takes = 0;
          automatic int unsigned holds = 0;
          for (int e = 0; e < FILLQ; e++) begin
            if (e != f && rr_ahead(e, f)) ahead++;
          end
          // this round's pipe takes: one off the fill side's turn, and the kept entries' replays
          owed_takes = ROUND_TAKES * ahead + (u_gack.fill_turn_q ? 0 : 1) +
              32'(u_gack.kept_cnt_q);
          // kept spells: the rest of those kept, one more this round off the turn, two per slot
          // ahead
          holds = RETRY_REPLAY ? kept_left + HOLD_MAX * ((u_gack.fill_turn_q ? 0 : 1) + 2 * ahead) : 0;
          budget = lives + TAKE_COST * owed_takes + holds + SEND_BUDGET + members * GRANT_BUDGET;
          if (32'(want_age_q[f]) + lives + TAKE_COST * owed_takes + holds > WAIT_MAX)
            fill_budget_ok = 1'b0;
        end
        if (32'(fill_age_q[f]) + budget > FILL_BOUND - 1) fill_budget_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retry waiters against fill entries, as pyl2_gack_sva and pyl2_gack_turn_sva state them:
  // a waiter beside a free entry beyond the kept ones that nobody takes and no fill entry is
  // owed is woken (d); at most one fill grant between two wakes; a fill entry's wait, counted in
  // cycles with a free entry beyond the kept ones, stays within 3 * FILLQ - 1 + MSHRS (c, task
  // wait_ind). Each counted cycle takes an entry; before each fill grant come at most a pipe
  // take that gives the fill side its turn and one woken replay, and once the replays kept
  // before the entry asked, so an entry's wait plus three per slot ahead of it in the round
  // robin plus its own share (below) never grows
  // ---------------------------------------------------------------------------
  localparam int unsigned WAIT_BOUND = 3 * FILLQ - 1 + MSHRS;
  localparam int unsigned PASS_W = $clog2(WAIT_BOUND + 2);
  logic woken_owed_q;  // last cycle a waiter stood beside a free entry nobody took
  logic fill_took_q;  // a fill grant since the last wake, waiters waiting and nothing kept
  logic [1:0] round_wakes_q;  // wakes with a fill entry asking since the last fill grant
  logic [FILLQ-1:0][PASS_W-1:0] passed_q;  // counted cycles that passed the entry by
  logic counted;
  logic wait_share_ok;
  logic wait_in_bound;  // fill_gack_wait_in_bound: every asking entry within WAIT_BOUND

  assign counted = u_gack.avail_q && !u_gack.fill_hold;
  logic counted_wait_long;  // cover: an asking fill entry passed by 3 counted cycles
  always_comb begin
    counted_wait_long = 1'b0;
    for (int f = 0; f < FILLQ; f++)
      if (u_fillq.gack_want[f] && passed_q[f] >= PASS_W'(3)) counted_wait_long = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      woken_owed_q <= 1'b0;
      fill_took_q <= 1'b0;
      round_wakes_q <= '0;
      passed_q <= '0;
    end else begin
      woken_owed_q <= u_gack.retry_wait_i && !u_gack.retry_wake_q &&
          (u_gack.free_cnt_q > u_gack.kept_cnt_q) && !u_gack.fill_turn_q && !u_gack.take &&
          (!fill_gack_take || !u_gack.kept);
      // a wake at a fill grant counts for the next round
      if (fill_gack_grant) round_wakes_q <= {1'b0, u_gack.retry_wake_d};
      else if (u_gack.retry_wake_d && fill_gack_take && round_wakes_q != '1)
        round_wakes_q <= round_wakes_q + 1'b1;
      if (!u_gack.retry_wait_i || u_gack.retry_wake_q) fill_took_q <= 1'b0;
      else if (fill_gack_grant && !u_gack.kept) fill_took_q <= 1'b1;
      for (int f = 0; f < FILLQ; f++) begin
        if (!u_fillq.gack_want[f] || (fill_gack_grant && fill_gack_fill == fill_id_t'(f)))
          passed_q[f] <= '0;
        else if (counted && (passed_q[f] != '1)) passed_q[f] <= passed_q[f] + 1'b1;
      end
    end
  end

  always_comb begin
    // takes still to come before the fill side's next grant: a pipe take off its turn (or a
    // wake's replay), and the kept entries' replays
    automatic int unsigned own = (u_gack.fill_turn_q ? 0 : 1) + 32'(u_gack.kept_cnt_q);
    wait_share_ok = 1'b1;
    wait_in_bound = 1'b1;
    for (int f = 0; f < FILLQ; f++) begin
      if (u_fillq.gack_want[f] && 32'(passed_q[f]) > WAIT_BOUND) wait_in_bound = 1'b0;
      if (u_fillq.gack_want[f]) begin
        automatic int unsigned ahead = 0;
        for (int e = 0; e < FILLQ; e++) if (e != f && rr_ahead(e, f)) ahead++;
        if (32'(passed_q[f]) + 3 * ahead + own > WAIT_BOUND) wait_share_ok = 1'b0;
      end else if (passed_q[f] != '0) begin
        wait_share_ok = 1'b0;
      end
    end
  end

  if (RETRY_REPLAY && CHECK_SAFETY) begin : g_retry_checks
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        retry_waiter_woken_for_free_entry : assert (!woken_owed_q || u_gack.retry_wake_q);
        one_fill_grant_per_retry_wake :
        assert (!(u_gack.retry_wait_i && !u_gack.kept && fill_gack_grant && fill_took_q));
        // the fill side's share: a wake off a fill grant gives it the turn, and none comes on
        // its turn, so at most two kept spells come between two fill grants
        retry_wakes_per_fill_grant : assert (round_wakes_q <= 2'd2);
        lemma_round_wakes : assert (round_wakes_q != 2'd2 || u_gack.fill_turn_q);
        // after such a grant: a wake now, or no free entry (the next one wakes a waiter)
        lemma_fill_took :
        assert (!fill_took_q || ((32'(u_gack.kept_cnt_q) == 32'(u_gack.retry_wake_q)) &&
                                 (u_gack.retry_wake_q || (!u_gack.avail_q && !u_gack.fill_turn_q))));
      end
    end
  end

  if (WAIT_INVARIANTS) begin : g_wait_invariants
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        fill_wait_share_in_bound : assert (wait_share_ok);
        fill_gack_wait_in_bound : assert (wait_in_bound);
      end
    end
  end

  if (FILL_INVARIANTS) begin : g_fill_invariants
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        gack_life_in_bound : assert (gack_life_ok);
        fill_budget_in_bound : assert (fill_budget_ok);
      end
    end
  end

  if (ASSUME_POOL_INVARIANTS) begin : g_assume_pool_invariants
    always_comb begin
      if (rst_ni) assume (pool_beats_ok && pool_send_ok && fill_send_ok && fill_beats_ok &&
                          lanes_flow_ok);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (CHECK_BOUNDS[0]) fill_grants_in_bound : assert (fill_grant_late == '0);
      if (CHECK_BOUNDS[1]) fill_freed_in_bound : assert (fill_free_late == '0);
      if (CHECK_BOUNDS[2]) pool_done_in_bound : assert (pool_late == '0);
      if (CHECK_SAFETY) r_beat_taken : assert ((r_valid & ~r_ready) == '0);
      if (CHECK_SAFETY) fwd_beat_taken : assert (!(fwd_valid && !fwd_ready));
      if (CHECK_SAFETY) grant_names_its_entry : assert (grant_sink_bad == '0);
      if (CHECK_SAFETY) e_finds_its_entry : assert (!gack_err_valid);
      cover_joined_grant : cover (join_start != '0);
      cover_fill_waits_for_gack : cover (fill_waited);
      cover_fill_freed : cover (fill_freed && u_fillq.grant_q[fill_freed_id]);
      if (RETRY_REPLAY) cover_fill_held_for_replay : cover (u_gack.fill_hold && fill_gack_take);
      if (RETRY_REPLAY) cover_replay_takes_kept :
        cover (replay_s2 && pipe_take && u_gack.free_cnt_q == u_gack.kept_cnt_q);
      if (RETRY_REPLAY) cover_two_kept : cover (u_gack.kept_cnt_q == GACK_CNT_W'(2));
      if (RETRY_REPLAY) cover_other_take_beside_kept : cover (u_gack.kept && u_gack.take && !replay_s2);
      if (RETRY_REPLAY) cover_fill_counted_wait : cover (counted_wait_long);
      cover_pool_grant_done : cover (d_bus.done[0] && is_grant(d_bus.hdr[0].opcode));
    end
  end

  // with every wait 1 a pool slot waits less: no trace within 17 steps (task pool_cover)
  if (POOL_BEAT_WAIT > 1) begin : g_cover_pool_wait
    always_ff @(posedge clk_i) if (rst_ni) cover_pool_slot_waits : cover (pool_waited_long);
  end
  // a granting entry freed 12 or more cycles after its first beat: with every wait 1 at step 16
  // (tasks pool_cover, fill_cover); with waits of 2 none within 14 steps in 4 minutes
  if (POOL_BEAT_WAIT == 1) begin : g_cover_fill_wait
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        cover_fill_grant_waits : cover (fill_freed && fill_age_q[fill_freed_id] >= age_t'(12) &&
                                        u_fillq.grant_q[fill_freed_id]);
      end
    end
  end

endmodule
