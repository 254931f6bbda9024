// Top-level testbench: pyl2_top with one L1 model per client, two AXI4 memory models,
// the DMA master and the APB driver; runs the test named by +test=<name> with +seed=<n>
// and +len=<n>, under a cycle watchdog, and ends with one 'TEST <name> PASS|FAIL' line.

module tb_top;
  import tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  always @(negedge clk) cycle++;
  always @(posedge clk) begin
    rst_n <= !rst_req;
    ->cyc_ev;
  end

  // ---------------------------------------------------------------------------
  // DUT ports
  // ---------------------------------------------------------------------------
  localparam int C = NCL;

  logic [C-1:0] a_valid, a_ready;
  logic [C-1:0][2:0] a_opcode;
  logic [C-1:0][3:0] a_param;
  logic [C-1:0][1:0] a_size;
  logic [C-1:0][SBITS-1:0] a_source;
  logic [C-1:0][ABITS-1:0] a_address;
  logic [C-1:0][63:0] a_data;
  logic [C-1:0] b_valid, b_ready;
  logic [C-1:0][1:0] b_opcode;
  logic [C-1:0][ABITS-1:0] b_address;
  logic [C-1:0] c_valid, c_ready;
  logic [C-1:0][1:0] c_opcode, c_param;
  logic [C-1:0][ABITS-1:0] c_address;
  logic [C-1:0][DBITS-1:0] c_data;
  logic [C-1:0] c_corrupt;
  logic [C-1:0] d_valid, d_ready;
  logic [C-1:0][1:0] d_opcode, d_param;
  logic [C-1:0][SBITS-1:0] d_source;
  logic [C-1:0][SINK_BITS-1:0] d_sink;
  logic [C-1:0] d_denied, d_corrupt;
  logic [C-1:0][DBITS-1:0] d_data;
  logic [C-1:0] e_valid, e_ready;
  logic [C-1:0][SINK_BITS-1:0] e_sink;

  logic [DMA_ID_BITS-1:0] dma_awid, dma_bid, dma_arid, dma_rid;
  logic [ABITS-1:0] dma_awaddr, dma_araddr;
  logic [7:0] dma_awlen, dma_arlen;
  logic [2:0] dma_awsize, dma_arsize, dma_awprot, dma_arprot;
  logic [1:0] dma_awburst, dma_arburst, dma_bresp, dma_rresp;
  logic dma_awlock, dma_arlock;
  logic [3:0] dma_awcache, dma_arcache;
  logic dma_awvalid, dma_awready, dma_wlast, dma_wvalid, dma_wready, dma_bvalid, dma_bready;
  logic dma_arvalid, dma_arready, dma_rlast, dma_rvalid, dma_rready;
  logic [127:0] dma_wdata, dma_rdata;
  logic [15:0] dma_wstrb;

  logic apb_psel, apb_penable, apb_pwrite, apb_pready, apb_pslverr;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata, apb_prdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;

  logic [1:0][MEM_ID_BITS-1:0] mem_awid, mem_bid, mem_arid, mem_rid;
  logic [1:0][ABITS-1:0] mem_awaddr, mem_araddr;
  logic [1:0][7:0] mem_awlen, mem_arlen;
  logic [1:0][2:0] mem_awsize, mem_arsize, mem_awprot, mem_arprot;
  logic [1:0][1:0] mem_awburst, mem_arburst, mem_bresp, mem_rresp;
  logic [1:0] mem_awlock, mem_arlock;
  logic [1:0][3:0] mem_awcache, mem_arcache;
  logic [1:0] mem_awvalid, mem_awready, mem_wlast, mem_wuser, mem_wvalid, mem_wready;
  logic [1:0] mem_bvalid, mem_bready, mem_arvalid, mem_arready;
  logic [1:0] mem_rlast, mem_ruser, mem_rvalid, mem_rready;
  logic [1:0][DBITS-1:0] mem_wdata, mem_rdata;
  logic [1:0][DBITS/8-1:0] mem_wstrb;
  logic irq;

`ifdef TB_STUB
  // testbench self-check against the sequential behavioral L2
  tb_l2_stub dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .client_a_valid_i(a_valid),
      .client_a_ready_o(a_ready),
      .client_a_opcode_i(a_opcode),
      .client_a_param_i(a_param),
      .client_a_size_i(a_size),
      .client_a_source_i(a_source),
      .client_a_address_i(a_address),
      .client_a_data_i(a_data),
      .client_b_valid_o(b_valid),
      .client_b_ready_i(b_ready),
      .client_b_opcode_o(b_opcode),
      .client_b_address_o(b_address),
      .client_c_valid_i(c_valid),
      .client_c_ready_o(c_ready),
      .client_c_opcode_i(c_opcode),
      .client_c_param_i(c_param),
      .client_c_address_i(c_address),
      .client_c_data_i(c_data),
      .client_c_corrupt_i(c_corrupt),
      .client_d_valid_o(d_valid),
      .client_d_ready_i(d_ready),
      .client_d_opcode_o(d_opcode),
      .client_d_param_o(d_param),
      .client_d_source_o(d_source),
      .client_d_sink_o(d_sink),
      .client_d_denied_o(d_denied),
      .client_d_corrupt_o(d_corrupt),
      .client_d_data_o(d_data),
      .client_e_valid_i(e_valid),
      .client_e_ready_o(e_ready),
      .client_e_sink_i(e_sink),
      .mem_arid_o(mem_arid),
      .mem_araddr_o(mem_araddr),
      .mem_arlen_o(mem_arlen),
      .mem_arsize_o(mem_arsize),
      .mem_arburst_o(mem_arburst),
      .mem_arlock_o(mem_arlock),
      .mem_arcache_o(mem_arcache),
      .mem_arprot_o(mem_arprot),
      .mem_arvalid_o(mem_arvalid),
      .mem_arready_i(mem_arready),
      .mem_rid_i(mem_rid),
      .mem_rdata_i(mem_rdata),
      .mem_rresp_i(mem_rresp),
      .mem_rlast_i(mem_rlast),
      .mem_ruser_i(mem_ruser),
      .mem_rvalid_i(mem_rvalid),
      .mem_rready_o(mem_rready),
      .dma_awid_i(dma_awid),
      .dma_awaddr_i(dma_awaddr),
      .dma_awlen_i(dma_awlen),
      .dma_awsize_i(dma_awsize),
      .dma_awburst_i(dma_awburst),
      .dma_awvalid_i(dma_awvalid),
      .dma_awready_o(dma_awready),
      .dma_wdata_i(dma_wdata),
      .dma_wstrb_i(dma_wstrb),
      .dma_wlast_i(dma_wlast),
      .dma_wvalid_i(dma_wvalid),
      .dma_wready_o(dma_wready),
      .dma_bid_o(dma_bid),
      .dma_bresp_o(dma_bresp),
      .dma_bvalid_o(dma_bvalid),
      .dma_bready_i(dma_bready),
      .dma_arid_i(dma_arid),
      .dma_araddr_i(dma_araddr),
      .dma_arlen_i(dma_arlen),
      .dma_arsize_i(dma_arsize),
      .dma_arburst_i(dma_arburst),
      .dma_arvalid_i(dma_arvalid),
      .dma_arready_o(dma_arready),
      .dma_rid_o(dma_rid),
      .dma_rdata_o(dma_rdata),
      .dma_rresp_o(dma_rresp),
      .dma_rlast_o(dma_rlast),
      .dma_rvalid_o(dma_rvalid),
      .dma_rready_i(dma_rready)
  );
  assign mem_awvalid = '0;
  assign mem_wvalid = '0;
  assign mem_bready = '1;
  assign {apb_pready, apb_pslverr, apb_prdata, irq} = {1'b1, 1'b0, 32'h0, 1'b0};  // registers read 0
`else
  pyl2_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .client_a_valid_i(a_valid),
      .client_a_ready_o(a_ready),
      .client_a_opcode_i(a_opcode),
      .client_a_param_i(a_param),
      .client_a_size_i(a_size),
      .client_a_source_i(a_source),
      .client_a_address_i(a_address),
      .client_a_data_i(a_data),
      .client_b_valid_o(b_valid),
      .client_b_ready_i(b_ready),
      .client_b_opcode_o(b_opcode),
      .client_b_address_o(b_address),
      .client_c_valid_i(c_valid),
      .client_c_ready_o(c_ready),
      .client_c_opcode_i(c_opcode),
      .client_c_param_i(c_param),
      .client_c_address_i(c_address),
      .client_c_data_i(c_data),
      .client_c_corrupt_i(c_corrupt),
      .client_d_valid_o(d_valid),
      .client_d_ready_i(d_ready),
      .client_d_opcode_o(d_opcode),
      .client_d_param_o(d_param),
      .client_d_source_o(d_source),
      .client_d_sink_o(d_sink),
      .client_d_denied_o(d_denied),
      .client_d_corrupt_o(d_corrupt),
      .client_d_data_o(d_data),
      .client_e_valid_i(e_valid),
      .client_e_ready_o(e_ready),
      .client_e_sink_i(e_sink),
      .dma_awid_i(dma_awid),
      .dma_awaddr_i(dma_awaddr),
      .dma_awlen_i(dma_awlen),
      .dma_awsize_i(dma_awsize),
      .dma_awburst_i(dma_awburst),
      .dma_awlock_i(dma_awlock),
      .dma_awcache_i(dma_awcache),
      .dma_awprot_i(dma_awprot),
      .dma_awvalid_i(dma_awvalid),
      .dma_awready_o(dma_awready),
      .dma_wdata_i(dma_wdata),
      .dma_wstrb_i(dma_wstrb),
      .dma_wlast_i(dma_wlast),
      .dma_wvalid_i(dma_wvalid),
      .dma_wready_o(dma_wready),
      .dma_bid_o(dma_bid),
      .dma_bresp_o(dma_bresp),
      .dma_bvalid_o(dma_bvalid),
      .dma_bready_i(dma_bready),
      .dma_arid_i(dma_arid),
      .dma_araddr_i(dma_araddr),
      .dma_arlen_i(dma_arlen),
      .dma_arsize_i(dma_arsize),
      .dma_arburst_i(dma_arburst),
      .dma_arlock_i(dma_arlock),
      .dma_arcache_i(dma_arcache),
      .dma_arprot_i(dma_arprot),
      .dma_arvalid_i(dma_arvalid),
      .dma_arready_o(dma_arready),
      .dma_rid_o(dma_rid),
      .dma_rdata_o(dma_rdata),
      .dma_rresp_o(dma_rresp),
      .dma_rlast_o(dma_rlast),
      .dma_rvalid_o(dma_rvalid),
      .dma_rready_i(dma_rready),
      .apb_psel_i(apb_psel),
      .apb_penable_i(apb_penable),
      .apb_pwrite_i(apb_pwrite),
      .apb_paddr_i(apb_paddr),
      .apb_pwdata_i(apb_pwdata),
      .apb_pstrb_i(apb_pstrb),
      .apb_pprot_i(apb_pprot),
      .apb_prdata_o(apb_prdata),
      .apb_pready_o(apb_pready),
      .apb_pslverr_o(apb_pslverr),
      .mem_awid_o(mem_awid),
      .mem_awaddr_o(mem_awaddr),
      .mem_awlen_o(mem_awlen),
      .mem_awsize_o(mem_awsize),
      .mem_awburst_o(mem_awburst),
      .mem_awlock_o(mem_awlock),
      .mem_awcache_o(mem_awcache),
      .mem_awprot_o(mem_awprot),
      .mem_awvalid_o(mem_awvalid),
      .mem_awready_i(mem_awready),
      .mem_wdata_o(mem_wdata),
      .mem_wstrb_o(mem_wstrb),
      .mem_wlast_o(mem_wlast),
      .mem_wuser_o(mem_wuser),
      .mem_wvalid_o(mem_wvalid),
      .mem_wready_i(mem_wready),
      .mem_bid_i(mem_bid),
      .mem_bresp_i(mem_bresp),
      .mem_bvalid_i(mem_bvalid),
      .mem_bready_o(mem_bready),
      .mem_arid_o(mem_arid),
      .mem_araddr_o(mem_araddr),
      .mem_arlen_o(mem_arlen),
      .mem_arsize_o(mem_arsize),
      .mem_arburst_o(mem_arburst),
      .mem_arlock_o(mem_arlock),
      .mem_arcache_o(mem_arcache),
      .mem_arprot_o(mem_arprot),
      .mem_arvalid_o(mem_arvalid),
      .mem_arready_i(mem_arready),
      .mem_rid_i(mem_rid),
      .mem_rdata_i(mem_rdata),
      .mem_rresp_i(mem_rresp),
      .mem_rlast_i(mem_rlast),
      .mem_ruser_i(mem_ruser),
      .mem_rvalid_i(mem_rvalid),
      .mem_rready_o(mem_rready),
      .irq_o(irq)
  );

`endif

  for (genvar i = 0; i < C; i++) begin : g_l1
    tb_l1 u_l1 (
        .client_id(5'(i)),
        .clk(clk),
        .rst_n(rst_n),
        .a_valid(a_valid[i]),
        .a_ready(a_ready[i]),
        .a_opcode(a_opcode[i]),
        .a_param(a_param[i]),
        .a_size(a_size[i]),
        .a_source(a_source[i]),
        .a_address(a_address[i]),
        .a_data(a_data[i]),
        .b_valid(b_valid[i]),
        .b_ready(b_ready[i]),
        .b_opcode(b_opcode[i]),
        .b_address(b_address[i]),
        .c_valid(c_valid[i]),
        .c_ready(c_ready[i]),
        .c_opcode(c_opcode[i]),
        .c_param(c_param[i]),
        .c_address(c_address[i]),
        .c_data(c_data[i]),
        .c_corrupt(c_corrupt[i]),
        .d_valid(d_valid[i]),
        .d_ready(d_ready[i]),
        .d_opcode(d_opcode[i]),
        .d_param(d_param[i]),
        .d_source(d_source[i]),
        .d_sink(d_sink[i]),
        .d_denied(d_denied[i]),
        .d_corrupt(d_corrupt[i]),
        .d_data(d_data[i]),
        .e_valid(e_valid[i]),
        .e_ready(e_ready[i]),
        .e_sink(e_sink[i])
    );
  end

  for (genvar p = 0; p < 2; p++) begin : g_mem
    tb_axi_mem #(.PORT(p)) u_mem (
        .clk(clk),
        .rst_n(rst_n),
        .awid(mem_awid[p]),
        .awaddr(mem_awaddr[p]),
        .awlen(mem_awlen[p]),
        .awsize(mem_awsize[p]),
        .awburst(mem_awburst[p]),
        .awlock(mem_awlock[p]),
        .awcache(mem_awcache[p]),
        .awprot(mem_awprot[p]),
        .awvalid(mem_awvalid[p]),
        .awready(mem_awready[p]),
        .wdata(mem_wdata[p]),
        .wstrb(mem_wstrb[p]),
        .wlast(mem_wlast[p]),
        .wuser(mem_wuser[p]),
        .wvalid(mem_wvalid[p]),
        .wready(mem_wready[p]),
        .bid(mem_bid[p]),
        .bresp(mem_bresp[p]),
        .bvalid(mem_bvalid[p]),
        .bready(mem_bready[p]),
        .arid(mem_arid[p]),
        .araddr(mem_araddr[p]),
        .arlen(mem_arlen[p]),
        .arsize(mem_arsize[p]),
        .arburst(mem_arburst[p]),
        .arlock(mem_arlock[p]),
        .arcache(mem_arcache[p]),
        .arprot(mem_arprot[p]),
        .arvalid(mem_arvalid[p]),
        .arready(mem_arready[p]),
        .rid(mem_rid[p]),
        .rdata(mem_rdata[p]),
        .rresp(mem_rresp[p]),
        .rlast(mem_rlast[p]),
        .ruser(mem_ruser[p]),
        .rvalid(mem_rvalid[p]),
        .rready(mem_rready[p])
    );
  end

  tb_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .awid(dma_awid),
      .awaddr(dma_awaddr),
      .awlen(dma_awlen),
      .awsize(dma_awsize),
      .awburst(dma_awburst),
      .awlock(dma_awlock),
      .awcache(dma_awcache),
      .awprot(dma_awprot),
      .awvalid(dma_awvalid),
      .awready(dma_awready),
      .wdata(dma_wdata),
      .wstrb(dma_wstrb),
      .wlast(dma_wlast),
      .wvalid(dma_wvalid),
      .wready(dma_wready),
      .bid(dma_bid),
      .bresp(dma_bresp),
      .bvalid(dma_bvalid),
      .bready(dma_bready),
      .arid(dma_arid),
      .araddr(dma_araddr),
      .arlen(dma_arlen),
      .arsize(dma_arsize),
      .arburst(dma_arburst),
      .arlock(dma_arlock),
      .arcache(dma_arcache),
      .arprot(dma_arprot),
      .arvalid(dma_arvalid),
      .arready(dma_arready),
      .rid(dma_rid),
      .rdata(dma_rdata),
      .rresp(dma_rresp),
      .rlast(dma_rlast),
      .rvalid(dma_rvalid),
      .rready(dma_rready)
  );

  tb_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .psel(apb_psel),
      .penable(apb_penable),
      .pwrite(apb_pwrite),
      .paddr(apb_paddr),
      .pwdata(apb_pwdata),
      .pstrb(apb_pstrb),
      .pprot(apb_pprot),
      .prdata(apb_prdata),
      .pready(apb_pready),
      .pslverr(apb_pslverr)
  );

  // ---------------------------------------------------------------------------
  // Run control: watchdog, periodic inclusion check, reset-time output checks
  // ---------------------------------------------------------------------------
  logic finished = 1'b0;
  logic rst_seen_low = 1'b0;
  tb_test_pkg::tb_runner runner;

  function automatic void report();
    string verdict = (errors == 0) ? "PASS" : "FAIL";
    if (finished) return;
    finished = 1'b1;
    if (errors != 0) details = {details, (details == "") ? "" : "; ", $sformatf("%0d errors, first: %s", errors, first_error)};
    $display("TEST %s %s cycles=%0d seed=%0d %s", test_name, verdict, cycle, seed, details);
  endfunction

  always @(posedge clk) begin
    if (max_cycles > 0 && cycle > max_cycles && !finished) begin
      if (!dump_req) dump_req <= 1'b1;
      else begin
        tb_error($sformatf("watchdog: cycle budget %0d exceeded", max_cycles));
        report();
        $finish;
      end
    end
    if (inclusion_on && rst_n && cycle % 1024 == 0) ref_check_inclusion(1'b0, 400);
    tb_test_pkg::tb_runner::irq_level = irq;
    tb_test_pkg::tb_runner::c_stream_sample(c_valid, c_ready, c_opcode, c_address);  // C waits of c_stream_wait
    tb_test_pkg::tb_runner::fill_release_sample(c_valid, c_ready, c_opcode, c_address);  // Releases of fill_release_stream
    // interface specification, reset: every output valid is 0 from the first edge with reset low
    rst_seen_low <= !rst_n;
    if (!rst_n && rst_seen_low && cycle > 1 && ((|b_valid) || (|d_valid) || dma_bvalid || dma_rvalid || (|mem_awvalid) ||
                                (|mem_wvalid) || (|mem_arvalid) || irq))
      tb_error("an output valid or irq_o is high during reset");
  end


  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("len=%d", len)) len = 1000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    test_name = name;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    runner = new();
    runner.init_knobs();
    check_hashes();
    runner.run_test(name);
    report();
    $finish;
  end

endmodule
