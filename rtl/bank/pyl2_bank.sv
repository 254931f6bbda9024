// One cache bank, structural: lookup pipeline, tag/directory and data arrays,
// MSHR unit. The bank's D slots are the pipe's pool (0..DPOOL-1) and the fill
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
    output logic                         injected_o  // ERR_INJECT flip written this cycle
);
  pyl2_tagdir_if tagdir_bus ();
  pyl2_data_if data_bus ();
  pyl2_pipe_mshr_if pipe_mshr ();
  pyl2_dslot_if #(.SLOTS(DPOOL)) pipe_d ();
  pyl2_dslot_if #(.SLOTS(FILLQ)) fill_d ();

  err_rpt_t [PIPE_ERR_SRCS-1:0] pipe_err;
  err_rpt_t [MSHR_ERR_SRCS-1:0] mshr_err;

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
      .evt_o(evt_o),
      .err_o(pipe_err)
  );

  pyl2_tagdir u_tagdir (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tagdir(tagdir_bus)
  );

  pyl2_data u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .data(data_bus),
      .inject_arm_i(cfg_i.inject_arm[bank_id_i]),
      .inject_double_i(cfg_i.inject_double),
      .injected_o(injected_o)
  );

  pyl2_mshr_unit u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_id_i(bank_id_i),
      .cfg_i(cfg_i),
      .pipe(pipe_mshr),
      .e_in(e_in),
      .b_out(b_out),
      .fill_d(fill_d),
      .mem(mem),
      .err_o(mshr_err)
  );

  // D slots: pipe pool below, fill queue above
  assign d_out.valid = {fill_d.valid, pipe_d.valid};
  assign d_out.hdr = {fill_d.hdr, pipe_d.hdr};
  assign d_out.beat_valid = {fill_d.beat_valid, pipe_d.beat_valid};
  assign d_out.data = {fill_d.data, pipe_d.data};
  assign d_out.corrupt = {fill_d.corrupt, pipe_d.corrupt};
  assign pipe_d.done = d_out.done[DPOOL-1:0];
  assign fill_d.done = d_out.done[DSLOTS-1:DPOOL];

  // DMA line operations are not taken yet
  assign dma.req_ready = 1'b0;
  assign dma.wr_lookup = 1'b0;
  assign dma.wr_tag = '0;
  assign dma.wr_beat = '0;
  assign dma.rd_valid = 1'b0;
  assign dma.rd_tag = '0;
  assign dma.rd_beat = '0;
  assign dma.rd_data = '0;
  assign dma.rd_error = '0;
  assign dma.done_valid = 1'b0;
  assign dma.done_tag = '0;
  assign dma.done_error = 1'b0;
  logic unused_dma;
  assign unused_dma = ^{dma.req_valid, dma.req, dma.wr_data, dma.wr_strb};

  assign err_o = {mshr_err, pipe_err};
  assign ready_o = tagdir_bus.init_done;

endmodule
