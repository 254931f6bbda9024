// DMA side of one bank's MSHR unit: write misses go to memory as one line burst with
// the adapter's strobes (after any writeback of the line) and hold their MSHR until B;
// MSHRs with a done to send (B in, or SLVERR at S2) send it and free.

module pyl2_mshr_dma
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // S2 outcomes and the MSHRs' requests
    input logic                 out_valid_i,
    input outcome_t             outcome_i,
    input req_t     [MSHRS-1:0] mshr_req_i,

    // writeback entries still live: a write miss waits until the one it met frees
    input logic [WB_ENTRIES-1:0] wb_live_i,

    // the done of an MSHR went out: it frees (and wakes its line)
    output logic  [MSHRS-1:0] free_o,
    output logic              free_valid_o,
    output line_t             free_line_o,

    // memory writes, tag {1, MSHR}
    output logic                                      wr_valid_o,
    input  logic                                      wr_ready_i,
    output line_t                                     wr_line_o,
    output logic       [MEM_TAG_W-1:0]                wr_tag_o,
    output logic                                      w_valid_o,
    input  logic                                      w_ready_i,
    output beat_data_t                                w_data_o,
    output beat_strb_t                                w_strb_o,
    output logic                                      w_last_o,
    input  logic       [MEM_PORTS-1:0]                b_valid_i,
    input  logic       [MEM_PORTS-1:0][MEM_TAG_W-1:0] b_tag_i,
    input  logic       [MEM_PORTS-1:0]                b_error_i,

    // write bytes: the lookup is ours in cycles the pipe does not claim it
    output logic        lookup_valid_o,
    input  logic        lookup_free_i,
    output dma_lookup_t lookup_o,
    input  beat_data_t  lookup_data_i,
    input  beat_strb_t  lookup_strb_i,

    // completions, one a cycle when granted
    output logic      done_valid_o,
    output dma_done_t done_o,
    input  logic      done_grant_i,

    output logic  err_valid_o,  // BRESP error on a write miss
    output line_t err_line_o
);
  localparam int unsigned ORDER_DEPTH = 2;  // accepted AWs whose W beats are not all sent

  typedef struct packed {
    beat_data_t data;
    beat_strb_t strb;
    logic last;
  } w_beat_t;

  logic   [MSHRS-1:0] aw_pend_q;  // write miss waiting for its AW
  logic   [MSHRS-1:0] wb_wait_q;  // ... behind a writeback of its line
  wb_id_t [MSHRS-1:0] wb_wait_id_q;
  logic   [MSHRS-1:0] done_pend_q;
  logic   [MSHRS-1:0] error_q;

  logic   [MSHRS-1:0] out_write;
  logic   [MSHRS-1:0] out_error;
  logic   [MSHRS-1:0] b_onehot;
  logic   [MSHRS-1:0] b_err_onehot;

  always_comb begin
    out_write = '0;
    out_error = '0;
    if (out_valid_i && (outcome_i.kind == OUT_DMA_WRITE)) out_write[outcome_i.mshr] = 1'b1;
    if (out_valid_i && (outcome_i.kind == OUT_DMA_ERR)) out_error[outcome_i.mshr] = 1'b1;
    b_onehot = '0;
    b_err_onehot = '0;
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (b_valid_i[p] && b_tag_i[p][MEM_TAG_W-1]) begin
        b_onehot[mshr_id_t'(b_tag_i[p])] = 1'b1;
        if (b_error_i[p]) b_err_onehot[mshr_id_t'(b_tag_i[p])] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AW: one at a time from a register, round-robin over ready write misses
  // ---------------------------------------------------------------------------
  logic [MSHRS-1:0] aw_ready;
  logic [MSHRS-1:0] aw_grant;
  mshr_id_t aw_pick;
  logic aw_load;
  logic aw_fire;
  logic aw_valid_q;
  mshr_id_t aw_mshr_q;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      aw_ready[i] = aw_pend_q[i] && !(wb_wait_q[i] && wb_live_i[wb_wait_id_q[i]]);
    end
  end
  assign aw_load = !aw_valid_q && (aw_ready != '0) && (32'(order_count) < ORDER_DEPTH);
  assign aw_fire = aw_valid_q && wr_ready_i;

  pyl2_rr_arb #(
      .N(MSHRS)
  ) u_aw_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(aw_ready),
      .advance_i(aw_load),
      .grant_o(aw_grant),
      .grant_index_o(aw_pick)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_mshr_q  <= '0;
    end else if (aw_load) begin
      aw_valid_q <= 1'b1;
      aw_mshr_q  <= aw_pick;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign wr_valid_o = aw_valid_q;
  assign wr_line_o  = mshr_req_i[aw_mshr_q].line;
  assign wr_tag_o   = MEM_TAG_W'(aw_mshr_q) | (MEM_TAG_W'(1) << (MEM_TAG_W - 1));  // {1, MSHR}

  // ---------------------------------------------------------------------------
  // W: beats of the oldest accepted AW, read from the adapter when the lookup is free
  // ---------------------------------------------------------------------------
  logic order_valid;
  mshr_id_t order_head;
  logic order_pop;
  logic order_in_ready;
  beat_t w_beat_q;
  logic w_push;
  logic w_fifo_in_ready;
  logic [1:0] w_fifo_count;
  w_beat_t w_out;

  pyl2_fifo #(
      .T(mshr_id_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(aw_fire),
      .in_ready_o(order_in_ready),
      .in_data_i(aw_mshr_q),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o(order_head),
      .count_o(order_count)
  );

  assign lookup_valid_o = order_valid && w_fifo_in_ready;
  assign lookup_o = '{tag: mshr_req_i[order_head].dma_tag, beat: w_beat_q};
  assign w_push = lookup_valid_o && lookup_free_i;
  assign order_pop = w_push && (w_beat_q == beat_t'(BEATS - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) w_beat_q <= '0;
    else if (w_push) w_beat_q <= order_pop ? '0 : w_beat_q + 1'b1;
  end

  pyl2_fifo #(
      .T(w_beat_t),
      .DEPTH(2)
  ) u_w_beats (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(w_push),
      .in_ready_o(w_fifo_in_ready),
      .in_data_i('{data: lookup_data_i, strb: lookup_strb_i, last: order_pop}),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o(w_out),
      .count_o(w_fifo_count)
  );
  assign w_data_o = w_out.data;
  assign w_strb_o = w_out.strb;
  assign w_last_o = w_out.last;

  // ---------------------------------------------------------------------------
  // Completions: round-robin over MSHRs with a done to send
  // ---------------------------------------------------------------------------
  logic [MSHRS-1:0] done_grant;
  mshr_id_t done_pick;

  pyl2_rr_arb #(
      .N(MSHRS)
  ) u_done_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(done_pend_q),
      .advance_i(done_grant_i),
      .grant_o(done_grant),
      .grant_index_o(done_pick)
  );

  assign done_valid_o = (done_pend_q != '0);
  assign done_o = '{tag: mshr_req_i[done_pick].dma_tag, error: error_q[done_pick]};
  assign free_o = done_grant_i ? done_grant : '0;
  assign free_valid_o = done_grant_i;
  assign free_line_o = mshr_req_i[done_pick].line;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_pend_q <= '0;
      wb_wait_q <= '0;
      done_pend_q <= '0;
      error_q <= '0;
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (out_write[i]) begin
          aw_pend_q[i] <= 1'b1;
          wb_wait_q[i] <= outcome_i.wb_hit;
          error_q[i]   <= 1'b0;
        end
        // the entry freed (its B is in): a victim reusing the index later is not ours
        if (!out_write[i] && wb_wait_q[i] && !wb_live_i[wb_wait_id_q[i]]) wb_wait_q[i] <= 1'b0;
        if (out_error[i]) begin
          done_pend_q[i] <= 1'b1;
          error_q[i] <= 1'b1;
        end
        if (aw_load && aw_grant[i]) aw_pend_q[i] <= 1'b0;
        if (b_onehot[i]) begin
          done_pend_q[i] <= 1'b1;
          error_q[i] <= b_err_onehot[i];
        end
        if (free_o[i]) done_pend_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_i && (outcome_i.kind == OUT_DMA_WRITE))
      wb_wait_id_q[outcome_i.mshr] <= outcome_i.wb_id;
  end

  // BRESP error: report the first lane that has one
  always_comb begin
    err_valid_o = 1'b0;
    err_line_o  = '0;
    for (int p = MEM_PORTS - 1; p >= 0; p--) begin
      if (b_valid_i[p] && b_tag_i[p][MEM_TAG_W-1] && b_error_i[p]) begin
        err_valid_o = 1'b1;
        err_line_o  = mshr_req_i[mshr_id_t'(b_tag_i[p])].line;
      end
    end
  end

  // queue sizes cover every accepted AW; the checker asserts the readies
  logic unused_ready;
  assign unused_ready = ^{order_in_ready, w_fifo_count};

  // the outcome's line, way, probe and grant fields are the MSHR file's
  logic unused_outcome;
  assign unused_outcome = ^outcome_i;

endmodule
