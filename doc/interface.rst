Pyay-L2 interface specification
===============================

What is seen at the ports of ``pyl2_top`` and in its registers. Encodings and
offsets are those of ``pyl2_pkg``; this page gives their meaning. The
microarchitecture is in the architecture page; parts not built yet are listed
in the known-issues page.

.. contents::
   :local:
   :depth: 1


1. Build parameters
-------------------

A build is chosen at elaboration by defines ``PYL2_<NAME>``. The make line
sets them by name (``make test CLIENTS=2 BANKS=1 WAYS=4 KIB=128 MSHRS=4``);
keys not given take the default build's values; with no key, ``lint``,
``elab`` and ``test`` run all seven test builds, each with ``ADDR_BITS=40``
and ``SOURCE_BITS=4``; ``lint`` and ``test`` also run the two size builds
(``sets16``, ``sets32k``: sets per bank, ADDR_BITS and SOURCE_BITS at their
limits), ``test`` with a short subset.

=============  ==============  =======  =====================================
parameter      legal           default  meaning
=============  ==============  =======  =====================================
CLIENTS        1..16           8        client ports
BANKS          1, 2, 4, 8      4        address-sliced banks
WAYS           4..16           16       ways per set; any value in range
KIB            128..8192       2048     total capacity in KiB
MSHRS          4..32           16       MSHRs per bank
DATA_BITS      128, 256        256      client C/D data, memory data
ADDR_BITS      32..56          40       physical byte address
SOURCE_BITS    1..6            4        A source width per client
=============  ==============  =======  =====================================

``SETS = KIB*1024 / (64*WAYS*BANKS)`` per bank must be exact and a power of
two in 16..32768. ``PYL2_FORMAL=1`` (proofs only) also admits 2 ways, 2 MSHRs,
any KIB and 2 sets.

An illegal build stops elaboration with ``$fatal`` and one of these messages:

==================  =================================================================================
check               message
==================  =================================================================================
CLIENTS             ``pyl2: CLIENTS=<n> is outside 1..16``
BANKS               ``pyl2: BANKS=<n> must be 1, 2, 4 or 8``
WAYS                ``pyl2: WAYS=<n> is outside 4..16``
KIB                 ``pyl2: KIB=<n> is outside 128..8192``
MSHRS               ``pyl2: MSHRS=<n> is outside 4..32``
DATA_BITS           ``pyl2: DATA_BITS=<n> must be 128 or 256``
ADDR_BITS           ``pyl2: ADDR_BITS=<n> is outside 32..56``
SOURCE_BITS         ``pyl2: SOURCE_BITS=<n> is outside 1..6``
SETS                ``pyl2: KIB=<k> WAYS=<w> BANKS=<b> give <s> sets per bank; need a power of two in 16..32768``
==================  =================================================================================

(``<s>`` is the integer quotient.)

Derived values:

=============  ====================================  =========  ==========================
name           value                                 default    note
=============  ====================================  =========  ==========================
line           64 bytes                              64         fixed
BEATS          512 / DATA_BITS                       2          beats per line message
STRB_BITS      DATA_BITS / 8                         32         memory WSTRB width
BANK_BITS      log2(BANKS), 0 for one bank           2 
SET_W          log2(SETS)                            9          SETS = 512
LINE_W         ADDR_BITS - 6                         34         line address
IDX_W          LINE_W - BANK_BITS                    32         bank-local index
TAG_W          IDX_W - SET_W                         23
GACK_ID_W      ceil(log2(MSHRS)), at least 1         4          grant-ack entries = MSHRS
SINK_W         BANK_BITS + GACK_ID_W                 6          D sink, E sink
DMA data       128 bits, 16 strobes, 4-bit IDs       --         fixed
memory IDs     6 bits per port                       --         fixed
APB            12-bit byte address, 32-bit data      --         fixed
=============  ====================================  =========  ==========================

The seven test builds (``make test`` runs them all; ``ADDR_BITS=40``,
``SOURCE_BITS=4`` in each):

=======  =======  =====  ====  ====  =====  =========  ====  ======
build    CLIENTS  BANKS  WAYS  KIB   MSHRS  DATA_BITS  SETS  SINK_W
=======  =======  =====  ====  ====  =====  =========  ====  ======
default  8        4      16    2048  16     256        512   6
min      2        1      4     128   4      256        512   2
max      16       8      16    8192  32     256        1024  8
pnr      4        1      8     256   8      128        512   3
odd      3        2      12    768   6      128        512   4
solo     1        8      4     128   32     256        64    8
crowd    16       1      16    128   8      128        128   3
=======  =======  =====  ====  ====  =====  =========  ====  ======


2. Address split and hashes
---------------------------

::

   addr[ADDR_BITS-1:0]
   +-------------------------------------------+--------+
   |           line = addr[ADDR_BITS-1:6]      | offset |
   +-------------------------------+-----------+--------+
   | idx = line >> BANK_BITS       | line[BANK_BITS-1:0]
   +---------------+---------------+
   | tag           | set           |   set = idx[SET_W-1:0], tag = idx >> SET_W
   +---------------+---------------+

   fold(idx)[j] = XOR of idx[i] over all i with i mod BANK_BITS = j
   bank         = line[BANK_BITS-1:0] ^ fold(idx)         (0 when BANKS = 1)
   memory port  = XOR of all bits of idx                   (mem_port_of)

The address is recovered from {tag, set, bank}: ``line[BANK_BITS-1:0] = bank ^
fold({tag, set})``. Each aligned group of ``BANKS`` consecutive lines has one
``idx`` and covers every bank once, so the lines of one bank have consecutive
``idx``.

Worked example, default build (BANK_BITS 2, SET_W 9), address
``0x12_3456_7890``:

==============  ===================================================
line            ``0x12_3456_7890 >> 6 = 0x48D1_59E2``
idx             ``0x48D1_59E2 >> 2 = 0x1234_5678``
set             ``0x078``
tag             ``0x09_1A2B``
fold(idx)       even bits XOR = 0, odd bits XOR = 1: ``2'b10``
bank            ``line[1:0] ^ fold = 2'b10 ^ 2'b10 = 0``
memory port     13 ones in idx: port 1
==============  ===================================================

The next lines ``0x48D1_59E3 .. 0x48D1_59E7`` go to banks 1, 3, 2, 1, 0 and
ports 1, 0, 0, 0, 0.


3. Client ports
---------------

Each client has five channels, packed arrays indexed by client
(``client_<ch>_<signal>``). Every channel is valid/ready: a beat moves when
both are high; valid, once high, stays high with its payload until the beat
moves. Channels are independent; there is no ordering between them except as
stated below.

3.1 Signals
~~~~~~~~~~~

===  =====  ===========  ===========  ============================================
ch   dir    signal       width        meaning
===  =====  ===========  ===========  ============================================
A    in     opcode       3            ``a_opcode_e``
A    in     param        4            AcquireM: ``grow_e``; Atomic: ``amo_op_e``
A    in     size         2            Atomic only: 2 = .W, 3 = .D
A    in     source       SOURCE_BITS  request ID, returned on D
A    in     address      ADDR_BITS    byte address (Acquire: bits [5:0] ignored)
A    in     data         64           Atomic operand
B    out    opcode       2            ``b_opcode_e``
B    out    address      ADDR_BITS    line address, bits [5:0] zero
C    in     opcode       2            ``c_opcode_e``
C    in     param        2            ``mesi_e``: state before the probe / state released
C    in     address      ADDR_BITS    bits [5:0] ignored
C    in     data         DATA_BITS    one beat of a data message
C    in     corrupt      1            this beat is poisoned
D    out    opcode       2            ``d_opcode_e``
D    out    param        2            ``mesi_e``: cap of a grant, else 0
D    out    source       SOURCE_BITS  source of the A being answered
D    out    sink         SINK_W       grant-ack handle {bank, entry}
D    out    denied       1            request refused, nothing changed
D    out    corrupt      1            this beat's data is not trustworthy
D    out    data         DATA_BITS    one beat
E    in     sink         SINK_W       sink of the Grant/GrantData being acknowledged
===  =====  ===========  ===========  ============================================

3.2 Messages
~~~~~~~~~~~~

==========  ==  ====  =====================  ======  ===  ==========================================
message     ch  code  param                  beats   E    notes
==========  ==  ====  =====================  ======  ===  ==========================================
AcquireS    A   0     ignored                1       --   read; answered GrantData S or E
AcquireM    A   1     0 fromI, 1 fromS       1       --   write; answered GrantData M or Grant M
Atomic      A   2     ``amo_op_e`` 0..8      1       --   far AMO; answered AtomicAck
(reserved)  A   3..7  --                     1       --   answered Grant denied
ProbeS      B   0     --                     1       --   downgrade to S
ProbeI      B   1     --                     1       --   invalidate
ProbeAck    C   0     I, S or E held         1       --   no data
ProbeAckDa  C   1     M                      BEATS   --   dirty line
Release     C   2     S or E released        1       --   clean voluntary release
ReleaseDat  C   3     M                      BEATS   --   dirty voluntary release
GrantData   D   0     cap S=1, E=2, M=3      BEATS   yes  line data
Grant       D   1     M=3                    1       yes  upgrade from S, data unused
ReleaseAck  D   2     0                      1       --   sink = {bank of the line, 0}
AtomicAck   D   3     0                      1       --   old value
GrantAck    E   --    --                     1       --   sink of the grant
==========  ==  ====  =====================  ======  ===  ==========================================

(ProbeAckDa = ProbeAckData, ReleaseDat = ReleaseData.) "E yes" means the
client sends one GrantAck after the last beat. A denied message never needs E.

Beats. Beat ``i`` of a data message carries line bytes ``i*DATA_BITS/8`` and
up, byte 0 in ``data[7:0]``. The beats of one message are contiguous on the
channel (no other message between them) but ``valid`` may drop between beats;
a fill's GrantData may start before the line has arrived from memory. There
is no last signal: the opcode gives the beat count. C header fields are the
same on every beat of a message. D ``denied`` is the same on every beat;
``corrupt`` is per beat and is 0 on dataless messages.

Source and sink.

- A client gives each outstanding A a source unused by its other outstanding
  A messages (at most 2^SOURCE_BITS outstanding); a source is free again once
  its D message has passed its last beat.
- Every A gets exactly one D: Grant or GrantData (acquires, reserved opcodes),
  AtomicAck (Atomic), possibly denied, with the A's source.
- Grant and GrantData carry ``sink = {bank, grant-ack entry}``; the client
  returns it once on E. AtomicAck and denied answers carry sink 0.
- ReleaseAck has no source (C has none). Its sink holds ``{bank, 0}``, and
  ReleaseAcks from one bank to one client come in the order of that client's
  Releases to that bank, so a client matches them per bank in FIFO order.

3.3 Atomic
~~~~~~~~~~

================  =============================================================
param             ``amo_op_e``: 0 SWAP, 1 ADD, 2 AND, 3 OR, 4 XOR, 5 MIN, 6 MAX,
                  7 MINU, 8 MAXU
operand           .W: ``data[31:0]`` (``data[63:32]`` ignored); .D: ``data[63:0]``
address           byte address of the operand; .W: ``addr[1:0] = 0``; .D: ``addr[2:0] = 0``
operation         RISC-V AMO on the little-endian word at the address; MIN/MAX signed,
                  MINU/MAXU unsigned, ADD wraps, all at the operand width
AtomicAck data    .D: old value in ``data[63:0]``; .W: old value zero-extended,
                  ``data[31:0]`` = old word, ``data[63:32] = 0``; the rest of the beat 0
line afterwards   L2 Dirty, no L1 holder (every copy, the requester's too, is
                  recalled with ProbeI before the operation)
poisoned word     AtomicAck ``corrupt = 1``, data meaningless; the word stays poisoned
illegal           param > 8, size not 2 or 3, or misaligned: AtomicAck ``denied = 1``,
                  no probe, no change, protocol error logged
================  =============================================================

3.4 Rules
~~~~~~~~~

Client rules (a client that breaks one gets undefined coherence; the L2
detects the cases of section 8):

C1. At most one outstanding A per line per client; a released line counts as
    outstanding until its ReleaseAck (no A for it before).
C2. It always accepts D: space for the answer is reserved when it sends A or a
    Release. ``d_ready`` may be low only for reasons that depend on nothing
    the L2 does.
C3. It answers every probe, also while its own acquire, atomic or release of
    that line is outstanding. ``b_ready`` may wait only on its own C channel.
C4. After a Release it treats the line as Invalid: a probe meeting it is
    answered ProbeAck with param I.
C5. It keeps a line it is upgrading (AcquireM fromS outstanding) until the
    grant: no silent drop, no Release. A probe may still take it (C3).
C6. It sends E once, after the last beat of every Grant and GrantData that is
    not denied, with the sink received.
C7. C data beats carry ``corrupt`` for poisoned data it holds, so poison
    survives a writeback.
C8. Clean lines (S, E) may be dropped silently; E to M is silent. M data
    leaves only by ProbeAckData or ReleaseData.
C9. Once a C data message has started, its next beats wait on nothing the
    L2 does.

L2 (home) rules:

H1. C and E are always sunk. ``c_ready``/``e_ready`` may be low while the
    fabric takes another client's message to the same bank; ``c_ready`` also
    while a Release(Data) at the head of the bank's C waits for a D-pool slot
    for its ReleaseAck (the D pool: four D messages per bank that the pipe
    answers itself, hits, ReleaseAcks and AtomicAcks, shared by all clients),
    and the bank's C messages behind it (other clients' ProbeAcks included)
    wait with it. They never wait on A, B or memory.
H2. No probe goes to client X for line L while X has a grant of L not yet
    acknowledged by E. At most one probe per line is outstanding to a client.
H3. A bank accepts an A only with an MSHR reserved for it; an accepted A is
    never refused for lack of resources. An A that finds every sink of its
    bank taken waits for one; freed sinks go to such waiters oldest first,
    in turn with misses' grants.
H4. One transaction per line at a time (line lock); waiters are served in
    arrival order. A miss that finds every way it may use held waits on its
    set; a way that frees goes to the first such waiter that may use it
    (its partition), never first to a request that arrived after it.
H5. AcquireM fromS is answered Grant only if the requester is still a sharer,
    else GrantData M.

Why no wait cycle can form:

- D always drains (C2).
- B drains while C drains (C3), and C drains (H1).
- E drains: a bank sinks one every cycle.
- C drains: banks take it at top priority, a data message's later beats
  follow (C9), and its data goes into the array.
  A Release also needs a D-pool slot for its ReleaseAck (H1): the pool's
  messages take their beats from the arrays within a few cycles and drain
  (C2), and a freed slot goes to the waiting Release first, so that wait is
  bounded by the D holds of the clients whose messages fill the pool.
- Memory B always drains (BREADY high).
- Memory R drains: a fill-queue entry frees by sending its grant (D) and
  writing the array, which waits only on its victim's probes (B, C) and a
  writeback entry, which frees on memory B.
- An accepted A waits only on B, C, D, E and memory, never on a later A (H3),
  so the wait graph has no cycle. Waiting on a set (H4) adds waits on older
  requests and on a maintenance operation's wait for the holders of its way,
  which wait on none of these.

3.5 Probe answers
~~~~~~~~~~~~~~~~~

=================  ==========================  ==========================
client state       ProbeS                      ProbeI
=================  ==========================  ==========================
I (or released)    ProbeAck I, stays I         ProbeAck I
S                  ProbeAck S, stays S         ProbeAck S, to I
E                  ProbeAck E, to S            ProbeAck E, to I
M                  ProbeAckData M, to S        ProbeAckData M, to I
=================  ==========================  ==========================

A probe may name a line the client no longer holds (the directory is a
superset of the holders); the answer is ProbeAck I.

3.6 Grants by directory state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

"Others" are holders of the line other than the requester, as recorded by
the directory when the request is served (after it wins the line lock).
After probes the request is looked up again and takes the row as it then is.

==================  ==================================  ===============================  ============
request             directory state                     L2 action                        answer
==================  ==================================  ===============================  ============
AcquireS            line absent                         fill from memory                 GrantData E (S when merged)
AcquireS            present, no others                  --                               GrantData E
AcquireS            present, others share, none owns    --                               GrantData S
AcquireS            present, owned (E/M) by another     ProbeS to the owner              GrantData S
AcquireM fromI      line absent                         fill from memory                 GrantData M
AcquireM fromI      present, no others                  --                               GrantData M
AcquireM fromI      present, others                     ProbeI to all others             GrantData M
AcquireM fromS      requester a sharer, no others       --                               Grant M
AcquireM fromS      requester a sharer, others          ProbeI to all others             Grant M
AcquireM fromS      requester not a sharer              ProbeI to others if any          GrantData M
AcquireM fromS      line absent                         fill from memory                 GrantData M
Atomic              any                                 ProbeI to all holders, fill      AtomicAck
                                                        if absent, read-modify-write
==================  ==================================  ===============================  ============

After the grant the directory records the requester (owner for E and M).
A GrantData S after a ProbeS becomes E if the owner answered I and no other
holder remains.

Secondary misses. Requests for a line whose fill from memory is in flight
(the *primary* is the request or prefetch that missed) are served from that
fill where they are compatible; the line is read from memory once.

=========================  ==================================  =========================================
primary                    later request of the line           answer
=========================  ==================================  =========================================
prefetch                   AcquireS, AcquireM fromI or fromS,  adopts the fill: GrantData E (AcquireS) or
                           while no request waits on the line  M (AcquireM) from the fill; PF_USEFUL
                                                               counts it; the line is not prefetched
AcquireS (or a prefetch    AcquireS of another client, while   joins: GrantData S to it and to the
adopted by one), grant     no request waits on the line        primary (the primary gets S, not E)
not yet fixed as E
AcquireS granted E,        anything                            waits; served after the fill as in the
AcquireM (or a prefetch                                        table above (AcquireS: ProbeS to the E
adopted by one), Atomic                                        holder, GrantData S)
any                        Atomic, DMA operation, maintenance  waits, as above
=========================  ==================================  =========================================

- A join or adopt is possible until the fill's first data beat reaches the
  bank from memory (its first R beat), never after the fill is written into
  its way; a request arriving later waits and is served from the array. Which
  of the two happens near that point is not fixed at the ports; both answers
  are legal.
- The grants of one fill are separate messages, primary first, then the
  merged requests in the order they reached the bank; each has its own sink
  and needs its own GrantAck. A merged grant carries the fill's data, with the
  same ``corrupt`` beats as the primary's.
- Once a request waits on the line, no later request joins the fill: it waits
  behind it (so joins never starve an AcquireM, Atomic, DMA or maintenance
  operation).
- A Release from a merged requester that meets the fill is absorbed as any
  Release. That client may acquire the line again; as its grant came after
  the first data beat, the new request waits and is served from the array.

3.7 Ordering and races
~~~~~~~~~~~~~~~~~~~~~~

- Per line: one transaction at a time in its bank; waiters in arrival order.
  A line lives in one bank, so this is a global order per line.
- Per client and bank: A messages enter the bank in the order sent; they may
  complete in any order. C messages are handled in the order sent (a
  ProbeAck never overtakes an earlier Release of the same line).
- Per client and bank: D messages leave in the order the bank made them.
  Across banks there is no D order.
- A probe never overtakes a grant of the same line to the same client (H2).
- Probe crossing a release: the client has sent Release(Data) and receives a
  probe of that line; it answers ProbeAck I (C4). The L2 absorbs the release
  (data into the line, sender removed from the directory), sends ReleaseAck,
  and counts the ProbeAck. The client sees ProbeAck-then-ReleaseAck or the
  reverse; both are legal.
- Release meeting a line under any transaction (request or victim): absorbed
  and acknowledged at once, never parked.
- Upgrade losing a race: a client with AcquireM fromS outstanding receives
  ProbeI, answers ProbeAck S, goes to I, and later receives GrantData M (H5).


4. DMA port (AXI4 slave, 128 bits)
----------------------------------

Signals ``dma_*``: AW, W, B, AR, R with 4-bit IDs, ADDR_BITS addresses, 128-bit
data, 16 strobes. No user, QoS or region signals.

===================  =============================================================
item                 behaviour
===================  =============================================================
bursts               INCR (1..256 beats), WRAP (2, 4, 8, 16 beats, start aligned to
                     the size), FIXED (1..16 beats)
size                 1 to 16 bytes (AxSIZE 0..4); narrow and unaligned transfers,
                     byte lanes as AXI4 defines them
WSTRB                only strobed bytes are written; an all-zero beat writes nothing
W before AW          W is taken only after its AW; W bursts in AW order
W beat count         AWLEN+1 beats, WLAST on the last; any other count: see below
ordering             responses in order per ID; different IDs in any order; R beats
                     of bursts with different IDs may interleave
AxLOCK               exclusive access is done as a normal access and gets OKAY
                     (no exclusive monitor, never EXOKAY)
AxCACHE, AxPROT      ignored: every access is coherent
read                 returns the latest value in each line's coherence order; an L1
                     owner (E/M) gets ProbeS first and its dirty data is used; a miss
                     reads memory and does not allocate
write                every L1 copy gets ProbeI (dirty data merged first); a hit
                     merges into the L2 line (Dirty); a miss writes memory with
                     strobes (one line burst) and does not allocate
B                    sent when every line of the burst is written (in the L2, or
                     memory B received for a miss); a later read or acquire sees it
atomicity            per line only; a burst over several lines is several line
                     operations
SLVERR, no access    INCR crossing 4 KiB, WRAP length not 2/4/8/16 or start not
                     aligned, FIXED longer than 16, AxBURST 3, AxSIZE above 4
SLVERR on a beat     read beat whose bytes meet a double-bit error or poison, or a
                     memory read error on a miss (data meaningless)
SLVERR on B          memory write error on a write miss; tag parity error; a W beat
                     count other than AWLEN+1
other responses      OKAY only; never EXOKAY or DECERR
===================  =============================================================

A write into a poisoned 64-bit word clears the poison only if it covers all
eight bytes of the word.

W beat count. A burst's data is its beats up to WLAST, never past beat AWLEN:

=========================  ==========================================================
W beats                    result
=========================  ==========================================================
WLAST on beat k < AWLEN    beats 0..k written, the rest of the burst not; the next
                           beat belongs to the next AW
no WLAST on beat AWLEN     beats 0..AWLEN written; later beats are taken and dropped
                           up to and including a WLAST, and B waits for it (a missing
                           WLAST takes the next burst's beats, and that burst waits for
                           beats of its own)
either                     B SLVERR; a DMA protocol error logged with the burst's
                           AWADDR line, once per burst (a refused burst logs it beside
                           its own)
=========================  ==========================================================


5. Memory ports (two AXI4 masters)
----------------------------------

Signals ``mem_*``, packed arrays indexed by port (0, 1).

=================  ==============================================================
item               value
=================  ==============================================================
port               ``mem_port_of(line)``: the XOR of the bank-local index bits
burst              one INCR burst per line: AxLEN = BEATS-1, AxSIZE = log2(DATA_BITS/8)
                   (5 for 256 bits, 4 for 128), address line-aligned (bits [5:0] 0)
AxLOCK             0
AxCACHE            ``4'b0011`` (bufferable, modifiable)
AxPROT             ``3'b000``
IDs                6 bits from a per-port pool, one per outstanding burst, separate
                   pools for reads and writes; the L2 never relies on same-ID order
R                  beats of different bursts may interleave; beats of one burst in
                   order with RLAST on beat BEATS-1
RLAST fault        a line is BEATS beats of its ID by count. Early RLAST: the
                   missing beats are taken as RRESP errors (section 8), RREADY low
                   meanwhile, then the ID frees. No RLAST on beat BEATS-1: later
                   beats are dropped and the ID stays busy until RLAST. Logged once
                   per burst as a protocol error (source memory port)
RUSER              1 bit per beat: poison
RREADY             low only while the target bank's fill queue is full, or while
                   the missing beats of an early RLAST are inserted
RRESP              ``1x`` (SLVERR, DECERR) is an error; OKAY and EXOKAY are good
W                  W bursts in AW order; W may lead AW
WSTRB              all ones for writebacks; DMA write misses use the merged DMA strobes
WUSER              1 bit per beat: the beat holds poisoned data
B                  BREADY always high; BRESP ``1x`` is an error
stray beats        an R or B whose ID has no outstanding burst is dropped and
                   logged as a protocol error (source memory port)
per line           at most one burst per line is outstanding over both ports
                   (a read of a line being written back is served from the
                   writeback buffer; a second write waits for the first one's B)
=================  ==============================================================


6. Registers (APB4)
-------------------

32-bit APB4, 12-bit byte address. ``PREADY`` is always 1: every transfer ends
in its access phase, with ``PRDATA`` and ``PSLVERR`` valid there. ``PSLVERR``
is 1, with no effect and read data 0, on an unmapped offset, an offset with
``PADDR[1:0] != 0``, a write to an RO register, and a CMO_CMD write while a
command is busy. Writes honour ``PSTRB`` (bytes with a low strobe keep their
value); a write that clears or starts something does so whatever its other
strobes, a W1C bit needing only the strobe of its own byte. ``PPROT`` is
ignored. Reserved bits read 0 and ignore writes.

Access types: RO read-only; RW read/write; W1C write 1 to clear; WC any write
clears the register to 0.

Map
~~~

======  ==================  =====  ===========  ============================================
offset  name                acc    reset        content
======  ==================  =====  ===========  ============================================
0x000   ID                  RO     0x50594C32   "PYL2"
0x004   VERSION             RO     0x00010000   [31:16] major 1, [15:0] minor 0
0x008   CONFIG0             RO     build        CLIENTS, BANKS, WAYS, ADDR_BITS
0x00C   CONFIG1             RO     build        KIB, MSHRS, DATA_BITS/8
0x010   CTRL                RW     0            enables
0x014   PF_THRESHOLD        RW     4            [5:0] prefetch MSHR threshold
0x018   SCRUB_INTERVAL      RW     0x1000       [15:0] cycles without a scrub slot before a forced one
0x020   IRQ_STATUS          W1C    0            interrupt causes
0x024   IRQ_ENABLE          RW     0            same bits as IRQ_STATUS
0x040   CMO_CMD             RW     0            op and scope; a write starts the command
0x044   CMO_ADDR_LO         RW     0            byte address [31:6]; bits [5:0] read 0
0x048   CMO_ADDR_HI         RW     0            byte address [ADDR_BITS-1:32] in bits [ADDR_BITS-33:0]
0x04C   CMO_SETWAY          RW     0            bank, set, way
0x050   CMO_STATUS          W1C    0            busy (RO), done, error
0x080   ERR_CE_INFO         W1C    0            first correctable error: kind, where, valid
0x084   ERR_CE_SET          RO     0            its set
0x088   ERR_CE_ADDR_LO      RO     0            its line's byte address [31:0] (bits [5:0] 0)
0x08C   ERR_CE_ADDR_HI      RO     0            its line's byte address [ADDR_BITS-1:32]
0x090   ERR_CE_COUNT        WC     0            correctable errors, saturating
0x0A0   ERR_UE_INFO         W1C    0            first other error: kind, where, valid
0x0A4   ERR_UE_SET          RO     0            its set
0x0A8   ERR_UE_ADDR_LO      RO     0            its line's byte address [31:0] (bits [5:0] 0)
0x0AC   ERR_UE_ADDR_HI      RO     0            its line's byte address [ADDR_BITS-1:32]
0x0B0   ERR_UE_COUNT        WC     0            other errors, saturating
0x0C0   ERR_INJECT          RW     0            data-array error injection, for tests
0x100   PART_MASK[c]        RW     all ways     0x100 + 4*c, c = 0..CLIENTS-1
0x200   COUNTER[i]          WC     0            0x200 + 4*i, i = 0..7
======  ==================  =====  ===========  ============================================

Every other offset is unmapped, including ``PART_MASK[c]`` for
``c >= CLIENTS``.

Fields
~~~~~~

==============  =======  =====  =======================================================
register        bits     acc    field
==============  =======  =====  =======================================================
CONFIG0         [7:0]    RO     CLIENTS
CONFIG0         [15:8]   RO     BANKS
CONFIG0         [23:16]  RO     WAYS
CONFIG0         [31:24]  RO     ADDR_BITS
CONFIG1         [15:0]   RO     KIB
CONFIG1         [23:16]  RO     MSHRS (per bank)
CONFIG1         [31:24]  RO     DATA_BITS / 8 (16 or 32)
CTRL            [0]      RW     PF_EN: prefetcher on
CTRL            [1]      RW     SCRUB_EN: background scrub on
PF_THRESHOLD    [5:0]    RW     a prefetch takes an MSHR only while more than this many
                                are free (a value >= MSHRS stops prefetching)
SCRUB_INTERVAL  [15:0]   RW     n: with SCRUB_EN, after max(n, SCRUB_MIN) cycles without
                                a scrub slot, scrub takes the next one above the A
                                candidates; SCRUB_MIN is 3 with DATA_BITS 256 and 4 with
                                128, so a line read and a DMA line merge still fit between
                                two forced slots; 0: idle slots only
IRQ_*           [0]      W1C    CE: a correctable error was logged
IRQ_*           [1]      W1C    UE: an uncorrectable data, poison, parity or memory
                                error was logged
IRQ_*           [2]      W1C    PROTOCOL: a client, DMA or memory-port protocol error
                                was logged
IRQ_*           [3]      W1C    CMO_DONE: a maintenance command finished without error
IRQ_*           [4]      W1C    CMO_ERR: a maintenance command finished with an error
CMO_CMD         [1:0]    RW     OP: 0 clean, 1 invalidate (discard), 2 flush,
                                3 reserved (the command ends with ERROR)
CMO_CMD         [3:2]    RW     SCOPE: 0 by address, 1 by set/way, 2 whole cache,
                                3 reserved (the command ends with ERROR)
CMO_SETWAY      [14:0]   RW     SET (bits >= SET_W are kept and read back, and ignored)
CMO_SETWAY      [19:16]  RW     WAY
CMO_SETWAY      [26:24]  RW     BANK (bits >= BANK_BITS are kept and read back, and
                                ignored)
CMO_STATUS      [0]      RO     BUSY
CMO_STATUS      [1]      W1C    DONE: the last command finished without error
CMO_STATUS      [2]      W1C    ERROR: the last command finished with an error
ERR_*_INFO      [3:0]    RO     KIND: ``err_kind_e`` of the logged error
ERR_*_INFO      [7:4]    RO     CLIENT (client port of the request, where one applies; for
                                POISON_IN from a C message, its sender)
ERR_*_INFO      [10:8]   RO     BANK (of the request's line, also for a client-port error)
ERR_*_INFO      [13:12]  RO     SOURCE: 0 bank, 1 fabric (client ports), 2 memory port,
                                3 DMA port
ERR_*_INFO      [19:16]  RO     WAY: the way of the line's hit or operation; 0 on a miss,
                                a tag parity error found by a miss included
ERR_*_INFO      [30]     RO     MORE: further errors of this class came after it
ERR_*_INFO      [31]     W1C    VALID; writing 1 clears INFO, SET and ADDR; COUNT is
                                cleared only by its own write
ERR_*_SET       [14:0]   RO     SET
ERR_INJECT      [0]      RW     ARM: the next data-array write of one beat in BANK is
                                stored with an error; reads 1 until that write, then 0
ERR_INJECT      [1]      RW     DOUBLE: 0 flips data bit 0, 1 flips data bits 0 and 1, of
                                the beat's 64-bit word 0 (after encoding)
ERR_INJECT      [2]      RW     TAG: 1 aims the injection at the tag array instead: the next
                                tag-row write in BANK stores WAY's parity bit inverted
                                (DOUBLE is ignored)
ERR_INJECT      [10:8]   RW     BANK (bits >= BANK_BITS are kept and read back, and
                                ignored)
ERR_INJECT      [19:16]  RW     WAY, for TAG (a way >= WAYS: the write disarms, nothing flips)
PART_MASK[c]    [15:0]   RW     ways client c may allocate into; bits >= WAYS read 0;
                                reset: all existing ways, ``(1 << WAYS) - 1``
COUNTER[i]      [31:0]   WC     events, wrapping at 2^32
==============  =======  =====  =======================================================

The IRQ_STATUS bits are set whatever IRQ_ENABLE holds. An event in the same
cycle as a clearing write leaves the bit set. ``irq_o`` is the OR of
``IRQ_STATUS & IRQ_ENABLE``, driven from those registers (a level, no further
delay).

Partition masks. A client's misses choose victims among ``PART_MASK[c] &
existing ways``; if that is empty, among all existing ways. A change affects
later victim choices only; lines already placed stay.

Prefetcher. With PF_EN, each bank prefetches into L2 at the stride of a
client's demand misses to that bank, inside the 4 KiB page of the last miss.
At the ports a prefetch is a miss on behalf of the client that trained the
stream (its partition mask, its name in an error log), with no D message: one
memory read burst, and its victim evicted as for a demand miss (ProbeI to the
victim's holders, a writeback if Dirty); the line is installed Clean with no
L1 holder. A prefetch takes an MSHR only while more than PF_THRESHOLD are
free, and none is sent for a line present or in flight. Strides are those a
bank sees: a client's sequential stream is sequential in every bank, but with
more than one bank the address hash scatters other strides so that a bank
rarely sees a constant one. An acquire of a line being prefetched adopts that
fill (section 3.6, secondary misses). Clearing PF_EN stops new prefetches;
those already sent complete. PF_ISSUED counts prefetch read bursts; PF_USEFUL
counts the first client Acquire or Atomic served from a line a prefetch
installed (also counted in HITS); a line evicted before such a hit is never
counted.

Error logs. The CE log takes ``ERR_DATA_CE``; the UE log takes every other
kind (including ``ERR_PROTOCOL``). While VALID is 0 the next error fills the
log and sets VALID; while VALID is 1 further errors set MORE and count. Of
several errors in one cycle the log keeps the one from the lowest source
(bank 0 first, then higher banks, fabric, memory, DMA) and the count adds
them all. Fields that do not apply to a kind read 0 (a protocol error on E
has no address; a memory error has way 0).
COUNT saturates at ``0xFFFFFFFF``; a clearing write drops the old count, and
errors of the same cycle still count. An error reaches its log, count and
IRQ_STATUS bit at most 16 cycles after the affected response leaves the
port.

Counters (summed over banks; several banks may add in one cycle; a clearing
write drops the old value and events of the same cycle still count):

==  ==========  ==========================================================
i   name        counts
==  ==========  ==========================================================
0   HITS        client Acquire/Atomic served with its line present (once each)
1   MISSES      client Acquire/Atomic that fetched its line (once each)
2   WRITEBACKS  line writes from the writeback buffer (victims, CMOs)
3   PROBES      B messages sent (one per target client)
4   PF_ISSUED   prefetch line reads sent to memory
5   PF_USEFUL   first demand hit on a line brought in by a prefetch
6   DMA_READS   one per line a DMA read burst touches
7   DMA_WRITES  one per line a DMA write burst touches
==  ==========  ==========================================================

A request merged into another's fill (section 3.6) reads no memory and counts
in HITS; one adopting a prefetch's fill counts in HITS and PF_USEFUL. In
DMA_READS and DMA_WRITES a WRAP that comes back to its first line counts it
once.

Error injection. A write with ARM = 1 arms (or re-arms with new fields) the
bank; ARM = 0 disarms. Any write into the data array counts: a fill, release
or probe data, a read-modify-write (AMO) or a scrub rewrite. The first beat
written from the cycle after the APB access phase takes the flip (a word 0
written poisoned keeps its poison pattern, and the write still disarms); the
bank's other beats and the tag array are untouched. A single flip reads back as a
corrected error, a double flip as an uncorrectable one (section 8). With TAG,
only tag-row writes count (a hit's PLRU update, a fill, a probe's or
release's directory update, an eviction, a maintenance operation); the first
one in BANK from the cycle after the APB access phase stores the parity bit
of WAY inverted and disarms, and the data array is untouched. Every later read
of that row finds a tag parity error in WAY until the row is written again.

Maintenance commands. Write CMO_ADDR or CMO_SETWAY first, then CMO_CMD. BUSY
is 1 from the CMO_CMD write until the command finishes; then DONE and IRQ
CMO_DONE, or ERROR and IRQ CMO_ERR, are set.

===========  ===================================  =====================================
op           L1 copies                            L2 line
===========  ===================================  =====================================
clean        owner gets ProbeS (dirty data        Dirty line written back, stays Clean
             taken), sharers keep S
invalidate   every holder gets ProbeI; dirty      invalid; dirty data discarded, no
             data is discarded                    memory write
flush        every holder gets ProbeI             Dirty line written back, then invalid
===========  ===================================  =====================================

By address: the one line, if present. By set/way: the line in (BANK, SET, WAY)
if valid; WAY >= WAYS ends the command with ERROR and no effect. Whole cache:
every line valid when the command starts, all banks in parallel, under
traffic; lines allocated behind the walk are not covered, and a line allocated
into a way the walk has still to reach may be operated on too (an invalidate
discards its dirty data). A command finishes when all its line operations are
done and every writeback that was in the writeback buffer when its last line
operation finished (its own, and victims of demand misses, which may hold
lines the walk found already gone) has its memory B; a BRESP error or a tag
parity error ends it with ERROR. A line granted to a client before the command
starts counts as present and valid at its start, even while L2 is still
writing it into its way.

DONE and ERROR stay set until cleared (W1C); a tag parity error found by a
line operation does not stop the command. A whole-cache walk reads each set
once, then operates on the ways that need it (valid for invalidate and flush,
Dirty or held by an owner for clean) and on ways held by a transaction in
flight; a way with a tag parity error is reported and left as it is. It keeps
at most MSHRS/2 operations per bank in flight, so demand traffic keeps
running. Its pipe slots per bank:

=======================================  =====
per                                      slots
=======================================  =====
set                                      1
way operated on                          2
Dirty line (clean, flush)                +1
ProbeAck from an L1 holder               +1
replay after a line's probes             +1
wait behind a holder of the line or way  +1
=======================================  =====

In the default build (512 sets per bank) an empty cache takes 512 slots per
bank, as does a clean of a cache with nothing Dirty or owned; a full cache
with no L1 holders takes at least 16,896 under invalidate or flush when
clean, and 25,088 when dirty under clean or flush.


7. Interrupt
------------

``irq_o`` (see above): level, active high, cleared by clearing the status
bits or their enables.


8. Errors
---------

==========================  ==================================  ===============  ================  ========
event                       client / DMA sees                   memory sees      log: kind         IRQ bit
==========================  ==================================  ===============  ================  ========
data single-bit error       corrected data; the line is         --               CE: 1 DATA_CE     CE
                            rewritten by scrub
data double-bit error       D beat ``corrupt``; DMA R beat      writeback beat   UE: 2 DATA_UE     UE
                            SLVERR                              WUSER = 1
poison in (RUSER = 1 or     the beat is stored poisoned and     --               UE: 7 POISON_IN   UE
C ``corrupt``)              reads later as a double-bit error
RRESP error on a fill       errored beats sent ``corrupt`` and  --               UE: 4 MEM_READ    UE
                            stored poisoned; line installed,
                            never denied; DMA read miss:
                            those beats SLVERR
BRESP error                 writeback: nothing (data lost);     --               UE: 5 MEM_WRITE   UE
                            DMA write miss: B SLVERR
tag/dir parity error        request denied (Grant, AtomicAck,   --               UE: 3 TAG_PARITY  UE
                            DMA SLVERR); row left as is, by
                            maintenance operations too; where
                            the bad way holds the set's only
                            valid line, the set refuses every
                            miss until reset
client protocol error       see below                           --               UE: 6 PROTOCOL    PROTOCOL
DMA protocol error          refused burst: SLVERR, no access;   --               UE: 6, source 3   PROTOCOL
                            W beat count: B SLVERR (section 4)
memory protocol error       stray R/B, late RLAST: nothing;     --               UE: 6, source 2   PROTOCOL
                            early RLAST: missing beats as an
                            RRESP error
==========================  ==================================  ===============  ================  ========

Client protocol errors (nothing else changes):

===================================================  ===========================================
case                                                 response
===================================================  ===========================================
A opcode 3..7                                        Grant, denied, param 0, with its source
AcquireM param other than 0, 1                       Grant, denied, with its source
Atomic with param > 8, size not 2/3, misaligned      AtomicAck, denied, with its source
ProbeAck(Data) with no probe of (bank, line) open    dropped (data discarded)
Release(Data) of a line the sender does not hold     ReleaseAck; nothing else
E with an unused sink or from the wrong client       dropped
===================================================  ===========================================

A malformed A message is logged once, by the client port that found it
(SOURCE 1); the other cases are logged by the bank (SOURCE 0).
A denied answer changes no state, needs no E and carries meaningless data.
An acquire denied for a tag parity error is answered the same way (Grant,
denied). Which parity counts: a hit is served when its own way's parity is
good, whatever the other ways hold; a miss is denied when any way of the set
has a parity error (it could pick that way as victim).

Scrub. Each bank queues up to four beats in which a read (demand, victim,
AMO, DMA) found a correctable error. Whatever CTRL.SCRUB_EN holds, a queued
beat is read again and, if it still has a correctable error, written back
corrected; the reread logs nothing new. A correctable error found while the
queue is full is not queued. With SCRUB_EN the bank also walks its array.
The walk visits every (set, way, beat), set fastest, one pipe slot each,
invalid ways too: a pass is SETS x WAYS x BEATS slots. It reads the beats of
valid ways and rewrites each beat with a correctable error; an error found by
the walk is logged like any other (an uncorrectable beat is logged and left
as it is). Ways under a transaction are skipped on that pass. A rewrite is
cancelled when another write of the same beat comes between its read and its
write, so newer release, probe or fill data always survives. Scrub takes idle
pipe slots and, with SCRUB_INTERVAL n > 0, forced ones under load (section 6,
SCRUB_INTERVAL).


9. Reset and initialisation
---------------------------

- ``rst_ni`` is synchronous and active low; hold it for at least one rising
  edge. From the first edge with ``rst_ni`` low until reset ends, every
  output valid is 0 and ``irq_o`` is 0.
- Reset takes the whole system: clients, DMA master and memory are reset with
  the L2. Nothing from before reset is kept or completed; the cache is empty.
- After reset each bank writes its tag rows invalid, four a cycle: SETS/4
  cycles (128 in the default build, 256 in max). Until then
  ``client_a_ready``, ``dma_arready`` and ``dma_awready`` may be low. The APB
  port works from the first cycle after reset.
- No behaviour relies on initial values. Data RAMs are not initialised; a
  line is read only after it was filled.


10. Performance targets
-----------------------

Targets of the requirements, on the default build, measured by ``make test``
(the wait target on the min build). Measured figures are in the README
(Measured results), each with its make target.

==========================  =================================================  ==============
target                      condition                                          limit
==========================  =================================================  ==============
idle load hit latency       A handshake = cycle 0 to first D beat valid        12 cycles
                            (10 by design)
hit bandwidth               uniform random hits from 8 clients, after warm-up  >= 96 B/cycle
miss bandwidth              streaming read misses, 8 clients, 64-cycle memory  >= 85% of the
                            model without backpressure                         ports' read BW
worst wait                  min build, saturating random test                  <= 2,000 cycles
==========================  =================================================  ==============
