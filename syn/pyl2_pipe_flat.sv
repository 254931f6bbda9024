// Layout wrapper: pyl2_pipe with its interfaces (A candidates, C ingress, D pool, tag and
// data arrays, MSHR side) as flat ports, so the unit can be placed and routed on its own.

module pyl2_pipe_flat
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input bank_t bank_id_i,
    input cfg_t  cfg_i,

    // A candidates from the fabric
    input  logic [ACAND-1:0] acand_valid_i,
    input  req_t [ACAND-1:0] acand_req_i,
    output logic [ACAND-1:0] acand_take_o,

    // C ingress
    input  logic       c_valid_i,
    output logic       c_ready_o,
    input  c_hdr_t     c_hdr_i,
    input  beat_data_t c_data_i,
    input  logic       c_corrupt_i,
    input  logic       c_last_i,

    // D pool slots
    output logic       [DPOOL-1:0]            d_valid_o,
    output d_hdr_t     [DPOOL-1:0]            d_hdr_o,
    output logic       [DPOOL-1:0][BEATS-1:0] d_beat_valid_o,
    output beat_data_t [DPOOL-1:0][BEATS-1:0] d_data_o,
    output logic       [DPOOL-1:0][BEATS-1:0] d_corrupt_o,
    input  logic       [DPOOL-1:0]            d_done_i,

    // tag and directory arrays
    output logic      tagdir_rd_valid_o,
    output set_t      tagdir_rd_set_o,
    input  tag_row_t  tagdir_rd_row_i,
    input  way_mask_t tagdir_rd_parity_err_i,
    output logic      tagdir_wr_valid_o,
    output set_t      tagdir_wr_set_o,
    output tag_row_t  tagdir_wr_row_o,
    input  logic      tagdir_init_done_i,

    // data arrays
    output logic                         data_req_valid_o,
    output data_op_e                     data_req_op_o,
    output set_t                         data_req_set_o,
    output way_t                         data_req_way_o,
    output beat_t                        data_req_beat_o,
    output beat_data_t                   data_req_wdata_o,
    output beat_strb_t                   data_req_wstrb_o,
    output word_mask_t                   data_req_wpoison_o,
    output logic                         data_req_amo_o,
    output amo_op_e                      data_req_amo_op_o,
    output logic                         data_req_amo_double_o,
    output logic       [OFFSET_BITS-1:0] data_req_amo_offset_o,
    output logic       [   AMO_BITS-1:0] data_req_amo_operand_o,
    input  logic                         data_rd_valid_i,
    input  beat_data_t                   data_rd_data_i,
    input  word_mask_t                   data_rd_ce_i,
    input  word_mask_t                   data_rd_ue_i,

    // MSHR side
    input  logic        mshr_can_alloc_i,
    input  logic        mshr_can_alloc_pf_i,
    input  mshr_id_t    mshr_alloc_id_i,
    output logic        mshr_alloc_valid_o,
    output req_t        mshr_alloc_req_o,
    input  logic        mshr_work_valid_i,
    input  work_t       mshr_work_i,
    output logic        mshr_work_ready_o,
    output logic        mshr_cam_valid_o,
    output line_t       mshr_cam_line_o,
    output logic        mshr_cam_is_replay_o,
    output mshr_id_t    mshr_cam_mshr_o,
    input  cam_result_t mshr_cam_result_i,
    input  logic        mshr_merge_join_ok_i,
    input  logic        mshr_merge_adopt_ok_i,
    output logic        mshr_out_valid_o,
    output outcome_t    mshr_outcome_o,
    input  logic        mshr_gack_avail_i,
    input  gack_id_t    mshr_gack_id_i,
    output logic        mshr_gack_take_o,
    output gack_entry_t mshr_gack_entry_o,
    output logic        mshr_ack_valid_o,
    output ack_t        mshr_ack_o,
    output fill_id_t    mshr_fill_rd_id_o,
    output beat_t       mshr_fill_rd_beat_o,
    input  beat_data_t  mshr_fill_rd_data_i,
    input  word_mask_t  mshr_fill_rd_poison_i,
    output logic        mshr_fill_wr_valid_o,
    output fill_id_t    mshr_fill_wr_id_o,
    output beat_t       mshr_fill_wr_beat_o,
    output beat_data_t  mshr_fill_wr_data_o,
    output logic        mshr_fill_wr_corrupt_o,
    output logic        mshr_done_valid_o,
    output work_done_t  mshr_done_o,
    output logic        mshr_wb_wr_valid_o,
    output wb_id_t      mshr_wb_wr_id_o,
    output beat_t       mshr_wb_wr_beat_o,
    output beat_data_t  mshr_wb_wr_data_o,
    output word_mask_t  mshr_wb_wr_poison_o,

    // CMO engine line operations
    input  logic     cmo_valid_i,
    input  req_t     cmo_req_i,
    output logic     cmo_take_o,
    output logic     cmo_err_o,
    output logic     cmo_row_valid_o,
    output cmo_row_t cmo_row_o,

    // prefetcher
    input  logic    pf_valid_i,
    input  req_t    pf_req_i,
    output logic    pf_take_o,
    output logic    train_valid_o,
    output client_t train_client_o,
    output line_t   train_line_o,

    // DMA line operations
    input  logic        dma_req_valid_i,
    input  logic        dma_hold_i,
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
    output err_rpt_t [PIPE_ERR_SRCS-1:0] err_o
);
  pyl2_acand_if acand_bus ();
  pyl2_c_if c_bus ();
  pyl2_dslot_if #(.SLOTS(DPOOL)) d_bus ();
  pyl2_tagdir_if tagdir_bus ();
  pyl2_data_if data_bus ();
  pyl2_pipe_mshr_if mshr_bus ();

  assign acand_bus.valid = acand_valid_i;
  assign acand_bus.req = acand_req_i;
  assign acand_take_o = acand_bus.take;

  assign c_bus.valid = c_valid_i;
  assign c_ready_o = c_bus.ready;
  assign c_bus.hdr = c_hdr_i;
  assign c_bus.data = c_data_i;
  assign c_bus.corrupt = c_corrupt_i;
  assign c_bus.last = c_last_i;

  assign d_valid_o = d_bus.valid;
  assign d_hdr_o = d_bus.hdr;
  assign d_beat_valid_o = d_bus.beat_valid;
  assign d_data_o = d_bus.data;
  assign d_corrupt_o = d_bus.corrupt;
  assign d_bus.done = d_done_i;

  assign tagdir_rd_valid_o = tagdir_bus.rd_valid;
  assign tagdir_rd_set_o = tagdir_bus.rd_set;
  assign tagdir_bus.rd_row = tagdir_rd_row_i;
  assign tagdir_bus.rd_parity_err = tagdir_rd_parity_err_i;
  assign tagdir_wr_valid_o = tagdir_bus.wr_valid;
  assign tagdir_wr_set_o = tagdir_bus.wr_set;
  assign tagdir_wr_row_o = tagdir_bus.wr_row;
  assign tagdir_bus.init_done = tagdir_init_done_i;

  assign data_req_valid_o = data_bus.req_valid;
  assign data_req_op_o = data_bus.req_op;
  assign data_req_set_o = data_bus.req_set;
  assign data_req_way_o = data_bus.req_way;
  assign data_req_beat_o = data_bus.req_beat;
  assign data_req_wdata_o = data_bus.req_wdata;
  assign data_req_wstrb_o = data_bus.req_wstrb;
  assign data_req_wpoison_o = data_bus.req_wpoison;
  assign data_req_amo_o = data_bus.req_amo;
  assign data_req_amo_op_o = data_bus.req_amo_op;
  assign data_req_amo_double_o = data_bus.req_amo_double;
  assign data_req_amo_offset_o = data_bus.req_amo_offset;
  assign data_req_amo_operand_o = data_bus.req_amo_operand;
  assign data_bus.rd_valid = data_rd_valid_i;
  assign data_bus.rd_data = data_rd_data_i;
  assign data_bus.rd_ce = data_rd_ce_i;
  assign data_bus.rd_ue = data_rd_ue_i;

  assign mshr_bus.can_alloc = mshr_can_alloc_i;
  assign mshr_bus.can_alloc_pf = mshr_can_alloc_pf_i;
  assign mshr_bus.alloc_id = mshr_alloc_id_i;
  assign mshr_alloc_valid_o = mshr_bus.alloc_valid;
  assign mshr_alloc_req_o = mshr_bus.alloc_req;
  assign mshr_bus.work_valid = mshr_work_valid_i;
  assign mshr_bus.work = mshr_work_i;
  assign mshr_work_ready_o = mshr_bus.work_ready;
  assign mshr_cam_valid_o = mshr_bus.cam_valid;
  assign mshr_cam_line_o = mshr_bus.cam_line;
  assign mshr_cam_is_replay_o = mshr_bus.cam_is_replay;
  assign mshr_cam_mshr_o = mshr_bus.cam_mshr;
  assign mshr_bus.cam_result = mshr_cam_result_i;
  assign mshr_bus.merge_join_ok = mshr_merge_join_ok_i;
  assign mshr_bus.merge_adopt_ok = mshr_merge_adopt_ok_i;
  assign mshr_out_valid_o = mshr_bus.out_valid;
  assign mshr_outcome_o = mshr_bus.outcome;
  assign mshr_bus.gack_avail = mshr_gack_avail_i;
  assign mshr_bus.gack_id = mshr_gack_id_i;
  assign mshr_gack_take_o = mshr_bus.gack_take;
  assign mshr_gack_entry_o = mshr_bus.gack_entry;
  assign mshr_ack_valid_o = mshr_bus.ack_valid;
  assign mshr_ack_o = mshr_bus.ack;
  assign mshr_fill_rd_id_o = mshr_bus.fill_rd_id;
  assign mshr_fill_rd_beat_o = mshr_bus.fill_rd_beat;
  assign mshr_bus.fill_rd_data = mshr_fill_rd_data_i;
  assign mshr_bus.fill_rd_poison = mshr_fill_rd_poison_i;
  assign mshr_fill_wr_valid_o = mshr_bus.fill_wr_valid;
  assign mshr_fill_wr_id_o = mshr_bus.fill_wr_id;
  assign mshr_fill_wr_beat_o = mshr_bus.fill_wr_beat;
  assign mshr_fill_wr_data_o = mshr_bus.fill_wr_data;
  assign mshr_fill_wr_corrupt_o = mshr_bus.fill_wr_corrupt;
  assign mshr_done_valid_o = mshr_bus.done_valid;
  assign mshr_done_o = mshr_bus.done;
  assign mshr_wb_wr_valid_o = mshr_bus.wb_wr_valid;
  assign mshr_wb_wr_id_o = mshr_bus.wb_wr_id;
  assign mshr_wb_wr_beat_o = mshr_bus.wb_wr_beat;
  assign mshr_wb_wr_data_o = mshr_bus.wb_wr_data;
  assign mshr_wb_wr_poison_o = mshr_bus.wb_wr_poison;

  pyl2_pipe u_pipe (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bank_id_i       (bank_id_i),
      .cfg_i           (cfg_i),
      .acand           (acand_bus),
      .c_in            (c_bus),
      .d_out           (d_bus),
      .tagdir          (tagdir_bus),
      .data            (data_bus),
      .mshr            (mshr_bus),
      .cmo_valid_i     (cmo_valid_i),
      .cmo_req_i       (cmo_req_i),
      .cmo_take_o      (cmo_take_o),
      .cmo_err_o       (cmo_err_o),
      .cmo_row_valid_o (cmo_row_valid_o),
      .cmo_row_o       (cmo_row_o),
      .pf_valid_i      (pf_valid_i),
      .pf_req_i        (pf_req_i),
      .pf_take_o       (pf_take_o),
      .train_valid_o   (train_valid_o),
      .train_client_o  (train_client_o),
      .train_line_o    (train_line_o),
      .dma_req_valid_i (dma_req_valid_i),
      .dma_hold_i      (dma_hold_i),
      .dma_req_i       (dma_req_i),
      .dma_req_ready_o (dma_req_ready_o),
      .dma_wr_claim_o  (dma_wr_claim_o),
      .dma_wr_o        (dma_wr_o),
      .dma_wr_data_i   (dma_wr_data_i),
      .dma_wr_strb_i   (dma_wr_strb_i),
      .dma_rd_valid_o  (dma_rd_valid_o),
      .dma_rd_o        (dma_rd_o),
      .dma_done_valid_o(dma_done_valid_o),
      .dma_done_o      (dma_done_o),
      .evt_o           (evt_o),
      .err_o           (err_o)
  );
endmodule
