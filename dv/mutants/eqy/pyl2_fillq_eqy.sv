// Proof-only wrapper of pyl2_fillq for equivalence checks: the freed-entry outputs as
// pyl2_mshr_unit's consumers read them (the wake event and the grant-ack unchain).

module pyl2_fillq_eqy
  import pyl2_pkg::*;
(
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
    output logic rd_credit_o,
    input  logic rd_credit_take_i,
    output logic fwd_credit_o,
    input  logic fwd_credit_take_i,

    // the MSHRs' requests, read at a line's first beat
    input line_t   [MSHRS-1:0] mshr_line_i,
    input way_t    [MSHRS-1:0] mshr_way_i,
    input client_t [MSHRS-1:0] mshr_client_i,
    input source_t [MSHRS-1:0] mshr_source_i,
    input mesi_e   [MSHRS-1:0] mshr_cap_i,
    input logic    [MSHRS-1:0] mshr_grant_i,
    input logic    [MSHRS-1:0] mshr_replay_i,
    input logic    [MSHRS-1:0] mshr_prefetch_i,
    input logic    [MSHRS-1:0] mshr_dma_i,
    input dma_tag_t [MSHRS-1:0] mshr_dma_tag_i,

    output logic [MSHRS-1:0] last_beat_o,
    input  logic [MSHRS-1:0] handoff_i,
    output logic [MSHRS-1:0] written_o,

    // grant-ack entry, taken before beat 0 is offered
    output logic        gack_take_o,
    output gack_entry_t gack_entry_o,
    input  logic        gack_grant_i,
    input  gack_id_t    gack_id_i,
    input  logic        gack_freed_i,
    input  gack_id_t    gack_freed_id_i,

    // D slots (one per entry)
    output logic       [FILLQ-1:0]            d_valid_o,
    output d_hdr_t     [FILLQ-1:0]            d_hdr_o,
    output logic       [FILLQ-1:0][BEATS-1:0] d_beat_valid_o,
    output beat_data_t [FILLQ-1:0][BEATS-1:0] d_data_o,
    output logic       [FILLQ-1:0][BEATS-1:0] d_corrupt_o,
    input  logic       [FILLQ-1:0]            d_done_i,

    // DMA read beats, one a cycle when granted; the line's last one carries its done
    output logic      dma_rd_valid_o,
    output dma_beat_t dma_rd_o,
    output logic      dma_rd_last_o,
    input  logic      dma_rd_grant_i,

    // FILL work
    output logic       [FILLQ-1:0] work_ready_o,
    output dir_entry_t [FILLQ-1:0] dir_o,
    input  logic       [FILLQ-1:0] work_load_i,
    input  logic                   done_valid_i,
    input  fill_id_t               done_id_i,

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
    input  logic  [FILLQ-1:0] cam_hit_i,
    output logic  [FILLQ-1:0] live_o,
    output logic  [FILLQ-1:0] merge_ok_o,
    output logic  [FILLQ-1:0] keeps_way_o,
    output line_t [FILLQ-1:0] line_o,
    output way_t  [FILLQ-1:0] way_o,

    output logic      [MEM_PORTS-1:0] err_valid_o,
    output err_kind_e [MEM_PORTS-1:0] err_kind_o,
    output line_t     [MEM_PORTS-1:0] err_line_o,
    output client_t   [MEM_PORTS-1:0] err_client_o,

    // freed entry: ev_valid[2]/ev_line[2] into pyl2_mshr_wake, unchain into pyl2_gack
    output logic     freed_o,
    output logic     wake_valid_o,
    output line_t    wake_line_o,      // read by pyl2_mshr_wake only with its valid
    output logic     unchain_valid_o,
    output gack_id_t unchain_id_o      // read by pyl2_gack only with its valid
);
  line_t freed_line;
  logic freed_gack_open;
  gack_id_t freed_gack_id;
  logic freed_replay;

  pyl2_fillq u_fillq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_id_i(bank_id_i),
      .r_valid_i(r_valid_i),
      .r_ready_o(r_ready_o),
      .r_tag_i(r_tag_i),
      .r_data_i(r_data_i),
      .r_poison_i(r_poison_i),
      .r_error_i(r_error_i),
      .fwd_valid_i(fwd_valid_i),
      .fwd_ready_o(fwd_ready_o),
      .fwd_mshr_i(fwd_mshr_i),
      .fwd_data_i(fwd_data_i),
      .fwd_poison_i(fwd_poison_i),
      .rd_credit_o(rd_credit_o),
      .rd_credit_take_i(rd_credit_take_i),
      .fwd_credit_o(fwd_credit_o),
      .fwd_credit_take_i(fwd_credit_take_i),
      .mshr_line_i(mshr_line_i),
      .mshr_way_i(mshr_way_i),
      .mshr_client_i(mshr_client_i),
      .mshr_source_i(mshr_source_i),
      .mshr_cap_i(mshr_cap_i),
      .mshr_grant_i(mshr_grant_i),
      .mshr_replay_i(mshr_replay_i),
      .mshr_prefetch_i(mshr_prefetch_i),
      .mshr_dma_i(mshr_dma_i),
      .mshr_dma_tag_i(mshr_dma_tag_i),
      .last_beat_o(last_beat_o),
      .handoff_i(handoff_i),
      .written_o(written_o),
      .gack_take_o(gack_take_o),
      .gack_entry_o(gack_entry_o),
      .gack_grant_i(gack_grant_i),
      .gack_id_i(gack_id_i),
      .gack_freed_i(gack_freed_i),
      .gack_freed_id_i(gack_freed_id_i),
      .d_valid_o(d_valid_o),
      .d_hdr_o(d_hdr_o),
      .d_beat_valid_o(d_beat_valid_o),
      .d_data_o(d_data_o),
      .d_corrupt_o(d_corrupt_o),
      .d_done_i(d_done_i),
      .dma_rd_valid_o(dma_rd_valid_o),
      .dma_rd_o(dma_rd_o),
      .dma_rd_last_o(dma_rd_last_o),
      .dma_rd_grant_i(dma_rd_grant_i),
      .work_ready_o(work_ready_o),
      .dir_o(dir_o),
      .work_load_i(work_load_i),
      .done_valid_i(done_valid_i),
      .done_id_i(done_id_i),
      .rd_id_i(rd_id_i),
      .rd_beat_i(rd_beat_i),
      .rd_data_o(rd_data_o),
      .rd_poison_o(rd_poison_o),
      .wr_valid_i(wr_valid_i),
      .wr_id_i(wr_id_i),
      .wr_beat_i(wr_beat_i),
      .wr_data_i(wr_data_i),
      .wr_corrupt_i(wr_corrupt_i),
      .rel_valid_i(rel_valid_i),
      .rel_id_i(rel_id_i),
      .rel_client_i(rel_client_i),
      .rel_dirty_i(rel_dirty_i),
      .cam_hit_i(cam_hit_i),
      .live_o(live_o),
      .merge_ok_o(merge_ok_o),
      .keeps_way_o(keeps_way_o),
      .line_o(line_o),
      .way_o(way_o),
      .freed_o(freed_o),
      .freed_line_o(freed_line),
      .freed_gack_open_o(freed_gack_open),
      .freed_gack_id_o(freed_gack_id),
      .freed_replay_o(freed_replay),
      .err_valid_o(err_valid_o),
      .err_kind_o(err_kind_o),
      .err_line_o(err_line_o),
      .err_client_o(err_client_o)
  );

  // as in pyl2_mshr_unit: the last holder of the line wakes its waiters, else the grant-ack
  // entry is unchained
  assign wake_valid_o = freed_o && !freed_replay && !freed_gack_open;
  assign wake_line_o = wake_valid_o ? freed_line : '0;
  assign unchain_valid_o = freed_o && freed_gack_open;
  assign unchain_id_o = unchain_valid_o ? freed_gack_id : '0;

endmodule
