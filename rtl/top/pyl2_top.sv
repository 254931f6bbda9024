// Pyay-L2 top level: flat ports for CLIENTS five-channel client ports, the DMA
// AXI4 slave, the APB4 register port and two AXI4 memory masters.
// The build is set by pyl2_pkg; an illegal combination stops elaboration here.

module pyl2_top
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Client A: acquires and atomics
    input  logic [CLIENTS-1:0]                  client_a_valid_i,
    output logic [CLIENTS-1:0]                  client_a_ready_o,
    input  logic [CLIENTS-1:0][ A_OPCODE_W-1:0] client_a_opcode_i,
    input  logic [CLIENTS-1:0][  A_PARAM_W-1:0] client_a_param_i,
    input  logic [CLIENTS-1:0][   A_SIZE_W-1:0] client_a_size_i,
    input  logic [CLIENTS-1:0][SOURCE_BITS-1:0] client_a_source_i,
    input  logic [CLIENTS-1:0][  ADDR_BITS-1:0] client_a_address_i,
    input  logic [CLIENTS-1:0][   AMO_BITS-1:0] client_a_data_i,

    // Client B: probes
    output logic [CLIENTS-1:0]                 client_b_valid_o,
    input  logic [CLIENTS-1:0]                 client_b_ready_i,
    output logic [CLIENTS-1:0][B_OPCODE_W-1:0] client_b_opcode_o,
    output logic [CLIENTS-1:0][ ADDR_BITS-1:0] client_b_address_o,

    // Client C: probe acks and voluntary releases
    input  logic [CLIENTS-1:0]                 client_c_valid_i,
    output logic [CLIENTS-1:0]                 client_c_ready_o,
    input  logic [CLIENTS-1:0][C_OPCODE_W-1:0] client_c_opcode_i,
    input  logic [CLIENTS-1:0][ C_PARAM_W-1:0] client_c_param_i,
    input  logic [CLIENTS-1:0][ ADDR_BITS-1:0] client_c_address_i,
    input  logic [CLIENTS-1:0][ DATA_BITS-1:0] client_c_data_i,
    input  logic [CLIENTS-1:0]                 client_c_corrupt_i,

    // Client D: grants and acks
    output logic [CLIENTS-1:0]                  client_d_valid_o,
    input  logic [CLIENTS-1:0]                  client_d_ready_i,
    output logic [CLIENTS-1:0][ D_OPCODE_W-1:0] client_d_opcode_o,
    output logic [CLIENTS-1:0][  D_PARAM_W-1:0] client_d_param_o,
    output logic [CLIENTS-1:0][SOURCE_BITS-1:0] client_d_source_o,
    output logic [CLIENTS-1:0][     SINK_W-1:0] client_d_sink_o,
    output logic [CLIENTS-1:0]                  client_d_denied_o,
    output logic [CLIENTS-1:0]                  client_d_corrupt_o,
    output logic [CLIENTS-1:0][  DATA_BITS-1:0] client_d_data_o,

    // Client E: grant acks
    input  logic [CLIENTS-1:0]             client_e_valid_i,
    output logic [CLIENTS-1:0]             client_e_ready_o,
    input  logic [CLIENTS-1:0][SINK_W-1:0] client_e_sink_i,

    // DMA: AXI4 slave, 128 bits
    input  logic [  DMA_ID_BITS-1:0] dma_awid_i,
    input  logic [    ADDR_BITS-1:0] dma_awaddr_i,
    input  logic [              7:0] dma_awlen_i,
    input  logic [              2:0] dma_awsize_i,
    input  logic [              1:0] dma_awburst_i,
    input  logic                     dma_awlock_i,
    input  logic [              3:0] dma_awcache_i,
    input  logic [              2:0] dma_awprot_i,
    input  logic                     dma_awvalid_i,
    output logic                     dma_awready_o,
    input  logic [DMA_DATA_BITS-1:0] dma_wdata_i,
    input  logic [DMA_DATA_BITS/8-1:0] dma_wstrb_i,
    input  logic                     dma_wlast_i,
    input  logic                     dma_wvalid_i,
    output logic                     dma_wready_o,
    output logic [  DMA_ID_BITS-1:0] dma_bid_o,
    output logic [              1:0] dma_bresp_o,
    output logic                     dma_bvalid_o,
    input  logic                     dma_bready_i,
    input  logic [  DMA_ID_BITS-1:0] dma_arid_i,
    input  logic [    ADDR_BITS-1:0] dma_araddr_i,
    input  logic [              7:0] dma_arlen_i,
    input  logic [              2:0] dma_arsize_i,
    input  logic [              1:0] dma_arburst_i,
    input  logic                     dma_arlock_i,
    input  logic [              3:0] dma_arcache_i,
    input  logic [              2:0] dma_arprot_i,
    input  logic                     dma_arvalid_i,
    output logic                     dma_arready_o,
    output logic [  DMA_ID_BITS-1:0] dma_rid_o,
    output logic [DMA_DATA_BITS-1:0] dma_rdata_o,
    output logic [              1:0] dma_rresp_o,
    output logic                     dma_rlast_o,
    output logic                     dma_rvalid_o,
    input  logic                     dma_rready_i,

    // APB4 registers
    input  logic                     apb_psel_i,
    input  logic                     apb_penable_i,
    input  logic                     apb_pwrite_i,
    input  logic [APB_ADDR_BITS-1:0] apb_paddr_i,
    input  logic [             31:0] apb_pwdata_i,
    input  logic [              3:0] apb_pstrb_i,
    input  logic [              2:0] apb_pprot_i,
    output logic [             31:0] apb_prdata_o,
    output logic                     apb_pready_o,
    output logic                     apb_pslverr_o,

    // Memory: two AXI4 masters, lines interleaved by mem_port_of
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
    output logic [MEM_PORTS-1:0]                  mem_wuser_o,  // poison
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
    input  logic [MEM_PORTS-1:0]                  mem_ruser_i,  // poison
    input  logic [MEM_PORTS-1:0]                  mem_rvalid_i,
    output logic [MEM_PORTS-1:0]                  mem_rready_o,

    output logic irq_o
);

  // Build legality: stop elaboration with the offending parameter
  if (!CLIENTS_OK) begin : g_bad_clients
    $fatal(1, "pyl2: CLIENTS=%0d is outside 1..16", CLIENTS);
  end
  if (!BANKS_OK) begin : g_bad_banks
    $fatal(1, "pyl2: BANKS=%0d must be 1, 2, 4 or 8", BANKS);
  end
  if (!WAYS_OK) begin : g_bad_ways
    $fatal(1, "pyl2: WAYS=%0d is outside 4..16", WAYS);
  end
  if (!KIB_OK) begin : g_bad_kib
    $fatal(1, "pyl2: KIB=%0d is outside 128..8192", KIB);
  end
  if (!MSHRS_OK) begin : g_bad_mshrs
    $fatal(1, "pyl2: MSHRS=%0d is outside 4..32", MSHRS);
  end
  if (!DATA_BITS_OK) begin : g_bad_data_bits
    $fatal(1, "pyl2: DATA_BITS=%0d must be 128 or 256", DATA_BITS);
  end
  if (!ADDR_BITS_OK) begin : g_bad_addr_bits
    $fatal(1, "pyl2: ADDR_BITS=%0d is outside 32..56", ADDR_BITS);
  end
  if (!SOURCE_BITS_OK) begin : g_bad_source_bits
    $fatal(1, "pyl2: SOURCE_BITS=%0d is outside 1..6", SOURCE_BITS);
  end
  if (!SETS_OK) begin : g_bad_sets
    $fatal(1, "pyl2: KIB=%0d WAYS=%0d BANKS=%0d give %0d sets per bank; need a power of two in 16..32768",
           KIB, WAYS, BANKS, SETS);
  end

  // Body: fabric, banks, memory ports, CSR (filled in by the unit owners)

endmodule
