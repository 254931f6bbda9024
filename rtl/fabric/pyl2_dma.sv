// I/O adapter: the 128-bit AXI4 slave DMA port split into line operations to the
// banks, with write-data and read-data line buffers and in-order responses.

module pyl2_dma
  import pyl2_pkg::*;
  import pyl2_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [    DMA_ID_BITS-1:0] dma_awid_i,
    input  logic [      ADDR_BITS-1:0] dma_awaddr_i,
    input  logic [                7:0] dma_awlen_i,
    input  logic [                2:0] dma_awsize_i,
    input  logic [                1:0] dma_awburst_i,
    input  logic                       dma_awlock_i,
    input  logic [                3:0] dma_awcache_i,
    input  logic [                2:0] dma_awprot_i,
    input  logic                       dma_awvalid_i,
    output logic                       dma_awready_o,
    input  logic [  DMA_DATA_BITS-1:0] dma_wdata_i,
    input  logic [DMA_DATA_BITS/8-1:0] dma_wstrb_i,
    input  logic                       dma_wlast_i,
    input  logic                       dma_wvalid_i,
    output logic                       dma_wready_o,
    output logic [    DMA_ID_BITS-1:0] dma_bid_o,
    output logic [                1:0] dma_bresp_o,
    output logic                       dma_bvalid_o,
    input  logic                       dma_bready_i,
    input  logic [    DMA_ID_BITS-1:0] dma_arid_i,
    input  logic [      ADDR_BITS-1:0] dma_araddr_i,
    input  logic [                7:0] dma_arlen_i,
    input  logic [                2:0] dma_arsize_i,
    input  logic [                1:0] dma_arburst_i,
    input  logic                       dma_arlock_i,
    input  logic [                3:0] dma_arcache_i,
    input  logic [                2:0] dma_arprot_i,
    input  logic                       dma_arvalid_i,
    output logic                       dma_arready_o,
    output logic [    DMA_ID_BITS-1:0] dma_rid_o,
    output logic [  DMA_DATA_BITS-1:0] dma_rdata_o,
    output logic [                1:0] dma_rresp_o,
    output logic                       dma_rlast_o,
    output logic                       dma_rvalid_o,
    input  logic                       dma_rready_i,

    pyl2_dma_if.io dma[BANKS],

    output err_rpt_t err_o  // DMA protocol error: a burst refused with no access
);
  // ---------------------------------------------------------------------------
  // Bank interfaces, flattened; tag bit DMA_TAG_W-1 says write
  // ---------------------------------------------------------------------------
  logic       [BANKS-1:0] req_valid;
  req_t       [BANKS-1:0] req;
  logic       [BANKS-1:0] req_ready;
  tag_idx_t   [BANKS-1:0] lookup_idx;
  beat_t      [BANKS-1:0] lookup_beat;
  beat_data_t [BANKS-1:0] lookup_data;
  beat_strb_t [BANKS-1:0] lookup_strb;
  logic       [BANKS-1:0] beat_valid;
  tag_idx_t   [BANKS-1:0] beat_idx;
  beat_t      [BANKS-1:0] beat;
  beat_data_t [BANKS-1:0] beat_data;
  word_mask_t [BANKS-1:0] beat_error;
  logic       [BANKS-1:0] read_done;
  logic       [BANKS-1:0] write_done;
  tag_idx_t   [BANKS-1:0] done_idx;
  logic       [BANKS-1:0] done_error;
  logic       [BANKS-1:0] lookup_valid;  // for the checker
  logic       [BANKS-1:0] unused_tag_bits;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_if
    assign dma[b].req_valid = req_valid[b];
    assign dma[b].req = req[b];
    assign req_ready[b] = dma[b].req_ready;
    assign lookup_idx[b] = tag_idx_t'(dma[b].wr_tag);
    assign lookup_beat[b] = dma[b].wr_beat;
    assign dma[b].wr_data = lookup_data[b];
    assign dma[b].wr_strb = lookup_strb[b];
    assign beat_valid[b] = dma[b].rd_valid;
    assign beat_idx[b] = tag_idx_t'(dma[b].rd_tag);
    assign beat[b] = dma[b].rd_beat;
    assign beat_data[b] = dma[b].rd_data;
    assign beat_error[b] = dma[b].rd_error;
    assign read_done[b] = dma[b].done_valid && !dma[b].done_tag[DMA_TAG_W-1];
    assign write_done[b] = dma[b].done_valid && dma[b].done_tag[DMA_TAG_W-1];
    assign done_idx[b] = tag_idx_t'(dma[b].done_tag);
    assign done_error[b] = dma[b].done_error;
    assign lookup_valid[b] = dma[b].wr_lookup;
    // the channel says the direction; wr_lookup only feeds the checker
    assign unused_tag_bits[b] = dma[b].wr_tag[DMA_TAG_W-1] ^ dma[b].rd_tag[DMA_TAG_W-1] ^
        lookup_valid[b];
  end

  // ---------------------------------------------------------------------------
  // Write and read sides
  // ---------------------------------------------------------------------------
  logic write_op_valid;
  tag_idx_t write_op_idx;
  line_t write_op_line;
  line_t [DIR_TAGS-1:0] write_tag_line;
  logic read_op_valid;
  tag_idx_t read_op_idx;
  line_t read_op_line;
  line_t [DIR_TAGS-1:0] read_tag_line;
  err_rpt_t write_err;
  err_rpt_t read_err;
  err_rpt_t read_err_held_q;

  pyl2_dma_write u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dma_awid_i(dma_awid_i),
      .dma_awaddr_i(dma_awaddr_i),
      .dma_awlen_i(dma_awlen_i),
      .dma_awsize_i(dma_awsize_i),
      .dma_awburst_i(dma_awburst_i),
      .dma_awvalid_i(dma_awvalid_i),
      .dma_awready_o(dma_awready_o),
      .dma_wdata_i(dma_wdata_i),
      .dma_wstrb_i(dma_wstrb_i),
      .dma_wlast_i(dma_wlast_i),
      .dma_wvalid_i(dma_wvalid_i),
      .dma_wready_o(dma_wready_o),
      .dma_bid_o(dma_bid_o),
      .dma_bresp_o(dma_bresp_o),
      .dma_bvalid_o(dma_bvalid_o),
      .dma_bready_i(dma_bready_i),
      .op_valid_o(write_op_valid),
      .op_idx_o(write_op_idx),
      .op_line_o(write_op_line),
      .tag_line_o(write_tag_line),
      .lookup_idx_i(lookup_idx),
      .lookup_beat_i(lookup_beat),
      .lookup_data_o(lookup_data),
      .lookup_strb_o(lookup_strb),
      .done_valid_i(write_done),
      .done_idx_i(done_idx),
      .done_error_i(done_error),
      .err_o(write_err)
  );

  pyl2_dma_read u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dma_arid_i(dma_arid_i),
      .dma_araddr_i(dma_araddr_i),
      .dma_arlen_i(dma_arlen_i),
      .dma_arsize_i(dma_arsize_i),
      .dma_arburst_i(dma_arburst_i),
      .dma_arvalid_i(dma_arvalid_i),
      .dma_arready_o(dma_arready_o),
      .ar_hold_i(read_err_held_q.valid),
      .dma_rid_o(dma_rid_o),
      .dma_rdata_o(dma_rdata_o),
      .dma_rresp_o(dma_rresp_o),
      .dma_rlast_o(dma_rlast_o),
      .dma_rvalid_o(dma_rvalid_o),
      .dma_rready_i(dma_rready_i),
      .op_valid_o(read_op_valid),
      .op_idx_o(read_op_idx),
      .op_line_o(read_op_line),
      .tag_line_o(read_tag_line),
      .beat_valid_i(beat_valid),
      .beat_idx_i(beat_idx),
      .beat_i(beat),
      .beat_data_i(beat_data),
      .beat_error_i(beat_error),
      .done_valid_i(read_done),
      .done_idx_i(done_idx),
      .done_error_i(done_error),
      .err_o(read_err)
  );

  // ---------------------------------------------------------------------------
  // Bank request queues, routed by the address hash
  // ---------------------------------------------------------------------------
  bank_t write_op_bank;
  bank_t read_op_bank;

  assign write_op_bank = bank_of(write_op_line);
  assign read_op_bank  = bank_of(read_op_line);

  for (genvar b = 0; b < BANKS; b++) begin : g_issue
    pyl2_dma_issue u_issue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .read_push_i(read_op_valid && (read_op_bank == bank_t'(b))),
        .read_idx_i(read_op_idx),
        .write_push_i(write_op_valid && (write_op_bank == bank_t'(b))),
        .write_idx_i(write_op_idx),
        .read_line_i(read_tag_line),
        .write_line_i(write_tag_line),
        .req_valid_o(req_valid[b]),
        .req_o(req[b]),
        .req_ready_i(req_ready[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Error reports: a write report goes out at once, a read report of the same cycle
  // one cycle later; AR is held while a read report waits, so none is lost
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_o <= '0;
      read_err_held_q <= '0;
    end else if (write_err.valid) begin
      err_o <= write_err;
      if (read_err.valid) read_err_held_q <= read_err;
    end else begin
      err_o <= read_err_held_q.valid ? read_err_held_q : read_err;
      read_err_held_q <= '0;
    end
  end

  // AXI attributes the port ignores: every access is coherent, exclusive gets OKAY
  logic unused_dma_inputs;
  assign unused_dma_inputs = ^{
          dma_awlock_i,
          dma_awcache_i,
          dma_awprot_i,
          dma_arlock_i,
          dma_arcache_i,
          dma_arprot_i,
          unused_tag_bits
      };

endmodule
