// Line operations of the I/O adapter for one bank: read and write queues of tags,
// taken in turn into a registered request to the bank's S0.

module pyl2_dma_issue
  import pyl2_pkg::*;
  import pyl2_dma_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     read_push_i,
    input tag_idx_t read_idx_i,
    input logic     write_push_i,
    input tag_idx_t write_idx_i,

    input line_t [DIR_TAGS-1:0] read_line_i,
    input line_t [DIR_TAGS-1:0] write_line_i,

    output logic req_valid_o,
    output req_t req_o,
    input  logic req_ready_i
);
  logic read_valid;
  logic write_valid;
  tag_idx_t read_head;
  tag_idx_t write_head;
  logic load;
  logic pick_write;
  logic pick_read;
  logic prefer_write_q;
  logic req_valid_q;
  req_t req_q;
  req_t next_req;
  logic unused_read_ready;  // a queue never fills (checker)
  logic unused_write_ready;
  logic [$clog2(DIR_TAGS+1)-1:0] unused_read_count;
  logic [$clog2(DIR_TAGS+1)-1:0] unused_write_count;

  // Each queue holds at most its direction's tags, so a push always finds room
  pyl2_fifo #(
      .T(tag_idx_t),
      .DEPTH(DIR_TAGS)
  ) u_read_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(read_push_i),
      .in_ready_o(unused_read_ready),
      .in_data_i(read_idx_i),
      .out_valid_o(read_valid),
      .out_ready_i(pick_read),
      .out_data_o(read_head),
      .count_o(unused_read_count)
  );

  pyl2_fifo #(
      .T(tag_idx_t),
      .DEPTH(DIR_TAGS)
  ) u_write_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(write_push_i),
      .in_ready_o(unused_write_ready),
      .in_data_i(write_idx_i),
      .out_valid_o(write_valid),
      .out_ready_i(pick_write),
      .out_data_o(write_head),
      .count_o(unused_write_count)
  );

  assign load = !req_valid_q || req_ready_i;
  assign pick_write = load && write_valid && (prefer_write_q || !read_valid);
  assign pick_read = load && read_valid && !pick_write;

  always_comb begin
    next_req = '0;
    if (pick_write) begin
      next_req.kind = REQ_DMA_WRITE;
      next_req.line = write_line_i[write_head];
      next_req.dma_tag = {1'b1, write_head};
    end else begin
      next_req.kind = REQ_DMA_READ;
      next_req.line = read_line_i[read_head];
      next_req.dma_tag = {1'b0, read_head};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      prefer_write_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= pick_write || pick_read;
      if (pick_write || pick_read) begin
        req_q <= next_req;
        prefer_write_q <= !pick_write;
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

endmodule
