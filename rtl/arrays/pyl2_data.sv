// Data arrays of one bank: set-interleaved one-port sub-banks of beat-wide
// words with (72,64) SECDED per 64 bits; reads, full writes (with poison),
// read-modify-writes (byte merge or AMO) and scrub rewrites in a fixed-latency pipeline.

module pyl2_data
  import pyl2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    pyl2_data_if.arrays data,

    // ERR_INJECT for this bank: the next beat written gets data bit 0 (double: bits 0
    // and 1) of word 0 flipped after encoding; injected_o pulses in that write cycle
    input  logic inject_arm_i,
    input  logic inject_double_i,
    input  logic inject_tag_i = 1'b0,  // ERR_INJECT TAG: the tag array takes it, not this one
    output logic injected_o
);
  localparam int unsigned SB_COUNT = (SETS < SUBBANKS) ? SETS : SUBBANKS;
  localparam int unsigned SB_BITS = $clog2(SB_COUNT);
  localparam int unsigned ROWS = SETS / SB_COUNT;  // sets per sub-bank
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned SB_WORDS = ROWS * WAYS * BEATS;  // word = {row, way, beat}
  localparam int unsigned WADDR_W = (SB_WORDS > 1) ? $clog2(SB_WORDS) : 1;
  localparam int unsigned CODE_BITS = DATA_BITS + BEAT_ECC_BITS;
  localparam int unsigned LANES = DATA_BITS / 32;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BEAT_OFFSET_W = $clog2(STRB_BITS);

  // Stage timing of the pipeline below, from the request in cycle t:
  //   t+1 macro access (A regs)   t+2 SECDED decode (B regs)   t+3 read data out (C regs),
  //   RMW: t+3 merge and AMO ALU   t+4 insert and encode (D regs)   t+5 macro write (W regs)
  // so the RMW write takes the macro slot of a request at t + RMW_LAT.
  // SCRUB runs as an RMW with no merge; it writes only if the word read had a
  // correctable error and no uncorrectable one, and no WRITE or RMW of the same word
  // was requested in t+1 .. t+RMW_LAT-1 (newer data wins over the old corrected beat).
  if (DATA_RD_LAT != 3 || RMW_LAT != 4) begin : g_latency_check
    $error("pyl2_data: pipeline is built for DATA_RD_LAT = 3 and RMW_LAT = 4");
  end

  typedef logic [SB_BITS-1:0] sb_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [WADDR_W-1:0] waddr_t;

  // Word identity, compared to cancel a scrub rewrite
  typedef struct packed {
    sb_t   sb;
    row_t  row;
    way_t  way;
    beat_t beat;
  } word_ref_t;
  typedef struct packed {
    logic [WORDS-1:0][pyl2_secded_pkg::CHECK_W-1:0] check;
    beat_data_t data;
  } code_t;

  // RMW operands carried from the request to the merge stage
  typedef struct packed {
    beat_data_t wdata;
    beat_strb_t wstrb;
    logic amo;
    amo_op_e amo_op;
    logic amo_double;
    logic [LANE_W-1:0] amo_lane;
    logic [AMO_BITS-1:0] amo_operand;
  } rmw_args_t;

  function automatic row_t row_of(input set_t set);
    if (ROWS == 1) return '0;
    return row_t'(set >> SB_BITS);
  endfunction

  // ---------------------------------------------------------------------------
  // Request register (stage A: macro access in t+1)
  // ---------------------------------------------------------------------------
  logic a_valid_q;
  logic a_scrub_q;
  data_op_e a_op_q;
  sb_t a_sb_q;
  row_t a_row_q;
  way_t a_way_q;
  beat_t a_beat_q;
  beat_data_t a_wdata_q;
  word_mask_t a_wpoison_q;
  rmw_args_t a_rmw_q;
  rmw_args_t req_rmw;

  assign req_rmw.wdata = data.req_wdata;
  // An AMO merges no bytes; a scrub rewrites the corrected beat as read
  assign req_rmw.wstrb = (data.req_amo || data.req_op == DATA_SCRUB) ? '0 : data.req_wstrb;
  assign req_rmw.amo = data.req_amo && data.req_op == DATA_RMW;
  assign req_rmw.amo_op = data.req_amo_op;
  assign req_rmw.amo_double = data.req_amo_double;
  assign req_rmw.amo_lane = data.req_amo_offset[BEAT_OFFSET_W-1:2];

  // The beat index is req_beat; the low offset bits are zero for an aligned AMO
  logic unused_offset_bits;
  assign unused_offset_bits = ^{data.req_amo_offset[OFFSET_BITS-1:BEAT_OFFSET_W],
                                data.req_amo_offset[1:0]};
  assign req_rmw.amo_operand = data.req_amo_operand;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
      a_scrub_q <= 1'b0;
    end else begin
      a_valid_q <= data.req_valid;
      a_scrub_q <= data.req_valid && data.req_op == DATA_SCRUB;
    end
  end

  // Data-path registers: no reset, loaded only with a request
  always_ff @(posedge clk_i) begin
    if (data.req_valid) begin
      a_op_q <= data.req_op;
      a_sb_q <= sb_t'(data.req_set);
      a_row_q <= row_of(data.req_set);
      a_way_q <= data.req_way;
      a_beat_q <= data.req_beat;
      a_wdata_q <= data.req_wdata;
      a_wpoison_q <= data.req_wpoison;
      a_rmw_q <= req_rmw;
    end
  end

  // Word address; the multiply by a constant WAYS is a shift-add (a plain
  // concatenation for a power-of-two WAYS)
  localparam waddr_t ADDR_WAYS = waddr_t'(WAYS);
  localparam waddr_t ADDR_BEATS = waddr_t'(BEATS);
  waddr_t a_addr;
  assign a_addr = (waddr_t'(a_row_q) * ADDR_WAYS + waddr_t'(a_way_q)) * ADDR_BEATS +
      waddr_t'(a_beat_q);

  // Full-write encoding, in the macro-access cycle
  code_t a_code;
  for (genvar w = 0; w < WORDS; w++) begin : g_write_enc
    pyl2_secded_enc u_enc (
        .data_i  (a_wdata_q[w*64+:64]),
        .poison_i(a_wpoison_q[w]),
        .check_o (a_code.check[w])
    );
  end
  assign a_code.data = a_wdata_q;

  // ---------------------------------------------------------------------------
  // Sub-banks: the access of stage A, or the RMW write of stage W
  // ---------------------------------------------------------------------------
  logic w_valid_q;
  logic w_poisoned_q;  // word 0 of the RMW write is stored poisoned
  sb_t w_sb_q;
  waddr_t w_addr_q;
  code_t w_code_q;
  code_t [SB_COUNT-1:0] rd_codes;

  // Error injection: of the two writes a cycle may hold, the RMW/scrub write takes it
  logic a_write;
  logic inject_a;
  logic inject_w;
  code_t inject_mask;
  code_t a_code_stored;
  code_t w_code_stored;

  assign a_write = a_valid_q && (a_op_q == DATA_WRITE);
  assign inject_w = inject_arm_i && !inject_tag_i && w_valid_q;
  assign inject_a = inject_arm_i && !inject_tag_i && a_write && !w_valid_q;
  assign injected_o = inject_a || inject_w;
  always_comb begin
    inject_mask = '0;
    inject_mask.data[0] = 1'b1;
    inject_mask.data[1] = inject_double_i;
  end
  // A word 0 stored poisoned is left as it is: it already reads uncorrectable, and one
  // more data flip on the poison pattern can alias a correctable syndrome
  assign a_code_stored = (inject_a && !a_wpoison_q[0]) ? (a_code ^ inject_mask) : a_code;
  assign w_code_stored = (inject_w && !w_poisoned_q) ? (w_code_q ^ inject_mask) : w_code_q;

  for (genvar s = 0; s < SB_COUNT; s++) begin : g_sb
    logic   access_here;
    logic   rmw_write_here;
    logic   ram_req;
    logic   ram_write;
    waddr_t ram_addr;
    code_t  ram_wdata;

    // The pipe books sub-banks so both never meet (checked by the bound checker)
    assign access_here = a_valid_q && (a_sb_q == sb_t'(s));
    assign rmw_write_here = w_valid_q && (w_sb_q == sb_t'(s));
    assign ram_req = access_here || rmw_write_here;
    assign ram_write = rmw_write_here || (access_here && a_op_q == DATA_WRITE);
    assign ram_addr = rmw_write_here ? w_addr_q : a_addr;
    assign ram_wdata = rmw_write_here ? w_code_stored : a_code_stored;

    pyl2_sram_1p #(
        .WIDTH(CODE_BITS),
        .DEPTH(SB_WORDS)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .write_i(ram_write),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(rd_codes[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Stage B: SECDED decode of the word read in t+1
  // ---------------------------------------------------------------------------
  logic b_read_q;
  logic b_rmw_q;  // RMW or scrub
  logic b_scrub_q;
  sb_t b_sb_q;
  waddr_t b_addr_q;
  word_ref_t b_ref_q;
  rmw_args_t b_rmw_args_q;
  logic a_read;
  logic a_rmw;
  word_ref_t a_ref;
  logic a_newer_write;  // a WRITE or RMW that cancels a scrub of the same word ahead of it

  assign a_read = a_valid_q && (a_op_q != DATA_WRITE);
  assign a_rmw = a_valid_q && (a_op_q == DATA_RMW || a_op_q == DATA_SCRUB);
  assign a_ref = '{sb: a_sb_q, row: a_row_q, way: a_way_q, beat: a_beat_q};
  assign a_newer_write = a_valid_q && (a_op_q == DATA_WRITE || a_op_q == DATA_RMW);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_read_q  <= 1'b0;
      b_rmw_q   <= 1'b0;
      b_scrub_q <= 1'b0;
    end else begin
      b_read_q  <= a_read;
      b_rmw_q   <= a_rmw;
      b_scrub_q <= a_scrub_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_read) b_sb_q <= a_sb_q;
    if (a_rmw) begin
      b_addr_q <= a_addr;
      b_ref_q <= a_ref;
      b_rmw_args_q <= a_rmw_q;
    end
  end

  // Scrub cancel: the request one, two or three cycles behind the scrub (now in stage A,
  // the scrub in B, C or D) writes the same word
  logic b_cancel;
  assign b_cancel = a_newer_write && (a_ref == b_ref_q);

  code_t b_code;
  beat_data_t b_data;
  word_mask_t b_ce;
  word_mask_t b_ue;

  assign b_code = rd_codes[b_sb_q];
  for (genvar w = 0; w < WORDS; w++) begin : g_dec
    pyl2_secded_pkg::check_t unused_syndrome;
    pyl2_secded_dec u_dec (
        .data_i    (b_code.data[w*64+:64]),
        .check_i   (b_code.check[w]),
        .data_o    (b_data[w*64+:64]),
        .ce_o      (b_ce[w]),
        .ue_o      (b_ue[w]),
        .syndrome_o(unused_syndrome)
    );
  end

  // ---------------------------------------------------------------------------
  // Stage C: registered corrected beat (read data out in t+3)
  // ---------------------------------------------------------------------------
  logic c_read_q;
  logic c_rmw_q;
  logic c_scrub_q;
  logic c_cancel_q;
  sb_t c_sb_q;
  waddr_t c_addr_q;
  word_ref_t c_ref_q;
  rmw_args_t c_rmw_args_q;
  beat_data_t c_data_q;
  word_mask_t c_ce_q;
  word_mask_t c_ue_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      c_read_q   <= 1'b0;
      c_rmw_q    <= 1'b0;
      c_scrub_q  <= 1'b0;
      c_cancel_q <= 1'b0;
    end else begin
      c_read_q   <= b_read_q;
      c_rmw_q    <= b_rmw_q;
      c_scrub_q  <= b_scrub_q;
      c_cancel_q <= b_scrub_q && b_cancel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_read_q) begin
      c_data_q <= b_data;
      c_ce_q   <= b_ce;
      c_ue_q   <= b_ue;
    end
    if (b_rmw_q) begin
      c_sb_q <= sb_t'(b_sb_q);
      c_addr_q <= b_addr_q;
      c_ref_q <= b_ref_q;
      c_rmw_args_q <= b_rmw_args_q;
    end
  end

  assign data.rd_valid = c_read_q;
  assign data.rd_data = c_data_q;
  assign data.rd_ce = c_ce_q;
  assign data.rd_ue = c_ue_q;

  // A scrub writes back only a correctable beat that nothing newer has written
  logic c_cancel;
  logic c_write;
  assign c_cancel = c_cancel_q || (a_newer_write && (a_ref == c_ref_q));
  assign c_write  = c_rmw_q && (!c_scrub_q || (|c_ce_q && !(|c_ue_q) && !c_cancel));

  // ---------------------------------------------------------------------------
  // Stage D: byte merge, poison rule and the AMO ALU (registered in t+4)
  // ---------------------------------------------------------------------------
  logic d_valid_q;
  logic d_scrub_q;
  word_ref_t d_ref_q;
  sb_t d_sb_q;
  waddr_t d_addr_q;
  beat_data_t d_base_q;
  word_mask_t d_poison_q;
  logic d_amo_q;
  logic d_amo_double_q;
  logic [LANE_W-1:0] d_amo_lane_q;
  logic [AMO_BITS-1:0] amo_result;
  beat_data_t merged;
  word_mask_t merged_poison;

  always_comb begin
    for (int unsigned i = 0; i < STRB_BITS; i++) begin
      merged[i*8+:8] = c_rmw_args_q.wstrb[i] ? c_rmw_args_q.wdata[i*8+:8] : c_data_q[i*8+:8];
    end
    // A poisoned word stays poisoned unless all its bytes are written; an AMO
    // writes no strobes, so its poisoned words stay poisoned
    for (int unsigned w = 0; w < WORDS; w++) begin
      merged_poison[w] = c_ue_q[w] && !(&c_rmw_args_q.wstrb[w*8+:8]);
    end
  end

  pyl2_amo #(
      .BEAT_BITS(DATA_BITS)
  ) u_amo (
      .clk_i    (clk_i),
      .enable_i (c_rmw_q && c_rmw_args_q.amo),
      .beat_i   (c_data_q),
      .op_i     (c_rmw_args_q.amo_op),
      .double_i (c_rmw_args_q.amo_double),
      .lane_i   (c_rmw_args_q.amo_lane),
      .operand_i(c_rmw_args_q.amo_operand),
      .result_o (amo_result)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_scrub_q <= 1'b0;
    end else begin
      d_valid_q <= c_write;
      d_scrub_q <= c_write && c_scrub_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_rmw_q) begin
      d_sb_q <= c_sb_q;
      d_ref_q <= c_ref_q;
      d_addr_q <= c_addr_q;
      d_base_q <= merged;
      d_poison_q <= merged_poison;
      d_amo_q <= c_rmw_args_q.amo;
      d_amo_double_q <= c_rmw_args_q.amo_double;
      d_amo_lane_q <= c_rmw_args_q.amo_lane;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage W: field insert and encode, registered for the macro write in t+5
  // ---------------------------------------------------------------------------
  logic [LANES-1:0][31:0] new_lanes;
  code_t new_code;

  always_comb begin
    new_lanes = d_base_q;
    if (d_amo_q) begin
      if (d_amo_double_q) begin
        new_lanes[{d_amo_lane_q[LANE_W-1:1], 1'b0}] = amo_result[31:0];
        new_lanes[{d_amo_lane_q[LANE_W-1:1], 1'b1}] = amo_result[63:32];
      end else begin
        new_lanes[d_amo_lane_q] = amo_result[31:0];
      end
    end
  end

  assign new_code.data = new_lanes;
  for (genvar w = 0; w < WORDS; w++) begin : g_rmw_enc
    pyl2_secded_enc u_enc (
        .data_i  (new_code.data[w*64+:64]),
        .poison_i(d_poison_q[w]),
        .check_o (new_code.check[w])
    );
  end

  logic d_cancel;
  assign d_cancel = d_scrub_q && a_newer_write && (a_ref == d_ref_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) w_valid_q <= 1'b0;
    else w_valid_q <= d_valid_q && !d_cancel;
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      w_sb_q <= d_sb_q;
      w_addr_q <= d_addr_q;
      w_code_q <= new_code;
      w_poisoned_q <= d_poison_q[0];
    end
  end

endmodule
