// Pipe-internal types: the op that travels S0..S2, data bursts issued at S2 and
// the per-request tags that follow a data read to S5.

package pyl2_pipe_pkg;
  import pyl2_pkg::*;

  parameter int unsigned CIN_ID_W = width_of(CINGRESS);
  parameter int unsigned DPOOL_ID_W = width_of(DPOOL);
  // Booking window of the data request port and sub-banks, in cycles after S0
  // (a DMA line merge holds its sub-bank from its first read to its last RMW write)
  parameter int unsigned BOOK_LEN = 2 + BEATS + RMW_LAT;
  parameter int unsigned SCRUB_QUEUE = 4;  // beats waiting for a scrub reread
  parameter int unsigned SCRUB_QID_W = $clog2(SCRUB_QUEUE);
  // S0 reserves a forced scrub slot's tag and data needs this many cycles ahead (a DMA line
  // merge's sub-bank booking ends BEATS + RMW_LAT - 1 cycles after a scrub's would start)
  parameter int unsigned SCRUB_LEAD = BOOK_LEN - 3;
  parameter int unsigned SCRUB_FAR = BOOK_LEN;  // a distance beyond every reservation
  // Smallest forced interval: S0's holds (pyl2_pipe_s0_arb) then leave every A-op kind a slot
  // between two forced slots (a line read needs d >= BEATS, a DMA line merge 2d > SCRUB_LEAD)
  parameter int unsigned SCRUB_MIN = (BEATS > SCRUB_LEAD / 2 + 1) ? BEATS : SCRUB_LEAD / 2 + 1;
  typedef logic [$clog2(SCRUB_FAR + 1)-1:0] scrub_until_t;

  // Forced scrub slot schedule, registered in the scrub source
  typedef struct packed {
    logic due;  // a forced slot is owed: S0 puts scrub above A
    scrub_until_t to_due;  // cycles until due (0: due), saturated at SCRUB_FAR
    scrub_until_t to_next;  // ... until the forced slot after it, at the earliest
  } scrub_sched_t;

  typedef logic [CIN_ID_W-1:0] cin_id_t;
  typedef logic [DPOOL_ID_W-1:0] dpool_id_t;

  typedef enum logic [3:0] {
    OPK_ACQUIRE  = 4'd0,  // AcquireS/AcquireM, new or replayed
    OPK_ATOMIC   = 4'd1,  // far atomic, new or replayed
    OPK_BAD      = 4'd2,  // malformed A: denied answer only
    OPK_C        = 4'd3,  // ProbeAck(Data), Release(Data)
    OPK_VICTIM   = 4'd4,  // MSHR victim pass
    OPK_FILL     = 4'd5,  // fill-queue write pass
    OPK_SCRUB    = 4'd6,  // reread and rewrite one beat if it has a correctable error
    OPK_CMO      = 4'd7,  // maintenance line operation, new or replayed
    OPK_PREFETCH = 4'd8,  // prefetcher line read: fills L2 only, dropped if present or locked
    OPK_DMA      = 4'd9   // DMA line read or write (req.kind), new or replayed
  } op_kind_e;

  typedef enum logic [1:0] {
    SRC_C    = 2'd0,
    SRC_WORK = 2'd1,
    SRC_A    = 2'd2,
    SRC_SCRUB = 2'd3
  } op_src_e;

  // One scrub beat: from the walk (errors logged) or the queue of corrected reads
  typedef struct packed {
    set_t set;
    way_t way;
    beat_t beat;
    logic walk;
    logic [SCRUB_QID_W-1:0] qid;
  } scrub_pos_t;

  typedef struct packed {
    logic valid;
    op_src_e src;
    op_kind_e kind;
    line_t line;  // request, C or work line
    logic holds_mshr;  // A-side op or replay: reports one outcome
    mshr_id_t mshr;
    req_t req;  // A-side and replay
    c_hdr_t c_hdr;  // C
    cin_id_t c_entry;  // C ingress entry holding the data beats
    logic c_data;  // ProbeAckData / ReleaseData
    work_t work;  // VICTIM, FILL
    scrub_pos_t scrub;  // SCRUB
    logic has_dslot;
    dpool_id_t dslot;
    logic reads_tag;  // the op read the tag row at S0
    logic line_booked;  // S0 booked BEATS data cycles for it
  } op_t;

  typedef enum logic [2:0] {
    BURST_READ = 3'd0,
    BURST_WRITE = 3'd1,
    BURST_RMW = 3'd2,
    BURST_MERGE = 3'd3,  // ReleaseData into a live fill entry: no array access
    BURST_SCRUB = 3'd4,  // one beat, RMW slots (DATA_SCRUB)
    BURST_LINE_RMW = 3'd5  // DMA write hit: BEATS RMW beats with the adapter's bytes and strobes
  } burst_op_e;

  typedef enum logic [1:0] {
    WSRC_C    = 2'd0,  // C ingress entry
    WSRC_FILL = 2'd1   // fill-queue entry (fill_rd_*)
  } wsrc_e;

  typedef enum logic [2:0] {
    RDEST_DSLOT = 3'd0,  // GrantData beat
    RDEST_AMO   = 3'd1,  // AtomicAck old value
    RDEST_WB    = 3'd2,  // victim beat to the writeback entry
    RDEST_SCRUB = 3'd3,  // scrub reread: errors only
    RDEST_DMA   = 3'd4,  // DMA read beat to the adapter
    RDEST_MERGE = 3'd5   // old beat of a DMA line merge: errors only, done after the last
  } rdest_e;

  // A data burst started by the op in S2: beat 0 at S2, beat k at S2+k
  typedef struct packed {
    logic valid;
    burst_op_e op;
    set_t set;
    way_t way;
    line_t line;
    client_t client;
    wsrc_e wsrc;
    cin_id_t c_entry;
    fill_id_t fill_id;
    rdest_e rdest;
    dpool_id_t dslot;
    wb_id_t wb_id;
    beat_t amo_beat;  // RMW, SCRUB: the one beat
    logic scrub_log;  // SCRUB from the walk: report what the read finds
    logic amo_double;
    amo_op_e amo_op;
    logic [OFFSET_BITS-1:0] amo_offset;
    logic [AMO_BITS-1:0] amo_operand;
    dma_tag_t dma_tag;
  } burst_t;

  // What a data read returns to at S5 (request cycle + DATA_RD_LAT)
  typedef struct packed {
    logic valid;
    rdest_e rdest;
    dpool_id_t dslot;
    wb_id_t wb_id;
    beat_t beat;
    logic last;
    set_t set;
    way_t way;
    line_t line;
    client_t client;
    logic scrub_log;
    logic amo_double;
    logic [OFFSET_BITS-1:0] amo_offset;
    dma_tag_t dma_tag;
  } rd_tag_t;

  // Per-op reports issued at S2 + BEATS - 1 (with the last data request)
  typedef struct packed {
    logic ack_valid;
    ack_t ack;
    logic done_valid;
    work_done_t done;
  } late_t;

  // Same-line / same-set lock left by an op that passed S2 (ops one and two ahead)
  typedef struct packed {
    logic line_valid;  // the op allocated, parked, probed or took a grant-ack entry
    logic line_waits;  // it only waits (parked or retry): a replay does not queue behind it
    line_t line;
    logic victim_valid;  // a miss's victim line is locked while it is evicted
    line_t victim_line;
    logic filled;  // a FILL pass wrote the line into the array
    logic way_valid;  // a miss holds its victim way for the fill
    set_t set;
    way_t way;
  } ahead_lock_t;

  function automatic logic [SUBBANK_W-1:0] subbank_of_line(input line_t line);
    return subbank_of(set_of(line));
  endfunction

endpackage
