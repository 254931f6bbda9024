// Shared definitions of the I/O adapter: AXI4 burst encodings, the port's burst
// rules, beat address stepping and byte lanes (doc/interface.rst, DMA port).

package pyl2_dma_pkg;
  import pyl2_pkg::*;

  parameter int unsigned DMA_STRB_BITS = DMA_DATA_BITS / 8;
  parameter int unsigned PAGE_BITS = 12;  // INCR bursts may not cross 4 KiB
  parameter int unsigned LANE_BITS = $clog2(DMA_STRB_BITS);  // byte lane within a DMA beat
  parameter int unsigned CHUNKS = LINE_BYTES / DMA_STRB_BITS;  // DMA beats per line
  parameter int unsigned CHUNK_W = $clog2(CHUNKS);
  parameter int unsigned MAX_SIZE = LANE_BITS;  // AxSIZE 4: 16 bytes
  parameter int unsigned LEN_W = 8;
  parameter int unsigned BEAT_COUNT_W = LEN_W + 1;  // 1..256 beats
  parameter int unsigned LINE_WORDS = LINE_BYTES / 8;  // 64-bit SECDED words per line
  parameter int unsigned TAG_IDX_W = DMA_TAG_W - 1;  // tag = {is_write, index}
  parameter int unsigned DIR_TAGS = 1 << TAG_IDX_W;  // line buffers per direction
  parameter int unsigned WBURSTS = 8;  // write bursts between AW and B
  parameter int unsigned OPS_W = 8;  // line operations of one burst: at most 64 (4 KiB)

  parameter logic [1:0] RESP_OKAY = 2'b00;
  parameter logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } burst_e;

  typedef logic [PAGE_BITS-1:0] page_off_t;
  typedef logic [TAG_IDX_W-1:0] tag_idx_t;
  typedef logic [DMA_TAG_W-1:0] dma_tag_t;
  typedef logic [DMA_STRB_BITS-1:0] lane_mask_t;

  // Burst parameters the beat walkers need; wrap_mask is the WRAP window less one
  typedef struct packed {
    logic [DMA_ID_BITS-1:0] id;
    logic [ADDR_BITS-1:0] addr;  // first beat
    logic [LEN_W-1:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    page_off_t wrap_mask;
    logic illegal;  // SLVERR, no access
  } burst_t;

  // The "SLVERR, no access" row of the DMA port table
  function automatic logic burst_illegal(input page_off_t page_offset, input logic [LEN_W-1:0] len,
                                         input logic [2:0] size, input logic [1:0] burst);
    logic [PAGE_BITS:0] last_byte;  // from the page base, one bit of carry
    logic [PAGE_BITS:0] aligned_start;
    logic bad_wrap_len;
    aligned_start = {1'b0, page_offset} & ~((PAGE_BITS + 1)'((1 << size) - 1));
    last_byte = aligned_start + (((PAGE_BITS + 1)'(len) + 1'b1) << size) - 1'b1;
    bad_wrap_len = !(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15);
    if (size > 3'(MAX_SIZE)) return 1'b1;
    unique case (burst)
      BURST_FIXED: return len > 8'd15;
      BURST_INCR: return last_byte[PAGE_BITS];
      BURST_WRAP:
      return bad_wrap_len || ((page_offset[MAX_SIZE-1:0] & MAX_SIZE'((1 << size) - 1)) != '0);
      default: return 1'b1;
    endcase
  endfunction

  function automatic burst_t burst_of(input logic [DMA_ID_BITS-1:0] id,
                                      input logic [ADDR_BITS-1:0] addr, input logic [LEN_W-1:0] len,
                                      input logic [2:0] size, input logic [1:0] burst);
    burst_t b;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = burst;
    b.wrap_mask = page_off_t'(((PAGE_BITS + 1)'(len) + 1'b1) << size) - 1'b1;
    b.illegal = burst_illegal(page_off_t'(addr), len, size, burst);
    return b;
  endfunction

  // Address of the next beat; a legal burst never leaves its 4 KiB page
  function automatic logic [ADDR_BITS-1:0] next_addr(input logic [ADDR_BITS-1:0] addr,
                                                     input burst_t b);
    page_off_t offset;
    page_off_t step;
    page_off_t aligned;
    offset = page_off_t'(addr);
    step = page_off_t'(1) << b.size;
    aligned = offset & ~(step - 1'b1);
    unique case (b.burst)
      BURST_INCR: offset = aligned + step;
      BURST_WRAP: offset = (offset & ~b.wrap_mask) | ((offset + step) & b.wrap_mask);
      default: ;  // FIXED
    endcase
    return {addr[ADDR_BITS-1:PAGE_BITS], offset};
  endfunction

  // Byte lanes of a transfer: from the address to the end of its size-aligned container
  function automatic lane_mask_t lane_mask(input logic [LANE_BITS-1:0] lane,
                                           input logic [2:0] size);
    lane_mask_t from_lane;
    lane_mask_t container;
    logic [LANE_BITS-1:0] base;
    base = lane & ~LANE_BITS'((1 << size) - 1);
    from_lane = lane_mask_t'({DMA_STRB_BITS{1'b1}}) << lane;
    container = lane_mask_t'((DMA_STRB_BITS + 1)'((1 << (1 << size)) - 1)) << base;
    return from_lane & container;
  endfunction

  // A WRAP window over several lines that starts inside a line comes back to that line
  function automatic logic wrap_returns(input burst_t b);
    return (b.burst == BURST_WRAP) && (b.wrap_mask[PAGE_BITS-1:OFFSET_BITS] != '0) &&
        (b.addr[OFFSET_BITS-1:0] != '0);
  endfunction

  function automatic line_t line_of_addr(input logic [ADDR_BITS-1:0] addr);
    return line_t'(addr >> OFFSET_BITS);
  endfunction

endpackage
