// One cache bank, structural: lookup pipeline, tag/directory and data arrays,
// MSHR unit, prefetcher, DMA port. The bank's D slots are the pipe's pool (0..DPOOL-1) and the fill
// queue (DPOOL..DSLOTS-1).

module pyl2_bank
  import pyl2_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input bank_t bank_id_i,
    input cfg_t  cfg_i,

    pyl2_acand_if.bank acand,
    pyl2_c_if.bank c_in,
    pyl2_e_if.bank e_in,
    pyl2_b_if.bank b_out,
    pyl2_dslot_if.bank d_out,  // SLOTS = DSLOTS
    pyl2_mem_if.bank mem,
    pyl2_dma_if.bank dma,

    output evt_t                         evt_o,
    output err_rpt_t [BANK_ERR_SRCS-1:0] err_o,      // pipe sources, then MSHR unit sources
    output logic                         ready_o,    // tag arrays initialised
    output logic                         injected_o, // ERR_INJECT flip written this cycle

    // CMO engine (pyl2_cmo_if signals; flat so that benches without an engine leave it idle)
    input  logic                  cmo_valid_i = 1'b0,
    input  req_t                  cmo_req_i = '0,
    output logic                  cmo_take_o,
    output logic [           1:0] cmo_done_o,
    output logic                  cmo_row_valid_o,
    output cmo_row_t              cmo_row_o,
    output logic                  cmo_err_o,
    output logic [WB_ENTRIES-1:0] wb_await_b_o,
    output logic [WB_ENTRIES-1:0] wb_b_done_o
);
  pyl2_tagdir_if tagdir_bus ();
  pyl2_data_if data_bus ();
  pyl2_pipe_mshr_if pipe_mshr ();
  pyl2_dslot_if #(.SLOTS(DPOOL)) pipe_d ();
  pyl2_dslot_if #(.SLOTS(FILLQ)) fill_d ();

  err_rpt_t [PIPE_ERR_SRCS-1:0] pipe_err;
  err_rpt_t [MSHR_ERR_SRCS-1:0] mshr_err;
  logic cmo_pipe_err;
  logic data_injected;
  logic tag_injected;

  logic pf_valid;
  req_t pf_req;
  logic pf_take;
  logic train_valid;
  client_t train_client;
  line_t train_line;

  // DMA port: pipe and MSHR unit sides
  logic dma_req_valid;
  logic dma_hold;
  req_t dma_req;
  logic dma_req_ready;
  logic pipe_dma_wr_claim;
  dma_lookup_t pipe_dma_wr;
  logic pipe_dma_rd_valid;
  dma_beat_t pipe_dma_rd;
  logic pipe_dma_done_valid;
  dma_done_t pipe_dma_done;
  logic mshr_dma_wr_valid;
  logic mshr_dma_wr_free;
  dma_lookup_t mshr_dma_wr;
  logic fill_dma_rd_valid;
  dma_beat_t fill_dma_rd;
  logic fill_dma_rd_last;
  logic fill_dma_rd_grant;
  logic mshr_dma_done_valid;
  dma_done_t mshr_dma_done;
  logic mshr_dma_done_grant;
  beat_data_t dma_wr_data;
  beat_strb_t dma_wr_strb;

  pyl2_bank_dma u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dma(dma),
      .pipe_req_valid_o(dma_req_valid),
      .pipe_hold_o(dma_hold),
      .pipe_req_o(dma_req),
      .pipe_req_ready_i(dma_req_ready),
      .pipe_wr_claim_i(pipe_dma_wr_claim),
      .pipe_wr_i(pipe_dma_wr),
      .pipe_rd_valid_i(pipe_dma_rd_valid),
      .pipe_rd_i(pipe_dma_rd),
      .pipe_done_valid_i(pipe_dma_done_valid),
      .pipe_done_i(pipe_dma_done),
      .mshr_wr_valid_i(mshr_dma_wr_valid),
      .mshr_wr_free_o(mshr_dma_wr_free),
      .mshr_wr_i(mshr_dma_wr),
      .fill_rd_valid_i(fill_dma_rd_valid),
      .fill_rd_i(fill_dma_rd),
      .fill_rd_last_i(fill_dma_rd_last),
      .fill_rd_grant_o(fill_dma_rd_grant),
      .mshr_done_valid_i(mshr_dma_done_valid),
      .mshr_done_i(mshr_dma_done),
      .mshr_done_grant_o(mshr_dma_done_grant),
      .wr_data_o(dma_wr_data),
      .wr_strb_o(dma_wr_strb)
  );

  pyl2_pipe u_pipe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_id_i(bank_id_i),
      .cfg_i(cfg_i),
      .acand(acand),
      .c_in(c_in),
      .d_out(pipe_d),
      .tagdir(tagdir_bus),
      .data(data_bus),
      .mshr(pipe_mshr),
      .cmo_valid_i(cmo_valid_i),
      .cmo_req_i(cmo_req_i),
      .cmo_take_o(cmo_take_o),
      .cmo_err_o(cmo_pipe_err),
      .cmo_row_valid_o(cmo_row_valid_o),
      .cmo_row_o(cmo_row_o),
      .pf_valid_i(pf_valid),
      .pf_req_i(pf_req),
      .pf_take_o(pf_take),
      .train_valid_o(train_valid),
      .train_client_o(train_client),
      .train_line_o(train_line),
      .dma_req_valid_i(dma_req_valid),
      .dma_hold_i(dma_hold),
      .dma_req_i(dma_req),
      .dma_req_ready_o(dma_req_ready),
      .dma_wr_claim_o(pipe_dma_wr_claim),
      .dma_wr_o(pipe_dma_wr),
      .dma_wr_data_i(dma_wr_data),
      .dma_wr_strb_i(dma_wr_strb),
      .dma_rd_valid_o(pipe_dma_rd_valid),
      .dma_rd_o(pipe_dma_rd),
      .dma_done_valid_o(pipe_dma_done_valid),
      .dma_done_o(pipe_dma_done),
      .evt_o(evt_o),
      .err_o(pipe_err)
  );

  pyl2_pf u_pf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_id_i(bank_id_i),
      .enable_i(cfg_i.pf_enable),
      .train_valid_i(train_valid),
      .train_client_i(train_client),
      .train_line_i(train_line),
      .pf_valid_o(pf_valid),
      .pf_req_o(pf_req),
      .pf_take_i(pf_take)
  );

  pyl2_tagdir u_tagdir (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tagdir(tagdir_bus),
      .inject_arm_i(cfg_i.inject_arm[bank_id_i] && cfg_i.inject_tag),
      .inject_way_i(cfg_i.inject_way),
      .injected_o(tag_injected)
  );

  pyl2_data u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data(data_bus),
      .inject_arm_i(cfg_i.inject_arm[bank_id_i]),
      .inject_double_i(cfg_i.inject_double),
      .inject_tag_i(cfg_i.inject_tag),
      .injected_o(data_injected)
  );
  assign injected_o = data_injected || tag_injected;

  pyl2_mshr u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_id_i(bank_id_i),
      .cfg_i(cfg_i),
      .pipe(pipe_mshr),
      .e_in(e_in),
      .b_out(b_out),
      .fill_d(fill_d),
      .mem(mem),
      .dma_wr_valid_o(mshr_dma_wr_valid),
      .dma_wr_free_i(mshr_dma_wr_free),
      .dma_wr_o(mshr_dma_wr),
      .dma_wr_data_i(dma_wr_data),
      .dma_wr_strb_i(dma_wr_strb),
      .dma_rd_valid_o(fill_dma_rd_valid),
      .dma_rd_o(fill_dma_rd),
      .dma_rd_last_o(fill_dma_rd_last),
      .dma_rd_grant_i(fill_dma_rd_grant),
      .dma_done_valid_o(mshr_dma_done_valid),
      .dma_done_o(mshr_dma_done),
      .dma_done_grant_i(mshr_dma_done_grant),
      .err_o(mshr_err),
      .cmo_done_o(cmo_done_o),
      .wb_await_b_o(wb_await_b_o),
      .wb_b_done_o(wb_b_done_o)
  );

  // D slots: pipe pool below, fill queue above
  assign d_out.valid = {fill_d.valid, pipe_d.valid};
  assign d_out.hdr = {fill_d.hdr, pipe_d.hdr};
  assign d_out.beat_valid = {fill_d.beat_valid, pipe_d.beat_valid};
  assign d_out.data = {fill_d.data, pipe_d.data};
  assign d_out.corrupt = {fill_d.corrupt, pipe_d.corrupt};
  assign pipe_d.done = d_out.done[DPOOL-1:0];
  assign fill_d.done = d_out.done[DSLOTS-1:DPOOL];

  assign err_o = {mshr_err, pipe_err};
  // A BRESP error on any writeback while a command runs counts against it: DONE covers
  // every writeback in the buffer, victims of demand misses too
  assign cmo_err_o = cmo_pipe_err || mshr_err[2+MEM_PORTS].valid;
  assign ready_o = tagdir_bus.init_done;

endmodule
