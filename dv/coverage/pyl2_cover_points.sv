// Cover points of the test plan and the requirements' corner cases, seen at the pyl2_top
// ports, its error reports and the data arrays' RAM ports; bound for coverage builds only
// (dv/coverage/cover.f).

module pyl2_cover_points
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [CLIENTS-1:0]                  client_a_valid_i,
    input logic [CLIENTS-1:0]                  client_a_ready_o,
    input logic [CLIENTS-1:0][ A_OPCODE_W-1:0] client_a_opcode_i,
    input logic [CLIENTS-1:0][SOURCE_BITS-1:0] client_a_source_i,
    input logic [CLIENTS-1:0][  ADDR_BITS-1:0] client_a_address_i,

    input logic [CLIENTS-1:0]                 client_b_valid_o,
    input logic [CLIENTS-1:0]                 client_b_ready_i,
    input logic [CLIENTS-1:0][B_OPCODE_W-1:0] client_b_opcode_o,
    input logic [CLIENTS-1:0][ ADDR_BITS-1:0] client_b_address_o,

    input logic [CLIENTS-1:0]                 client_c_valid_i,
    input logic [CLIENTS-1:0]                 client_c_ready_o,
    input logic [CLIENTS-1:0][C_OPCODE_W-1:0] client_c_opcode_i,
    input logic [CLIENTS-1:0][ ADDR_BITS-1:0] client_c_address_i,

    input logic [CLIENTS-1:0]                  client_d_valid_o,
    input logic [CLIENTS-1:0]                  client_d_ready_i,
    input logic [CLIENTS-1:0][ D_OPCODE_W-1:0] client_d_opcode_o,
    input logic [CLIENTS-1:0][SOURCE_BITS-1:0] client_d_source_o,
    input logic [CLIENTS-1:0]                  client_d_corrupt_o,

    input logic [DMA_DATA_BITS/8-1:0] dma_wstrb_i,
    input logic                       dma_wvalid_i,
    input logic                       dma_wready_o,
    input logic [                1:0] dma_bresp_o,
    input logic                       dma_bvalid_o,
    input logic                       dma_bready_i,

    input logic                     apb_psel_i,
    input logic                     apb_penable_i,
    input logic                     apb_pwrite_i,
    input logic [APB_ADDR_BITS-1:0] apb_paddr_i,
    input logic                     apb_pready_o,
    input logic [             31:0] apb_prdata_o,

    input logic [MEM_PORTS-1:0][  ADDR_BITS-1:0] mem_awaddr_o,
    input logic [MEM_PORTS-1:0]                  mem_awvalid_o,
    input logic [MEM_PORTS-1:0]                  mem_awready_i,
    input logic [MEM_PORTS-1:0]                  mem_wuser_o,
    input logic [MEM_PORTS-1:0]                  mem_wvalid_o,
    input logic [MEM_PORTS-1:0]                  mem_wready_i,
    input logic [MEM_PORTS-1:0][            1:0] mem_bresp_i,
    input logic [MEM_PORTS-1:0]                  mem_bvalid_i,
    input logic [MEM_PORTS-1:0]                  mem_bready_o,
    input logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_rid_i,
    input logic [MEM_PORTS-1:0][            1:0] mem_rresp_i,
    input logic [MEM_PORTS-1:0]                  mem_rlast_i,
    input logic [MEM_PORTS-1:0]                  mem_ruser_i,
    input logic [MEM_PORTS-1:0]                  mem_rvalid_i,
    input logic [MEM_PORTS-1:0]                  mem_rready_o,

    input cfg_t                                    cfg,
    input err_rpt_t [BANKS-1:0][BANK_ERR_SRCS-1:0] bank_err
);
  localparam int unsigned AMO_SHARERS = 3;  // L1 copies the AMO corner case recalls
  localparam int unsigned STALL_CYCLES = 8;  // A backpressure run that means a full bank
  localparam logic [1:0] RESP_OKAY = 2'b00;

  default clocking cb @(posedge clk_i);
  endclocking

  function automatic line_t line_at(input logic [ADDR_BITS-1:0] address);
    return address[ADDR_BITS-1:OFFSET_BITS];
  endfunction

  function automatic logic same_set_other_line(input line_t a, input line_t b);
    return (bank_of(a) == bank_of(b)) && (set_of(a) == set_of(b)) && (a != b);
  endfunction

  // ---------------------------------------------------------------------------
  // Port events
  // ---------------------------------------------------------------------------
  logic [  CLIENTS-1:0] a_fire;
  logic [  CLIENTS-1:0] b_fire;
  logic [  CLIENTS-1:0] c_fire;
  logic [  CLIENTS-1:0] d_fire;
  logic [MEM_PORTS-1:0] r_fire;
  assign a_fire = client_a_valid_i & client_a_ready_o;
  assign b_fire = client_b_valid_o & client_b_ready_i;
  assign c_fire = client_c_valid_i & client_c_ready_o;
  assign d_fire = client_d_valid_o & client_d_ready_i;
  assign r_fire = mem_rvalid_i & mem_rready_o;

  logic apb_write;
  logic apb_read;
  assign apb_write = apb_psel_i && apb_penable_i && apb_pready_o && apb_pwrite_i;
  assign apb_read  = apb_psel_i && apb_penable_i && apb_pready_o && !apb_pwrite_i;

  // Last probe and last acquire per client (one of each tracked, enough for a cover point)
  logic [CLIENTS-1:0] probe_open_q;
  line_t [CLIENTS-1:0] probe_line_q;
  logic [CLIENTS-1:0] acquire_open_q;
  line_t [CLIENTS-1:0] acquire_line_q;
  source_t [CLIENTS-1:0] acquire_source_q;
  line_t [CLIENTS-1:0] granted_line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      probe_open_q <= '0;
      acquire_open_q <= '0;
      probe_line_q <= '0;
      acquire_line_q <= '0;
      acquire_source_q <= '0;
      granted_line_q <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (c_fire[c] && (client_c_opcode_i[c] inside {C_PROBE_ACK, C_PROBE_ACK_DATA}) && line_at(
                client_c_address_i[c]
            ) == probe_line_q[c]) begin
          probe_open_q[c] <= 1'b0;
        end
        if (b_fire[c]) begin
          probe_open_q[c] <= 1'b1;
          probe_line_q[c] <= line_at(client_b_address_o[c]);
        end
        if (d_fire[c] && acquire_open_q[c] && client_d_source_o[c] == acquire_source_q[c]
            && client_d_opcode_o[c] != D_RELEASE_ACK) begin
          acquire_open_q[c] <= 1'b0;
          granted_line_q[c] <= acquire_line_q[c];
        end
        if (a_fire[c]) begin
          acquire_open_q[c]   <= 1'b1;
          acquire_line_q[c]   <= line_at(client_a_address_i[c]);
          acquire_source_q[c] <= client_a_source_i[c];
        end
      end
    end
  end

  // A waiting acquire of another client on the same set as line
  function automatic logic set_has_waiter(input int unsigned client, input line_t line);
    for (int k = 0; k < CLIENTS; k++) begin
      if (k != client && acquire_open_q[k] && same_set_other_line(acquire_line_q[k], line))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  logic [CLIENTS-1:0] release_meets_probe;
  logic [CLIENTS-1:0] dirty_victim_with_waiter;
  logic [CLIENTS-1:0] release_while_victim_probed;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      release_meets_probe[c] = c_fire[c] && (client_c_opcode_i[c] inside {C_RELEASE, C_RELEASE_DATA})
          && probe_open_q[c] && line_at(client_c_address_i[c]) == probe_line_q[c];
      dirty_victim_with_waiter[c] = c_fire[c] && client_c_opcode_i[c] == C_PROBE_ACK_DATA
          && set_has_waiter(c, line_at(client_c_address_i[c]));
      release_while_victim_probed[c] = c_fire[c] && client_c_opcode_i[c] == C_RELEASE_DATA
          && line_at(client_c_address_i[c]) == granted_line_q[c] &&
          |(probe_open_q & ~(CLIENTS'(1) << c));
    end
  end

  // ---------------------------------------------------------------------------
  // AMO to a line held by AMO_SHARERS clients: one AMO tracked at a time
  // ---------------------------------------------------------------------------
  logic amo_open_q;
  client_t amo_client_q;
  line_t amo_line_q;
  client_mask_t amo_probed_q;
  logic amo_acked;
  assign amo_acked = amo_open_q && d_fire[amo_client_q] && client_d_opcode_o[amo_client_q] == D_ATOMIC_ACK;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      amo_open_q   <= 1'b0;
      amo_client_q <= '0;
      amo_line_q   <= '0;
      amo_probed_q <= '0;
    end else if (!amo_open_q) begin
      for (int c = CLIENTS - 1; c >= 0; c--) begin
        if (a_fire[c] && client_a_opcode_i[c] == A_ATOMIC) begin
          amo_open_q   <= 1'b1;
          amo_client_q <= client_t'(c);
          amo_line_q   <= line_at(client_a_address_i[c]);
          amo_probed_q <= '0;
        end
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (b_fire[c] && client_b_opcode_o[c] == B_PROBE_I && line_at(
                client_b_address_o[c]
            ) == amo_line_q) begin
          amo_probed_q[c] <= 1'b1;
        end
      end
      if (amo_acked) amo_open_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Memory side: interleaved R bursts, errors on later beats, poison, write errors
  // ---------------------------------------------------------------------------
  logic [MEM_PORTS-1:0] r_in_burst_q;
  logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] r_burst_id_q;
  logic poisoned_fill_seen_q;
  logic ce_seen_q;
  line_t ce_line_q;
  logic dma_partial_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r_in_burst_q <= '0;
      r_burst_id_q <= '0;
      poisoned_fill_seen_q <= 1'b0;
      ce_seen_q <= 1'b0;
      ce_line_q <= '0;
      dma_partial_q <= 1'b0;
    end else begin
      for (int p = 0; p < MEM_PORTS; p++) begin
        if (r_fire[p]) begin
          if (!r_in_burst_q[p]) r_burst_id_q[p] <= mem_rid_i[p];
          r_in_burst_q[p] <= !mem_rlast_i[p];
          if (mem_ruser_i[p] || mem_rresp_i[p] != RESP_OKAY) poisoned_fill_seen_q <= 1'b1;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        for (int s = 0; s < BANK_ERR_SRCS; s++) begin
          if (!ce_seen_q && bank_err[b][s].valid && bank_err[b][s].kind == ERR_DATA_CE) begin
            ce_seen_q <= 1'b1;
            ce_line_q <= bank_err[b][s].line;
          end
        end
      end
      if (dma_wvalid_i && dma_wready_o && !(&dma_wstrb_i)) dma_partial_q <= 1'b1;
      if (dma_bvalid_o && dma_bready_i) dma_partial_q <= 1'b0;
    end
  end

  logic [MEM_PORTS-1:0] r_interleaved;
  logic [MEM_PORTS-1:0] r_error_later_beat;
  logic [MEM_PORTS-1:0] ce_line_written_back;
  logic [MEM_PORTS-1:0] poison_written_back;
  logic [MEM_PORTS-1:0] write_error;
  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_port
    assign r_interleaved[p] = r_fire[p] && r_in_burst_q[p] && mem_rid_i[p] != r_burst_id_q[p];
    assign r_error_later_beat[p] = r_fire[p] && r_in_burst_q[p] && mem_rid_i[p] == r_burst_id_q[p]
        && mem_rresp_i[p] != RESP_OKAY;
    assign ce_line_written_back[p] = mem_awvalid_o[p] && mem_awready_i[p] && ce_seen_q && line_at(
        mem_awaddr_o[p]
    ) == ce_line_q;
    assign poison_written_back[p] = mem_wvalid_o[p] && mem_wready_i[p] && mem_wuser_o[p];
    assign write_error[p] = mem_bvalid_i[p] && mem_bready_o[p] && mem_bresp_i[p] != RESP_OKAY;
  end

  logic [CLIENTS-1:0] corrupt_grant;
  logic ce_now;
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      corrupt_grant[c] = d_fire[c] && client_d_corrupt_o[c] && client_d_opcode_o[c] == D_GRANT_DATA;
    end
    ce_now = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      for (int s = 0; s < BANK_ERR_SRCS; s++) begin
        if (bank_err[b][s].valid && bank_err[b][s].kind == ERR_DATA_CE) ce_now = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance and partition masks, backpressure, reset under traffic
  // ---------------------------------------------------------------------------
  localparam int unsigned CMO_DONE_BIT = 1;
  localparam int unsigned CMO_ERROR_BIT = 2;
  localparam logic [APB_ADDR_BITS-1:0] PART_MASK_END = CSR_PART_MASK_BASE + APB_ADDR_BITS'(4 * CLIENTS);

  logic cmo_issued_q;
  logic mask_changed_in_cmo_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmo_issued_q <= 1'b0;
      mask_changed_in_cmo_q <= 1'b0;
    end else begin
      if (apb_write && apb_paddr_i == CSR_CMO_CMD) begin
        cmo_issued_q <= 1'b1;
        mask_changed_in_cmo_q <= 1'b0;
      end
      if (apb_write && cmo_issued_q && apb_paddr_i >= CSR_PART_MASK_BASE && apb_paddr_i < PART_MASK_END) begin
        mask_changed_in_cmo_q <= 1'b1;
      end
    end
  end

  logic flush_done_after_mask_change;
  assign flush_done_after_mask_change = apb_read && apb_paddr_i == CSR_CMO_STATUS && mask_changed_in_cmo_q
      && apb_prdata_o[CMO_DONE_BIT] && !apb_prdata_o[CMO_ERROR_BIT] && |client_a_valid_i;

  localparam int unsigned STALL_W = $clog2(STALL_CYCLES + 1);
  localparam logic [STALL_W-1:0] STALL_FULL = STALL_W'(STALL_CYCLES);
  logic [STALL_W-1:0] a_stall_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) a_stall_q <= '0;
    else if (|(client_a_valid_i & ~client_a_ready_o))
      a_stall_q <= a_stall_q + STALL_W'(a_stall_q != STALL_FULL);
    else a_stall_q <= '0;
  end

  // ---------------------------------------------------------------------------
  // Data-error injection armed in a bank while two of its data sub-banks are written in one
  // cycle (an RMW or scrub write beside a fill, release or probe data write). Not visible at
  // the ports: taken at the RAM wrappers' ports, where the arrays bench counts macro writes.
  // ---------------------------------------------------------------------------
  localparam int unsigned DATA_SUBBANKS = (SETS < SUBBANKS) ? SETS : SUBBANKS;  // as pyl2_data

  logic [BANKS-1:0][DATA_SUBBANKS-1:0] data_macro_write;
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_writes
    for (genvar s = 0; s < DATA_SUBBANKS; s++) begin : g_subbank
      assign data_macro_write[b][s] = pyl2_top.g_bank[b].u_bank.u_data.g_sb[s].u_ram.req_i
          && pyl2_top.g_bank[b].u_bank.u_data.g_sb[s].u_ram.write_i;
    end
  end

  logic [BANKS-1:0] inject_meets_two_writes;
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      inject_meets_two_writes[b] = cfg.inject_arm[b] && !cfg.inject_tag && $countones(data_macro_write[b]) >= 2;
    end
  end

  // ---------------------------------------------------------------------------
  // Cover properties (doc/coverage.rst lists them with their cases and tests)
  // ---------------------------------------------------------------------------
  cover_probe_cross_release :
  cover property (disable iff (!rst_ni) |release_meets_probe);

  cover_dirty_victim_with_set_waiter :
  cover property (disable iff (!rst_ni) |dirty_victim_with_waiter);

  cover_release_while_victim_probed :
  cover property (disable iff (!rst_ni) |release_while_victim_probed);

  cover_amo_shared3 :
  cover property (disable iff (!rst_ni) amo_acked && $countones(amo_probed_q) >= AMO_SHARERS);

  cover_dma_partial_write_ok :
  cover property (disable iff (!rst_ni) dma_bvalid_o && dma_bready_i && dma_partial_q && dma_bresp_o == RESP_OKAY);

  cover_flush_under_traffic_mask_change :
  cover property (disable iff (!rst_ni) flush_done_after_mask_change);

  cover_ce_dirty_victim_written_back :
  cover property (disable iff (!rst_ni) |ce_line_written_back);

  cover_ue_victim_poisoned :
  cover property (disable iff (!rst_ni) |poison_written_back);

  cover_ue_fill_granted_corrupt :
  cover property (disable iff (!rst_ni) poisoned_fill_seen_q && |corrupt_grant);

  cover_rresp_error_later_beat :
  cover property (disable iff (!rst_ni) |r_error_later_beat);

  cover_interleaved_r_beats :
  cover property (disable iff (!rst_ni) |r_interleaved);

  cover_write_error :
  cover property (disable iff (!rst_ni) |write_error);

  cover_scrub_with_error :
  cover property (disable iff (!rst_ni) cfg.scrub_enable && ce_now);

  cover_a_backpressure :
  cover property (disable iff (!rst_ni) a_stall_q == STALL_FULL);

  cover_inject_two_array_writes :
  cover property (disable iff (!rst_ni) |inject_meets_two_writes);

  cover_reset_under_traffic :
  cover property ($fell(rst_ni) && |acquire_open_q);

endmodule

bind pyl2_top pyl2_cover_points u_cover_points (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .client_a_valid_i(client_a_valid_i),
    .client_a_ready_o(client_a_ready_o),
    .client_a_opcode_i(client_a_opcode_i),
    .client_a_source_i(client_a_source_i),
    .client_a_address_i(client_a_address_i),
    .client_b_valid_o(client_b_valid_o),
    .client_b_ready_i(client_b_ready_i),
    .client_b_opcode_o(client_b_opcode_o),
    .client_b_address_o(client_b_address_o),
    .client_c_valid_i(client_c_valid_i),
    .client_c_ready_o(client_c_ready_o),
    .client_c_opcode_i(client_c_opcode_i),
    .client_c_address_i(client_c_address_i),
    .client_d_valid_o(client_d_valid_o),
    .client_d_ready_i(client_d_ready_i),
    .client_d_opcode_o(client_d_opcode_o),
    .client_d_source_o(client_d_source_o),
    .client_d_corrupt_o(client_d_corrupt_o),
    .dma_wstrb_i(dma_wstrb_i),
    .dma_wvalid_i(dma_wvalid_i),
    .dma_wready_o(dma_wready_o),
    .dma_bresp_o(dma_bresp_o),
    .dma_bvalid_o(dma_bvalid_o),
    .dma_bready_i(dma_bready_i),
    .apb_psel_i(apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pwrite_i(apb_pwrite_i),
    .apb_paddr_i(apb_paddr_i),
    .apb_pready_o(apb_pready_o),
    .apb_prdata_o(apb_prdata_o),
    .mem_awaddr_o(mem_awaddr_o),
    .mem_awvalid_o(mem_awvalid_o),
    .mem_awready_i(mem_awready_i),
    .mem_wuser_o(mem_wuser_o),
    .mem_wvalid_o(mem_wvalid_o),
    .mem_wready_i(mem_wready_i),
    .mem_bresp_i(mem_bresp_i),
    .mem_bvalid_i(mem_bvalid_i),
    .mem_bready_o(mem_bready_o),
    .mem_rid_i(mem_rid_i),
    .mem_rresp_i(mem_rresp_i),
    .mem_rlast_i(mem_rlast_i),
    .mem_ruser_i(mem_ruser_i),
    .mem_rvalid_i(mem_rvalid_i),
    .mem_rready_o(mem_rready_o),
    .cfg(cfg),
    .bank_err(bank_err)
);
