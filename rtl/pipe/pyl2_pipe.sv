// One bank's lookup pipeline: S0 pick and booking, S1 tag read and lock cam,
// S2 decision on the forwarded row, S3 row write, S4/S5 data return; C ingress
// buffer, D pool and scrub source.

module pyl2_pipe
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input bank_t bank_id_i,
    input cfg_t  cfg_i,

    pyl2_acand_if.bank acand,
    pyl2_c_if.bank c_in,
    pyl2_dslot_if.bank d_out,  // SLOTS = DPOOL
    pyl2_tagdir_if.pipe tagdir,
    pyl2_data_if.pipe data,
    pyl2_pipe_mshr_if.pipe mshr,

    // CMO engine line operations (idle where no engine is connected)
    input logic cmo_valid_i = 1'b0,
    input req_t cmo_req_i = '0,
    output logic cmo_take_o,
    output logic cmo_err_o,  // registered: a CMO op met a tag parity error
    output logic cmo_row_valid_o,  // registered: a walk row op ended at S2 (OUT_ROW)
    output cmo_row_t cmo_row_o,
    // prefetcher: requests into S0, training from S2
    input  logic    pf_valid_i,
    input  req_t    pf_req_i,
    output logic    pf_take_o,
    output logic    train_valid_o,   // demand miss, or first demand hit of a prefetched line
    output client_t train_client_o,
    output line_t   train_line_o,
    // DMA line operations: the I/O candidate of S0, write bytes, S5 read beats and done
    input  logic        dma_req_valid_i,
    input  logic        dma_hold_i,        // take no DMA request now: the MSHR side waits
    input  req_t        dma_req_i,
    output logic        dma_req_ready_o,
    output logic        dma_wr_claim_o,
    output dma_lookup_t dma_wr_o,
    input  beat_data_t  dma_wr_data_i,
    input  beat_strb_t  dma_wr_strb_i,
    output logic        dma_rd_valid_o,
    output dma_beat_t   dma_rd_o,
    output logic        dma_done_valid_o,
    output dma_done_t   dma_done_o,

    output evt_t                         evt_o,
    output err_rpt_t [PIPE_ERR_SRCS-1:0] err_o   // decision, data read, poison in
);
  // ---------------------------------------------------------------------------
  // C ingress and D pool
  // ---------------------------------------------------------------------------
  logic cin_valid;
  c_hdr_t cin_hdr;
  cin_id_t cin_id;
  logic cin_data;
  logic cin_take;
  logic cin_free_s2;
  logic cin_free_burst;
  cin_id_t cin_free_burst_id;
  cin_id_t cin_rd_id;
  beat_t cin_rd_beat;
  beat_data_t cin_rd_data;
  logic cin_rd_corrupt;

  op_t op_s1;
  op_t op_s2;

  pyl2_pipe_cin u_cin (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .c_in(c_in),
      .head_valid_o(cin_valid),
      .head_hdr_o(cin_hdr),
      .head_id_o(cin_id),
      .head_data_o(cin_data),
      .take_i(cin_take),
      .free_i(cin_free_s2 || cin_free_burst),
      .free_id_i(cin_free_s2 ? op_s2.c_entry : cin_free_burst_id),
      .rd_id_i(cin_rd_id),
      .rd_beat_i(cin_rd_beat),
      .rd_data_o(cin_rd_data),
      .rd_corrupt_o(cin_rd_corrupt)
  );

  logic dslot_avail;
  dpool_id_t dslot_book_id;
  logic dslot_book;
  logic dslot_open;
  d_hdr_t dslot_hdr;
  logic dslot_dataless;
  logic dslot_release;
  logic dslot_beat;
  dpool_id_t dslot_beat_id;
  beat_t dslot_beat_idx;
  beat_data_t dslot_beat_data;
  logic dslot_beat_corrupt;
  logic [DPOOL-1:0] dslot_booked;

  pyl2_pipe_dpool u_dpool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .d_out(d_out),
      .avail_o(dslot_avail),
      .book_id_o(dslot_book_id),
      .book_i(dslot_book),
      .open_i(dslot_open),
      .open_id_i(op_s2.dslot),
      .open_hdr_i(dslot_hdr),
      .open_dataless_i(dslot_dataless),
      .release_i(dslot_release),
      .release_id_i(op_s2.dslot),
      .beat_i(dslot_beat),
      .beat_id_i(dslot_beat_id),
      .beat_idx_i(dslot_beat_idx),
      .beat_data_i(dslot_beat_data),
      .beat_corrupt_i(dslot_beat_corrupt),
      .booked_o(dslot_booked)
  );

  // ---------------------------------------------------------------------------
  // S0
  // ---------------------------------------------------------------------------
  op_t op_s0;
  logic fill_hold;
  logic s2_hit;
  logic [MSHRS-1:0] victim_dirty_q;
  logic miss_dirty;
  logic c_dirty_mshr;
  logic s3_wr_valid;
  set_t s3_wr_set;
  tag_row_t s3_wr_row;
  logic unbook;
  logic unbook_rmw;

  // Scrub source: queue of corrected beats, walk, forced-slot counter
  logic scrub_valid;
  scrub_sched_t scrub_sched;
  scrub_pos_t scrub_pos;
  logic scrub_take;
  logic scrub_retry;
  logic scrub_issue;
  logic scrub_push;
  set_t scrub_push_set;
  way_t scrub_push_way;
  beat_t scrub_push_beat;
  logic [SCRUB_QUEUE-1:0] scrub_queue_valid;

  pyl2_pipe_scrub u_scrub (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(cfg_i.scrub_enable),
      .interval_i(cfg_i.scrub_interval),
      .push_i(scrub_push),
      .push_set_i(scrub_push_set),
      .push_way_i(scrub_push_way),
      .push_beat_i(scrub_push_beat),
      .valid_o(scrub_valid),
      .sched_o(scrub_sched),
      .pos_o(scrub_pos),
      .take_i(scrub_take),
      .s2_queue_i(op_s2.valid && (op_s2.kind == OPK_SCRUB) && !op_s2.scrub.walk),
      .s2_qid_i(op_s2.scrub.qid),
      .s2_retry_i(scrub_retry),
      .queue_valid_o(scrub_queue_valid)
  );

  // The I/O port's candidate slot (CLIENTS) carries this bank's DMA requests; the fabric's
  // own slot there (idle at the top level, used by the pipe bench) goes when DMA is idle
  pyl2_acand_if acand_io ();
  logic io_from_dma;
  assign io_from_dma = dma_req_valid_i && !dma_hold_i;
  always_comb begin
    acand_io.valid = acand.valid;
    acand_io.req   = acand.req;
    if (io_from_dma) begin
      acand_io.valid[CLIENTS] = 1'b1;
      acand_io.req[CLIENTS]   = dma_req_i;
    end
    acand.take = acand_io.take;
    acand.take[CLIENTS] = acand_io.take[CLIENTS] && !io_from_dma;
  end
  assign dma_req_ready_o = acand_io.take[CLIENTS] && io_from_dma;

  logic unbook_line_rmw;

  pyl2_pipe_s0_arb u_s0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_i(tagdir.init_done),
      .c_valid_i(cin_valid),
      .c_hdr_i(cin_hdr),
      .c_id_i(cin_id),
      .c_data_i(cin_data),
      .c_take_o(cin_take),
      .work_valid_i(mshr.work_valid),
      .work_i(mshr.work),
      .work_ready_o(mshr.work_ready),
      .fill_hold_i(fill_hold),
      .victim_dirty_i(victim_dirty_q[mshr.work.mshr]),
      .hand_back_i(op_s2.valid && (op_s2.kind == OPK_ACQUIRE) && op_s2.line_booked && !s2_hit),
      .can_alloc_i(mshr.can_alloc),
      .can_alloc_pf_i(mshr.can_alloc_pf),
      .alloc_id_i(mshr.alloc_id),
      .alloc_valid_o(mshr.alloc_valid),
      .acand(acand_io),
      .cmo_valid_i(cmo_valid_i),
      .cmo_req_i(cmo_req_i),
      .cmo_take_o(cmo_take_o),
      .pf_valid_i(pf_valid_i),
      .pf_req_i(pf_req_i),
      .pf_take_o(pf_take_o),
      .scrub_valid_i(scrub_valid),
      .scrub_sched_i(scrub_sched),
      .scrub_pos_i(scrub_pos),
      .scrub_take_o(scrub_take),
      .dslot_avail_i(dslot_avail),
      .dslot_id_i(dslot_book_id),
      .dslot_book_o(dslot_book),
      .s3_wr_valid_i(s3_wr_valid),
      .s3_wr_set_i(s3_wr_set),
      .unbook_i(unbook),
      .unbook_rmw_i(unbook_rmw),
      .unbook_line_rmw_i(unbook_line_rmw),
      .unbook_subbank_i(subbank_of_line(op_s2.line)),
      .op_o(op_s0),
      .tag_rd_valid_o(tagdir.rd_valid),
      .tag_rd_set_o(tagdir.rd_set)
  );

  // ---------------------------------------------------------------------------
  // S1: tag macro read; lock cam
  // ---------------------------------------------------------------------------
  logic s1_fwd3;  // the op now in S2 is one ahead: its row is in S3 when this op is in S2
  logic s1_fwd4;  // the op now in S3 is two ahead: its row is in S4 then

  logic s1_valid;
  logic s2_valid;
  op_t  op_s1_q;
  op_t  op_s2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= op_s0.valid;
      s2_valid <= s1_valid;
    end
  end

  // Op payload needs no reset: used only under the stage valid
  always_ff @(posedge clk_i) begin
    op_s1_q <= op_s0;
    op_s2_q <= op_s1;
  end

  always_comb begin
    op_s1 = op_s1_q;
    op_s1.valid = s1_valid;
    op_s2 = op_s2_q;
    op_s2.valid = s2_valid;
  end

  assign mshr.cam_valid = op_s1.valid && op_s1.reads_tag;
  assign mshr.cam_line = op_s1.line;
  assign mshr.cam_is_replay = op_s1.holds_mshr && (op_s1.src == SRC_WORK);
  assign mshr.cam_mshr = op_s1.mshr;
  // The request of an S0 allocation, a cycle later: registered, as the MSHR file reads it
  // first at S2
  assign mshr.alloc_req = op_s1.req;

  assign s1_fwd3 = op_s2.valid && (set_of(op_s2.line) == set_of(op_s1.line));
  assign s1_fwd4 = s3_wr_valid && (s3_wr_set == set_of(op_s1.line));

  tag_row_t row_s2_mem;
  way_mask_t parity_s2_mem;
  logic fwd3_s2;
  logic fwd4_s2;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fwd3_s2 <= 1'b0;
      fwd4_s2 <= 1'b0;
    end else begin
      fwd3_s2 <= s1_fwd3;
      fwd4_s2 <= s1_fwd4;
    end
  end

  // Macro output registered at the end of S1
  always_ff @(posedge clk_i) begin
    row_s2_mem <= tagdir.rd_row;
    parity_s2_mem <= tagdir.rd_parity_err;
  end

  // ---------------------------------------------------------------------------
  // S2: forwarded row and decision
  // ---------------------------------------------------------------------------
  logic s4_wr_valid;
  tag_row_t s4_wr_row;
  tag_row_t row_s2;
  way_mask_t parity_s2;
  logic use_s3;
  logic use_s4;

  // Rows written but not yet visible in the read: S3 (newest) over S4
  assign use_s3 = fwd3_s2 && s3_wr_valid;
  assign use_s4 = fwd4_s2 && s4_wr_valid;
  assign row_s2 = use_s3 ? s3_wr_row : (use_s4 ? s4_wr_row : row_s2_mem);
  assign parity_s2 = (use_s3 || use_s4 || !op_s2.reads_tag) ? '0 : parity_s2_mem;

  ahead_lock_t lock_s2;
  ahead_lock_t lock_s3;
  ahead_lock_t lock_s4;
  ahead_lock_t ahead[2];
  assign ahead[0] = lock_s3;
  assign ahead[1] = lock_s4;

  logic row_wr;
  tag_row_t row_new;
  late_t late_s2;
  burst_t burst_s2;
  err_rpt_t err_s2;
  evt_t evt_s2;
  logic cmo_err_s2;
  way_mask_t cmo_row_ways_s2;

  pyl2_pipe_decide u_decide (
      .bank_id_i(bank_id_i),
      .part_mask_i(cfg_i.part_mask),
      .op_i(op_s2),
      .row_i(row_s2),
      .parity_err_i(parity_s2),
      .cam_i(mshr.cam_result),
      .ahead_i(ahead),
      .gack_avail_i(mshr.gack_avail),
      .gack_id_i(mshr.gack_id),
      .join_ok_i(mshr.merge_join_ok),
      .adopt_ok_i(mshr.merge_adopt_ok),
      .row_wr_o(row_wr),
      .row_o(row_new),
      .out_valid_o(mshr.out_valid),
      .outcome_o(mshr.outcome),
      .gack_take_o(mshr.gack_take),
      .gack_entry_o(mshr.gack_entry),
      .late_o(late_s2),
      .dslot_open_o(dslot_open),
      .dslot_hdr_o(dslot_hdr),
      .dslot_dataless_o(dslot_dataless),
      .dslot_release_o(dslot_release),
      .burst_o(burst_s2),
      .unbook_o(unbook),
      .unbook_rmw_o(unbook_rmw),
      .unbook_line_rmw_o(unbook_line_rmw),
      .cin_free_o(cin_free_s2),
      .miss_dirty_o(miss_dirty),
      .hit_o(s2_hit),
      .c_dirty_mshr_o(c_dirty_mshr),
      .scrub_retry_o(scrub_retry),
      .scrub_issue_o(scrub_issue),
      .cmo_err_o(cmo_err_s2),
      .cmo_row_ways_o(cmo_row_ways_s2),
      .lock_o(lock_s2),
      .err_o(err_s2),
      .evt_o(evt_s2)
  );

  // Victims that may be Dirty, per MSHR: set by the miss (victim Dirty then) or by
  // probe or release data landing in the line that MSHR probes; a VICTIM pass of a
  // clean victim books no data cycles

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      victim_dirty_q <= '0;
    end else if (op_s2.valid) begin
      if (mshr.out_valid && ((mshr.outcome.kind == OUT_MISS) ||
                             (mshr.outcome.kind == OUT_CMO_WB))) begin
        victim_dirty_q[mshr.outcome.mshr] <= miss_dirty;
      end
      if (c_dirty_mshr) victim_dirty_q[mshr.cam_result.probe_mshr] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // S3 row write, S4 last written row, ahead locks
  // ---------------------------------------------------------------------------
  set_t s4_wr_set;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_wr_valid <= 1'b0;
      s4_wr_valid <= 1'b0;
      lock_s3 <= '0;
      lock_s4 <= '0;
    end else begin
      s3_wr_valid <= op_s2.valid && row_wr;
      s4_wr_valid <= s3_wr_valid;
      lock_s3 <= op_s2.valid ? lock_s2 : '0;
      lock_s4 <= lock_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_wr_set <= set_of(op_s2.line);
    s3_wr_row <= row_new;
    s4_wr_set <= s3_wr_set;
    s4_wr_row <= s3_wr_row;
  end

  assign tagdir.wr_valid = s3_wr_valid;
  assign tagdir.wr_set   = s3_wr_set;
  assign tagdir.wr_row   = s3_wr_row;

  // ---------------------------------------------------------------------------
  // Late reports: ack and work done at S2 + BEATS - 1
  // ---------------------------------------------------------------------------
  localparam int unsigned LATE_STAGES = BEATS - 1;
  late_t [LATE_STAGES-1:0] late_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      late_q <= '0;
    end else begin
      late_q[0] <= op_s2.valid ? late_s2 : '0;
      for (int i = 1; i < LATE_STAGES; i++) late_q[i] <= late_q[i-1];
    end
  end

  // A FILL pass starts only after every Release ahead of it has reported its
  // merge, so the fill entry's directory image already holds the release
  function automatic logic is_release(input logic valid, input op_kind_e kind,
                                      input c_opcode_e opcode);
    return valid && (kind == OPK_C) && ((opcode == C_RELEASE) || (opcode == C_RELEASE_DATA));
  endfunction

  always_comb begin
    fill_hold = is_release(op_s1.valid, op_s1.kind, op_s1.c_hdr.opcode) ||
        is_release(op_s2.valid, op_s2.kind, op_s2.c_hdr.opcode);
    for (int i = 0; i < LATE_STAGES; i++) begin
      if (late_q[i].ack_valid && (late_q[i].ack.kind == ACK_RELEASE_FILL)) fill_hold = 1'b1;
    end
  end

  assign mshr.ack_valid = late_q[LATE_STAGES-1].ack_valid;
  assign mshr.ack = late_q[LATE_STAGES-1].ack;
  assign mshr.done_valid = late_q[LATE_STAGES-1].done_valid;
  assign mshr.done = late_q[LATE_STAGES-1].done;

  // ---------------------------------------------------------------------------
  // Data path
  // ---------------------------------------------------------------------------
  burst_t burst_go;
  logic dpath_busy;
  err_rpt_t err_s5;
  err_rpt_t err_poison;

  always_comb begin
    burst_go = burst_s2;
    burst_go.valid = op_s2.valid && burst_s2.valid;
  end

  pyl2_pipe_dpath u_dpath (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .burst_i(burst_go),
      .s1_fill_i(op_s1.valid && (op_s1.kind == OPK_FILL)),
      .s1_fill_id_i(op_s1.work.fill_id),
      .s1_fill_set_i(set_of(op_s1.line)),
      .s1_fill_way_i(op_s1.work.way),
      .s1_fill_line_i(op_s1.line),
      .s2_c_data_i(op_s2.valid && (op_s2.kind == OPK_C) && op_s2.c_data),
      .s2_c_entry_i(op_s2.c_entry),
      .s2_dma_write_i(op_s2.valid && (op_s2.kind == OPK_DMA) && (op_s2.req.kind == REQ_DMA_WRITE)),
      .s2_dma_tag_i(op_s2.req.dma_tag),
      .s2_atomic_i(op_s2.valid && (op_s2.kind == OPK_ATOMIC)),
      .s2_scrub_i(op_s2.valid && (op_s2.kind == OPK_SCRUB)),
      .busy_o(dpath_busy),
      .data(data),
      .cin_rd_id_o(cin_rd_id),
      .cin_rd_beat_o(cin_rd_beat),
      .cin_rd_data_i(cin_rd_data),
      .cin_rd_corrupt_i(cin_rd_corrupt),
      .cin_free_o(cin_free_burst),
      .cin_free_id_o(cin_free_burst_id),
      .fill_rd_id_o(mshr.fill_rd_id),
      .fill_rd_beat_o(mshr.fill_rd_beat),
      .fill_rd_data_i(mshr.fill_rd_data),
      .fill_rd_poison_i(mshr.fill_rd_poison),
      .fill_wr_valid_o(mshr.fill_wr_valid),
      .fill_wr_id_o(mshr.fill_wr_id),
      .fill_wr_beat_o(mshr.fill_wr_beat),
      .fill_wr_data_o(mshr.fill_wr_data),
      .fill_wr_corrupt_o(mshr.fill_wr_corrupt),
      .dslot_beat_o(dslot_beat),
      .dslot_id_o(dslot_beat_id),
      .dslot_idx_o(dslot_beat_idx),
      .dslot_data_o(dslot_beat_data),
      .dslot_corrupt_o(dslot_beat_corrupt),
      .wb_wr_valid_o(mshr.wb_wr_valid),
      .wb_wr_id_o(mshr.wb_wr_id),
      .wb_wr_beat_o(mshr.wb_wr_beat),
      .wb_wr_data_o(mshr.wb_wr_data),
      .wb_wr_poison_o(mshr.wb_wr_poison),
      .scrub_push_o(scrub_push),
      .scrub_push_set_o(scrub_push_set),
      .scrub_push_way_o(scrub_push_way),
      .scrub_push_beat_o(scrub_push_beat),
      .dma_wr_claim_o(dma_wr_claim_o),
      .dma_wr_o(dma_wr_o),
      .dma_wr_data_i(dma_wr_data_i),
      .dma_wr_strb_i(dma_wr_strb_i),
      .dma_rd_valid_o(dma_rd_valid_o),
      .dma_rd_o(dma_rd_o),
      .dma_done_valid_o(dma_done_valid_o),
      .dma_done_o(dma_done_o),
      .err_o(err_s5),
      .poison_err_o(err_poison)
  );

  assign train_valid_o  = op_s2.valid && (evt_s2.miss || evt_s2.pf_useful);
  assign train_client_o = op_s2.req.client;
  assign train_line_o   = op_s2.line;

  // ---------------------------------------------------------------------------
  // Events and errors: each source has its own registered report to the logs
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_o <= '0;
      err_o <= '0;
      cmo_err_o <= 1'b0;
      cmo_row_valid_o <= 1'b0;
    end else begin
      cmo_row_valid_o <= op_s2.valid && mshr.out_valid && (mshr.outcome.kind == OUT_ROW);
      evt_o <= op_s2.valid ? evt_s2 : '0;
      cmo_err_o <= op_s2.valid && cmo_err_s2;
      err_o[0] <= op_s2.valid ? err_s2 : '0;
      err_o[1] <= err_s5;
      err_o[2] <= err_poison;
    end
  end

  always_ff @(posedge clk_i) begin
    cmo_row_o.set  <= set_of(op_s2.line);
    cmo_row_o.ways <= cmo_row_ways_s2;
  end

  logic unused_pipe;
  assign unused_pipe = ^{s4_wr_set, dpath_busy, dslot_booked, cfg_i.pf_enable, cfg_i.pf_threshold,
                        cfg_i.inject_arm, cfg_i.inject_double, cfg_i.inject_tag, cfg_i.inject_way, scrub_issue, scrub_queue_valid};

endmodule
