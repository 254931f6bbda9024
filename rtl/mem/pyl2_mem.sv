// Memory ports: the banks' line reads and writes onto two AXI4 masters, port by
// mem_port_of(line); per port round-robin, ID pools and ID tables; R and B are
// routed back to the owning bank's lane for that port.

module pyl2_mem
  import pyl2_pkg::*;
#(
    parameter int unsigned ERR_SRCS = 2 * MEM_PORTS  // per port: read, write
) (
    input logic clk_i,
    input logic rst_ni,

    pyl2_mem_if.mem bank_mem[BANKS],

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

    output err_rpt_t [ERR_SRCS-1:0] err_o  // [2p] unknown RID, [2p+1] unknown BID on port p
);
  // Fixed burst attributes: one INCR burst of BEATS full-width beats per line,
  // normal non-cacheable bufferable (AxCACHE 0011), unprivileged secure data
  localparam logic [7:0] BURST_LEN = 8'(BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(DATA_BITS / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] BURST_CACHE = 4'b0011;

  if (ERR_SRCS != 2 * MEM_PORTS) begin : g_bad_err_srcs
    $fatal(1, "pyl2_mem: ERR_SRCS must be 2 * MEM_PORTS");
  end

  // ---------------------------------------------------------------------------
  // Bank side, as arrays
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0] rd_valid;
  logic [BANKS-1:0] rd_port;
  line_t [BANKS-1:0] rd_line;
  logic [BANKS-1:0][MEM_TAG_W-1:0] rd_tag;
  logic [BANKS-1:0] wr_valid;
  logic [BANKS-1:0] wr_port;
  line_t [BANKS-1:0] wr_line;
  logic [BANKS-1:0][MEM_TAG_W-1:0] wr_tag;
  logic [BANKS-1:0] w_valid;
  beat_data_t [BANKS-1:0] w_data;
  beat_strb_t [BANKS-1:0] w_strb;
  logic [BANKS-1:0] w_poison;
  logic [BANKS-1:0] w_last;

  logic [MEM_PORTS-1:0][BANKS-1:0] port_rd_ready;
  logic [MEM_PORTS-1:0][BANKS-1:0] port_wr_ready;
  logic [MEM_PORTS-1:0][BANKS-1:0] port_w_ready;
  logic [MEM_PORTS-1:0][BANKS-1:0] port_data_phase;
  logic [BANKS-1:0] data_phase;
  logic [MEM_PORTS-1:0][BANKS-1:0] port_r_valid;
  logic [MEM_PORTS-1:0][BANKS-1:0] port_r_ready;
  logic [MEM_PORTS-1:0][MEM_TAG_W-1:0] port_r_tag;
  beat_data_t [MEM_PORTS-1:0] port_r_data;
  logic [MEM_PORTS-1:0] port_r_poison;
  logic [MEM_PORTS-1:0] port_r_error;
  logic [MEM_PORTS-1:0] port_r_last;
  logic [MEM_PORTS-1:0][BANKS-1:0] port_b_valid;
  logic [MEM_PORTS-1:0][MEM_TAG_W-1:0] port_b_tag;
  logic [MEM_PORTS-1:0] port_b_error;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign rd_valid[b] = bank_mem[b].rd_valid;
    assign rd_line[b]  = bank_mem[b].rd_line;
    assign rd_tag[b]   = bank_mem[b].rd_tag;
    assign rd_port[b]  = mem_port_of(bank_mem[b].rd_line);
    assign wr_valid[b] = bank_mem[b].wr_valid;
    assign wr_line[b]  = bank_mem[b].wr_line;
    assign wr_tag[b]   = bank_mem[b].wr_tag;
    assign wr_port[b]  = mem_port_of(bank_mem[b].wr_line);
    assign w_valid[b]  = bank_mem[b].w_valid;
    assign w_data[b]   = bank_mem[b].w_data;
    assign w_strb[b]   = bank_mem[b].w_strb;
    assign w_poison[b] = bank_mem[b].w_poison;
    assign w_last[b]   = bank_mem[b].w_last;

    always_comb begin
      bank_mem[b].rd_ready = 1'b0;
      bank_mem[b].wr_ready = 1'b0;
      bank_mem[b].w_ready  = 1'b0;
      for (int unsigned p = 0; p < MEM_PORTS; p++) begin
        bank_mem[b].rd_ready = bank_mem[b].rd_ready || port_rd_ready[p][b];
        bank_mem[b].wr_ready = bank_mem[b].wr_ready || port_wr_ready[p][b];
        bank_mem[b].w_ready  = bank_mem[b].w_ready || port_w_ready[p][b];
      end
    end

    for (genvar p = 0; p < MEM_PORTS; p++) begin : g_lane
      assign bank_mem[b].r_valid[p] = port_r_valid[p][b];
      assign port_r_ready[p][b] = bank_mem[b].r_ready[p];
      assign bank_mem[b].r_tag[p] = port_r_tag[p];
      assign bank_mem[b].r_data[p] = port_r_data[p];
      assign bank_mem[b].r_poison[p] = port_r_poison[p];
      assign bank_mem[b].r_error[p] = port_r_error[p];
      assign bank_mem[b].r_last[p] = port_r_last[p];
      assign bank_mem[b].b_valid[p] = port_b_valid[p][b];
      assign bank_mem[b].b_tag[p] = port_b_tag[p];
      assign bank_mem[b].b_error[p] = port_b_error[p];
    end
  end

  // A bank has one W stream: no new write while one is in its data phase
  always_comb begin
    data_phase = '0;
    for (int unsigned p = 0; p < MEM_PORTS; p++) data_phase = data_phase | port_data_phase[p];
  end

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_port
    logic [BANKS-1:0] rd_here;
    logic [BANKS-1:0] wr_here;

    assign rd_here = rd_valid & ((p == 0) ? ~rd_port : rd_port);
    assign wr_here = wr_valid & ((p == 0) ? ~wr_port : wr_port) & ~data_phase;

    pyl2_mem_rd u_rd (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_valid_i(rd_here),
        .req_ready_o(port_rd_ready[p]),
        .req_line_i(rd_line),
        .req_tag_i(rd_tag),
        .r_valid_o(port_r_valid[p]),
        .r_ready_i(port_r_ready[p]),
        .r_tag_o(port_r_tag[p]),
        .r_data_o(port_r_data[p]),
        .r_poison_o(port_r_poison[p]),
        .r_error_o(port_r_error[p]),
        .r_last_o(port_r_last[p]),
        .arid_o(mem_arid_o[p]),
        .araddr_o(mem_araddr_o[p]),
        .arvalid_o(mem_arvalid_o[p]),
        .arready_i(mem_arready_i[p]),
        .rid_i(mem_rid_i[p]),
        .rdata_i(mem_rdata_i[p]),
        .rresp_i(mem_rresp_i[p]),
        .rlast_i(mem_rlast_i[p]),
        .ruser_i(mem_ruser_i[p]),
        .rvalid_i(mem_rvalid_i[p]),
        .rready_o(mem_rready_o[p]),
        .err_o(err_o[2*p])
    );

    pyl2_mem_wr u_wr (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_valid_i(wr_here),
        .req_ready_o(port_wr_ready[p]),
        .req_line_i(wr_line),
        .req_tag_i(wr_tag),
        .w_valid_i(w_valid),
        .w_ready_o(port_w_ready[p]),
        .w_data_i(w_data),
        .w_strb_i(w_strb),
        .w_poison_i(w_poison),
        .w_last_i(w_last),
        .data_phase_o(port_data_phase[p]),
        .b_valid_o(port_b_valid[p]),
        .b_tag_o(port_b_tag[p]),
        .b_error_o(port_b_error[p]),
        .awid_o(mem_awid_o[p]),
        .awaddr_o(mem_awaddr_o[p]),
        .awvalid_o(mem_awvalid_o[p]),
        .awready_i(mem_awready_i[p]),
        .wdata_o(mem_wdata_o[p]),
        .wstrb_o(mem_wstrb_o[p]),
        .wlast_o(mem_wlast_o[p]),
        .wuser_o(mem_wuser_o[p]),
        .wvalid_o(mem_wvalid_o[p]),
        .wready_i(mem_wready_i[p]),
        .bid_i(mem_bid_i[p]),
        .bresp_i(mem_bresp_i[p]),
        .bvalid_i(mem_bvalid_i[p]),
        .err_o(err_o[2*p+1])
    );

    assign mem_arlen_o[p]   = BURST_LEN;
    assign mem_arsize_o[p]  = BURST_SIZE;
    assign mem_arburst_o[p] = BURST_INCR;
    assign mem_arlock_o[p]  = 1'b0;
    assign mem_arcache_o[p] = BURST_CACHE;
    assign mem_arprot_o[p]  = 3'b000;
    assign mem_awlen_o[p]   = BURST_LEN;
    assign mem_awsize_o[p]  = BURST_SIZE;
    assign mem_awburst_o[p] = BURST_INCR;
    assign mem_awlock_o[p]  = 1'b0;
    assign mem_awcache_o[p] = BURST_CACHE;
    assign mem_awprot_o[p]  = 3'b000;
    assign mem_bready_o[p]  = 1'b1;
  end

endmodule
