// One bank's memory writes from two sources, writebacks and DMA write misses: AW
// alternates between them when both wait, and W beats follow in AW order.

module pyl2_mshr_wr_mux
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // source 0: writeback buffer
    input  logic                       wb_wr_valid_i,
    output logic                       wb_wr_ready_o,
    input  line_t                      wb_wr_line_i,
    input  logic       [MEM_TAG_W-1:0] wb_wr_tag_i,
    input  logic                       wb_w_valid_i,
    output logic                       wb_w_ready_o,
    input  beat_data_t                 wb_w_data_i,
    input  beat_strb_t                 wb_w_strb_i,
    input  logic                       wb_w_poison_i,
    input  logic                       wb_w_last_i,

    // source 1: DMA write misses (no poison: the bytes come from the adapter)
    input  logic                       dma_wr_valid_i,
    output logic                       dma_wr_ready_o,
    input  line_t                      dma_wr_line_i,
    input  logic       [MEM_TAG_W-1:0] dma_wr_tag_i,
    input  logic                       dma_w_valid_i,
    output logic                       dma_w_ready_o,
    input  beat_data_t                 dma_w_data_i,
    input  beat_strb_t                 dma_w_strb_i,
    input  logic                       dma_w_last_i,

    // to pyl2_mem
    output logic                       wr_valid_o,
    input  logic                       wr_ready_i,
    output line_t                      wr_line_o,
    output logic       [MEM_TAG_W-1:0] wr_tag_o,
    output logic                       w_valid_o,
    input  logic                       w_ready_i,
    output beat_data_t                 w_data_o,
    output beat_strb_t                 w_strb_o,
    output logic                       w_poison_o,
    output logic                       w_last_o
);
  localparam int unsigned ORDER_DEPTH = 4;  // both sources keep at most two AWs ahead of W

  logic dma_turn_q;  // DMA goes first when both wait
  logic held_q;  // an AW is offered and not yet taken: keep its source
  logic held_dma_q;
  logic pick_dma;
  logic aw_fire;

  assign pick_dma = held_q ? held_dma_q : (dma_wr_valid_i && (dma_turn_q || !wb_wr_valid_i));

  // the order queue always has room: each source holds at most two AWs without W
  logic order_in_ready;
  logic order_valid;
  logic order_dma;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  assign wr_valid_o = (wb_wr_valid_i || dma_wr_valid_i) && order_in_ready;
  assign wr_line_o = pick_dma ? dma_wr_line_i : wb_wr_line_i;
  assign wr_tag_o = pick_dma ? dma_wr_tag_i : wb_wr_tag_i;
  assign aw_fire = wr_valid_o && wr_ready_i;
  assign wb_wr_ready_o = aw_fire && !pick_dma;
  assign dma_wr_ready_o = aw_fire && pick_dma;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_turn_q <= 1'b0;
      held_q <= 1'b0;
      held_dma_q <= 1'b0;
    end else begin
      if (aw_fire) dma_turn_q <= !pick_dma;
      held_q <= wr_valid_o && !wr_ready_i;
      held_dma_q <= pick_dma;
    end
  end

  pyl2_fifo #(
      .T(logic),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(aw_fire),
      .in_ready_o(order_in_ready),
      .in_data_i(pick_dma),
      .out_valid_o(order_valid),
      .out_ready_i(order_pop),
      .out_data_o(order_dma),
      .count_o(order_count)
  );

  assign w_valid_o = order_valid && (order_dma ? dma_w_valid_i : wb_w_valid_i);
  assign w_data_o = order_dma ? dma_w_data_i : wb_w_data_i;
  assign w_strb_o = order_dma ? dma_w_strb_i : wb_w_strb_i;
  assign w_poison_o = !order_dma && wb_w_poison_i;
  assign w_last_o = order_dma ? dma_w_last_i : wb_w_last_i;
  assign wb_w_ready_o = order_valid && !order_dma && w_ready_i;
  assign dma_w_ready_o = order_valid && order_dma && w_ready_i;
  assign order_pop = w_valid_o && w_ready_i && w_last_o;

  logic unused_count;
  assign unused_count = ^order_count;

endmodule
