// I/O adapter to one bank: DMA line operations, their write bytes, read beats and
// completions. `tag` names the adapter's line buffer that holds the operation's write
// bytes and strobes, or receives its read beats; it is reserved until `done`.

interface pyl2_dma_if;
  import pyl2_pkg::*;

  // Line operation (REQ_DMA_READ or REQ_DMA_WRITE, line, dma_tag): moves when valid and
  // ready; req stable while valid; ready may depend on valid (it is S0's take)
  logic req_valid;
  req_t req;
  logic req_ready;

  // Write bytes of a tag: combinational from the adapter's line buffer flops (mux only),
  // valid in the cycle of the lookup, from the request until done
  logic wr_lookup;  // bank reads beat wr_beat of wr_tag (checker use)
  logic [DMA_TAG_W-1:0] wr_tag;
  beat_t wr_beat;
  beat_data_t wr_data;
  beat_strb_t wr_strb;  // only strobed bytes are written; a beat may have none

  // Read beats: every beat of the line once, any order, beats of tags interleaved;
  // always accepted (the buffer is reserved per tag)
  logic rd_valid;
  logic [DMA_TAG_W-1:0] rd_tag;
  beat_t rd_beat;
  beat_data_t rd_data;
  word_mask_t rd_error;  // per 64-bit word: poison, double-bit error or memory read error

  // Completion, once per operation: a read after its last beat (same cycle allowed), a
  // write when its line is written (in the L2, or memory B for a miss); frees the tag
  logic done_valid;
  logic [DMA_TAG_W-1:0] done_tag;
  logic done_error;  // SLVERR for the whole line: tag parity, or memory write error

  modport io(
      output req_valid,
      output req,
      input req_ready,
      input wr_lookup,
      input wr_tag,
      input wr_beat,
      output wr_data,
      output wr_strb,
      input rd_valid,
      input rd_tag,
      input rd_beat,
      input rd_data,
      input rd_error,
      input done_valid,
      input done_tag,
      input done_error
  );

  modport bank(
      input req_valid,
      input req,
      output req_ready,
      output wr_lookup,
      output wr_tag,
      output wr_beat,
      input wr_data,
      input wr_strb,
      output rd_valid,
      output rd_tag,
      output rd_beat,
      output rd_data,
      output rd_error,
      output done_valid,
      output done_tag,
      output done_error
  );
endinterface
