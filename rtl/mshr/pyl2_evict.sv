// Writeback buffer of one bank: WB_ENTRIES victim lines in a 1R1W register file.
// An entry is reserved with its VICTIM pass, written by the pipe's S5 beats,
// sent as AW/W and freed after its B once no forward of it is pending; it also
// forwards its line to a miss of the same line (read-after-evict). A write waits for
// the B of an older write of its line.

module pyl2_evict
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // reservation with a VICTIM pass
    output logic   free_any_o,
    output wb_id_t free_id_o,
    input  logic   rsv_valid_i,
    input  line_t  rsv_line_i,

    // VICTIM pass done: was the line dirty
    input logic   done_valid_i,
    input wb_id_t done_id_i,
    input logic   done_used_i,

    // victim beats from the pipe (S5)
    input logic       wr_valid_i,
    input wb_id_t     wr_id_i,
    input beat_t      wr_beat_i,
    input beat_data_t wr_data_i,
    input word_mask_t wr_poison_i,

    // lock cam: line of the op in S1, and the entries holding its latest dirty copy
    input  logic                   cam_valid_i,
    input  line_t                  cam_line_i,
    output logic  [WB_ENTRIES-1:0] match_ok_o,
    output line_t [WB_ENTRIES-1:0] line_o,
    output logic  [WB_ENTRIES-1:0] live_o,       // a DMA write miss waits for its line's entry

    // forward requests (OUT_MISS with wb_hit) and the forwarded beats
    input  logic       fwd_req_valid_i,
    input  mshr_id_t   fwd_req_mshr_i,
    input  wb_id_t     fwd_req_id_i,
    input  logic       fwd_credit_i,       // a fill entry is free for a new forward
    output logic       fwd_credit_take_o,
    output logic       fwd_valid_o,
    input  logic       fwd_ready_i,
    output mshr_id_t   fwd_mshr_o,
    output beat_data_t fwd_data_o,
    output logic       fwd_poison_o,

    // memory writes
    output logic                                      wr_req_valid_o,
    input  logic                                      wr_req_ready_i,
    output line_t                                     wr_req_line_o,
    output logic       [MEM_TAG_W-1:0]                wr_req_tag_o,
    output logic                                      w_valid_o,
    input  logic                                      w_ready_i,
    output beat_data_t                                w_data_o,
    output beat_strb_t                                w_strb_o,
    output logic                                      w_poison_o,
    output logic                                      w_last_o,
    input  logic       [MEM_PORTS-1:0]                b_valid_i,
    input  logic       [MEM_PORTS-1:0][MEM_TAG_W-1:0] b_tag_i,
    input  logic       [MEM_PORTS-1:0]                b_error_i,

    output logic  err_valid_o,  // BRESP error: the written line is lost
    output line_t err_line_o,

    // CMO completion: entries still waiting for their B, and entries whose B came or that
    // freed unused this cycle
    output logic [WB_ENTRIES-1:0] await_b_o,
    output logic [WB_ENTRIES-1:0] b_done_o
);
  localparam int unsigned COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned RAM_DEPTH = WB_ENTRIES * BEATS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_WIDTH = DATA_BITS + WORDS;
  localparam int unsigned PIN_W = 2;
  localparam int unsigned ORDER_DEPTH = 2;  // accepted AWs whose W beats are not all read

  typedef struct packed {
    beat_data_t data;
    logic poison;
    logic last;
  } w_beat_t;

  typedef struct packed {
    beat_data_t data;
    logic poison;
    mshr_id_t mshr;
  } fwd_beat_t;

  typedef struct packed {
    mshr_id_t mshr;
    wb_id_t   entry;
  } fwd_req_t;

  logic   [WB_ENTRIES-1:0]                 live_q;
  logic   [WB_ENTRIES-1:0]                 used_q;
  logic   [WB_ENTRIES-1:0]                 aw_done_q;
  logic   [WB_ENTRIES-1:0]                 b_seen_q;
  logic   [WB_ENTRIES-1:0]                 fwd_pend_q;
  logic   [WB_ENTRIES-1:0]                 superseded_q;
  logic   [WB_ENTRIES-1:0][   COUNT_W-1:0] beats_q;
  logic   [WB_ENTRIES-1:0][     PIN_W-1:0] pin_q;
  logic   [WB_ENTRIES-1:0][WB_ENTRIES-1:0] dep_q;  // older writes of the same line
  line_t  [WB_ENTRIES-1:0]                 line_q;
  logic                                    free_any_q;
  wb_id_t                                  free_id_q;

  // dependency capture one cycle after a reservation
  logic                                    rsv_q;
  wb_id_t                                  rsv_id_q;

  logic   [WB_ENTRIES-1:0]                 cam_hit;
  logic   [WB_ENTRIES-1:0]                 rsv_onehot;
  logic   [WB_ENTRIES-1:0]                 unused_onehot;
  logic   [WB_ENTRIES-1:0]                 b_onehot;
  logic   [WB_ENTRIES-1:0]                 free_onehot;
  logic   [WB_ENTRIES-1:0]                 live_d;
  logic   [WB_ENTRIES-1:0]                 supersede_set;
  wb_id_t                                  pick_next;

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      match_ok_o[e] = live_q[e] && used_q[e] && !superseded_q[e];
      cam_hit[e] = cam_valid_i && match_ok_o[e] && (line_q[e] == cam_line_i);
    end
  end
  assign line_o = line_q;
  assign await_b_o = live_q & ~b_seen_q;
  assign b_done_o = b_onehot | unused_onehot;
  assign live_o = live_q;
  // a used write marks its line's older writes; a reservation in the same cycle wins
  assign supersede_set = (done_valid_i && done_used_i) ? dep_q[done_id_i] : '0;

  always_comb begin
    rsv_onehot = '0;
    if (rsv_valid_i) rsv_onehot[free_id_q] = 1'b1;
    unused_onehot = '0;
    if (done_valid_i && !done_used_i) unused_onehot[done_id_i] = 1'b1;
    b_onehot = '0;
    for (int p = 0; p < MEM_PORTS; p++) begin
      if (b_valid_i[p] && !b_tag_i[p][MEM_TAG_W-1]) b_onehot[wb_id_t'(b_tag_i[p])] = 1'b1;
    end
  end

  // Free on B once no forward reads the entry and no miss is about to
  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      free_onehot[e] = unused_onehot[e] ||
          (live_q[e] && (b_seen_q[e] || b_onehot[e]) && !fwd_pend_q[e] && (pin_q[e] == '0) &&
           !cam_hit[e] && !(fwd_req_valid_i && (fwd_req_id_i == wb_id_t'(e))));
    end
  end

  assign live_d = (live_q | rsv_onehot) & ~free_onehot;
  always_comb begin
    pick_next = '0;
    for (int e = WB_ENTRIES - 1; e >= 0; e--) begin
      if (!live_d[e]) pick_next = wb_id_t'(e);
    end
  end
  assign free_any_o = free_any_q;
  assign free_id_o  = free_id_q;

  // ---------------------------------------------------------------------------
  // RAM read port: forwarding first, then W beats
  // ---------------------------------------------------------------------------
  logic ram_read;
  logic [RAM_ADDR_W-1:0] ram_read_addr;
  logic [RAM_WIDTH-1:0] ram_rdata;

  // forward side
  logic fwd_req_out_valid;
  fwd_req_t fwd_req_head;
  logic fwd_req_pop;
  logic [$clog2(MSHRS+1)-1:0] fwd_req_count;
  logic fwd_req_in_ready;
  logic [BEAT_W-1:0] fwd_beat_q;
  logic fwd_inflight_q;
  mshr_id_t fwd_mshr_q;
  logic [1:0] fwd_fifo_count;
  logic fwd_fifo_in_ready;
  logic fwd_can_read;
  logic fwd_read;

  // write side
  logic order_in_ready;
  logic order_out_valid;
  wb_id_t order_head;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic [BEAT_W-1:0] w_beat_q;
  logic w_inflight_q;
  logic w_last_q;
  logic [1:0] w_fifo_count;
  logic w_fifo_in_ready;
  logic w_can_read;
  logic w_read;

  pyl2_fifo #(
      .T(fwd_req_t),
      .DEPTH(MSHRS)
  ) u_fwd_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(fwd_req_valid_i),
      .in_ready_o(fwd_req_in_ready),
      .in_data_i('{mshr: fwd_req_mshr_i, entry: fwd_req_id_i}),
      .out_valid_o(fwd_req_out_valid),
      .out_ready_i(fwd_req_pop),
      .out_data_o(fwd_req_head),
      .count_o(fwd_req_count)
  );

  // the forwarded entry must hold the whole line first; beat 0 needs a fill credit
  assign fwd_can_read = fwd_req_out_valid && (beats_q[fwd_req_head.entry] == COUNT_W'(BEATS)) &&
      ((2'(fwd_fifo_count) + 2'(fwd_inflight_q)) < 2'd2) &&
      ((fwd_beat_q != '0) || fwd_credit_i);
  assign fwd_read = fwd_can_read;
  assign fwd_credit_take_o = fwd_read && (fwd_beat_q == '0);
  assign fwd_req_pop = fwd_read && (fwd_beat_q == BEAT_W'(BEATS - 1));

  assign w_can_read = order_out_valid && ((2'(w_fifo_count) + 2'(w_inflight_q)) < 2'd2);
  assign w_read = w_can_read && !fwd_read;
  assign order_pop = w_read && (w_beat_q == BEAT_W'(BEATS - 1));

  assign ram_read = fwd_read || w_read;
  assign ram_read_addr = fwd_read ? RAM_ADDR_W'({fwd_req_head.entry, fwd_beat_q}) :
      RAM_ADDR_W'({order_head, w_beat_q});

  pyl2_sram_1r1w #(
      .WIDTH(RAM_WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_ram (
      .clk_i(clk_i),
      .read_i(ram_read),
      .read_addr_i(ram_read_addr),
      .rdata_o(ram_rdata),
      .write_i(wr_valid_i),
      .write_addr_i(RAM_ADDR_W'({wr_id_i, wr_beat_i})),
      .wdata_i({wr_data_i, wr_poison_i})
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fwd_beat_q <= '0;
      fwd_inflight_q <= 1'b0;
      w_beat_q <= '0;
      w_inflight_q <= 1'b0;
      w_last_q <= 1'b0;
    end else begin
      fwd_inflight_q <= fwd_read;
      w_inflight_q   <= w_read;
      if (fwd_read) begin
        fwd_beat_q <= fwd_req_pop ? '0 : fwd_beat_q + 1'b1;
      end
      if (w_read) begin
        w_beat_q <= order_pop ? '0 : w_beat_q + 1'b1;
        w_last_q <= order_pop;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fwd_read) fwd_mshr_q <= fwd_req_head.mshr;
  end

  fwd_beat_t fwd_out;
  pyl2_fifo #(
      .T(fwd_beat_t),
      .DEPTH(2)
  ) u_fwd_beats (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(fwd_inflight_q),
      .in_ready_o(fwd_fifo_in_ready),
      .in_data_i(
      '{data: ram_rdata[RAM_WIDTH-1:WORDS], poison: |ram_rdata[WORDS-1:0], mshr: fwd_mshr_q}
      ),
      .out_valid_o(fwd_valid_o),
      .out_ready_i(fwd_ready_i),
      .out_data_o(fwd_out),
      .count_o(fwd_fifo_count)
  );
  assign fwd_mshr_o   = fwd_out.mshr;
  assign fwd_data_o   = fwd_out.data;
  assign fwd_poison_o = fwd_out.poison;

  w_beat_t w_out;
  pyl2_fifo #(
      .T(w_beat_t),
      .DEPTH(2)
  ) u_w_beats (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(w_inflight_q),
      .in_ready_o(w_fifo_in_ready),
      .in_data_i(
      '{data: ram_rdata[RAM_WIDTH-1:WORDS], poison: |ram_rdata[WORDS-1:0], last: w_last_q}
      ),
      .out_valid_o(w_valid_o),
      .out_ready_i(w_ready_i),
      .out_data_o(w_out),
      .count_o(w_fifo_count)
  );
  assign w_data_o   = w_out.data;
  assign w_poison_o = w_out.poison;
  assign w_last_o   = w_out.last;
  assign w_strb_o   = '1;

  // ---------------------------------------------------------------------------
  // AW: one at a time from a register; W beats follow in AW order
  // ---------------------------------------------------------------------------
  logic [WB_ENTRIES-1:0] aw_ready;
  wb_id_t aw_pick;
  logic aw_load;
  logic aw_valid_q;
  wb_id_t aw_id_q;
  logic aw_fire;

  always_comb begin
    for (int e = 0; e < WB_ENTRIES; e++) begin
      aw_ready[e] = live_q[e] && used_q[e] && !aw_done_q[e] &&
          (beats_q[e] == COUNT_W'(BEATS)) && ((dep_q[e] & live_q) == '0);
    end
  end

  // round robin, so an entry ready to write is not passed over by entries readied after it
  logic [WB_ENTRIES-1:0] aw_grant;
  pyl2_rr_arb #(
      .N(WB_ENTRIES)
  ) u_aw_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .request_i(aw_ready),
      .advance_i(aw_load),
      .grant_o(aw_grant),
      .grant_index_o(aw_pick)
  );
  assign aw_load = !aw_valid_q && (aw_ready != '0) && (32'(order_count) < ORDER_DEPTH);
  assign aw_fire = aw_valid_q && wr_req_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_id_q <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_id_q <= aw_pick;
      end else if (aw_fire) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign wr_req_valid_o = aw_valid_q;
  assign wr_req_line_o  = line_q[aw_id_q];
  assign wr_req_tag_o   = MEM_TAG_W'(aw_id_q);  // {0, entry}

  pyl2_fifo #(
      .T(wb_id_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(aw_fire),
      .in_ready_o(order_in_ready),
      .in_data_i(aw_id_q),
      .out_valid_o(order_out_valid),
      .out_ready_i(order_pop),
      .out_data_o(order_head),
      .count_o(order_count)
  );

  // ---------------------------------------------------------------------------
  // entry state
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      used_q <= '0;
      aw_done_q <= '0;
      b_seen_q <= '0;
      fwd_pend_q <= '0;
      superseded_q <= '0;
      beats_q <= '0;
      pin_q <= '0;
      dep_q <= '0;
      free_any_q <= 1'b0;
      free_id_q <= '0;
      rsv_q <= 1'b0;
      rsv_id_q <= '0;
    end else begin
      live_q <= live_d;
      free_any_q <= (live_d != '1);
      free_id_q <= pick_next;
      rsv_q <= rsv_valid_i;
      rsv_id_q <= free_id_q;
      for (int e = 0; e < WB_ENTRIES; e++) begin
        dep_q[e] <= dep_q[e] & ~free_onehot;
        if (cam_hit[e]) pin_q[e] <= PIN_W'(2);
        else if (pin_q[e] != '0) pin_q[e] <= pin_q[e] - 1'b1;
        if (b_onehot[e]) b_seen_q[e] <= 1'b1;
        if (supersede_set[e]) superseded_q[e] <= 1'b1;
        if (rsv_onehot[e]) begin
          used_q[e] <= 1'b0;
          aw_done_q[e] <= 1'b0;
          b_seen_q[e] <= 1'b0;
          fwd_pend_q[e] <= 1'b0;
          superseded_q[e] <= 1'b0;
          beats_q[e] <= '0;
          dep_q[e] <= '0;
        end
      end
      // older live entries of the reserved line, minus any freeing now
      if (rsv_q) begin
        for (int e = 0; e < WB_ENTRIES; e++) begin
          dep_q[rsv_id_q][e] <= live_q[e] && (e != 32'(rsv_id_q)) &&
              (line_q[e] == line_q[rsv_id_q]) && !free_onehot[e];
        end
      end
      if (done_valid_i && done_used_i) begin
        used_q[done_id_i] <= 1'b1;
      end
      if (wr_valid_i) beats_q[wr_id_i] <= beats_q[wr_id_i] + 1'b1;
      if (aw_load) aw_done_q[aw_pick] <= 1'b1;
      if (fwd_req_valid_i) fwd_pend_q[fwd_req_id_i] <= 1'b1;
      if (fwd_req_pop) fwd_pend_q[fwd_req_head.entry] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsv_valid_i) line_q[free_id_q] <= rsv_line_i;
  end

  // BRESP error: report the first lane that has one
  always_comb begin
    err_valid_o = 1'b0;
    err_line_o  = '0;
    for (int p = MEM_PORTS - 1; p >= 0; p--) begin
      if (b_valid_i[p] && !b_tag_i[p][MEM_TAG_W-1] && b_error_i[p]) begin
        err_valid_o = 1'b1;
        err_line_o  = line_q[wb_id_t'(b_tag_i[p])];
      end
    end
  end

  // queue sizes cover every MSHR and accepted AW; the checker asserts the readies
  logic unused_ready;
  assign unused_ready = ^{fwd_req_in_ready, fwd_req_count, fwd_fifo_in_ready, w_fifo_in_ready,
                          order_in_ready};
  logic unused_aw_grant;  // the index is used
  assign unused_aw_grant = ^aw_grant;

endmodule
