// Bound checker of one bank's DMA port: request handshake, and per tag one operation at
// a time, lookups only for a write in flight, each read beat once, one done that ends it.

module pyl2_bank_dma_sva
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     req_valid,
    input logic     req_ready,
    input req_t     req,
    input logic     wr_lookup,
    input dma_tag_t wr_tag,
    input logic     rd_valid,
    input dma_tag_t rd_tag,
    input beat_t    rd_beat,
    input logic     done_valid,
    input dma_tag_t done_tag,
    input logic     done_error
);
  localparam int unsigned TAGS = 1 << DMA_TAG_W;

  logic [TAGS-1:0] open_q;  // taken by S0, done not yet sent
  logic [TAGS-1:0] write_q;
  logic [TAGS-1:0][BEATS-1:0] beats_q;  // read beats sent

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q  <= '0;
      write_q <= '0;
      beats_q <= '0;
    end else begin
      if (rd_valid) beats_q[rd_tag][rd_beat] <= 1'b1;
      if (done_valid) open_q[done_tag] <= 1'b0;
      if (req_valid && req_ready) begin
        open_q[req.dma_tag]  <= 1'b1;
        write_q[req.dma_tag] <= (req.kind == REQ_DMA_WRITE);
        beats_q[req.dma_tag] <= '0;
      end
    end
  end

  pyl2_handshake_sva #(
      .WIDTH($bits(req_t))
  ) u_req_handshake (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid  (req_valid),
      .ready  (req_ready),
      .payload(req)
  );

  request_is_a_line_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid |-> (req.kind == REQ_DMA_READ) || (req.kind == REQ_DMA_WRITE));
  request_tag_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid && req_ready |-> !open_q[req.dma_tag]);
  lookup_of_an_open_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   wr_lookup |-> open_q[wr_tag] && write_q[wr_tag]);
  read_beat_of_an_open_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_valid |-> open_q[rd_tag] && !write_q[rd_tag]);
  read_beat_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid |-> !beats_q[rd_tag][rd_beat]);
  done_of_an_open_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid |-> open_q[done_tag]);
  // a read ends with every beat sent (this cycle's beat counts), unless it is refused
  read_done_after_its_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid && !write_q[done_tag] && !done_error |->
                   ((beats_q[done_tag] | ((rd_valid && (rd_tag == done_tag)) ?
                     (BEATS'(1) << rd_beat) : '0)) == '1));

endmodule

bind pyl2_bank pyl2_bank_dma_sva u_bank_dma_sva (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid(dma.req_valid),
    .req_ready(dma.req_ready),
    .req(dma.req),
    .wr_lookup(dma.wr_lookup),
    .wr_tag(dma.wr_tag),
    .rd_valid(dma.rd_valid),
    .rd_tag(dma.rd_tag),
    .rd_beat(dma.rd_beat),
    .done_valid(dma.done_valid),
    .done_tag(dma.done_tag),
    .done_error(dma.done_error)
);
