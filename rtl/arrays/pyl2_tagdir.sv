// Tag/directory arrays of one bank: set-interleaved one-port sub-banks of whole
// tag rows plus odd parity per way. Writes every row invalid after reset; ERR_INJECT
// with TAG inverts one way's parity bit in the next row write.

module pyl2_tagdir
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    pyl2_tagdir_if.arrays tagdir,

    // Tag-parity injection (ERR_INJECT TAG in this bank): the next row write stores
    // the parity of inject_way_i inverted (none for a way >= WAYS); injected_o pulses
    // in that write cycle either way, so ARM clears
    input  logic       inject_arm_i = 1'b0,
    input  logic [3:0] inject_way_i = '0,
    output logic       injected_o
);
  localparam int unsigned SB_COUNT = (SETS < SUBBANKS) ? SETS : SUBBANKS;
  localparam int unsigned SB_BITS = $clog2(SB_COUNT);
  localparam int unsigned ROWS = SETS / SB_COUNT;  // rows per sub-bank
  localparam int unsigned ROW_ADDR_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_W = $bits(tag_row_t);
  localparam int unsigned STORED_W = ROW_W + WAYS;  // {parity per way, row}

  typedef logic [SB_BITS-1:0] sb_t;
  typedef logic [ROW_ADDR_W-1:0] row_addr_t;
  typedef struct packed {
    way_mask_t parity;
    tag_row_t  row;
  } stored_row_t;

  // Odd parity per way, so an all-zero word (stuck or unwritten) reads as an error.
  // PLRU bits carry none: a flipped PLRU bit only changes a victim choice.
  function automatic way_mask_t parity_of(input dir_entry_t [WAYS-1:0] ways);
    way_mask_t parity;
    for (int unsigned w = 0; w < WAYS; w++) parity[w] = ~^ways[w];
    return parity;
  endfunction

  function automatic row_addr_t row_addr_of(input set_t set);
    if (ROWS == 1) return '0;
    return row_addr_t'(set >> SB_BITS);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset initialisation: one row per sub-bank per cycle, all sub-banks at once
  // ---------------------------------------------------------------------------
  logic init_done_q;
  row_addr_t init_row_q;
  stored_row_t init_word;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == row_addr_t'(ROWS - 1)) init_done_q <= 1'b1;
    end
  end

  assign init_word.row = '0;
  assign init_word.parity = parity_of('0);
  assign tagdir.init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // Sub-bank ports
  // ---------------------------------------------------------------------------
  sb_t rd_sb;
  sb_t wr_sb;
  stored_row_t wr_word;
  stored_row_t [SB_COUNT-1:0] rd_words;

  assign rd_sb = sb_t'(tagdir.rd_set);
  assign wr_sb = sb_t'(tagdir.wr_set);
  logic inject_now;
  way_mask_t inject_mask;

  assign inject_now = inject_arm_i && init_done_q && tagdir.wr_valid;
  always_comb begin
    inject_mask = '0;
    for (int unsigned w = 0; w < WAYS; w++) inject_mask[w] = (32'(inject_way_i) == w);
  end
  assign injected_o = inject_now;

  assign wr_word.row = tagdir.wr_row;
  assign wr_word.parity = parity_of(tagdir.wr_row.ways) ^ (inject_now ? inject_mask : '0);

  for (genvar s = 0; s < SB_COUNT; s++) begin : g_sb
    logic read_here;
    logic write_here;
    logic ram_req;
    logic ram_write;
    row_addr_t ram_addr;
    stored_row_t ram_wdata;

    // The pipe never reads and writes one sub-bank in a cycle (checked by the
    // bound checker); a write would win here.
    assign read_here = init_done_q && tagdir.rd_valid && (rd_sb == sb_t'(s));
    assign write_here = init_done_q && tagdir.wr_valid && (wr_sb == sb_t'(s));
    assign ram_req = !init_done_q || read_here || write_here;
    assign ram_write = !init_done_q || write_here;
    assign ram_addr = !init_done_q ? init_row_q : write_here ? row_addr_of(
        tagdir.wr_set
    ) : row_addr_of(
        tagdir.rd_set
    );
    assign ram_wdata = !init_done_q ? init_word : wr_word;

    pyl2_sram_1p #(
        .WIDTH(STORED_W),
        .DEPTH(ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .write_i(ram_write),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(rd_words[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Read data: straight from the macro of the sub-bank read last cycle
  // ---------------------------------------------------------------------------
  logic rd_valid_q;
  sb_t rd_sb_q;
  stored_row_t rd_word;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_sb_q <= '0;
    end else begin
      rd_valid_q <= init_done_q && tagdir.rd_valid;
      if (tagdir.rd_valid) rd_sb_q <= rd_sb;
    end
  end

  assign rd_word = rd_words[rd_sb_q];
  assign tagdir.rd_row = rd_word.row;

  always_comb begin
    for (int unsigned w = 0; w < WAYS; w++) begin
      tagdir.rd_parity_err[w] = rd_valid_q && !(^{rd_word.row.ways[w], rd_word.parity[w]});
    end
  end

endmodule
