// Layout wrapper: pyl2_mem with the banks' pyl2_mem_if as flat ports, one row per bank,
// so the unit can be placed and routed on its own (a top level cannot have interface ports).

module pyl2_mem_flat
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // bank side of pyl2_mem_if, one row per bank
    input  logic       [BANKS-1:0]                               rd_valid_i,
    output logic       [BANKS-1:0]                               rd_ready_o,
    input  line_t      [BANKS-1:0]                               rd_line_i,
    input  logic       [BANKS-1:0][MEM_TAG_W-1:0]                rd_tag_i,
    output logic       [BANKS-1:0][MEM_PORTS-1:0]                r_valid_o,
    input  logic       [BANKS-1:0][MEM_PORTS-1:0]                r_ready_i,
    output logic       [BANKS-1:0][MEM_PORTS-1:0][MEM_TAG_W-1:0] r_tag_o,
    output beat_data_t [BANKS-1:0][MEM_PORTS-1:0]                r_data_o,
    output logic       [BANKS-1:0][MEM_PORTS-1:0]                r_poison_o,
    output logic       [BANKS-1:0][MEM_PORTS-1:0]                r_error_o,
    output logic       [BANKS-1:0][MEM_PORTS-1:0]                r_last_o,
    input  logic       [BANKS-1:0]                               wr_valid_i,
    output logic       [BANKS-1:0]                               wr_ready_o,
    input  line_t      [BANKS-1:0]                               wr_line_i,
    input  logic       [BANKS-1:0][MEM_TAG_W-1:0]                wr_tag_i,
    input  logic       [BANKS-1:0]                               w_valid_i,
    output logic       [BANKS-1:0]                               w_ready_o,
    input  beat_data_t [BANKS-1:0]                               w_data_i,
    input  beat_strb_t [BANKS-1:0]                               w_strb_i,
    input  logic       [BANKS-1:0]                               w_poison_i,
    input  logic       [BANKS-1:0]                               w_last_i,
    output logic       [BANKS-1:0][MEM_PORTS-1:0]                b_valid_o,
    output logic       [BANKS-1:0][MEM_PORTS-1:0][MEM_TAG_W-1:0] b_tag_o,
    output logic       [BANKS-1:0][MEM_PORTS-1:0]                b_error_o,

    // AXI4 masters
    output logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_awid_o,
    output logic [MEM_PORTS-1:0][  ADDR_BITS-1:0] mem_awaddr_o,
    output logic [MEM_PORTS-1:0][            7:0] mem_awlen_o,
    output logic [MEM_PORTS-1:0][            2:0] mem_awsize_o,
    output logic [MEM_PORTS-1:0][            1:0] mem_awburst_o,
    output logic [MEM_PORTS-1:0]                  mem_awlock_o,
    output logic [MEM_PORTS-1:0][            3:0] mem_awcache_o,
    output logic [MEM_PORTS-1:0][            2:0] mem_awprot_o,
    output logic [MEM_PORTS-1:0]                  mem_awvalid_o,
    input  logic [MEM_PORTS-1:0]                  mem_awready_i,
    output logic [MEM_PORTS-1:0][  DATA_BITS-1:0] mem_wdata_o,
    output logic [MEM_PORTS-1:0][  STRB_BITS-1:0] mem_wstrb_o,
    output logic [MEM_PORTS-1:0]                  mem_wlast_o,
    output logic [MEM_PORTS-1:0]                  mem_wuser_o,
    output logic [MEM_PORTS-1:0]                  mem_wvalid_o,
    input  logic [MEM_PORTS-1:0]                  mem_wready_i,
    input  logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_bid_i,
    input  logic [MEM_PORTS-1:0][            1:0] mem_bresp_i,
    input  logic [MEM_PORTS-1:0]                  mem_bvalid_i,
    output logic [MEM_PORTS-1:0]                  mem_bready_o,
    output logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_arid_o,
    output logic [MEM_PORTS-1:0][  ADDR_BITS-1:0] mem_araddr_o,
    output logic [MEM_PORTS-1:0][            7:0] mem_arlen_o,
    output logic [MEM_PORTS-1:0][            2:0] mem_arsize_o,
    output logic [MEM_PORTS-1:0][            1:0] mem_arburst_o,
    output logic [MEM_PORTS-1:0]                  mem_arlock_o,
    output logic [MEM_PORTS-1:0][            3:0] mem_arcache_o,
    output logic [MEM_PORTS-1:0][            2:0] mem_arprot_o,
    output logic [MEM_PORTS-1:0]                  mem_arvalid_o,
    input  logic [MEM_PORTS-1:0]                  mem_arready_i,
    input  logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_rid_i,
    input  logic [MEM_PORTS-1:0][  DATA_BITS-1:0] mem_rdata_i,
    input  logic [MEM_PORTS-1:0][            1:0] mem_rresp_i,
    input  logic [MEM_PORTS-1:0]                  mem_rlast_i,
    input  logic [MEM_PORTS-1:0]                  mem_ruser_i,
    input  logic [MEM_PORTS-1:0]                  mem_rvalid_i,
    output logic [MEM_PORTS-1:0]                  mem_rready_o,

    output err_rpt_t [2*MEM_PORTS-1:0] err_o  // [2p] unknown RID, [2p+1] unknown BID
);
  pyl2_mem_if mem_bus[BANKS] ();

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign mem_bus[b].rd_valid = rd_valid_i[b];
    assign rd_ready_o[b] = mem_bus[b].rd_ready;
    assign mem_bus[b].rd_line = rd_line_i[b];
    assign mem_bus[b].rd_tag = rd_tag_i[b];
    assign r_valid_o[b] = mem_bus[b].r_valid;
    assign mem_bus[b].r_ready = r_ready_i[b];
    assign r_tag_o[b] = mem_bus[b].r_tag;
    assign r_data_o[b] = mem_bus[b].r_data;
    assign r_poison_o[b] = mem_bus[b].r_poison;
    assign r_error_o[b] = mem_bus[b].r_error;
    assign r_last_o[b] = mem_bus[b].r_last;
    assign mem_bus[b].wr_valid = wr_valid_i[b];
    assign wr_ready_o[b] = mem_bus[b].wr_ready;
    assign mem_bus[b].wr_line = wr_line_i[b];
    assign mem_bus[b].wr_tag = wr_tag_i[b];
    assign mem_bus[b].w_valid = w_valid_i[b];
    assign w_ready_o[b] = mem_bus[b].w_ready;
    assign mem_bus[b].w_data = w_data_i[b];
    assign mem_bus[b].w_strb = w_strb_i[b];
    assign mem_bus[b].w_poison = w_poison_i[b];
    assign mem_bus[b].w_last = w_last_i[b];
    assign b_valid_o[b] = mem_bus[b].b_valid;
    assign b_tag_o[b] = mem_bus[b].b_tag;
    assign b_error_o[b] = mem_bus[b].b_error;
  end

  pyl2_mem #(
      .ERR_SRCS(2 * MEM_PORTS)
  ) u_mem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bank_mem     (mem_bus),
      .mem_awid_o   (mem_awid_o),
      .mem_awaddr_o (mem_awaddr_o),
      .mem_awlen_o  (mem_awlen_o),
      .mem_awsize_o (mem_awsize_o),
      .mem_awburst_o(mem_awburst_o),
      .mem_awlock_o (mem_awlock_o),
      .mem_awcache_o(mem_awcache_o),
      .mem_awprot_o (mem_awprot_o),
      .mem_awvalid_o(mem_awvalid_o),
      .mem_awready_i(mem_awready_i),
      .mem_wdata_o  (mem_wdata_o),
      .mem_wstrb_o  (mem_wstrb_o),
      .mem_wlast_o  (mem_wlast_o),
      .mem_wuser_o  (mem_wuser_o),
      .mem_wvalid_o (mem_wvalid_o),
      .mem_wready_i (mem_wready_i),
      .mem_bid_i    (mem_bid_i),
      .mem_bresp_i  (mem_bresp_i),
      .mem_bvalid_i (mem_bvalid_i),
      .mem_bready_o (mem_bready_o),
      .mem_arid_o   (mem_arid_o),
      .mem_araddr_o (mem_araddr_o),
      .mem_arlen_o  (mem_arlen_o),
      .mem_arsize_o (mem_arsize_o),
      .mem_arburst_o(mem_arburst_o),
      .mem_arlock_o (mem_arlock_o),
      .mem_arcache_o(mem_arcache_o),
      .mem_arprot_o (mem_arprot_o),
      .mem_arvalid_o(mem_arvalid_o),
      .mem_arready_i(mem_arready_i),
      .mem_rid_i    (mem_rid_i),
      .mem_rdata_i  (mem_rdata_i),
      .mem_rresp_i  (mem_rresp_i),
      .mem_rlast_i  (mem_rlast_i),
      .mem_ruser_i  (mem_ruser_i),
      .mem_rvalid_i (mem_rvalid_i),
      .mem_rready_o (mem_rready_o),
      .err_o        (err_o)
  );
endmodule
