// Bound checker for pyl2_mem: AXI4 master rules on both memory ports (stable
// handshakes, one INCR line burst on the line's port, WLAST on beat BEATS, no ID
// reuse while outstanding, one burst per line over both ports), the slave rules it
// relies on (stable R, every R and B has an outstanding ID), and R beats held for
// their bank until taken. RLAST faults are handled and checked in pyl2_mem_rd_sva.
// +sva_mem_stray_r / +sva_mem_stray_b turn the outstanding-ID slave rule off for R or B.

module pyl2_mem_sva
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_awid_o,
    input logic [MEM_PORTS-1:0][  ADDR_BITS-1:0] mem_awaddr_o,
    input logic [MEM_PORTS-1:0][            7:0] mem_awlen_o,
    input logic [MEM_PORTS-1:0][            2:0] mem_awsize_o,
    input logic [MEM_PORTS-1:0][            1:0] mem_awburst_o,
    input logic [MEM_PORTS-1:0]                  mem_awvalid_o,
    input logic [MEM_PORTS-1:0]                  mem_awready_i,
    input logic [MEM_PORTS-1:0][  DATA_BITS-1:0] mem_wdata_o,
    input logic [MEM_PORTS-1:0][  STRB_BITS-1:0] mem_wstrb_o,
    input logic [MEM_PORTS-1:0]                  mem_wlast_o,
    input logic [MEM_PORTS-1:0]                  mem_wuser_o,
    input logic [MEM_PORTS-1:0]                  mem_wvalid_o,
    input logic [MEM_PORTS-1:0]                  mem_wready_i,
    input logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_bid_i,
    input logic [MEM_PORTS-1:0]                  mem_bvalid_i,
    input logic [MEM_PORTS-1:0]                  mem_bready_o,
    input logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_arid_o,
    input logic [MEM_PORTS-1:0][  ADDR_BITS-1:0] mem_araddr_o,
    input logic [MEM_PORTS-1:0][            7:0] mem_arlen_o,
    input logic [MEM_PORTS-1:0][            2:0] mem_arsize_o,
    input logic [MEM_PORTS-1:0][            1:0] mem_arburst_o,
    input logic [MEM_PORTS-1:0]                  mem_arvalid_o,
    input logic [MEM_PORTS-1:0]                  mem_arready_i,
    input logic [MEM_PORTS-1:0][MEM_ID_BITS-1:0] mem_rid_i,
    input logic [MEM_PORTS-1:0][  DATA_BITS-1:0] mem_rdata_i,
    input logic [MEM_PORTS-1:0][            1:0] mem_rresp_i,
    input logic [MEM_PORTS-1:0]                  mem_ruser_i,
    input logic [MEM_PORTS-1:0]                  mem_rlast_i,
    input logic [MEM_PORTS-1:0]                  mem_rvalid_i,
    input logic [MEM_PORTS-1:0]                  mem_rready_o,

    input logic [MEM_PORTS-1:0][BANKS-1:0] port_data_phase,
    input logic [MEM_PORTS-1:0][BANKS-1:0] port_w_ready,

    // R beats towards the banks, one lane per port
    input logic       [MEM_PORTS-1:0][    BANKS-1:0] port_r_valid,
    input logic       [MEM_PORTS-1:0][    BANKS-1:0] port_r_ready,
    input logic       [MEM_PORTS-1:0][MEM_TAG_W-1:0] port_r_tag,
    input beat_data_t [MEM_PORTS-1:0]                port_r_data,
    input logic       [MEM_PORTS-1:0]                port_r_poison,
    input logic       [MEM_PORTS-1:0]                port_r_error,
    input logic       [MEM_PORTS-1:0]                port_r_last
);
  localparam int unsigned IDS = 1 << MEM_ID_BITS;
  localparam int unsigned AX_W = MEM_ID_BITS + ADDR_BITS + 8 + 3 + 2;
  localparam int unsigned W_W = DATA_BITS + STRB_BITS + 2;
  localparam int unsigned R_W = MEM_ID_BITS + DATA_BITS + 2 + 2;
  localparam int unsigned LANE_W = MEM_TAG_W + DATA_BITS + 3;

  // Stray R and B are dropped and logged (interface, memory ports); only the memory-fault
  // tests that send them turn the slave rule off, every other test keeps it
  bit stray_r_sent;
  bit stray_b_sent;
  initial stray_r_sent = $test$plusargs("sva_mem_stray_r");
  initial stray_b_sent = $test$plusargs("sva_mem_stray_b");

  // Line of every outstanding burst, for the one-burst-per-line rule
  logic [MEM_PORTS-1:0][IDS-1:0] rd_busy;
  logic [MEM_PORTS-1:0][IDS-1:0] wr_busy;
  line_t rd_line_q[MEM_PORTS][IDS];
  line_t wr_line_q[MEM_PORTS][IDS];

  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_port
    logic ar_fire;
    logic aw_fire;
    logic w_fire;
    logic r_fire;
    logic b_fire;
    logic [IDS-1:0] rd_outstanding_q;
    logic [IDS-1:0] wr_outstanding_q;
    beat_t w_beat_q;

    assign ar_fire = mem_arvalid_o[p] && mem_arready_i[p];
    assign aw_fire = mem_awvalid_o[p] && mem_awready_i[p];
    assign w_fire  = mem_wvalid_o[p] && mem_wready_i[p];
    assign r_fire  = mem_rvalid_i[p] && mem_rready_o[p];
    assign b_fire  = mem_bvalid_i[p] && mem_bready_o[p];

    pyl2_handshake_sva #(
        .WIDTH(AX_W)
    ) u_ar (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid(mem_arvalid_o[p]),
        .ready(mem_arready_i[p]),
        .payload({
          mem_arid_o[p], mem_araddr_o[p], mem_arlen_o[p], mem_arsize_o[p], mem_arburst_o[p]
        })
    );

    pyl2_handshake_sva #(
        .WIDTH(AX_W)
    ) u_aw (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid(mem_awvalid_o[p]),
        .ready(mem_awready_i[p]),
        .payload({
          mem_awid_o[p], mem_awaddr_o[p], mem_awlen_o[p], mem_awsize_o[p], mem_awburst_o[p]
        })
    );

    pyl2_handshake_sva #(
        .WIDTH(R_W)
    ) u_r (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid  (mem_rvalid_i[p]),
        .ready  (mem_rready_o[p]),
        .payload({mem_rid_i[p], mem_rdata_i[p], mem_rresp_i[p], mem_ruser_i[p], mem_rlast_i[p]})
    );

    // An R beat offered to a bank stays, unchanged, until that bank takes it
    logic [BANKS-1:0] lane_valid;
    logic [BANKS-1:0] lane_ready;
    assign lane_valid = port_r_valid[p];
    assign lane_ready = port_r_ready[p];

    r_lane_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lane_valid));
    for (genvar b = 0; b < BANKS; b++) begin : g_lane
      pyl2_handshake_sva #(
          .WIDTH(LANE_W)
      ) u_lane (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .valid(lane_valid[b]),
          .ready(lane_ready[b]),
          .payload({
            port_r_tag[p], port_r_data[p], port_r_poison[p], port_r_error[p], port_r_last[p]
          })
      );
    end

    pyl2_handshake_sva #(
        .WIDTH(W_W)
    ) u_w (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid  (mem_wvalid_o[p]),
        .ready  (mem_wready_i[p]),
        .payload({mem_wdata_o[p], mem_wstrb_o[p], mem_wlast_o[p], mem_wuser_o[p]})
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        rd_outstanding_q <= '0;
        wr_outstanding_q <= '0;
        w_beat_q <= '0;
      end else begin
        rd_outstanding_q <= (rd_outstanding_q |
                             (ar_fire ? (IDS'(1) << mem_arid_o[p]) : '0)) &
            ~((r_fire && mem_rlast_i[p]) ? (IDS'(1) << mem_rid_i[p]) : '0);
        wr_outstanding_q <= (wr_outstanding_q |
                             (aw_fire ? (IDS'(1) << mem_awid_o[p]) : '0)) &
            ~(b_fire ? (IDS'(1) << mem_bid_i[p]) : '0);
        if (w_fire) w_beat_q <= mem_wlast_o[p] ? '0 : w_beat_q + 1'b1;
      end
    end

    assign rd_busy[p] = rd_outstanding_q;
    assign wr_busy[p] = wr_outstanding_q;

    always_ff @(posedge clk_i) begin
      if (ar_fire) rd_line_q[p][mem_arid_o[p]] <= mem_araddr_o[p][ADDR_BITS-1:OFFSET_BITS];
      if (aw_fire) wr_line_q[p][mem_awid_o[p]] <= mem_awaddr_o[p][ADDR_BITS-1:OFFSET_BITS];
    end

    // Master rules
    ar_line_burst :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mem_arvalid_o[p] |-> mem_arlen_o[p] == 8'(BEATS - 1) &&
                     mem_arburst_o[p] == 2'b01 && mem_araddr_o[p][OFFSET_BITS-1:0] == '0);
    aw_line_burst :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mem_awvalid_o[p] |-> mem_awlen_o[p] == 8'(BEATS - 1) &&
                     mem_awburst_o[p] == 2'b01 && mem_awaddr_o[p][OFFSET_BITS-1:0] == '0);
    ar_id_not_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mem_arvalid_o[p] |-> !rd_outstanding_q[mem_arid_o[p]]);
    aw_id_not_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mem_awvalid_o[p] |-> !wr_outstanding_q[mem_awid_o[p]]);
    wlast_on_last_beat :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mem_wvalid_o[p] |-> mem_wlast_o[p] == (w_beat_q == beat_t'(BEATS - 1)));
    ar_on_line_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mem_arvalid_o[p] |-> mem_port_of(
        mem_araddr_o[p][ADDR_BITS-1:OFFSET_BITS]
    ) == 1'(p));
    aw_on_line_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mem_awvalid_o[p] |-> mem_port_of(
        mem_awaddr_o[p][ADDR_BITS-1:OFFSET_BITS]
    ) == 1'(p));
    bready_high :
    assert property (@(posedge clk_i) disable iff (!rst_ni) mem_bready_o[p]);

    // Slave rules this block relies on
    r_id_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     r_fire && !stray_r_sent |-> rd_outstanding_q[mem_rid_i[p]]);
    b_id_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     b_fire && !stray_b_sent |-> wr_outstanding_q[mem_bid_i[p]]);
  end

  // At most one burst per line is outstanding over both ports (a read of a line
  // being written is served from the writeback buffer; a second write waits for B)
  logic [MEM_PORTS-1:0] ar_meets_burst;
  logic [MEM_PORTS-1:0] aw_meets_burst;

  always_comb begin
    for (int unsigned p = 0; p < MEM_PORTS; p++) begin
      ar_meets_burst[p] = 1'b0;
      aw_meets_burst[p] = 1'b0;
      for (int unsigned q = 0; q < MEM_PORTS; q++) begin
        for (int unsigned i = 0; i < IDS; i++) begin
          if (rd_busy[q][i] && (rd_line_q[q][i] == mem_araddr_o[p][ADDR_BITS-1:OFFSET_BITS]) ||
              wr_busy[q][i] && (wr_line_q[q][i] == mem_araddr_o[p][ADDR_BITS-1:OFFSET_BITS]))
            ar_meets_burst[p] = 1'b1;
          if (rd_busy[q][i] && (rd_line_q[q][i] == mem_awaddr_o[p][ADDR_BITS-1:OFFSET_BITS]) ||
              wr_busy[q][i] && (wr_line_q[q][i] == mem_awaddr_o[p][ADDR_BITS-1:OFFSET_BITS]))
            aw_meets_burst[p] = 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < MEM_PORTS; p++) begin : g_line
    one_read_burst_per_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mem_arvalid_o[p] && mem_arready_i[p] |-> !ar_meets_burst[p]);
    one_write_burst_per_line :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mem_awvalid_o[p] && mem_awready_i[p] |-> !aw_meets_burst[p]);
  end

  // A bank's W stream serves one write at a time, on one port
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [MEM_PORTS-1:0] phase_ports;
    logic [MEM_PORTS-1:0] ready_ports;
    for (genvar p = 0; p < MEM_PORTS; p++) begin : g_port
      assign phase_ports[p] = port_data_phase[p][b];
      assign ready_ports[p] = port_w_ready[p][b];
    end
    one_data_phase :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(phase_ports));
    w_ready_in_data_phase :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (ready_ports & ~phase_ports) == '0);
  end

endmodule

bind pyl2_mem pyl2_mem_sva u_mem_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .mem_awid_o(mem_awid_o),
    .mem_awaddr_o(mem_awaddr_o),
    .mem_awlen_o(mem_awlen_o),
    .mem_awsize_o(mem_awsize_o),
    .mem_awburst_o(mem_awburst_o),
    .mem_awvalid_o(mem_awvalid_o),
    .mem_awready_i(mem_awready_i),
    .mem_wdata_o(mem_wdata_o),
    .mem_wstrb_o(mem_wstrb_o),
    .mem_wlast_o(mem_wlast_o),
    .mem_wuser_o(mem_wuser_o),
    .mem_wvalid_o(mem_wvalid_o),
    .mem_wready_i(mem_wready_i),
    .mem_bid_i(mem_bid_i),
    .mem_bvalid_i(mem_bvalid_i),
    .mem_bready_o(mem_bready_o),
    .mem_arid_o(mem_arid_o),
    .mem_araddr_o(mem_araddr_o),
    .mem_arlen_o(mem_arlen_o),
    .mem_arsize_o(mem_arsize_o),
    .mem_arburst_o(mem_arburst_o),
    .mem_arvalid_o(mem_arvalid_o),
    .mem_arready_i(mem_arready_i),
    .mem_rid_i(mem_rid_i),
    .mem_rdata_i(mem_rdata_i),
    .mem_rresp_i(mem_rresp_i),
    .mem_ruser_i(mem_ruser_i),
    .mem_rlast_i(mem_rlast_i),
    .mem_rvalid_i(mem_rvalid_i),
    .mem_rready_o(mem_rready_o),
    .port_data_phase(port_data_phase),
    .port_w_ready(port_w_ready),
    .port_r_valid(port_r_valid),
    .port_r_ready(port_r_ready),
    .port_r_tag(port_r_tag),
    .port_r_data(port_r_data),
    .port_r_poison(port_r_poison),
    .port_r_error(port_r_error),
    .port_r_last(port_r_last)
);
