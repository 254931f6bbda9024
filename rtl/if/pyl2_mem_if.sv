// One bank's memory requests to pyl2_mem, which picks the port (mem_port_of),
// assigns AXI IDs and routes R and B back by tag. Every request is one line.
// R and B have one lane per memory port: both ports may answer in one cycle.

interface pyl2_mem_if;
  import pyl2_pkg::*;

  // Line reads (fills, DMA read misses); tag = MSHR
  logic rd_valid;
  logic rd_ready;
  line_t rd_line;
  logic [MEM_TAG_W-1:0] rd_tag;

  // Read data, in beat order per tag; beats of different tags may interleave
  logic [MEM_PORTS-1:0] r_valid;
  logic [MEM_PORTS-1:0] r_ready;  // low only while the bank cannot place the beat
  logic [MEM_PORTS-1:0][MEM_TAG_W-1:0] r_tag;
  beat_data_t [MEM_PORTS-1:0] r_data;
  logic [MEM_PORTS-1:0] r_poison;  // RUSER
  logic [MEM_PORTS-1:0] r_error;  // RRESP not OKAY
  logic [MEM_PORTS-1:0] r_last;

  // Line writes (writebacks: tag = {0, wb entry}; DMA writes: tag = {1, MSHR})
  logic wr_valid;
  logic wr_ready;
  line_t wr_line;
  logic [MEM_TAG_W-1:0] wr_tag;

  // Write data: after wr is taken, BEATS beats of that write in order. pyl2_mem
  // keeps at most one of a bank's writes in its data phase.
  logic w_valid;
  logic w_ready;
  beat_data_t w_data;
  beat_strb_t w_strb;
  logic w_poison;  // WUSER
  logic w_last;

  // Write responses; always taken
  logic [MEM_PORTS-1:0] b_valid;
  logic [MEM_PORTS-1:0][MEM_TAG_W-1:0] b_tag;
  logic [MEM_PORTS-1:0] b_error;

  modport bank(
      output rd_valid, output rd_line, output rd_tag, input rd_ready,
      input r_valid, input r_tag, input r_data, input r_poison, input r_error, input r_last,
      output r_ready,
      output wr_valid, output wr_line, output wr_tag, input wr_ready,
      output w_valid, output w_data, output w_strb, output w_poison, output w_last, input w_ready,
      input b_valid, input b_tag, input b_error);
  modport mem(
      input rd_valid, input rd_line, input rd_tag, output rd_ready,
      output r_valid, output r_tag, output r_data, output r_poison, output r_error, output r_last,
      input r_ready,
      input wr_valid, input wr_line, input wr_tag, output wr_ready,
      input w_valid, input w_data, input w_strb, input w_poison, input w_last, output w_ready,
      output b_valid, output b_tag, output b_error);
endinterface
