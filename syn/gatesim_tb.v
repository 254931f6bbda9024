// Gate-level test of the synthesized pyl2_top in Icarus: reset from X with every control
// output known afterwards, then one AcquireS miss of client 0 filled from a memory model.
`timescale 1ns / 10ps

module gatesim_tb;
  integer x_errors = 0;  // unknown control output values, counted by check_outputs
`include "gatesim_ports.vh"

  localparam CLIENTS = $bits(client_a_valid_i);
  localparam MEM_PORTS = $bits(mem_arvalid_o);
  localparam ADDR_BITS = $bits(client_a_address_i) / CLIENTS;
  localparam SOURCE_BITS = $bits(client_a_source_i) / CLIENTS;
  localparam SINK_W = $bits(client_e_sink_i) / CLIENTS;
  localparam DATA_BITS = $bits(mem_rdata_i) / MEM_PORTS;
  localparam MEM_ID_BITS = $bits(mem_arid_o) / MEM_PORTS;
  localparam BEATS = 512 / DATA_BITS;
  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 2000;  // after reset: covers the tag initialisation walk
  localparam TIMEOUT_CYCLES = 4000;
  localparam [ADDR_BITS-1:0] TEST_ADDRESS = 'h12340;
  localparam [SOURCE_BITS-1:0] TEST_SOURCE = 1;

  integer errors = 0;
  integer cycle = 0;
  integer beat;
  integer port;
  integer response_port;

  // Memory read data: a function of the line address and beat, not of the design
  function [DATA_BITS-1:0] memory_beat(input [ADDR_BITS-1:0] line_address, input integer index);
    integer w;
    begin
      for (w = 0; w < DATA_BITS / 32; w = w + 1)
        memory_beat[w*32+:32] = line_address[31:0] ^ (32'h9e3779b9 * (index * 16 + w + 1));
    end
  endfunction

  // The testbench samples on tb_clk, 1 ns before the design's clock edge, and drives
  // 2 ns after its own edge (1 ns after the design's), so neither side races the other
  reg tb_clk = 1'b0;
  reg [SINK_W-1:0] grant_sink;
  always #5 tb_clk = ~tb_clk;
  always @(tb_clk) clk_i <= #1 tb_clk;
  always @(posedge tb_clk) cycle <= cycle + 1;

  // Memory model: each port takes one read burst at a time and answers it after a few
  // cycles; writes are accepted and answered OKAY
  reg [MEM_PORTS-1:0] read_busy;
  reg [MEM_ID_BITS-1:0] read_id[0:MEM_PORTS-1];
  reg [ADDR_BITS-1:0] read_address[0:MEM_PORTS-1];
  integer read_wait[0:MEM_PORTS-1];
  integer read_beat[0:MEM_PORTS-1];
  reg [MEM_ID_BITS-1:0] write_id[0:MEM_PORTS-1];
  reg [MEM_PORTS-1:0] write_open;

  always @(posedge tb_clk) begin
    for (port = 0; port < MEM_PORTS; port = port + 1) begin
      if (!rst_ni) begin
        read_busy[port] <= #2 1'b0;
        write_open[port] <= #2 1'b0;
        mem_rvalid_i[port] <= #2 1'b0;
        mem_bvalid_i[port] <= #2 1'b0;
      end else begin
        if (mem_arvalid_o[port] && mem_arready_i[port]) begin
          read_busy[port] <= #2 1'b1;
          read_id[port] <= #2 mem_arid_o[port*MEM_ID_BITS+:MEM_ID_BITS];
          read_address[port] <= #2 mem_araddr_o[port*ADDR_BITS+:ADDR_BITS];
          read_wait[port] <= #2 8;
          read_beat[port] <= #2 0;
        end
        if (read_busy[port] && !mem_rvalid_i[port]) begin
          if (read_wait[port] > 0) read_wait[port] <= #2 read_wait[port] - 1;
          else mem_rvalid_i[port] <= #2 1'b1;
        end
        if (mem_rvalid_i[port] && mem_rready_o[port]) begin
          if (read_beat[port] == BEATS - 1) begin
            mem_rvalid_i[port] <= #2 1'b0;
            read_busy[port] <= #2 1'b0;
          end
          read_beat[port] <= #2 read_beat[port] + 1;
        end
        if (mem_awvalid_o[port] && mem_awready_i[port])
          write_id[port] <= #2 mem_awid_o[port*MEM_ID_BITS+:MEM_ID_BITS];
        if (mem_wvalid_o[port] && mem_wready_i[port] && mem_wlast_o[port])
          mem_bvalid_i[port] <= #2 1'b1;
        if (mem_bvalid_i[port] && mem_bready_o[port]) mem_bvalid_i[port] <= #2 1'b0;
      end
    end
  end

  always @* begin
    for (response_port = 0; response_port < MEM_PORTS; response_port = response_port + 1) begin
      mem_arready_i[response_port] = !read_busy[response_port];
      mem_awready_i[response_port] = !mem_bvalid_i[response_port];
      mem_wready_i[response_port] = !mem_bvalid_i[response_port];
      mem_rid_i[response_port*MEM_ID_BITS+:MEM_ID_BITS] = read_id[response_port];
      mem_rdata_i[response_port*DATA_BITS+:DATA_BITS] =
          memory_beat(read_address[response_port], read_beat[response_port]);
      mem_rresp_i[response_port*2+:2] = 2'b00;
      mem_rlast_i[response_port] = (read_beat[response_port] == BEATS - 1);
      mem_ruser_i[response_port] = 1'b0;
      mem_bid_i[response_port*MEM_ID_BITS+:MEM_ID_BITS] = write_id[response_port];
      mem_bresp_i[response_port*2+:2] = 2'b00;
    end
  end

  // Client 0 holds a line it was granted: it answers no probes in this test
  initial begin
    // every input but the memory responses starts idle; the design starts from X
    {client_a_valid_i, client_a_opcode_i, client_a_param_i, client_a_size_i} = 0;
    {client_a_source_i, client_a_address_i, client_a_data_i} = 0;
    client_b_ready_i = {CLIENTS{1'b1}};
    {client_c_valid_i, client_c_opcode_i, client_c_param_i, client_c_address_i} = 0;
    {client_c_data_i, client_c_corrupt_i} = 0;
    client_d_ready_i = {CLIENTS{1'b1}};
    {client_e_valid_i, client_e_sink_i} = 0;
    {dma_awid_i, dma_awaddr_i, dma_awlen_i, dma_awsize_i, dma_awburst_i, dma_awlock_i} = 0;
    {dma_awcache_i, dma_awprot_i, dma_awvalid_i, dma_wdata_i, dma_wstrb_i, dma_wlast_i} = 0;
    {dma_wvalid_i, dma_arid_i, dma_araddr_i, dma_arlen_i, dma_arsize_i, dma_arburst_i} = 0;
    {dma_arlock_i, dma_arcache_i, dma_arprot_i, dma_arvalid_i} = 0;
    dma_bready_i = 1'b1;
    dma_rready_i = 1'b1;
    {apb_psel_i, apb_penable_i, apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i} = 0;
    apb_pprot_i = 0;
    rst_ni = 1'b0;

    repeat (RESET_CYCLES) @(posedge tb_clk);
    rst_ni <= #2 1'b1;
    @(posedge tb_clk);
    // control outputs known from the first cycle out of reset and while tags initialise
    repeat (CHECK_CYCLES) begin
      check_outputs(cycle, 0);
      @(posedge tb_clk);
    end
    check_outputs(cycle, 1);
    $display("reset from X: %0d unknown control output values in %0d cycles", x_errors,
             CHECK_CYCLES);

    // One AcquireS miss on client 0: the grant must carry the memory's line
    client_a_valid_i[0] <= #2 1'b1;
    client_a_opcode_i[2:0] <= #2 3'd0;  // AcquireS
    client_a_source_i[SOURCE_BITS-1:0] <= #2 TEST_SOURCE;
    client_a_address_i[ADDR_BITS-1:0] <= #2 TEST_ADDRESS;
    @(posedge tb_clk);
    while (!client_a_ready_o[0]) @(posedge tb_clk);
    client_a_valid_i[0] <= #2 1'b0;

    beat = 0;
    while (beat < BEATS) begin
      @(posedge tb_clk);
      if (client_d_valid_o[0]) begin
        if (client_d_opcode_o[1:0] !== 2'd0 || client_d_denied_o[0] !== 1'b0 ||
            client_d_corrupt_o[0] !== 1'b0 ||
            client_d_source_o[SOURCE_BITS-1:0] !== TEST_SOURCE) begin
          $display("beat %0d: opcode %b denied %b corrupt %b source %0d", beat,
                   client_d_opcode_o[1:0], client_d_denied_o[0], client_d_corrupt_o[0],
                   client_d_source_o[SOURCE_BITS-1:0]);
          errors = errors + 1;
        end
        if (client_d_data_o[DATA_BITS-1:0] !== memory_beat(TEST_ADDRESS, beat)) begin
          $display("beat %0d: data %h, expected %h", beat, client_d_data_o[DATA_BITS-1:0],
                   memory_beat(TEST_ADDRESS, beat));
          errors = errors + 1;
        end
        grant_sink = client_d_sink_o[SINK_W-1:0];
        beat = beat + 1;
      end
    end
    // GrantAck with the grant's sink
    client_e_valid_i[0] <= #2 1'b1;
    client_e_sink_i[SINK_W-1:0] <= #2 grant_sink;
    @(posedge tb_clk);
    while (!client_e_ready_o[0]) @(posedge tb_clk);
    client_e_valid_i[0] <= #2 1'b0;
    repeat (20) begin
      @(posedge tb_clk);
      check_outputs(cycle, 0);
    end

    $display("AcquireS miss: %0d errors", errors);
    if (x_errors == 0 && errors == 0) $display("GATESIM PASS");
    else $display("GATESIM FAIL");
    $finish;
  end

  initial begin
    #(10 * TIMEOUT_CYCLES);
    $display("timeout at cycle %0d (grant beats seen: %0d)", cycle, beat);
    $display("GATESIM FAIL");
    $finish;
  end

endmodule
