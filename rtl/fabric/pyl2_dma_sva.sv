// Bound checker for pyl2_dma: AXI4 valid/ready rules on the five channels, R beats and
// B responses per burst, W beat counts against AWLEN, bank request handshakes and routing,
// and line-buffer tag life (a tag is requested only when free, and beats, lookups and done
// name a tag in flight).

module pyl2_dma_sva
  import pyl2_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic      [    DMA_ID_BITS-1:0]                dma_awid_i,
    input logic      [      ADDR_BITS-1:0]                dma_awaddr_i,
    input logic      [                7:0]                dma_awlen_i,
    input logic      [                2:0]                dma_awsize_i,
    input logic      [                1:0]                dma_awburst_i,
    input logic                                           dma_awvalid_i,
    input logic                                           dma_awready_o,
    input logic      [  DMA_DATA_BITS-1:0]                dma_wdata_i,
    input logic      [DMA_DATA_BITS/8-1:0]                dma_wstrb_i,
    input logic                                           dma_wlast_i,
    input logic                                           dma_wvalid_i,
    input logic                                           dma_wready_o,
    input logic      [    DMA_ID_BITS-1:0]                dma_bid_o,
    input logic      [                1:0]                dma_bresp_o,
    input logic                                           dma_bvalid_o,
    input logic                                           dma_bready_i,
    input logic      [    DMA_ID_BITS-1:0]                dma_arid_i,
    input logic      [      ADDR_BITS-1:0]                dma_araddr_i,
    input logic      [                7:0]                dma_arlen_i,
    input logic      [                2:0]                dma_arsize_i,
    input logic      [                1:0]                dma_arburst_i,
    input logic                                           dma_arvalid_i,
    input logic                                           dma_arready_o,
    input logic      [    DMA_ID_BITS-1:0]                dma_rid_o,
    input logic      [  DMA_DATA_BITS-1:0]                dma_rdata_o,
    input logic      [                1:0]                dma_rresp_o,
    input logic                                           dma_rlast_o,
    input logic                                           dma_rvalid_o,
    input logic                                           dma_rready_i,
    input logic      [          BANKS-1:0]                req_valid,
    input req_t      [          BANKS-1:0]                req,
    input logic      [          BANKS-1:0]                req_ready,
    input logic      [          BANKS-1:0]                beat_valid,
    input logic      [          BANKS-1:0][DMA_TAG_W-2:0] beat_idx,
    input logic      [          BANKS-1:0]                read_done,
    input logic      [          BANKS-1:0]                write_done,
    input logic      [          BANKS-1:0][DMA_TAG_W-2:0] done_idx,
    input logic      [          BANKS-1:0][DMA_TAG_W-2:0] lookup_idx,
    input logic      [          BANKS-1:0]                lookup_valid,
    input logic                                           err_valid,
    input err_kind_e                                      err_kind
);
  localparam int unsigned AX_W = DMA_ID_BITS + ADDR_BITS + 8 + 3 + 2;
  localparam int unsigned TAGS = 1 << DMA_TAG_W;
  localparam int unsigned READS_OPEN = 64;  // read bursts between AR and RLAST, at most
  localparam int unsigned READ_PTR_W = $clog2(READS_OPEN);

  // ---------------------------------------------------------------------------
  // AXI4 handshakes
  // ---------------------------------------------------------------------------
  pyl2_handshake_sva #(
      .WIDTH(AX_W)
  ) u_aw (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (dma_awvalid_i),
      .ready  (dma_awready_o),
      .payload({dma_awid_i, dma_awaddr_i, dma_awlen_i, dma_awsize_i, dma_awburst_i})
  );

  pyl2_handshake_sva #(
      .WIDTH(DMA_DATA_BITS + DMA_DATA_BITS / 8 + 1)
  ) u_w (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (dma_wvalid_i),
      .ready  (dma_wready_o),
      .payload({dma_wdata_i, dma_wstrb_i, dma_wlast_i})
  );

  pyl2_handshake_sva #(
      .WIDTH(AX_W)
  ) u_ar (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (dma_arvalid_i),
      .ready  (dma_arready_o),
      .payload({dma_arid_i, dma_araddr_i, dma_arlen_i, dma_arsize_i, dma_arburst_i})
  );

  pyl2_handshake_sva #(
      .WIDTH(DMA_ID_BITS + 2)
  ) u_b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (dma_bvalid_o),
      .ready  (dma_bready_i),
      .payload({dma_bid_o, dma_bresp_o})
  );

  pyl2_handshake_sva #(
      .WIDTH(DMA_ID_BITS + DMA_DATA_BITS + 3)
  ) u_r (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (dma_rvalid_o),
      .ready  (dma_rready_i),
      .payload({dma_rid_o, dma_rdata_o, dma_rresp_o, dma_rlast_o})
  );

  // ---------------------------------------------------------------------------
  // B after WLAST; R bursts in AR order with ARLEN+1 beats and RLAST on the last
  // ---------------------------------------------------------------------------
  logic [8:0] writes_open_q;  // WLAST passed, B not yet
  logic [DMA_ID_BITS-1:0] read_id_q[READS_OPEN];
  logic [8:0] read_beats_q[READS_OPEN];
  logic [READ_PTR_W-1:0] read_head_q;
  logic [READ_PTR_W-1:0] read_tail_q;
  logic [READ_PTR_W:0] reads_open_q;
  logic [8:0] r_sent_q;  // beats of the head burst already sent

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writes_open_q <= '0;
      read_head_q <= '0;
      read_tail_q <= '0;
      reads_open_q <= '0;
      r_sent_q <= '0;
    end else begin
      writes_open_q <= writes_open_q + 9'(dma_wvalid_i && dma_wready_o && dma_wlast_i) -
          9'(dma_bvalid_o && dma_bready_i);
      if (dma_arvalid_i && dma_arready_o) begin
        read_id_q[read_tail_q] <= dma_arid_i;
        read_beats_q[read_tail_q] <= 9'(dma_arlen_i) + 9'd1;
        read_tail_q <= read_tail_q + 1'b1;
      end
      reads_open_q <= reads_open_q + (READ_PTR_W + 1)'(dma_arvalid_i && dma_arready_o) -
          (READ_PTR_W + 1)'(dma_rvalid_o && dma_rready_i && dma_rlast_o);
      if (dma_rvalid_o && dma_rready_i) begin
        if (dma_rlast_o) begin
          read_head_q <= read_head_q + 1'b1;
          r_sent_q <= '0;
        end else begin
          r_sent_q <= r_sent_q + 1'b1;
        end
      end
    end
  end

  b_after_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_bvalid_o |-> writes_open_q != '0);
  r_only_for_open_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dma_rvalid_o |-> reads_open_q != '0);
  reads_open_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_open_q <= (READ_PTR_W + 1)'(READS_OPEN));
  r_in_ar_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dma_rvalid_o |-> dma_rid_o == read_id_q[read_head_q]);
  rlast_on_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dma_rvalid_o |-> dma_rlast_o == (r_sent_q + 9'd1 == read_beats_q[read_head_q]));

  // ---------------------------------------------------------------------------
  // W beat count against AWLEN: a burst whose count differs is logged two cycles after the
  // beat that shows it (its WLAST before beat AWLEN, or beat AWLEN without WLAST) and gets
  // B SLVERR; B comes in AW order
  // ---------------------------------------------------------------------------
  localparam int unsigned WRITES_OPEN = 16;  // the adapter holds 8 bursts from AW to B
  localparam int unsigned WRITE_PTR_W = $clog2(WRITES_OPEN);

  logic [DMA_ID_BITS-1:0] write_id_q[WRITES_OPEN];
  logic [7:0] write_len_q[WRITES_OPEN];
  logic [WRITES_OPEN-1:0] write_bad_q;  // its W beat count differed from AWLEN+1
  logic [WRITE_PTR_W-1:0] aw_tail_q;
  logic [WRITE_PTR_W-1:0] w_head_q;
  logic [WRITE_PTR_W-1:0] b_head_q;
  logic [WRITE_PTR_W:0] w_owed_q;  // AW taken, WLAST not yet
  logic [8:0] w_beats_q;  // beats of the head W burst taken so far
  logic w_take;
  logic w_count_error;

  assign w_take = dma_wvalid_i && dma_wready_o;
  assign w_count_error = w_take && (dma_wlast_i ? (w_beats_q < 9'(write_len_q[w_head_q])) :
      (w_beats_q == 9'(write_len_q[w_head_q])));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_bad_q <= '0;
      aw_tail_q <= '0;
      w_head_q <= '0;
      b_head_q <= '0;
      w_owed_q <= '0;
      w_beats_q <= '0;
    end else begin
      if (dma_awvalid_i && dma_awready_o) begin
        write_id_q[aw_tail_q] <= dma_awid_i;
        write_len_q[aw_tail_q] <= dma_awlen_i;
        write_bad_q[aw_tail_q] <= 1'b0;
        aw_tail_q <= aw_tail_q + 1'b1;
      end
      w_owed_q <= w_owed_q + (WRITE_PTR_W + 1)'(dma_awvalid_i && dma_awready_o) -
          (WRITE_PTR_W + 1)'(w_take && dma_wlast_i);
      if (w_count_error) write_bad_q[w_head_q] <= 1'b1;
      if (w_take) begin
        if (dma_wlast_i) begin
          w_head_q  <= w_head_q + 1'b1;
          w_beats_q <= '0;
        end else if (w_beats_q != 9'd256) begin
          w_beats_q <= w_beats_q + 1'b1;
        end
      end
      if (dma_bvalid_o && dma_bready_i) b_head_q <= b_head_q + 1'b1;
    end
  end

  w_only_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_take |-> w_owed_q != '0);
  b_in_aw_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dma_bvalid_o |-> dma_bid_o == write_id_q[b_head_q]);
  b_slverr_on_bad_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dma_bvalid_o && write_bad_q[b_head_q] |-> dma_bresp_o == 2'b10);
  bad_count_logged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_count_error |-> ##2 err_valid && err_kind == ERR_PROTOCOL);

  // ---------------------------------------------------------------------------
  // Bank requests and tag life
  // ---------------------------------------------------------------------------
  logic [TAGS-1:0] in_flight_q;
  logic [TAGS-1:0] taken;
  logic [TAGS-1:0] ended;

  always_comb begin
    taken = '0;
    ended = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (req_valid[b] && req_ready[b]) taken[req[b].dma_tag] = 1'b1;
      if (read_done[b]) ended[{1'b0, done_idx[b]}] = 1'b1;
      if (write_done[b]) ended[{1'b1, done_idx[b]}] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) in_flight_q <= '0;
    else in_flight_q <= (in_flight_q | taken) & ~ended;
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    pyl2_handshake_sva #(
        .WIDTH($bits(req_t))
    ) u_req (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid  (req_valid[b]),
        .ready  (req_ready[b]),
        .payload(req[b])
    );

    req_in_its_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid[b] |-> bank_of(
        req[b].line
    ) == bank_t'(b));
    req_kind_matches_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_valid[b] |-> (req[b].kind == REQ_DMA_WRITE && req[b].dma_tag[DMA_TAG_W-1]) ||
                     (req[b].kind == REQ_DMA_READ && !req[b].dma_tag[DMA_TAG_W-1]));
    req_tag_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_valid[b] |-> !in_flight_q[req[b].dma_tag]);
    beat_tag_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid[b] |-> in_flight_q[{
      1'b0, beat_idx[b]
    }]);
    done_tag_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_done[b] |-> in_flight_q[{
      1'b0, done_idx[b]
    }]);
    write_done_tag_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_done[b] |-> in_flight_q[{
      1'b1, done_idx[b]
    }]);
    lookup_tag_in_flight :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid[b] |-> in_flight_q[{
      1'b1, lookup_idx[b]
    }]);
  end

  // Two banks never hold one tag: each tag's line lives in one bank
  for (genvar b = 0; b < BANKS; b++) begin : g_pair
    for (genvar c = b + 1; c < BANKS; c++) begin : g_other
      one_bank_per_tag :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       req_valid[b] && req_valid[c] |-> req[b].dma_tag != req[c].dma_tag);
    end
  end
endmodule

bind pyl2_dma pyl2_dma_sva u_dma_sva (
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
    .dma_arid_i(dma_arid_i),
    .dma_araddr_i(dma_araddr_i),
    .dma_arlen_i(dma_arlen_i),
    .dma_arsize_i(dma_arsize_i),
    .dma_arburst_i(dma_arburst_i),
    .dma_arvalid_i(dma_arvalid_i),
    .dma_arready_o(dma_arready_o),
    .dma_rid_o(dma_rid_o),
    .dma_rdata_o(dma_rdata_o),
    .dma_rresp_o(dma_rresp_o),
    .dma_rlast_o(dma_rlast_o),
    .dma_rvalid_o(dma_rvalid_o),
    .dma_rready_i(dma_rready_i),
    .req_valid(req_valid),
    .req(req),
    .req_ready(req_ready),
    .beat_valid(beat_valid),
    .beat_idx(beat_idx),
    .read_done(read_done),
    .write_done(write_done),
    .done_idx(done_idx),
    .lookup_idx(lookup_idx),
    .lookup_valid(lookup_valid),
    .err_valid(err_o.valid),
    .err_kind(err_o.kind)
);
