// Layout part of the mshr unit: MSHR file, lock cam, wakeup, work issue, grant-ack table,
// probe engine, DMA write misses and memory-write mux, wired as in pyl2_mshr; the fill queue,
// the writeback buffer and pyl2_mshr's own decodes and error registers are ports.

module pyl2_mshr_ctrl_flat
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // pipe side
    output logic        can_alloc_o,
    output logic        can_alloc_pf_o,
    output mshr_id_t    alloc_id_o,
    input  logic        alloc_valid_i,
    input  req_t        alloc_req_i,
    output logic        work_valid_o,
    output work_t       work_o,
    input  logic        work_ready_i,
    input  logic        cam_valid_i,
    input  line_t       cam_line_i,
    input  logic        cam_is_replay_i,
    input  mshr_id_t    cam_mshr_i,
    output cam_result_t cam_result_o,
    input  logic        out_valid_i,
    input  outcome_t    outcome_i,
    output logic        gack_avail_o,
    output gack_id_t    gack_id_o,        // also the fill queue's next grant-ack entry
    input  logic        gack_take_i,
    input  gack_entry_t gack_entry_i,
    input  ack_t        ack_i,
    input  work_done_t  done_i,

    // pipe reports decoded in pyl2_mshr
    input logic vdone_valid_i,     // VICTIM pass done
    input logic probe_ack_valid_i,

    // E from the fabric
    input logic     e_valid_i,
    input client_t  e_client_i,
    input gack_id_t e_entry_i,

    // B to the fabric
    output logic   b_valid_o,
    output b_msg_t b_msg_o,
    input  logic   b_ready_i,

    // memory reads, write responses and the merged memory writes
    output logic                                      mem_rd_valid_o,
    input  logic                                      mem_rd_ready_i,
    output line_t                                     mem_rd_line_o,
    output logic       [MEM_TAG_W-1:0]                mem_rd_tag_o,
    output logic                                      mem_wr_valid_o,
    input  logic                                      mem_wr_ready_i,
    output line_t                                     mem_wr_line_o,
    output logic       [MEM_TAG_W-1:0]                mem_wr_tag_o,
    output logic                                      mem_w_valid_o,
    input  logic                                      mem_w_ready_i,
    output beat_data_t                                mem_w_data_o,
    output beat_strb_t                                mem_w_strb_o,
    output logic                                      mem_w_poison_o,
    output logic                                      mem_w_last_o,
    input  logic       [MEM_PORTS-1:0]                mem_b_valid_i,
    input  logic       [MEM_PORTS-1:0][MEM_TAG_W-1:0] mem_b_tag_i,
    input  logic       [MEM_PORTS-1:0]                mem_b_error_i,

    // DMA write bytes and completions
    output logic        dma_wr_valid_o,
    input  logic        dma_wr_free_i,
    output dma_lookup_t dma_wr_o,
    input  beat_data_t  dma_wr_data_i,
    input  beat_strb_t  dma_wr_strb_i,
    output logic        dma_done_valid_o,
    output dma_done_t   dma_done_o,
    input  logic        dma_done_grant_i,

    // MSHR state read by the fill queue and by pyl2_mshr
    output req_t         [MSHRS-1:0]            mshr_req_o,
    output line_t        [MSHRS-1:0]            mshr_vline_o,
    output way_t         [MSHRS-1:0]            mshr_way_o,
    output logic         [MSHRS-1:0]            mshr_probing_o,
    output logic         [MSHRS-1:0][MSHRS-1:0] mshr_older_o,
    output logic         [MSHRS-1:0]            mshr_grant_o,
    output logic         [MSHRS-1:0]            mshr_fill_replay_o,
    output mesi_e        [MSHRS-1:0]            mshr_cap_o,
    output logic         [MSHRS-1:0]            mshr_lead_o,
    output logic         [MSHRS-1:0][MSHRS-1:0] join_members_o,
    output client_mask_t [MSHRS-1:0]            join_clients_o,

    // fill queue
    input  logic                    rd_credit_i,
    output logic                    rd_credit_take_o,
    input  logic        [MSHRS-1:0] first_beat_i,
    input  logic        [MSHRS-1:0] join_start_i,
    input  logic        [MSHRS-1:0] last_beat_i,
    output logic        [MSHRS-1:0] handoff_o,
    input  logic        [MSHRS-1:0] written_i,
    input  logic        [FILLQ-1:0] fill_work_ready_i,
    input  dir_entry_t  [FILLQ-1:0] fill_dir_i,
    output logic        [FILLQ-1:0] fill_load_o,
    input  logic        [FILLQ-1:0] fill_live_i,
    input  logic        [FILLQ-1:0] fill_merge_ok_i,
    input  logic        [FILLQ-1:0] fill_keeps_way_i,
    input  line_t       [FILLQ-1:0] fill_line_i,
    input  way_t        [FILLQ-1:0] fill_way_i,
    output logic        [FILLQ-1:0] fill_cam_hit_o,
    input  logic                    fill_gack_take_i,
    input  gack_entry_t             fill_gack_entry_i,
    input  fill_id_t                fill_gack_fill_i,
    output logic                    fill_gack_grant_o,
    input  logic                    fill_freed_i,
    input  fill_id_t                fill_freed_id_i,
    output logic                    fill_freed_gack_open_o,

    // writeback buffer
    input  logic                        wb_free_any_i,
    input  wb_id_t                      wb_free_id_i,
    output logic                        wb_rsv_valid_o,
    output line_t                       wb_rsv_line_o,
    input  logic       [WB_ENTRIES-1:0] wb_match_ok_i,
    input  line_t      [WB_ENTRIES-1:0] wb_line_i,
    input  logic       [WB_ENTRIES-1:0] wb_live_i,
    output logic                        fwd_req_valid_o,
    output mshr_id_t                    fwd_req_mshr_o,
    output wb_id_t                      fwd_req_id_o,
    input  logic                        wb_wr_valid_i,
    output logic                        wb_wr_ready_o,
    input  line_t                       wb_wr_line_i,
    input  logic       [ MEM_TAG_W-1:0] wb_wr_tag_i,
    input  logic                        wb_w_valid_i,
    output logic                        wb_w_ready_o,
    input  beat_data_t                  wb_w_data_i,
    input  beat_strb_t                  wb_w_strb_i,
    input  logic                        wb_w_poison_i,
    input  logic                        wb_w_last_i,

    // wakeup events made in pyl2_mshr: fill entry, grant-ack entry and DMA frees
    input logic  [2:0] wake_ev_valid_i,
    input line_t [2:0] wake_ev_line_i,

    // to pyl2_mshr's wakeup events and error registers
    output logic    gack_freed_o,
    output line_t   gack_freed_line_o,
    output logic    gack_freed_chained_o,
    output logic    gack_err_valid_o,
    output client_t gack_err_client_o,
    output logic    probe_err_valid_o,
    output client_t probe_err_client_o,
    output logic    dma_free_valid_o,
    output line_t   dma_free_line_o,
    output logic    dma_err_valid_o,
    output line_t   dma_err_line_o,

    output logic [1:0] cmo_done_o
);
  localparam int unsigned EVENTS = 5;  // as in pyl2_mshr: two from the file, three ports

  logic         [       MSHRS-1:0] mshr_holds;
  logic         [       MSHRS-1:0] mshr_waylock;
  logic         [       MSHRS-1:0] mshr_waits;
  logic         [       MSHRS-1:0] mshr_vheld;
  logic         [       MSHRS-1:0] mshr_vprobing;
  b_opcode_e    [       MSHRS-1:0] mshr_probe_op;
  line_t        [       MSHRS-1:0] mshr_line;
  logic         [       MSHRS-1:0] park_line;
  logic         [       MSHRS-1:0] park_set;
  logic         [       MSHRS-1:0] retry;
  logic         [       MSHRS-1:0] retry_woken;  // woken retry waiters not yet at S2
  logic                            retry_wake;  // the grant-ack table keeps an entry: wake one
  logic                            retry_waits;
  logic                            cam_due;  // the S1 op is a woken retry waiter's replay
  logic         [       MSHRS-1:0] replay_ready;
  logic         [       MSHRS-1:0] victim_ready;
  logic         [       MSHRS-1:0] replay_load;
  logic         [       MSHRS-1:0] victim_load;
  logic         [       MSHRS-1:0] dma_free;

  logic                            probe_start_valid;
  mshr_id_t                        probe_start_mshr;
  b_msg_t                          probe_start_msg;
  logic         [       MSHRS-1:0] probe_done;

  logic         [      EVENTS-1:0] ev_valid;
  line_t        [      EVENTS-1:0] ev_line;
  logic         [       MSHRS-1:0] wake;
  logic         [       MSHRS-1:0] set_hit;
  way_mask_t    [       MSHRS-1:0] claim_ways;
  logic         [       MSHRS-1:0] claim_ordered;
  logic         [       MSHRS-1:0] claim_blocked;
  logic                            claim_freed_valid;
  line_t                           claim_freed_line;

  logic         [GACK_ENTRIES-1:0] gack_live;
  gack_entry_t  [GACK_ENTRIES-1:0] gack_entry;
  client_mask_t [       FILLQ-1:0] fill_sharers;

  logic                            dma_mem_wr_valid;
  logic                            dma_mem_wr_ready;
  line_t                           dma_mem_wr_line;
  logic         [   MEM_TAG_W-1:0] dma_mem_wr_tag;
  logic                            dma_w_valid;
  logic                            dma_w_ready;
  beat_data_t                      dma_w_data;
  beat_strb_t                      dma_w_strb;
  logic                            dma_w_last;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) mshr_line[i] = mshr_req_o[i].line;
    for (int f = 0; f < FILLQ; f++) fill_sharers[f] = fill_dir_i[f].sharers;
  end

  assign ev_valid[4:2] = wake_ev_valid_i;
  assign ev_line[4:2]  = wake_ev_line_i;

  logic [MSHRS-1:0] replay_missed;  // MSHRs whose replay follows their own miss
  logic alloc_s1_valid;
  mshr_id_t alloc_s1_id;
  line_t [MSHRS-1:0] wake_line;
  logic [MSHRS-1:0][MSHRS-1:0] mshr_arrived;  // waiter order at the line

  pyl2_mshr_file u_file (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pf_threshold_i(cfg_i.pf_threshold),
      .can_alloc_o(can_alloc_o),
      .can_alloc_pf_o(can_alloc_pf_o),
      .alloc_id_o(alloc_id_o),
      .alloc_valid_i(alloc_valid_i),
      .alloc_req_i(alloc_req_i),
      .alloc_s1_valid_o(alloc_s1_valid),
      .alloc_s1_id_o(alloc_s1_id),
      .out_valid_i(out_valid_i),
      .outcome_i(outcome_i),
      .out_locked_ways_i(cam_result_o.set_locked_ways),
      .missed_o(replay_missed),
      .gack_take_i(gack_take_i),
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
      .last_beat_i(last_beat_i),
      .written_i(written_i),
      .handoff_o(handoff_o),
      .grant_o(mshr_grant_o),
      .fill_replay_o(mshr_fill_replay_o),
      .cap_o(mshr_cap_o),
      .first_beat_i(first_beat_i),
      .join_start_i(join_start_i),
      .lead_o(mshr_lead_o),
      .join_members_o(join_members_o),
      .join_clients_o(join_clients_o),
      .vdone_valid_i(vdone_valid_i),
      .vdone_mshr_i(done_i.mshr),
      .dma_free_i(dma_free),
      .replay_ready_o(replay_ready),
      .victim_ready_o(victim_ready),
      .replay_load_i(replay_load),
      .victim_load_i(victim_load),
      .rd_credit_i(rd_credit_i),
      .rd_credit_take_o(rd_credit_take_o),
      .rd_valid_o(mem_rd_valid_o),
      .rd_ready_i(mem_rd_ready_i),
      .rd_line_o(mem_rd_line_o),
      .rd_tag_o(mem_rd_tag_o),
      .fwd_req_valid_o(fwd_req_valid_o),
      .fwd_req_mshr_o(fwd_req_mshr_o),
      .fwd_req_id_o(fwd_req_id_o),
      .req_o(mshr_req_o),
      .vline_o(mshr_vline_o),
      .way_o(mshr_way_o),
      .holds_o(mshr_holds),
      .waylock_o(mshr_waylock),
      .waits_o(mshr_waits),
      .vheld_o(mshr_vheld),
      .probing_o(mshr_probing_o),
      .vprobing_o(mshr_vprobing),
      .probe_op_o(mshr_probe_op),
      .older_o(mshr_older_o),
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

  pyl2_mshr_lock u_lock (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cam_valid_i(cam_valid_i),
      .cam_line_i(cam_line_i),
      .cam_is_replay_i(cam_is_replay_i),
      .cam_mshr_i(cam_mshr_i),
      .cam_result_o(cam_result_o),
      .mshr_line_i(mshr_line),
      .mshr_vline_i(mshr_vline_o),
      .mshr_way_i(mshr_way_o),
      .mshr_holds_i(mshr_holds),
      .mshr_waylock_i(mshr_waylock),
      .mshr_waits_i(mshr_waits),
      .mshr_vheld_i(mshr_vheld),
      .mshr_probing_i(mshr_probing_o),
      .mshr_vprobing_i(mshr_vprobing),
      .mshr_probe_op_i(mshr_probe_op),
      .arrived_i(mshr_arrived),
      .mshr_lead_i(mshr_lead_o),
      .mshr_claim_ways_i(claim_ways),
      .mshr_claim_ordered_i(claim_ordered),
      .fill_live_i(fill_live_i),
      .fill_merge_ok_i(fill_merge_ok_i),
      .fill_keeps_way_i(fill_keeps_way_i),
      .fill_line_i(fill_line_i),
      .fill_way_i(fill_way_i),
      .fill_sharers_i(fill_sharers),
      .fill_cam_hit_o(fill_cam_hit_o),
      .gack_live_i(gack_live),
      .gack_entry_i(gack_entry),
      .wb_match_ok_i(wb_match_ok_i),
      .wb_line_i(wb_line_i),
      .out_valid_i(out_valid_i),
      .outcome_i(outcome_i),
      .gack_take_i(gack_take_i),
      .gack_entry_take_i(gack_entry_i)
  );

  // as in pyl2_mshr: an allocation's line from the pipe in its S1 cycle
  always_comb begin
    wake_line = mshr_line;
    if (alloc_s1_valid) wake_line[alloc_s1_id] = alloc_req_i.line;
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
      .b_valid_o(b_valid_o),
      .b_msg_o(b_msg_o),
      .b_ready_i(b_ready_i),
      .ack_valid_i(probe_ack_valid_i),
      .ack_mshr_i(ack_i.mshr),
      .ack_client_i(ack_i.client),
      .done_o(probe_done),
      .err_valid_o(probe_err_valid_o),
      .err_client_o(probe_err_client_o)
  );

  pyl2_mshr_work u_work (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .replay_ready_i(replay_ready),
      .victim_ready_i(victim_ready),
      .req_i(mshr_req_o),
      .vline_i(mshr_vline_o),
      .way_i(mshr_way_o),
      .fill_ready_i(fill_work_ready_i),
      .fill_line_i(fill_line_i),
      .fill_way_i(fill_way_i),
      .fill_dir_i(fill_dir_i),
      .wb_free_any_i(wb_free_any_i),
      .wb_free_id_i(wb_free_id_i),
      .missed_i(replay_missed),
      .work_valid_o(work_valid_o),
      .work_o(work_o),
      .work_ready_i(work_ready_i),
      .replay_load_o(replay_load),
      .victim_load_o(victim_load),
      .fill_load_o(fill_load_o),
      .wb_rsv_valid_o(wb_rsv_valid_o),
      .wb_rsv_line_o(wb_rsv_line_o)
  );

  pyl2_gack u_gack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .avail_o(gack_avail_o),
      .free_id_o(gack_id_o),
      .pipe_take_i(gack_take_i),
      .pipe_entry_i(gack_entry_i),
      .fill_take_i(fill_gack_take_i),
      .fill_entry_i(fill_gack_entry_i),
      .fill_id_i(fill_gack_fill_i),
      .fill_grant_o(fill_gack_grant_o),
      .retry_wait_i(retry_waits),
      .cam_due_i(cam_due),
      .retry_wake_o(retry_wake),
      .e_valid_i(e_valid_i),
      .e_client_i(e_client_i),
      .e_entry_i(e_entry_i),
      .live_o(gack_live),
      .entry_o(gack_entry),
      .unchain_valid_i(fill_freed_i),
      .unchain_fill_i(fill_freed_id_i),
      .unchain_open_o(fill_freed_gack_open_o),
      .freed_o(gack_freed_o),
      .freed_line_o(gack_freed_line_o),
      .freed_chained_o(gack_freed_chained_o),
      .err_valid_o(gack_err_valid_o),
      .err_client_o(gack_err_client_o)
  );

  assign retry_waits = (retry != '0);
  assign cam_due = cam_valid_i && cam_is_replay_i && retry_woken[cam_mshr_i];

  pyl2_mshr_dma u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .out_valid_i(out_valid_i),
      .outcome_i(outcome_i),
      .mshr_req_i(mshr_req_o),
      .wb_live_i(wb_live_i),
      .free_o(dma_free),
      .free_valid_o(dma_free_valid_o),
      .free_line_o(dma_free_line_o),
      .wr_valid_o(dma_mem_wr_valid),
      .wr_ready_i(dma_mem_wr_ready),
      .wr_line_o(dma_mem_wr_line),
      .wr_tag_o(dma_mem_wr_tag),
      .w_valid_o(dma_w_valid),
      .w_ready_i(dma_w_ready),
      .w_data_o(dma_w_data),
      .w_strb_o(dma_w_strb),
      .w_last_o(dma_w_last),
      .b_valid_i(mem_b_valid_i),
      .b_tag_i(mem_b_tag_i),
      .b_error_i(mem_b_error_i),
      .lookup_valid_o(dma_wr_valid_o),
      .lookup_free_i(dma_wr_free_i),
      .lookup_o(dma_wr_o),
      .lookup_data_i(dma_wr_data_i),
      .lookup_strb_i(dma_wr_strb_i),
      .done_valid_o(dma_done_valid_o),
      .done_o(dma_done_o),
      .done_grant_i(dma_done_grant_i),
      .err_valid_o(dma_err_valid_o),
      .err_line_o(dma_err_line_o)
  );

  pyl2_mshr_wr_mux u_wr_mux (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wb_wr_valid_i(wb_wr_valid_i),
      .wb_wr_ready_o(wb_wr_ready_o),
      .wb_wr_line_i(wb_wr_line_i),
      .wb_wr_tag_i(wb_wr_tag_i),
      .wb_w_valid_i(wb_w_valid_i),
      .wb_w_ready_o(wb_w_ready_o),
      .wb_w_data_i(wb_w_data_i),
      .wb_w_strb_i(wb_w_strb_i),
      .wb_w_poison_i(wb_w_poison_i),
      .wb_w_last_i(wb_w_last_i),
      .dma_wr_valid_i(dma_mem_wr_valid),
      .dma_wr_ready_o(dma_mem_wr_ready),
      .dma_wr_line_i(dma_mem_wr_line),
      .dma_wr_tag_i(dma_mem_wr_tag),
      .dma_w_valid_i(dma_w_valid),
      .dma_w_ready_o(dma_w_ready),
      .dma_w_data_i(dma_w_data),
      .dma_w_strb_i(dma_w_strb),
      .dma_w_last_i(dma_w_last),
      .wr_valid_o(mem_wr_valid_o),
      .wr_ready_i(mem_wr_ready_i),
      .wr_line_o(mem_wr_line_o),
      .wr_tag_o(mem_wr_tag_o),
      .w_valid_o(mem_w_valid_o),
      .w_ready_i(mem_w_ready_i),
      .w_data_o(mem_w_data_o),
      .w_strb_o(mem_w_strb_o),
      .w_poison_o(mem_w_poison_o),
      .w_last_o(mem_w_last_o)
  );
endmodule
