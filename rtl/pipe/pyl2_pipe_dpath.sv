// Pipe data path: issues the burst started at S2 (beat 0 at S2, beat k at S2+k)
// to the data arrays or a fill entry, and routes corrected read beats at S5 to
// the D pool or the writeback buffer, with data error reports.

module pyl2_pipe_dpath
  import pyl2_pkg::*;
  import pyl2_pipe_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  burst_t burst_i,  // from S2; never while a burst is running (booked at S0)
    output logic   busy_o,   // a burst is running (checker)

    // A FILL pass in S1 writes its beat 0 now (booked from S1 at S0)
    input logic     s1_fill_i,
    input fill_id_t s1_fill_id_i,
    input set_t     s1_fill_set_i,
    input way_t     s1_fill_way_i,
    input line_t    s1_fill_line_i,
    // The C data message in S2 as registered: its beat 0 is read by these, not by the
    // decision, to keep the C buffer read short
    input logic     s2_c_data_i,
    input cin_id_t  s2_c_entry_i,
    // The DMA write in S2 as registered: it owns the write-byte lookup this cycle
    input logic     s2_dma_write_i,
    input dma_tag_t s2_dma_tag_i,
    // The op in S2 as registered is an atomic (RMW) or a scrub: its burst is its one beat
    input logic     s2_atomic_i,
    input logic     s2_scrub_i,

    pyl2_data_if.pipe data,

    // C ingress beats and entry release
    output cin_id_t    cin_rd_id_o,
    output beat_t      cin_rd_beat_o,
    input  beat_data_t cin_rd_data_i,
    input  logic       cin_rd_corrupt_i,
    output logic       cin_free_o,
    output cin_id_t    cin_free_id_o,

    // Fill queue read (FILL pass) and merge (ReleaseData into a live fill entry)
    output fill_id_t   fill_rd_id_o,
    output beat_t      fill_rd_beat_o,
    input  beat_data_t fill_rd_data_i,
    input  word_mask_t fill_rd_poison_i,
    output logic       fill_wr_valid_o,
    output fill_id_t   fill_wr_id_o,
    output beat_t      fill_wr_beat_o,
    output beat_data_t fill_wr_data_o,
    output logic       fill_wr_corrupt_o,

    // S5: D pool beats
    output logic       dslot_beat_o,
    output dpool_id_t  dslot_id_o,
    output beat_t      dslot_idx_o,
    output beat_data_t dslot_data_o,
    output logic       dslot_corrupt_o,

    // S5: writeback entry beats
    output logic       wb_wr_valid_o,
    output wb_id_t     wb_wr_id_o,
    output beat_t      wb_wr_beat_o,
    output beat_data_t wb_wr_data_o,
    output word_mask_t wb_wr_poison_o,

    // S5: a demand, victim or AMO read was corrected: queue the beat for scrub
    output logic  scrub_push_o,
    output set_t  scrub_push_set_o,
    output way_t  scrub_push_way_o,
    output beat_t scrub_push_beat_o,

    // DMA write bytes of a line merge (the lookup is the pipe's while claimed)
    output logic        dma_wr_claim_o,
    output dma_lookup_t dma_wr_o,
    input  beat_data_t  dma_wr_data_i,
    input  beat_strb_t  dma_wr_strb_i,

    // S5: DMA read beats, and the done of a hit after its last beat
    output logic      dma_rd_valid_o,
    output dma_beat_t dma_rd_o,
    output logic      dma_done_valid_o,
    output dma_done_t dma_done_o,

    output err_rpt_t err_o,  // S5 data error (scrub rereads of queued beats report nothing)
    output err_rpt_t poison_err_o  // a C message writes poisoned beats (once per message)
);

  localparam int unsigned BEAT_BYTES_W = $clog2(DATA_BITS / 8);

  // ---------------------------------------------------------------------------
  // Beat sequencer
  // ---------------------------------------------------------------------------
  burst_t seq_burst;
  beat_t  seq_beat;
  logic   seq_active;

  // the request's AMO operands come from req_burst, so cur leaves them unread
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t cur;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t  cur_beat;
  logic   cur_valid;
  logic   cur_last;

  burst_t fill_burst;
  burst_t start;
  logic   start_valid;

  always_comb begin
    fill_burst = '0;
    fill_burst.valid = s1_fill_i;
    fill_burst.op = BURST_WRITE;
    fill_burst.set = s1_fill_set_i;
    fill_burst.way = s1_fill_way_i;
    fill_burst.line = s1_fill_line_i;
    fill_burst.wsrc = WSRC_FILL;
    fill_burst.fill_id = s1_fill_id_i;
  end

  // Bookings keep an early FILL and an S2 burst apart
  assign start_valid = burst_i.valid || s1_fill_i;
  assign start = s1_fill_i ? fill_burst : burst_i;
  assign cur_valid = start_valid || seq_active;
  assign cur = start_valid ? start : seq_burst;
  assign cur_beat = start_valid ?
      (((start.op == BURST_RMW) || (start.op == BURST_SCRUB)) ? start.amo_beat : '0) : seq_beat;
  assign cur_last = (cur.op == BURST_RMW) || (cur.op == BURST_SCRUB) ||
      (cur_beat == beat_t'(BEATS - 1));
  assign busy_o = seq_active || (burst_i.valid && s1_fill_i);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_active <= 1'b0;
      seq_beat   <= '0;
    end else if (cur_valid) begin
      seq_active <= !cur_last;
      seq_beat   <= cur_beat + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid) seq_burst <= start;
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  logic from_c;
  assign from_c = (cur.wsrc == WSRC_C);

  assign cin_rd_id_o = s2_c_data_i ? s2_c_entry_i : seq_burst.c_entry;
  assign cin_rd_beat_o = s2_c_data_i ? '0 : seq_beat;
  assign fill_rd_id_o = s1_fill_i ? s1_fill_id_i : seq_burst.fill_id;
  assign fill_rd_beat_o = s1_fill_i ? '0 : seq_beat;

  assign data.req_valid = cur_valid && (cur.op != BURST_MERGE);
  always_comb begin
    case (cur.op)
      BURST_WRITE: data.req_op = DATA_WRITE;
      BURST_RMW, BURST_LINE_RMW: data.req_op = DATA_RMW;
      BURST_SCRUB: data.req_op = DATA_SCRUB;
      default: data.req_op = DATA_READ;
    endcase
  end

  // The other request fields select on registered state only, so the S2 decision reaches the
  // arrays through req_valid and req_op alone. Bookings keep an S2 burst off a running one and
  // off an S1 FILL, so these equal cur's fields whenever req_valid is high.
  /* verilator lint_off UNUSEDSIGNAL */
  burst_t req_burst;  // its request fields only
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t  req_beat;
  logic   req_from_c;
  logic   req_from_dma;
  assign req_burst = s1_fill_i ? fill_burst : (seq_active ? seq_burst : burst_i);
  assign req_beat = s1_fill_i ? '0 :
      (seq_active ? seq_beat : ((s2_atomic_i || s2_scrub_i) ? burst_i.amo_beat : '0));
  // S2 bursts write C data (WSRC_C) or, for a DMA write hit, the adapter's bytes
  assign req_from_c = !s1_fill_i && (!seq_active || (seq_burst.wsrc == WSRC_C));
  assign req_from_dma = !s1_fill_i &&
      (seq_active ? (seq_burst.op == BURST_LINE_RMW) : s2_dma_write_i);

  assign data.req_set = req_burst.set;
  assign data.req_way = req_burst.way;
  assign data.req_beat = req_beat;
  assign data.req_wdata = req_from_dma ? dma_wr_data_i :
      (req_from_c ? cin_rd_data_i : fill_rd_data_i);
  assign data.req_wpoison = req_from_c ? {WORDS{cin_rd_corrupt_i}} : fill_rd_poison_i;
  assign data.req_wstrb = req_from_dma ? dma_wr_strb_i : '0;

  // The lookup follows registered state only: beat 0 of the DMA write in S2, later
  // beats of a running merge (S0 booking keeps other bursts off these cycles)
  assign dma_wr_claim_o = s2_dma_write_i || (seq_active && (seq_burst.op == BURST_LINE_RMW));
  assign dma_wr_o.tag = s2_dma_write_i ? s2_dma_tag_i : seq_burst.dma_tag;
  assign dma_wr_o.beat = s2_dma_write_i ? '0 : seq_beat;
  // an atomic in S2 issues only an RMW burst (one beat, never running on)
  assign data.req_amo = !s1_fill_i && (seq_active ? (seq_burst.op == BURST_RMW) : s2_atomic_i);
  assign data.req_amo_op = req_burst.amo_op;
  assign data.req_amo_double = req_burst.amo_double;
  assign data.req_amo_offset = req_burst.amo_offset;
  assign data.req_amo_operand = req_burst.amo_operand;

  assign fill_wr_valid_o = cur_valid && (cur.op == BURST_MERGE);
  assign fill_wr_id_o = cur.fill_id;
  assign fill_wr_beat_o = cur_beat;
  assign fill_wr_data_o = cin_rd_data_i;
  assign fill_wr_corrupt_o = cin_rd_corrupt_i;

  assign cin_free_o = cur_valid && from_c && cur_last &&
      ((cur.op == BURST_WRITE) || (cur.op == BURST_MERGE));
  assign cin_free_id_o = cur.c_entry;

  // Poisoned C beats stored into the array or a fill entry: one report per message
  logic poison_seen;
  logic poison_beat;
  assign poison_beat = cur_valid && from_c && cin_rd_corrupt_i &&
      ((cur.op == BURST_WRITE) || (cur.op == BURST_MERGE));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      poison_seen <= 1'b0;
    end else if (cur_valid) begin
      poison_seen <= !cur_last && (poison_beat || (poison_seen && !start_valid));
    end
  end

  always_comb begin
    poison_err_o = '0;
    poison_err_o.valid = poison_beat && !(poison_seen && !start_valid);
    poison_err_o.kind = ERR_POISON_IN;
    poison_err_o.client = cur.client;
    poison_err_o.set = cur.set;
    poison_err_o.way = cur.way;
    poison_err_o.line = cur.line;
  end

  // ---------------------------------------------------------------------------
  // Read tags, DATA_RD_LAT cycles to S5
  // ---------------------------------------------------------------------------
  rd_tag_t tag_in;
  rd_tag_t [DATA_RD_LAT-1:0] tag_q;
  rd_tag_t tag_s5;
  logic s5_tag_valid;

  always_comb begin
    tag_in = '0;
    tag_in.valid = cur_valid && ((cur.op == BURST_READ) || (cur.op == BURST_RMW) ||
                                 (cur.op == BURST_SCRUB) || (cur.op == BURST_LINE_RMW));
    tag_in.rdest = cur.rdest;
    tag_in.dslot = cur.dslot;
    tag_in.wb_id = cur.wb_id;
    tag_in.beat = cur_beat;
    tag_in.last = cur_last;
    tag_in.set = cur.set;
    tag_in.way = cur.way;
    tag_in.line = cur.line;
    tag_in.client = cur.client;
    tag_in.scrub_log = cur.scrub_log;
    tag_in.amo_double = cur.amo_double;
    tag_in.amo_offset = cur.amo_offset;
    tag_in.dma_tag = cur.dma_tag;
  end

  logic [DATA_RD_LAT-1:0] tag_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[DATA_RD_LAT-2:0], tag_in.valid};
    end
  end

  // Tag payload needs no reset: used only under tag_valid_q
  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_in;
    for (int i = 1; i < DATA_RD_LAT; i++) tag_q[i] <= tag_q[i-1];
  end

  assign tag_s5 = tag_q[DATA_RD_LAT-1];
  assign s5_tag_valid = tag_valid_q[DATA_RD_LAT-1];

  // ---------------------------------------------------------------------------
  // S5 routing
  // ---------------------------------------------------------------------------
  logic s5_valid;
  assign s5_valid = s5_tag_valid && data.rd_valid;

  // AtomicAck: the old 64-bit word (or 32-bit half, zero-extended) in data[63:0]
  logic [$clog2(WORDS > 1 ? WORDS : 2)-1:0] amo_word;
  logic [63:0] amo_old;
  logic amo_corrupt;

  always_comb begin
    amo_word = '0;
    if (WORDS > 1) amo_word = tag_s5.amo_offset[3+:$clog2(WORDS>1?WORDS : 2)];
    amo_old = data.rd_data[64*amo_word+:64];
    if (!tag_s5.amo_double)
      amo_old = {32'b0, tag_s5.amo_offset[2] ? amo_old[63:32] : amo_old[31:0]};
    amo_corrupt = data.rd_ue[amo_word];
  end

  logic s5_scrub;
  assign s5_scrub = (tag_s5.rdest == RDEST_SCRUB);

  assign dslot_beat_o = s5_valid && ((tag_s5.rdest == RDEST_DSLOT) || (tag_s5.rdest == RDEST_AMO));
  assign dslot_id_o = tag_s5.dslot;
  assign dslot_idx_o = (tag_s5.rdest == RDEST_AMO) ? '0 : tag_s5.beat;
  assign dslot_data_o = (tag_s5.rdest == RDEST_AMO) ? beat_data_t'(amo_old) : data.rd_data;
  assign dslot_corrupt_o = (tag_s5.rdest == RDEST_AMO) ? amo_corrupt : (|data.rd_ue);

  assign wb_wr_valid_o = s5_valid && (tag_s5.rdest == RDEST_WB);
  assign wb_wr_id_o = tag_s5.wb_id;
  assign wb_wr_beat_o = tag_s5.beat;
  assign wb_wr_data_o = data.rd_data;
  assign wb_wr_poison_o = data.rd_ue;

  // DMA: read beats carry their uncorrectable words; the done follows the last beat
  assign dma_rd_valid_o = s5_valid && (tag_s5.rdest == RDEST_DMA);
  assign dma_rd_o = '{
          tag: tag_s5.dma_tag,
          beat: tag_s5.beat,
          data: data.rd_data,
          error: data.rd_ue
      };
  assign dma_done_valid_o = s5_valid && tag_s5.last &&
      ((tag_s5.rdest == RDEST_DMA) || (tag_s5.rdest == RDEST_MERGE));
  assign dma_done_o = '{tag: tag_s5.dma_tag, error: 1'b0};

  always_comb begin
    err_o = '0;
    err_o.valid = s5_valid && ((data.rd_ue != '0) || (data.rd_ce != '0)) &&
        (!s5_scrub || tag_s5.scrub_log);
    err_o.kind = (data.rd_ue != '0) ? ERR_DATA_UE : ERR_DATA_CE;
    err_o.client = tag_s5.client;
    err_o.set = tag_s5.set;
    err_o.way = tag_s5.way;
    err_o.line = tag_s5.line;
  end

  assign scrub_push_o = s5_valid && !s5_scrub && (data.rd_ce != '0);
  assign scrub_push_set_o = tag_s5.set;
  assign scrub_push_way_o = tag_s5.way;
  assign scrub_push_beat_o = tag_s5.beat;

  logic unused_tag;
  assign unused_tag = ^{tag_s5.last, tag_s5.valid, cur.valid, cur.amo_beat, BEAT_BYTES_W};

endmodule
