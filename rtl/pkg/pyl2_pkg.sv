// Pyay-L2 shared definitions: build parameters, derived widths, channel encodings,
// inter-unit message structs, address hashes and the register map.
// The build is chosen by defines (PYL2_CLIENTS, ...); pyl2_top checks legality.

package pyl2_pkg;

  // ---------------------------------------------------------------------------
  // Build parameters (set from the make line through defines)
  // ---------------------------------------------------------------------------
`ifndef PYL2_CLIENTS
  `define PYL2_CLIENTS 8
`endif
`ifndef PYL2_BANKS
  `define PYL2_BANKS 4
`endif
`ifndef PYL2_WAYS
  `define PYL2_WAYS 16
`endif
`ifndef PYL2_KIB
  `define PYL2_KIB 2048
`endif
`ifndef PYL2_MSHRS
  `define PYL2_MSHRS 16
`endif
`ifndef PYL2_DATA_BITS
  `define PYL2_DATA_BITS 256
`endif
`ifndef PYL2_ADDR_BITS
  `define PYL2_ADDR_BITS 40
`endif
`ifndef PYL2_SOURCE_BITS
  `define PYL2_SOURCE_BITS 4
`endif
`ifndef PYL2_FORMAL
  `define PYL2_FORMAL 0
`endif

  parameter int unsigned CLIENTS = `PYL2_CLIENTS;
  parameter int unsigned BANKS = `PYL2_BANKS;
  parameter int unsigned WAYS = `PYL2_WAYS;
  parameter int unsigned KIB = `PYL2_KIB;
  parameter int unsigned MSHRS = `PYL2_MSHRS;  // per bank
  parameter int unsigned DATA_BITS = `PYL2_DATA_BITS;
  parameter int unsigned ADDR_BITS = `PYL2_ADDR_BITS;
  parameter int unsigned SOURCE_BITS = `PYL2_SOURCE_BITS;
  parameter bit FORMAL_SIZES = `PYL2_FORMAL;  // admits 2 sets and 2 ways for proofs only

  // Fixed structure sizes
  parameter int unsigned LINE_BYTES = 64;
  parameter int unsigned OFFSET_BITS = 6;
  parameter int unsigned LINE_BITS = LINE_BYTES * 8;
  parameter int unsigned SUBBANKS = 4;  // set-interleaved one-port sub-banks (tag and data)
  parameter int unsigned DPOOL = 4;  // pipe-owned D messages per bank
  parameter int unsigned DLANES = 2;  // beat lanes from a bank's D slots to the fabric
  // Fill-queue lines per bank: one per read in flight, so R beats always have a place
  // (AXI interleaves R bursts; a full queue would block the port behind a first beat),
  // plus four for finished fills that still wait for their FILL pass or D slot
  parameter int unsigned FILLQ = MSHRS + 4;
  parameter int unsigned CINGRESS = 2;  // C data lines buffered per bank
  parameter int unsigned MEM_PORTS = 2;
  parameter int unsigned MEM_ID_BITS = 6;
  parameter int unsigned DMA_DATA_BITS = 128;
  parameter int unsigned DMA_ID_BITS = 4;
  parameter int unsigned APB_ADDR_BITS = 12;
  parameter int unsigned AMO_BITS = 64;
  parameter int unsigned PF_STREAMS = CLIENTS;  // prefetch streams per bank: one per client
  parameter int unsigned PF_DEGREE = 4;  // prefetches kept ahead of a confirmed stream
  parameter int unsigned PF_STRIDE_W = 7;  // signed stride in bank-local lines (one page)

  // ---------------------------------------------------------------------------
  // Derived sizes
  // ---------------------------------------------------------------------------
  function automatic int unsigned max_u(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  function automatic int unsigned width_of(input int unsigned count);  // index width, at least 1
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  parameter int unsigned SETS = (KIB * 1024) / (LINE_BYTES * WAYS * BANKS);  // per bank
  parameter int unsigned BEATS = LINE_BITS / DATA_BITS;
  parameter int unsigned WORDS = DATA_BITS / 64;  // 64-bit SECDED words per beat
  parameter int unsigned ECC_BITS = 8;  // (72,64) check bits per word
  parameter int unsigned BEAT_ECC_BITS = WORDS * ECC_BITS;
  parameter int unsigned STRB_BITS = DATA_BITS / 8;

  parameter int unsigned CLIENT_W = width_of(CLIENTS);
  parameter int unsigned BANK_BITS = (BANKS > 1) ? $clog2(
      BANKS
  ) : 0;  // address bits taken by the hash
  parameter int unsigned BANK_W = width_of(BANKS);  // signal width of a bank index
  parameter int unsigned WAY_W = width_of(WAYS);
  parameter int unsigned SET_W = width_of(SETS);
  parameter int unsigned SUBBANK_W = width_of(SUBBANKS);
  parameter int unsigned BEAT_W = width_of(BEATS);
  parameter int unsigned LINE_W = ADDR_BITS - OFFSET_BITS;  // line address
  parameter int unsigned IDX_W = LINE_W - BANK_BITS;  // bank-local line index
  parameter int unsigned TAG_W = IDX_W - $clog2(SETS);
  parameter int unsigned MSHR_ID_W = width_of(MSHRS);
  parameter int unsigned GACK_ENTRIES = MSHRS;  // grant-ack entries per bank
  parameter int unsigned GACK_ID_W = width_of(GACK_ENTRIES);
  parameter int unsigned GACK_CNT_W = $clog2(GACK_ENTRIES + 1);  // a count of free entries
  parameter int unsigned WB_ENTRIES = MSHRS;  // writeback-buffer lines per bank
  parameter int unsigned WB_ID_W = width_of(WB_ENTRIES);
  parameter int unsigned FILLQ_ID_W = width_of(FILLQ);
  parameter int unsigned DSLOTS = DPOOL + FILLQ;  // D messages a bank exposes to the fabric
  parameter int unsigned DSLOT_W = width_of(DSLOTS);
  parameter int unsigned SINK_W = BANK_BITS + GACK_ID_W;  // sink = {bank, grant-ack entry}
  parameter int unsigned WAYS_P2 = 1 << $clog2(WAYS);  // PLRU tree leaves
  parameter int unsigned PLRU_W = WAYS_P2 - 1;
  parameter int unsigned MEM_TAG_W = max_u(MSHR_ID_W, WB_ID_W) + 1;  // {is_dma, entry}
  parameter int unsigned ACAND = CLIENTS + 1;  // A candidates per bank: clients and the I/O port
  parameter int unsigned DMA_TAG_W = 5;  // I/O adapter line-operation handle
  parameter int unsigned DATA_RD_LAT = 3;  // data request (S2) to registered corrected beat (S5)
  parameter int unsigned RMW_LAT = 4;  // cycles from an RMW's read request to its write request

  // ---------------------------------------------------------------------------
  // Legality of the build (pyl2_top stops elaboration with these messages)
  // ---------------------------------------------------------------------------
  function automatic bit is_pow2(input int unsigned value);
    return (value != 0) && ((value & (value - 1)) == 0);
  endfunction

  parameter bit CLIENTS_OK = (CLIENTS >= 1) && (CLIENTS <= 16);
  parameter bit BANKS_OK = (BANKS == 1) || (BANKS == 2) || (BANKS == 4) || (BANKS == 8);
  parameter bit WAYS_OK = FORMAL_SIZES ? (WAYS >= 2 && WAYS <= 16) : (WAYS >= 4 && WAYS <= 16);
  parameter bit KIB_OK = FORMAL_SIZES || ((KIB >= 128) && (KIB <= 8192));
  parameter bit MSHRS_OK = FORMAL_SIZES ? (MSHRS >= 2 && MSHRS <= 32) : (MSHRS >= 4 && MSHRS <= 32);
  parameter bit DATA_BITS_OK = (DATA_BITS == 128) || (DATA_BITS == 256);
  parameter bit ADDR_BITS_OK = (ADDR_BITS >= 32) && (ADDR_BITS <= 56);
  parameter bit SOURCE_BITS_OK = (SOURCE_BITS >= 1) && (SOURCE_BITS <= 6);
  parameter bit SETS_EXACT = (SETS * LINE_BYTES * WAYS * BANKS) == (KIB * 1024);
  parameter bit SETS_OK = SETS_EXACT && is_pow2(
      SETS
  ) && (FORMAL_SIZES ? (SETS >= 2 && SETS <= 32768) : (SETS >= 16 && SETS <= 32768));

  // ---------------------------------------------------------------------------
  // Client channel encodings (doc/interface.rst, client protocol)
  // ---------------------------------------------------------------------------
  parameter int unsigned A_OPCODE_W = 3;
  parameter int unsigned A_PARAM_W = 4;
  parameter int unsigned A_SIZE_W = 2;
  parameter int unsigned B_OPCODE_W = 2;
  parameter int unsigned C_OPCODE_W = 2;
  parameter int unsigned C_PARAM_W = 2;
  parameter int unsigned D_OPCODE_W = 2;
  parameter int unsigned D_PARAM_W = 2;

  typedef enum logic [A_OPCODE_W-1:0] {
    A_ACQUIRE_S = 3'd0,  // read: grant S or E
    A_ACQUIRE_M = 3'd1,  // write: grant M; param says fromI or fromS
    A_ATOMIC    = 3'd2   // far AMO: param = amo_op_e, size 2 (.W) or 3 (.D)
  } a_opcode_e;

  typedef enum logic [A_PARAM_W-1:0] {
    GROW_FROM_I = 4'd0,
    GROW_FROM_S = 4'd1
  } grow_e;

  typedef enum logic [A_PARAM_W-1:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_AND  = 4'd2,
    AMO_OR   = 4'd3,
    AMO_XOR  = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_op_e;

  parameter logic [A_SIZE_W-1:0] AMO_SIZE_W = 2'd2;
  parameter logic [A_SIZE_W-1:0] AMO_SIZE_D = 2'd3;

  typedef enum logic [B_OPCODE_W-1:0] {
    B_PROBE_S = 2'd0,  // downgrade to Shared (owner writes back dirty data)
    B_PROBE_I = 2'd1   // invalidate
  } b_opcode_e;

  typedef enum logic [C_OPCODE_W-1:0] {
    C_PROBE_ACK      = 2'd0,  // param = state held before the probe
    C_PROBE_ACK_DATA = 2'd1,  // dirty data, BEATS beats
    C_RELEASE        = 2'd2,  // clean voluntary release; param = state released
    C_RELEASE_DATA   = 2'd3   // dirty voluntary release, BEATS beats
  } c_opcode_e;

  typedef enum logic [D_OPCODE_W-1:0] {
    D_GRANT_DATA  = 2'd0,  // BEATS beats; param = cap
    D_GRANT       = 2'd1,  // upgrade without data; one beat
    D_RELEASE_ACK = 2'd2,  // one beat
    D_ATOMIC_ACK  = 2'd3   // one beat, old value in data[63:0]
  } d_opcode_e;

  // Client states; also the C param (state held) and the D param (cap)
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  // ---------------------------------------------------------------------------
  // Address hashes (architecture: address split)
  // line = addr[ADDR_BITS-1:6]; idx = line >> BANK_BITS; set = idx[SET_W-1:0]
  // bank = line[BANK_BITS-1:0] ^ fold(idx); memory port = ^idx
  // ---------------------------------------------------------------------------
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [CLIENT_W-1:0] client_t;
  typedef logic [CLIENTS-1:0] client_mask_t;
  typedef logic [WAYS-1:0] way_mask_t;
  typedef logic [SOURCE_BITS-1:0] source_t;
  typedef logic [SINK_W-1:0] sink_t;
  typedef logic [MSHR_ID_W-1:0] mshr_id_t;
  typedef logic [GACK_ID_W-1:0] gack_id_t;
  typedef logic [WB_ID_W-1:0] wb_id_t;
  typedef logic [FILLQ_ID_W-1:0] fill_id_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [DATA_BITS-1:0] beat_data_t;
  typedef logic [WORDS-1:0] word_mask_t;
  typedef logic [STRB_BITS-1:0] beat_strb_t;

  function automatic idx_t idx_of(input line_t line);
    return idx_t'(line >> BANK_BITS);
  endfunction

  function automatic set_t set_of(input line_t line);
    idx_t idx = idx_of(line);
    return set_t'(idx);
  endfunction

  function automatic tag_t tag_of(input line_t line);
    idx_t idx = idx_of(line);
    return tag_t'(idx >> $clog2(SETS));
  endfunction

  // XOR fold of idx in BANK_BITS-wide groups
  function automatic bank_t bank_fold(input idx_t idx);
    bank_t fold = '0;
    if (BANK_BITS > 0) begin
      for (int unsigned i = 0; i < IDX_W; i++) begin
        fold[i%BANK_BITS] = fold[i%BANK_BITS] ^ idx[i];
      end
    end
    return fold;
  endfunction

  function automatic bank_t bank_of(input line_t line);
    if (BANK_BITS == 0) return '0;
    return bank_t'(line) ^ bank_fold(idx_of(line));
  endfunction

  // Inverse of the split: the full line address from a bank and its local index
  function automatic line_t line_of(input bank_t bank, input idx_t idx);
    bank_t low = bank ^ bank_fold(idx);
    if (BANK_BITS == 0) return line_t'(idx);
    return (line_t'(idx) << BANK_BITS) | line_t'(low);
  endfunction

  function automatic line_t line_of_tag(input bank_t bank, input tag_t tag, input set_t set);
    return line_of(bank, idx_t'({tag, set}));
  endfunction

  function automatic logic mem_port_of(input line_t line);
    return ^idx_of(line);
  endfunction

  function automatic logic [SUBBANK_W-1:0] subbank_of(input set_t set);
    return SUBBANK_W'(set);
  endfunction

  // ---------------------------------------------------------------------------
  // Bank requests: what S0 takes from the fabric's A candidates, the I/O port,
  // the CMO engine and the prefetcher. One MSHR is reserved when S0 takes one.
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    REQ_ACQUIRE_S = 4'd0,
    REQ_ACQUIRE_M = 4'd1,
    REQ_ATOMIC    = 4'd2,
    REQ_BAD       = 4'd3,  // malformed A: answered denied, nothing else changes
    REQ_DMA_READ  = 4'd4,
    REQ_DMA_WRITE = 4'd5,
    REQ_CMO_CLEAN = 4'd6,
    REQ_CMO_INVAL = 4'd7,
    REQ_CMO_FLUSH = 4'd8,
    REQ_PREFETCH  = 4'd9
  } req_kind_e;

  typedef struct packed {
    req_kind_e kind;
    client_t client;
    source_t source;
    line_t line;
    logic from_s;  // AcquireM param fromS
    a_opcode_e bad_opcode;  // REQ_BAD: the opcode to answer (Atomic gets AtomicAck denied)
    amo_op_e amo_op;
    logic amo_double;  // .D
    logic [OFFSET_BITS-1:0] offset;  // byte offset in the line (AMO, DMA)
    logic [AMO_BITS-1:0] operand;
    logic [DMA_TAG_W-1:0] dma_tag;  // I/O adapter handle (data, strobes, response)
    logic cmo_by_way;  // CMO by set/way: line carries the set, way below
    logic cmo_row;  // with cmo_by_way: walk row op, answered OUT_ROW with the ways to visit
    way_t way;
  } req_t;

  // Walk row answer to the CMO engine: the ways of the set that get a set/way operation
  typedef struct packed {
    set_t set;
    way_mask_t ways;
  } cmo_row_t;

  // ---------------------------------------------------------------------------
  // Fabric <-> bank channel payloads
  // ---------------------------------------------------------------------------
  typedef struct packed {
    c_opcode_e opcode;
    mesi_e param;
    client_t client;
    line_t line;
  } c_hdr_t;

  typedef struct packed {
    b_opcode_e opcode;
    line_t line;
    client_mask_t targets;  // multicast: one B to each target client
  } b_msg_t;

  typedef struct packed {
    d_opcode_e opcode;
    mesi_e param;
    client_t client;
    source_t source;
    sink_t sink;
    logic denied;
  } d_hdr_t;

  function automatic int unsigned d_beats(input d_opcode_e opcode);
    return (opcode == D_GRANT_DATA) ? BEATS : 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tag/directory row
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    L2_INVALID = 2'd0,
    L2_CLEAN   = 2'd1,
    L2_DIRTY   = 2'd2
  } l2_state_e;

  typedef struct packed {
    tag_t tag;
    l2_state_e state;
    logic owned;  // one client holds E or M; sharers has one bit
    client_mask_t sharers;
    logic prefetched;  // filled by a prefetch, no demand hit yet (PF_USEFUL)
  } dir_entry_t;

  typedef struct packed {
    dir_entry_t [WAYS-1:0] ways;
    logic [PLRU_W-1:0] plru;
  } tag_row_t;

  // Data-array request kinds (pyl2_data_if)
  typedef enum logic [1:0] {
    DATA_READ  = 2'd0,
    DATA_WRITE = 2'd1,
    DATA_RMW   = 2'd2,
    DATA_SCRUB = 2'd3   // RMW slots: rewrite the corrected word only if it had a single-bit error
                        // and no other write of that beat came in between
  } data_op_e;

  // ---------------------------------------------------------------------------
  // Pipe <-> MSHR unit (see pyl2_pipe_mshr_if for the timing of each group)
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    OUT_DONE      = 4'd0,   // answered from the pipe: the MSHR frees
    OUT_PARK      = 4'd1,   // line locked: wait behind its holders, replay when woken
    OUT_PARK_SET  = 4'd2,   // every candidate way is locked: wait on the set
    OUT_MISS      = 4'd3,   // AR now; evict the victim; fill queue grants
    OUT_PROBE     = 4'd4,   // probe the mask, then replay
    OUT_RETRY     = 4'd5,   // resource short (grant-ack entry): replay when one frees
    OUT_RELINE    = 4'd6,   // CMO by set/way found a valid way: replay by address on line
    OUT_CMO_WB    = 4'd7,   // CMO: VICTIM pass of the Dirty line in way (kept Clean for clean)
    OUT_DMA_WRITE = 4'd8,   // DMA write miss: memory write with the DMA strobes; hold until B
    OUT_DMA_ERR   = 4'd9,   // DMA op answered SLVERR (tag parity): the MSHR sends the done
    OUT_PARK_WAY  = 4'd10,  // CMO by set/way: its way is held; wait on the set, not as a waiter
    OUT_JOIN      = 4'd11,  // AcquireS secondary of an AcquireS miss: both granted S from its fill
    OUT_ADOPT     = 4'd12,  // demand meeting a prefetch's miss: becomes its requester, MSHR frees
    OUT_ROW       = 4'd13   // walk row op: ways needing an operation and held ways to the engine
  } outcome_e;

  typedef struct packed {
    mshr_id_t mshr;
    outcome_e kind;
    line_t line;  // the request line
    way_t way;  // hit way, or the victim way of a miss
    b_opcode_e probe_op;  // OUT_PROBE, and ProbeI for a miss's victim
    client_mask_t probe_mask;  // OUT_PROBE targets, or the victim's sharers on OUT_MISS
    logic victim_valid;  // OUT_MISS: victim needs probes and an eviction pass
    line_t victim_line;
    mesi_e grant_cap;  // OUT_MISS: cap of the fill's GrantData
    logic wb_hit;  // OUT_MISS: line is in the writeback buffer; fill from there, no AR
                   // OUT_DMA_WRITE: the memory write waits until that entry frees
    wb_id_t wb_id;
    mshr_id_t lead;  // OUT_JOIN, OUT_ADOPT: the MSHR of the miss merged into
    way_mask_t claim_ways;  // OUT_PARK_SET: the ways the request may take (its partition);
                            // a set/way operation's park: its way. Kept from other ops
    logic claim_blocked;  // OUT_PARK_SET: a way was free but claimed, or a hit's way is claimed
  } outcome_t;

  typedef enum logic [2:0] {
    WORK_REPLAY = 3'd0,  // re-run an MSHR's request (after wakeup, probes or a retry)
    WORK_VICTIM = 3'd1,  // read a probed victim into a writeback entry if Dirty; clear its way
    WORK_FILL   = 3'd2   // write a fill-queue line and its directory entry into the victim way
  } work_kind_e;

  typedef struct packed {
    work_kind_e kind;
    mshr_id_t mshr;  // REPLAY, VICTIM
    req_t req;  // REPLAY
    line_t line;  // VICTIM: victim line; FILL: filled line
    way_t way;  // VICTIM, FILL
    wb_id_t wb_id;  // VICTIM: entry reserved for dirty data
    fill_id_t fill_id;  // FILL
    dir_entry_t fill_dir;  // FILL: the new entry (tag, state, owned, sharers)
    logic missed;  // REPLAY: the request fetched its line and counted as a miss
  } work_t;

  typedef struct packed {
    work_kind_e kind;
    mshr_id_t mshr;
    fill_id_t fill_id;
    wb_id_t wb_id;
    logic wb_used;  // VICTIM: the line was Dirty and went to the writeback entry
  } work_done_t;

  typedef enum logic [1:0] {
    ACK_PROBE        = 2'd0,  // ProbeAck(Data) matched to the MSHR that probed the line
    ACK_RELEASE      = 2'd1,  // Release(Data) absorbed into a locked line in the array
    ACK_RELEASE_FILL = 2'd2   // Release(Data) merged into a live fill entry
  } ack_kind_e;

  typedef struct packed {
    ack_kind_e kind;
    mshr_id_t mshr;
    fill_id_t fill_id;
    client_t client;
    logic dirty;
    mesi_e param;
  } ack_t;

  typedef struct packed {
    logic line_locked;  // the op must wait behind an older holder or waiter
    way_mask_t set_locked_ways;  // ways of the set held by a lock holder
    logic probe_match;  // an MSHR holds the line (request or victim) with probes out
    mshr_id_t probe_mshr;
    b_opcode_e probe_op;  // the opcode of the probes that MSHR sent
    logic fill_match;  // a live fill entry holds the line
    fill_id_t fill_id;
    client_mask_t fill_holders;  // fill_match: that entry's directory image (sharers)
    logic wb_match;  // the line waits in the writeback buffer
    wb_id_t wb_id;
    logic lead_match;  // the line's holder is a mergeable miss (AcquireS or prefetch, no R beat yet)
    mshr_id_t lead_mshr;
    logic line_waiters;  // some other MSHR waits on the line (no join then)
    way_mask_t claimed_ways;  // ways kept for set waiters ahead and parked set/way operations
  } cam_result_t;

  typedef struct packed {
    line_t line;
    way_t way;
    client_t client;
  } gack_entry_t;

  // DMA line operations at the bank (pyl2_dma_if)
  typedef logic [DMA_TAG_W-1:0] dma_tag_t;

  typedef struct packed {
    dma_tag_t tag;
    beat_t beat;
  } dma_lookup_t;  // write bytes of one beat of a tag

  typedef struct packed {
    dma_tag_t tag;
    beat_t beat;
    beat_data_t data;
    word_mask_t error;
  } dma_beat_t;  // read beat to the adapter

  typedef struct packed {
    dma_tag_t tag;
    logic error;
  } dma_done_t;

  // ---------------------------------------------------------------------------
  // Configuration, events and errors
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CLIENTS-1:0][WAYS-1:0] part_mask;  // per-client victim ways (bits >= WAYS dropped)
    logic pf_enable;
    logic [5:0] pf_threshold;  // a prefetch needs more free MSHRs than this
    logic scrub_enable;
    logic [15:0] scrub_interval;  // forced scrub slot after max(this, SCRUB_MIN) cycles without one
    logic [BANKS-1:0] inject_arm;  // ERR_INJECT: flip bits in this bank's next data-array beat write
    logic inject_double;  // two data bits instead of one
    logic inject_tag;  // flip WAY's parity in the next tag-row write instead of a data beat
    logic [3:0] inject_way;  // way of a tag injection (>= WAYS: nothing flips)
  } cfg_t;

  // Bank events of one cycle; PROBES, B messages, is counted at the client B ports
  typedef struct packed {
    logic hit;
    logic miss;
    logic writeback;
    logic pf_issued;
    logic pf_useful;
    logic dma_read;
    logic dma_write;
  } evt_t;

  typedef enum logic [3:0] {
    ERR_DATA_CE    = 4'd1,  // single-bit data error, corrected
    ERR_DATA_UE    = 4'd2,  // double-bit or poisoned data sent corrupt
    ERR_TAG_PARITY = 4'd3,
    ERR_MEM_READ   = 4'd4,  // RRESP error on a fill or DMA read
    ERR_MEM_WRITE  = 4'd5,  // BRESP error: written data lost
    ERR_PROTOCOL   = 4'd6,  // client or I/O port broke the protocol
    ERR_POISON_IN  = 4'd7   // RUSER or C corrupt flag stored as poison
  } err_kind_e;

  typedef struct packed {
    logic valid;
    err_kind_e kind;
    client_t client;
    set_t set;
    way_t way;
    line_t line;
  } err_rpt_t;

  // Every error source reports straight to the logs, so errors in one cycle are all counted
  parameter int unsigned PIPE_ERR_SRCS = 3;  // decision, data read, poison in
  parameter int unsigned MSHR_ERR_SRCS = 4 + MEM_PORTS;  // E, probe ack, fill per lane, writeback,
                                                         // DMA write miss
  parameter int unsigned BANK_ERR_SRCS = PIPE_ERR_SRCS + MSHR_ERR_SRCS;

  function automatic bit err_correctable(input err_kind_e kind);
    return kind == ERR_DATA_CE;
  endfunction

  // ---------------------------------------------------------------------------
  // APB register map (byte offsets; doc/interface.rst has the fields)
  // ---------------------------------------------------------------------------
  parameter logic [APB_ADDR_BITS-1:0] CSR_ID = 12'h000;  // RO 0x50594C32
  parameter logic [APB_ADDR_BITS-1:0] CSR_VERSION = 12'h004;  // RO
  parameter logic [APB_ADDR_BITS-1:0] CSR_CONFIG0 = 12'h008;  // RO clients, banks, ways
  parameter logic [APB_ADDR_BITS-1:0] CSR_CONFIG1 = 12'h00C;  // RO KiB, MSHRs, data bits
  parameter logic [APB_ADDR_BITS-1:0] CSR_CTRL = 12'h010;  // RW enables
  parameter logic [APB_ADDR_BITS-1:0] CSR_PF_THRESHOLD = 12'h014;
  parameter logic [APB_ADDR_BITS-1:0] CSR_SCRUB_INTERVAL = 12'h018;
  parameter logic [APB_ADDR_BITS-1:0] CSR_IRQ_STATUS = 12'h020;  // W1C
  parameter logic [APB_ADDR_BITS-1:0] CSR_IRQ_ENABLE = 12'h024;
  parameter logic [APB_ADDR_BITS-1:0] CSR_CMO_CMD = 12'h040;
  parameter logic [APB_ADDR_BITS-1:0] CSR_CMO_ADDR_LO = 12'h044;
  parameter logic [APB_ADDR_BITS-1:0] CSR_CMO_ADDR_HI = 12'h048;
  parameter logic [APB_ADDR_BITS-1:0] CSR_CMO_SETWAY = 12'h04C;
  parameter logic [APB_ADDR_BITS-1:0] CSR_CMO_STATUS = 12'h050;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_CE_INFO = 12'h080;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_CE_SET = 12'h084;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_CE_ADDR_LO = 12'h088;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_CE_ADDR_HI = 12'h08C;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_CE_COUNT = 12'h090;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_UE_INFO = 12'h0A0;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_UE_SET = 12'h0A4;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_UE_ADDR_LO = 12'h0A8;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_UE_ADDR_HI = 12'h0AC;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_UE_COUNT = 12'h0B0;
  parameter logic [APB_ADDR_BITS-1:0] CSR_ERR_INJECT = 12'h0C0;  // RW, ARM self-clears
  parameter logic [APB_ADDR_BITS-1:0] CSR_PART_MASK_BASE = 12'h100;  // + 4 * client
  parameter logic [APB_ADDR_BITS-1:0] CSR_COUNTER_BASE = 12'h200;  // + 4 * counter index
  parameter int unsigned CSR_COUNTERS = 8;  // HITS .. DMA_WRITES, interface specification order
  parameter logic [31:0] CSR_ID_VALUE = 32'h5059_4C32;  // "PYL2"
  parameter logic [31:0] CSR_VERSION_VALUE = 32'h0001_0000;

  // CMO_CMD fields
  typedef enum logic [1:0] {
    CMO_OP_CLEAN = 2'd0,
    CMO_OP_INVAL = 2'd1,
    CMO_OP_FLUSH = 2'd2
  } cmo_op_e;

  typedef enum logic [1:0] {
    CMO_SCOPE_ADDR   = 2'd0,
    CMO_SCOPE_SETWAY = 2'd1,
    CMO_SCOPE_ALL    = 2'd2
  } cmo_scope_e;

  typedef struct packed {
    logic [1:0] op;  // cmo_op_e, 3 reserved
    logic [1:0] scope;  // cmo_scope_e, 3 reserved
    line_t line;  // by address
    bank_t bank;  // by set/way
    set_t set;
    logic [3:0] way;  // as written; WAY >= WAYS is an error
  } cmo_cmd_t;

  function automatic logic is_cmo(input req_kind_e kind);
    return (kind == REQ_CMO_CLEAN) || (kind == REQ_CMO_INVAL) || (kind == REQ_CMO_FLUSH);
  endfunction

endpackage
