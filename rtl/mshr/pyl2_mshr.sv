// MSHR unit of one bank: MSHR file, line-lock cam and wakeup, probe engine,
// fill queue, grant-ack table, writeback buffer and the bank's memory requests.
// Structural, plus the registered error reports.

module pyl2_mshr
  import pyl2_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input bank_t bank_id_i,
    input cfg_t  cfg_i,

    pyl2_pipe_mshr_if.mshr pipe,
    pyl2_e_if.bank         e_in,
    pyl2_b_if.bank         b_out,
    pyl2_dslot_if.bank     fill_d,
    pyl2_mem_if.bank       mem,

    // DMA: write bytes for write-miss W beats, fill-entry read beats, completions
    output logic        dma_wr_valid_o,
    input  logic        dma_wr_free_i,     // the pipe does not claim the lookup
    output dma_lookup_t dma_wr_o,
    input  beat_data_t  dma_wr_data_i,
    input  beat_strb_t  dma_wr_strb_i,
    output logic        dma_rd_valid_o,
    output dma_beat_t   dma_rd_o,
    output logic        dma_rd_last_o,     // last beat of its line: its done goes with it
    input  logic        dma_rd_grant_i,
    output logic        dma_done_valid_o,
    output dma_done_t   dma_done_o,
    input  logic        dma_done_grant_i,

    // E, probe ack, fill per memory lane, writeback, DMA write miss
    output err_rpt_t [MSHR_ERR_SRCS-1:0] err_o,

    // CMO engine: line operations ended, writeback entries awaiting and getting their B
    output logic [           1:0] cmo_done_o,
    output logic [WB_ENTRIES-1:0] wb_await_b_o,
    output logic [WB_ENTRIES-1:0] wb_b_done_o
);
  localparam int unsigned EVENTS = 5;  // OUT_DONE free, victim done, fill freed, E, DMA done

  // only the prefetch threshold concerns the MSHRs; partition masks act in the pipe
  logic unused_cfg;
  assign unused_cfg = ^cfg_i;

  // MSHR file state
  req_t      [MSHRS-1:0]            mshr_req;
  line_t     [MSHRS-1:0]            mshr_line;
  line_t     [MSHRS-1:0]            mshr_vline;
  way_t      [MSHRS-1:0]            mshr_way;
  logic      [MSHRS-1:0]            mshr_holds;
  logic      [MSHRS-1:0]            mshr_waylock;
  logic      [MSHRS-1:0]            mshr_waits;
  logic      [MSHRS-1:0]            mshr_vheld;
  logic      [MSHRS-1:0]            mshr_probing;
  logic      [MSHRS-1:0]            mshr_vprobing;
  b_opcode_e [MSHRS-1:0]            mshr_probe_op;
  logic      [MSHRS-1:0][MSHRS-1:0] mshr_older;
  logic      [MSHRS-1:0][MSHRS-1:0] mshr_arrived;  // waiter order at the line
  logic      [MSHRS-1:0]            mshr_grant;
  logic      [MSHRS-1:0]            mshr_fill_replay;
  logic      [MSHRS-1:0]            mshr_prefetch;
  mesi_e     [MSHRS-1:0]            mshr_cap;
  client_t   [MSHRS-1:0]            mshr_client;
  source_t   [MSHRS-1:0]            mshr_source;
  logic      [MSHRS-1:0]            park_line;
  logic      [MSHRS-1:0]            park_set;
  logic      [MSHRS-1:0]            retry;
  logic      [MSHRS-1:0]            retry_woken;  // woken retry waiters not yet at S2
  logic                             retry_wake;  // the grant-ack table keeps an entry: wake one
  logic                             retry_waits;  // some MSHR waits for a grant-ack entry
  logic                             cam_due;  // the S1 op is a woken retry waiter's replay
  logic      [MSHRS-1:0]            replay_ready;
  logic      [MSHRS-1:0]            replay_missed;
  logic      [MSHRS-1:0]            victim_ready;
  logic      [MSHRS-1:0]            replay_load;
  logic      [MSHRS-1:0]            victim_load;
  logic      [MSHRS-1:0]            mshr_dma_read;
  dma_tag_t  [MSHRS-1:0]            mshr_dma_tag;
  logic      [MSHRS-1:0]            dma_free;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      mshr_line[i] = mshr_req[i].line;
      mshr_client[i] = mshr_req[i].client;
      mshr_source[i] = mshr_req[i].source;
      mshr_prefetch[i] = (mshr_req[i].kind == REQ_PREFETCH);
      mshr_dma_read[i] = (mshr_req[i].kind == REQ_DMA_READ);
      mshr_dma_tag[i] = mshr_req[i].dma_tag;
    end
  end

  // decoded pipe reports
  logic vdone_valid;
  logic fdone_valid;
  logic probe_ack_valid;
  logic release_fill_valid;

  assign vdone_valid = pipe.done_valid && (pipe.done.kind == WORK_VICTIM);
  assign fdone_valid = pipe.done_valid && (pipe.done.kind == WORK_FILL);
  assign probe_ack_valid = pipe.ack_valid && (pipe.ack.kind == ACK_PROBE);
  assign release_fill_valid = pipe.ack_valid && (pipe.ack.kind == ACK_RELEASE_FILL);

  // probe engine
  logic probe_start_valid;
  mshr_id_t probe_start_mshr;
  b_msg_t probe_start_msg;
  logic [MSHRS-1:0] probe_done;
  logic probe_err_valid;
  client_t probe_err_client;

  // wakeup
  logic [EVENTS-1:0] ev_valid;
  line_t [EVENTS-1:0] ev_line;
  logic [MSHRS-1:0] wake;
  logic [MSHRS-1:0] set_hit;
  way_mask_t [MSHRS-1:0] claim_ways;
  logic [MSHRS-1:0] claim_ordered;
  logic [MSHRS-1:0] claim_blocked;
  logic claim_freed_valid;
  line_t claim_freed_line;
  logic alloc_s1_valid;
  mshr_id_t alloc_s1_id;
  line_t [MSHRS-1:0] wake_line;

  // merging: leads (misses that take secondaries) and their joined MSHRs
  logic [MSHRS-1:0] mshr_lead;
  logic [MSHRS-1:0] first_beat;
  logic [MSHRS-1:0] join_start;
  logic [MSHRS-1:0][MSHRS-1:0] join_members;
  client_mask_t [MSHRS-1:0] join_clients;

  // fill queue
  logic [MSHRS-1:0] last_beat;
  logic [MSHRS-1:0] handoff;
  logic [MSHRS-1:0] written;
  logic fill_gack_take;
  gack_entry_t fill_gack_entry;
  fill_id_t fill_gack_fill;
  logic fill_gack_grant;
  logic [FILLQ-1:0] fill_work_ready;
  dir_entry_t [FILLQ-1:0] fill_dir;
  logic [FILLQ-1:0] fill_load;
  logic [FILLQ-1:0] fill_cam_hit;
  logic [FILLQ-1:0] fill_live;
  logic [FILLQ-1:0] fill_merge_ok;
  logic [FILLQ-1:0] fill_keeps_way;
  line_t [FILLQ-1:0] fill_line;
  way_t [FILLQ-1:0] fill_way;
  client_mask_t [FILLQ-1:0] fill_sharers;  // a Release merges only from a holder in the image
  logic fill_freed;
  fill_id_t fill_freed_id;
  line_t fill_freed_line;
  logic fill_freed_gack_open;
  logic fill_freed_replay;
  logic [MEM_PORTS-1:0] fill_err_valid;
  err_kind_e [MEM_PORTS-1:0] fill_err_kind;
  line_t [MEM_PORTS-1:0] fill_err_line;
  client_t [MEM_PORTS-1:0] fill_err_client;

  // grant-ack table
  logic [GACK_ENTRIES-1:0] gack_live;
  gack_entry_t [GACK_ENTRIES-1:0] gack_entry;
  gack_id_t gack_free_id;
  logic gack_freed;
  line_t gack_freed_line;
  logic gack_freed_chained;
  logic gack_err_valid;
  client_t gack_err_client;

  // writeback buffer
  logic wb_free_any;
  wb_id_t wb_free_id;
  logic wb_rsv_valid;
  line_t wb_rsv_line;
  logic [WB_ENTRIES-1:0] wb_match_ok;
  line_t [WB_ENTRIES-1:0] wb_line;
  logic fwd_req_valid;
  mshr_id_t fwd_req_mshr;
  wb_id_t fwd_req_id;
  logic fwd_valid;
  logic fwd_ready;
  mshr_id_t fwd_mshr;
  beat_data_t fwd_data;
  logic fwd_poison;
  logic rd_credit;  // fill credits (a read starts only with a free fill entry)
  logic rd_credit_take;
  logic fwd_credit;
  logic fwd_credit_take;
  logic wb_err_valid;
  line_t wb_err_line;
  logic [WB_ENTRIES-1:0] wb_live;

  // memory writes of the writeback buffer and of DMA write misses, merged for pyl2_mem
  logic wb_wr_valid;
  logic wb_wr_ready;
  line_t wb_wr_line;
  logic [MEM_TAG_W-1:0] wb_wr_tag;
  logic wb_w_valid;
  logic wb_w_ready;
  beat_data_t wb_w_data;
  beat_strb_t wb_w_strb;
  logic wb_w_poison;
  logic wb_w_last;
  logic dma_mem_wr_valid;
  logic dma_mem_wr_ready;
  line_t dma_mem_wr_line;
  logic [MEM_TAG_W-1:0] dma_mem_wr_tag;
  logic dma_w_valid;
  logic dma_w_ready;
  beat_data_t dma_w_data;
  beat_strb_t dma_w_strb;
  logic dma_w_last;
  logic dma_free_valid;
  line_t dma_free_line;
  logic dma_err_valid;
  line_t dma_err_line;

  pyl2_mshr_file u_file (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pf_threshold_i(cfg_i.pf_threshold),
      .can_alloc_o(pipe.can_alloc),
      .can_alloc_pf_o(pipe.can_alloc_pf),
      .alloc_id_o(pipe.alloc_id),
      .alloc_valid_i(pipe.alloc_valid),
      .alloc_req_i(pipe.alloc_req),
      .alloc_s1_valid_o(alloc_s1_valid),
      .alloc_s1_id_o(alloc_s1_id),
      .out_valid_i(pipe.out_valid),
      .outcome_i(pipe.outcome),
      .out_locked_ways_i(pipe.cam_result.set_locked_ways),
      .gack_take_i(pipe.gack_take),
      .probe_start_valid_o(probe_start_valid),
      .probe_start_mshr_o(probe_start_mshr),
      .probe_start_msg_o(probe_start_msg),
      .probe_done_i(probe_done),
      .wake_i(wake),
      .set_hit_i(set_hit),
      .park_line_o(park_line),
      .park_set_o(park_set),
      .retry_o(retry),
      .retry_woken_o(retry_woken),
      .last_beat_i(last_beat),
      .written_i(written),
      .handoff_o(handoff),
      .grant_o(mshr_grant),
      .fill_replay_o(mshr_fill_replay),
      .cap_o(mshr_cap),
      .first_beat_i(first_beat),
      .join_start_i(join_start),
      .lead_o(mshr_lead),
      .join_members_o(join_members),
      .join_clients_o(join_clients),
      .vdone_valid_i(vdone_valid),
      .vdone_mshr_i(pipe.done.mshr),
      .dma_free_i(dma_free),
      .replay_ready_o(replay_ready),
      .missed_o(replay_missed),
      .victim_ready_o(victim_ready),
      .replay_load_i(replay_load),
      .victim_load_i(victim_load),
      .rd_credit_i(rd_credit),
      .rd_credit_take_o(rd_credit_take),
      .rd_valid_o(mem.rd_valid),
      .rd_ready_i(mem.rd_ready),
      .rd_line_o(mem.rd_line),
      .rd_tag_o(mem.rd_tag),
      .fwd_req_valid_o(fwd_req_valid),
      .fwd_req_mshr_o(fwd_req_mshr),
      .fwd_req_id_o(fwd_req_id),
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
      .arrived_o(mshr_arrived),
      .claim_ways_o(claim_ways),
      .claim_ordered_o(claim_ordered),
      .claim_blocked_o(claim_blocked),
      .claim_freed_valid_o(claim_freed_valid),
      .claim_freed_line_o(claim_freed_line),
      .ev_done_valid_o(ev_valid[0]),
      .ev_done_line_o(ev_line[0]),
      .ev_victim_valid_o(ev_valid[1]),
      .ev_victim_line_o(ev_line[1]),
      .cmo_done_o(cmo_done_o)
  );

  // A line's holders hand over MSHR -> fill entry -> grant-ack entry; only the last
  // one to free wakes the waiters (a fill entry whose MSHR replays leaves it to the MSHR)
  assign ev_valid[2] = fill_freed && !fill_freed_replay && !fill_freed_gack_open;
  assign ev_line[2]  = fill_freed_line;
  assign ev_valid[3] = gack_freed && !gack_freed_chained;
  assign ev_line[3]  = gack_freed_line;
  assign ev_valid[4] = dma_free_valid;
  assign ev_line[4]  = dma_free_line;

  for (genvar f = 0; f < FILLQ; f++) begin : g_fill_sharers
    assign fill_sharers[f] = fill_dir[f].sharers;
  end

  pyl2_mshr_lock u_lock (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cam_valid_i(pipe.cam_valid),
      .cam_line_i(pipe.cam_line),
      .cam_is_replay_i(pipe.cam_is_replay),
      .cam_mshr_i(pipe.cam_mshr),
      .cam_result_o(pipe.cam_result),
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
      .mshr_lead_i(mshr_lead),
      .mshr_claim_ways_i(claim_ways),
      .mshr_claim_ordered_i(claim_ordered),
      .fill_live_i(fill_live),
      .fill_merge_ok_i(fill_merge_ok),
      .fill_keeps_way_i(fill_keeps_way),
      .fill_line_i(fill_line),
      .fill_way_i(fill_way),
      .fill_sharers_i(fill_sharers),
      .fill_cam_hit_o(fill_cam_hit),
      .gack_live_i(gack_live),
      .gack_entry_i(gack_entry),
      .wb_match_ok_i(wb_match_ok),
      .wb_line_i(wb_line),
      .out_valid_i(pipe.out_valid),
      .outcome_i(pipe.outcome),
      .gack_take_i(pipe.gack_take),
      .gack_entry_take_i(pipe.gack_entry)
  );

  // The wake unit flags set frees for MSHRs in the pipe from S1 on; in an allocation's S1 cycle
  // the file writes its request only at the cycle's end, so the line comes from the pipe
  always_comb begin
    wake_line = mshr_line;
    if (alloc_s1_valid) wake_line[alloc_s1_id] = pipe.alloc_req.line;
  end

  pyl2_mshr_wake #(
      .EVENTS(EVENTS)
  ) u_wake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ev_valid_i(ev_valid),
      .ev_line_i(ev_line),
      .retry_wake_i(retry_wake),
      .claim_freed_i(claim_freed_valid),
      .claim_freed_line_i(claim_freed_line),
      .mshr_line_i(wake_line),
      .park_line_i(park_line),
      .park_set_i(park_set),
      .retry_i(retry),
      .claim_blocked_i(claim_blocked),
      .arrived_i(mshr_arrived),
      .wake_o(wake),
      .set_hit_o(set_hit)
  );

  pyl2_probe u_probe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_valid_i(probe_start_valid),
      .start_mshr_i(probe_start_mshr),
      .start_msg_i(probe_start_msg),
      .b_valid_o(b_out.valid),
      .b_msg_o(b_out.msg),
      .b_ready_i(b_out.ready),
      .ack_valid_i(probe_ack_valid),
      .ack_mshr_i(pipe.ack.mshr),
      .ack_client_i(pipe.ack.client),
      .done_o(probe_done),
      .err_valid_o(probe_err_valid),
      .err_client_o(probe_err_client)
  );

  pyl2_mshr_work u_work (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .replay_ready_i(replay_ready),
      .missed_i(replay_missed),
      .victim_ready_i(victim_ready),
      .req_i(mshr_req),
      .vline_i(mshr_vline),
      .way_i(mshr_way),
      .fill_ready_i(fill_work_ready),
      .fill_line_i(fill_line),
      .fill_way_i(fill_way),
      .fill_dir_i(fill_dir),
      .wb_free_any_i(wb_free_any),
      .wb_free_id_i(wb_free_id),
      .work_valid_o(pipe.work_valid),
      .work_o(pipe.work),
      .work_ready_i(pipe.work_ready),
      .replay_load_o(replay_load),
      .victim_load_o(victim_load),
      .fill_load_o(fill_load),
      .wb_rsv_valid_o(wb_rsv_valid),
      .wb_rsv_line_o(wb_rsv_line)
  );

  pyl2_gack u_gack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .avail_o(pipe.gack_avail),
      .free_id_o(gack_free_id),
      .pipe_take_i(pipe.gack_take),
      .pipe_entry_i(pipe.gack_entry),
      .fill_take_i(fill_gack_take),
      .fill_entry_i(fill_gack_entry),
      .fill_id_i(fill_gack_fill),
      .fill_grant_o(fill_gack_grant),
      .retry_wait_i(retry_waits),
      .cam_due_i(cam_due),
      .retry_wake_o(retry_wake),
      .e_valid_i(e_in.valid),
      .e_client_i(e_in.client),
      .e_entry_i(e_in.entry),
      .live_o(gack_live),
      .entry_o(gack_entry),
      .unchain_valid_i(fill_freed),
      .unchain_fill_i(fill_freed_id),
      .unchain_open_o(fill_freed_gack_open),
      .freed_o(gack_freed),
      .freed_line_o(gack_freed_line),
      .freed_chained_o(gack_freed_chained),
      .err_valid_o(gack_err_valid),
      .err_client_o(gack_err_client)
  );
  assign pipe.gack_id = gack_free_id;
  assign retry_waits = (retry != '0);
  assign cam_due = pipe.cam_valid && pipe.cam_is_replay && retry_woken[pipe.cam_mshr];

  // S2: may the op join or adopt the miss its cam found as lead? Checked against this
  // cycle's state, since the lead's first R beat may have come since the cam; a beat
  // for the lead in this cycle shuts the window too (the fill entry copies the lead now)
  logic s2_lead_open;
  logic s2_lead_beat;
  req_kind_e s2_lead_kind;
  always_comb begin
    s2_lead_beat = fwd_valid && (fwd_mshr == pipe.cam_result.lead_mshr);
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (mem.r_valid[p] && (mem.r_tag[p] == MEM_TAG_W'(pipe.cam_result.lead_mshr))) begin
        s2_lead_beat = 1'b1;
      end
    end
  end
  assign s2_lead_open = pipe.cam_result.lead_match && mshr_lead[pipe.cam_result.lead_mshr] &&
      !s2_lead_beat;
  assign s2_lead_kind = mshr_req[pipe.cam_result.lead_mshr].kind;
  assign pipe.merge_join_ok = s2_lead_open && (s2_lead_kind == REQ_ACQUIRE_S);
  assign pipe.merge_adopt_ok = s2_lead_open && (s2_lead_kind == REQ_PREFETCH);

  pyl2_fillq u_fillq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_id_i(bank_id_i),
      .r_valid_i(mem.r_valid),
      .r_ready_o(mem.r_ready),
      .r_tag_i(mem.r_tag),
      .r_data_i(mem.r_data),
      .r_poison_i(mem.r_poison),
      .r_error_i(mem.r_error),
      .fwd_valid_i(fwd_valid),
      .fwd_ready_o(fwd_ready),
      .fwd_mshr_i(fwd_mshr),
      .fwd_data_i(fwd_data),
      .fwd_poison_i(fwd_poison),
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
      .mshr_replay_i(mshr_fill_replay),
      .mshr_prefetch_i(mshr_prefetch),
      .mshr_dma_i(mshr_dma_read),
      .mshr_dma_tag_i(mshr_dma_tag),
      .mshr_join_members_i(join_members),
      .mshr_join_clients_i(join_clients),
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
      .dma_rd_valid_o(dma_rd_valid_o),
      .dma_rd_o(dma_rd_o),
      .dma_rd_last_o(dma_rd_last_o),
      .dma_rd_grant_i(dma_rd_grant_i),
      .work_ready_o(fill_work_ready),
      .dir_o(fill_dir),
      .work_load_i(fill_load),
      .done_valid_i(fdone_valid),
      .done_id_i(pipe.done.fill_id),
      .rd_id_i(pipe.fill_rd_id),
      .rd_beat_i(pipe.fill_rd_beat),
      .rd_data_o(pipe.fill_rd_data),
      .rd_poison_o(pipe.fill_rd_poison),
      .wr_valid_i(pipe.fill_wr_valid),
      .wr_id_i(pipe.fill_wr_id),
      .wr_beat_i(pipe.fill_wr_beat),
      .wr_data_i(pipe.fill_wr_data),
      .wr_corrupt_i(pipe.fill_wr_corrupt),
      .rel_valid_i(release_fill_valid),
      .rel_id_i(pipe.ack.fill_id),
      .rel_client_i(pipe.ack.client),
      .rel_dirty_i(pipe.ack.dirty),
      .cam_hit_i(fill_cam_hit),
      .live_o(fill_live),
      .merge_ok_o(fill_merge_ok),
      .keeps_way_o(fill_keeps_way),
      .line_o(fill_line),
      .way_o(fill_way),
      .freed_o(fill_freed),
      .freed_id_o(fill_freed_id),
      .freed_line_o(fill_freed_line),
      .freed_replay_o(fill_freed_replay),
      .err_valid_o(fill_err_valid),
      .err_kind_o(fill_err_kind),
      .err_line_o(fill_err_line),
      .err_client_o(fill_err_client)
  );

  pyl2_evict u_wbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .free_any_o(wb_free_any),
      .free_id_o(wb_free_id),
      .rsv_valid_i(wb_rsv_valid),
      .rsv_line_i(wb_rsv_line),
      .done_valid_i(vdone_valid),
      .done_id_i(pipe.done.wb_id),
      .done_used_i(pipe.done.wb_used),
      .wr_valid_i(pipe.wb_wr_valid),
      .wr_id_i(pipe.wb_wr_id),
      .wr_beat_i(pipe.wb_wr_beat),
      .wr_data_i(pipe.wb_wr_data),
      .wr_poison_i(pipe.wb_wr_poison),
      .cam_valid_i(pipe.cam_valid),
      .cam_line_i(pipe.cam_line),
      .match_ok_o(wb_match_ok),
      .line_o(wb_line),
      .live_o(wb_live),
      .fwd_req_valid_i(fwd_req_valid),
      .fwd_req_mshr_i(fwd_req_mshr),
      .fwd_req_id_i(fwd_req_id),
      .fwd_credit_i(fwd_credit),
      .fwd_credit_take_o(fwd_credit_take),
      .fwd_valid_o(fwd_valid),
      .fwd_ready_i(fwd_ready),
      .fwd_mshr_o(fwd_mshr),
      .fwd_data_o(fwd_data),
      .fwd_poison_o(fwd_poison),
      .wr_req_valid_o(wb_wr_valid),
      .wr_req_ready_i(wb_wr_ready),
      .wr_req_line_o(wb_wr_line),
      .wr_req_tag_o(wb_wr_tag),
      .w_valid_o(wb_w_valid),
      .w_ready_i(wb_w_ready),
      .w_data_o(wb_w_data),
      .w_strb_o(wb_w_strb),
      .w_poison_o(wb_w_poison),
      .w_last_o(wb_w_last),
      .b_valid_i(mem.b_valid),
      .b_tag_i(mem.b_tag),
      .b_error_i(mem.b_error),
      .err_valid_o(wb_err_valid),
      .err_line_o(wb_err_line),
      .await_b_o(wb_await_b_o),
      .b_done_o(wb_b_done_o)
  );

  pyl2_mshr_dma u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .out_valid_i(pipe.out_valid),
      .outcome_i(pipe.outcome),
      .mshr_req_i(mshr_req),
      .wb_live_i(wb_live),
      .free_o(dma_free),
      .free_valid_o(dma_free_valid),
      .free_line_o(dma_free_line),
      .wr_valid_o(dma_mem_wr_valid),
      .wr_ready_i(dma_mem_wr_ready),
      .wr_line_o(dma_mem_wr_line),
      .wr_tag_o(dma_mem_wr_tag),
      .w_valid_o(dma_w_valid),
      .w_ready_i(dma_w_ready),
      .w_data_o(dma_w_data),
      .w_strb_o(dma_w_strb),
      .w_last_o(dma_w_last),
      .b_valid_i(mem.b_valid),
      .b_tag_i(mem.b_tag),
      .b_error_i(mem.b_error),
      .lookup_valid_o(dma_wr_valid_o),
      .lookup_free_i(dma_wr_free_i),
      .lookup_o(dma_wr_o),
      .lookup_data_i(dma_wr_data_i),
      .lookup_strb_i(dma_wr_strb_i),
      .done_valid_o(dma_done_valid_o),
      .done_o(dma_done_o),
      .done_grant_i(dma_done_grant_i),
      .err_valid_o(dma_err_valid),
      .err_line_o(dma_err_line)
  );

  pyl2_mshr_wr_mux u_wr_mux (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wb_wr_valid_i(wb_wr_valid),
      .wb_wr_ready_o(wb_wr_ready),
      .wb_wr_line_i(wb_wr_line),
      .wb_wr_tag_i(wb_wr_tag),
      .wb_w_valid_i(wb_w_valid),
      .wb_w_ready_o(wb_w_ready),
      .wb_w_data_i(wb_w_data),
      .wb_w_strb_i(wb_w_strb),
      .wb_w_poison_i(wb_w_poison),
      .wb_w_last_i(wb_w_last),
      .dma_wr_valid_i(dma_mem_wr_valid),
      .dma_wr_ready_o(dma_mem_wr_ready),
      .dma_wr_line_i(dma_mem_wr_line),
      .dma_wr_tag_i(dma_mem_wr_tag),
      .dma_w_valid_i(dma_w_valid),
      .dma_w_ready_o(dma_w_ready),
      .dma_w_data_i(dma_w_data),
      .dma_w_strb_i(dma_w_strb),
      .dma_w_last_i(dma_w_last),
      .wr_valid_o(mem.wr_valid),
      .wr_ready_i(mem.wr_ready),
      .wr_line_o(mem.wr_line),
      .wr_tag_o(mem.wr_tag),
      .w_valid_o(mem.w_valid),
      .w_ready_i(mem.w_ready),
      .w_data_o(mem.w_data),
      .w_strb_o(mem.w_strb),
      .w_poison_o(mem.w_poison),
      .w_last_o(mem.w_last)
  );

  // ---------------------------------------------------------------------------
  // error reports: one registered report per source, straight to the logs
  // ---------------------------------------------------------------------------
  err_rpt_t [MSHR_ERR_SRCS-1:0] err_in;

  always_comb begin
    err_in = '0;
    err_in[0].valid = gack_err_valid;
    err_in[0].kind = ERR_PROTOCOL;
    err_in[0].client = gack_err_client;
    err_in[1].valid = probe_err_valid;
    err_in[1].kind = ERR_PROTOCOL;
    err_in[1].client = probe_err_client;
    err_in[1].line = mshr_probing[pipe.ack.mshr] ? mshr_line[pipe.ack.mshr] :
        mshr_vline[pipe.ack.mshr];
    err_in[1].set = set_of(err_in[1].line);
    for (int p = 0; p < MEM_PORTS; p++) begin
      err_in[2+p].valid = fill_err_valid[p];
      err_in[2+p].kind = fill_err_kind[p];
      err_in[2+p].client = fill_err_client[p];
      err_in[2+p].line = fill_err_line[p];
      err_in[2+p].set = set_of(fill_err_line[p]);
    end
    err_in[2+MEM_PORTS].valid = wb_err_valid;
    err_in[2+MEM_PORTS].kind  = ERR_MEM_WRITE;
    err_in[2+MEM_PORTS].line  = wb_err_line;
    err_in[2+MEM_PORTS].set   = set_of(wb_err_line);
    err_in[3+MEM_PORTS].valid = dma_err_valid;
    err_in[3+MEM_PORTS].kind  = ERR_MEM_WRITE;
    err_in[3+MEM_PORTS].line  = dma_err_line;
    err_in[3+MEM_PORTS].set   = set_of(dma_err_line);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) err_o <= '0;
    else err_o <= err_in;
  end

endmodule
