Pyay-L2 architecture
====================

How the cache is built: units, the interfaces between them, the bank pipeline,
RAMs, the line lock, the miss flow and the budgets. What is seen at the ports
is in the interface specification; this page is for designers.

.. contents::
   :local:
   :depth: 1


1. Blocks
---------

One clock (``clk_i``, 320 MHz target, 3.1 ns on ASAP7), synchronous active-low
reset, no clock crossing, no clock gating.

::

   CLIENTS x {A,B,C,D,E}          AXI4 slave 128b (DMA)        APB4 32b
          |                              |                        |
   +------v------------------------------v------+           +-----v-----+
   | pyl2_fabric  client adapters, I/O adapter, |<--------->| pyl2_csr  |--> irq_o
   |  bank routing, per-channel queues,         |  config,  +-----+-----+
   |  round-robin D return                      |  errors,        | cmd/status
   +--+-------------+-------------+-------------+  events   +-----v-----+
      | acand, b,   |             |                         | pyl2_cmo  |
      | c, dslot, e |             |                         +-----+-----+
   +--v---------+ +-v----------+ +-v----------+ <----------------+
   | pyl2_bank 0| | bank 1     | | bank B-1   |   per-bank CMO ops
   +--+---------+ +-+----------+ +-+----------+
      | mem (line reads, writebacks, R and B per port)
   +--v--------------------------------------------+
   | pyl2_mem  port select, ID pools, R/B routing  |==> AXI4 master 0 (DATA_BITS)
   |                                               |==> AXI4 master 1 (DATA_BITS)
   +-----------------------------------------------+

   pyl2_bank (structural):
     pyl2_pipe ------ tagdir --- pyl2_tagdir  (tag, state, sharers, PLRU rows)
         |     ------ data ----- pyl2_data    (sub-banked data, SECDED, RMW, AMO ALU)
         | pipe_mshr
     pyl2_mshr   (MSHRs, line lock, fill queue, grant-ack table,
                       probe engine, writeback buffer, memory requests)
     pyl2_pf          (trains on this bank's demand misses, issues into the pipe)

``pyl2_top`` has flat ports only (per-client and per-port signals as packed
arrays); units talk through interfaces with modports. ``pyl2_pkg`` holds every
shared definition: build parameters, derived widths, channel encodings,
message structs, address hashes and the register offsets. RAMs sit behind
``pyl2_sram_1p`` (one port, no write mask, as the ASAP7 fakeram) and
``pyl2_sram_1r1w`` (register file); both have behavioural models.

==============  ==============  ==========================================================
unit            directory       job
==============  ==============  ==========================================================
pyl2_fabric     rtl/fabric      client A decode and per-bank A queues (A candidates), C
                                beat queues and per-bank C arbitration in client order,
                                B delivery to each target, per-client D return over the
                                banks' D lanes, E routing by sink; I/O adapter
pyl2_pipe       rtl/pipe        S0..S5, S0 arbitration and booking, C ingress buffer, D
                                pool, same-set forwarding, every directory decision at S2
pyl2_tagdir     rtl/arrays      tag/directory sub-banks, parity per way, reset walk
pyl2_data       rtl/arrays      data sub-banks, SECDED, read-modify-write, AMO ALU
pyl2_mshr       rtl/mshr        MSHR file, line lock and waiter order, fill queue,
                                grant-ack table, probe engine, writeback buffer, memory
                                requests
pyl2_bank       rtl/bank        joins the above; merges D slots and error reports
pyl2_mem        rtl/mem         two AXI4 masters: port by ``mem_port_of``, round-robin
                                over banks, ID pools and tables, register slices
pyl2_csr        rtl/csr         APB registers, interrupt, error logs, counters
pyl2_cmo        rtl/cmo         maintenance commands: per-bank line operations and walks,
                                completion count, writeback drain before DONE
pyl2_pf         rtl/pf          per-bank stride prefetcher: streams, training, requests
                                into S0
==============  ==============  ==========================================================


2. Parameters and address split
-------------------------------

The parameter set, legality rules, derived widths and hashes are in the
interface specification (sections 1 and 2). Fixed structure sizes in
``pyl2_pkg``:

=============  =====  =====================================================
name           value  meaning
=============  =====  =====================================================
SUBBANKS       4      set-interleaved one-port sub-banks, tag and data
DPOOL          4      pipe-owned D messages per bank
FILLQ          M+4    fill-queue lines per bank (one per read in flight, four for
                      finished fills waiting on their FILL pass or D slot)
CINGRESS       2      C data lines buffered per bank
GACK_ENTRIES   MSHRS  grant-ack entries per bank
WB_ENTRIES     MSHRS  writeback-buffer lines per bank
ACAND          C+1    A candidates per bank: one per client and the I/O port
DSLOTS         8+M    D slots of a bank: DPOOL then FILLQ
DLANES         2      D beat lanes from a bank's slots to the fabric
DATA_RD_LAT    3      data request (S2) to registered corrected beat (S5)
RMW_LAT        4      an RMW's read request to its write request
=============  =====  =====================================================

Sub-bank of a set: ``set[1:0]``. The bank hash keeps a sequential stream
sequential inside each bank, so consecutive lines of one bank fall in
consecutive sets and sub-banks.


3. Interfaces
-------------

One table per interface in ``rtl/if``. "out" is from the first modport named.

pyl2_acand_if (fabric -> bank): A-side request candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ===  ============  ===============================================================
signal  dir  type          meaning
======  ===  ============  ===============================================================
valid   out  [ACAND]       candidate c is offered: client c's oldest A for this bank; the
                           last is the I/O port
req     out  req_t[ACAND]  decoded request (``req_kind_e``, client, source, line, AMO and
                           DMA fields); stable while valid
take    in   [ACAND]       one-hot: S0 took this candidate this cycle (an MSHR is
                           reserved in the same cycle)
======  ===  ============  ===============================================================

pyl2_b_if (bank -> fabric): probes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ===  ========  ===================================================================
signal  dir  type      meaning
======  ===  ========  ===================================================================
valid   out  1         one multicast probe
msg     out  b_msg_t   opcode, line, target mask; the fabric sends one B to each target
ready   in   1         the fabric has taken the whole multicast
======  ===  ========  ===================================================================

pyl2_c_if (fabric -> bank): probe acks and releases, one beat a cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ===  ===========  ================================================================
signal   dir  type         meaning
=======  ===  ===========  ================================================================
valid    out  1            beat present
hdr      out  c_hdr_t      opcode, param, client, line; same on every beat of a message
data     out  DATA_BITS    beat
corrupt  out  1            poison of this beat
last     out  1            last beat (the only beat of a dataless message)
ready    in   1            the bank took the beat
=======  ===  ===========  ================================================================

The fabric keeps a message's beats together and a client's messages to one
bank in arrival order.

pyl2_dslot_if #(SLOTS) (bank -> its lane select): D messages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==========  ===  ===================  ======================================================
signal      dir  type                 meaning
==========  ===  ===================  ======================================================
valid       out  [SLOTS]              slot holds one whole message
hdr         out  d_hdr_t[SLOTS]       opcode, param, client, source, sink, denied; stable
beat_valid  out  [SLOTS][BEATS]       beats become valid in order (beat 0 only if dataless)
data        out  [SLOTS][BEATS] beat  beat data
corrupt     out  [SLOTS][BEATS]       beat poison
done        in   [SLOTS]              pulses with the last beat sent; the slot may be
                                      reused from the next cycle
==========  ===  ===================  ======================================================

Slot order in a bank is the order in which valid rose. The bank's slots are
DPOOL pipe slots then FILLQ fill-queue slots; ``pyl2_d_lanes`` (beside each
bank in ``pyl2_top``, so the bank bench keeps the slot view) pulses done when
a slot's last beat leaves on a lane.

pyl2_dlane_if (lane select <-> fabric): D beat lanes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ===  ===================  ======================================================
signal   dir  type                 meaning
=======  ===  ===================  ======================================================
ready    out  [CLIENTS]            the client has a slot whose beat 0 may go
ask      in   [CLIENTS]            the client's return takes one beat from this bank now
valid    out  [DLANES]             registered: a beat served in the previous cycle
hdr      out  d_hdr_t[DLANES]      its message header (hdr.client names the client)
data     out  [DLANES] beat        beat data
corrupt  out  [DLANES]             beat poison
last     out  [DLANES]             last beat of its message
=======  ===  ===================  ======================================================

::

   bank slots (DPOOL + FILLQ) --> pyl2_d_lanes: per asking client, its message in
        progress (next beat) or its oldest ready slot (beat 0); up to DLANES
        whose beat is written, round-robin over clients --> lane registers
   fabric, per client: pyl2_d_return asks one bank a cycle (the bank of its message
        in progress, else round-robin over banks with ready) when its two-entry
        D return buffer keeps room --> beat from one of DLANES x BANKS lanes

======================================  ===================================================
rule                                    how
======================================  ===================================================
per-client, per-bank D order            a client starts only its oldest ready slot of a
(interface 3.7), ReleaseAck order       bank, in valid order (age matrix, ``pyl2_d_order``)
a message's beats together at a client  the return asks the same bank until the last beat;
                                        the bank keeps each client's slot in progress
D held low, fill waiting for R          no ask, or an ask whose beat is not written: no
                                        lane taken; an unserved ask repeats
nothing grows with MSHRS in the fabric  each return selects among DLANES x BANKS lanes
======================================  ===================================================

Checkers: ``pyl2_d_lanes_sva`` (one client and one slot per lane, distinct
clients, served only when asked, each slot's beats once and in order, a
client's message whole before its next, done after every beat),
``pyl2_d_return_sva`` (one bank asked, a beat only from the bank asked, never
into a full buffer, a message from one bank, D handshake) and
``pyl2_fabric_sva`` (a lane beat only after an ask, one lane per client
across all banks).

pyl2_e_if (fabric -> bank): grant acks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  ===  =========  ===================================================================
signal  dir  type       meaning
======  ===  =========  ===================================================================
valid   out  1          one E; the bank sinks one every cycle (no ready)
client  out  client_t   sender
entry   out  gack_id_t  grant-ack entry (sink without the bank bits)
======  ===  =========  ===================================================================

pyl2_mem_if (bank -> pyl2_mem): line reads and writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========  ===  ===================  ====================================================
signal       dir  type                 meaning
===========  ===  ===================  ====================================================
rd_valid     out  1                    line read (fill or DMA read miss)
rd_line      out  line_t
rd_tag       out  MEM_TAG_W            MSHR
rd_ready     in   1
r_valid      in   [PORTS]              one lane per port: both may answer in one cycle
r_tag        in   [PORTS] MEM_TAG_W    beats in order per tag; tags may interleave
r_data       in   [PORTS] beat
r_poison     in   [PORTS]              RUSER
r_error      in   [PORTS]              RRESP not OKAY
r_last       in   [PORTS]
r_ready      out  [PORTS]              low only while the bank cannot place the beat
wr_valid     out  1                    line write: writeback {0, wb entry} or DMA write
                                       {1, MSHR}
wr_line      out  line_t
wr_tag       out  MEM_TAG_W
wr_ready     in   1
w_valid      out  1                    BEATS beats of the accepted write, in order; one
                                       of a bank's writes in its data phase at a time
w_data       out  beat
w_strb       out  STRB_BITS
w_poison     out  1                    WUSER
w_last       out  1
w_ready      in   1
b_valid      in   [PORTS]              write responses, always taken
b_tag        in   [PORTS] MEM_TAG_W
b_error      in   [PORTS]              BRESP not OKAY
===========  ===  ===================  ====================================================

pyl2_tagdir_if (pipe -> tag arrays)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  ===  ==========  =============================================================
signal         dir  type        meaning
=============  ===  ==========  =============================================================
rd_valid       out  1           S0: read the row of rd_set
rd_set         out  set_t
rd_row         in   tag_row_t   S1, from the macro, unregistered
rd_parity_err  in   way_mask_t  S1, per way
wr_valid       out  1           S3: write the whole row (parity made inside)
wr_set         out  set_t
wr_row         out  tag_row_t
init_done      in   1           every row written invalid after reset
=============  ===  ==========  =============================================================

The pipe never reads and writes one sub-bank in one cycle.

pyl2_data_if (pipe -> data arrays)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===============  ===  ===========  ==========================================================
signal           dir  type         meaning
===============  ===  ===========  ==========================================================
req_valid        out  1            request in the pipe's S2 cycle t; macro works in t+1
req_op           out  data_op_e    READ, WRITE, RMW
req_set          out  set_t
req_way          out  way_t
req_beat         out  beat_t
req_wdata        out  beat
req_wstrb        out  STRB_BITS    RMW byte merge
req_wpoison      out  word_mask_t  WRITE: store the fixed uncorrectable pattern per word
req_amo          out  1            RMW applies the AMO instead of the byte merge
req_amo_op       out  amo_op_e
req_amo_double   out  1            .D
req_amo_offset   out  6 bits       byte offset in the line
req_amo_operand  out  64 bits
rd_valid         in   1            t + DATA_RD_LAT, registered
rd_data          in   beat         corrected
rd_ce            in   word_mask_t  single-bit error corrected
rd_ue            in   word_mask_t  uncorrectable or poisoned
===============  ===  ===========  ==========================================================

An RMW reads at t and writes the same word at t + RMW_LAT; the old corrected
beat also returns at t + DATA_RD_LAT (the AtomicAck value). A poisoned word
stays poisoned unless a write covers all its bytes.

pyl2_pipe_mshr_if (pipe <-> MSHR unit)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============  =======  ===========  =================================================================
group         cycle    direction    signals and meaning
============  =======  ===========  =================================================================
alloc         S0       mshr->pipe   ``can_alloc``, ``can_alloc_pf`` (free MSHRs exceed the
                                    prefetch threshold; an MSHR freed by a last R beat counts
                                    a cycle later), ``alloc_id``
alloc         S0       pipe->mshr   ``alloc_valid``: S0 took an A-side request; it owns
                                    ``alloc_id`` from now
alloc         S1       pipe->mshr   ``alloc_req``: that request, from the S1 register; the MSHR
                                    file writes it at the end of S1, and the wake unit takes
                                    that MSHR's line from it during S1
work          S0       mshr->pipe   ``work_valid``, ``work`` (REPLAY, VICTIM, FILL); taken with
                                    ``work_ready``; S0 takes no FILL while a Release is
                                    between S1 and its ack report, and a FILL so held goes
                                    before C from the next cycle until it is taken
cam           S1       pipe->mshr   ``cam_valid``, ``cam_line``, ``cam_is_replay``, ``cam_mshr``
cam result    S2       mshr->pipe   ``cam_result``: line locked, locked ways of the set, probe,
                                    fill and writeback matches
outcome       S2       pipe->mshr   ``out_valid``, ``outcome``: DONE, PARK, PARK_SET, MISS,
                                    PROBE, RETRY, JOIN, ADOPT, RELINE, CMO_WB, DMA_WRITE,
                                    DMA_ERR, PARK_WAY, ROW, with way, probe mask, victim,
                                    cap, lead
merge         S2       mshr->pipe   ``merge_join_ok``, ``merge_adopt_ok``: the cam's lead miss
                                    (``lead_match``, ``lead_mshr``) still takes a secondary
gack          S2       both         ``gack_avail``, ``gack_id``; ``gack_take``, ``gack_entry``
                                    (line, way, client) for a clean hit
ack           S3+      pipe->mshr   ``ack_valid``, ``ack``: a C message's row and data writes
                                    are issued (PROBE, RELEASE, RELEASE_FILL)
fill read     S2..     pipe->mshr   ``fill_rd_id``, ``fill_rd_beat`` -> ``fill_rd_data``,
                                    ``fill_rd_poison`` (combinational)
fill merge    S3+      pipe->mshr   ``fill_wr_*``: a ReleaseData beat merged into a live fill
work done     end      pipe->mshr   ``done_valid``, ``done``: a VICTIM or FILL pass issued its
                                    last array write (``wb_used`` for a dirty victim)
wb write      S5       pipe->mshr   ``wb_wr_*``: victim beat into its writeback entry
============  =======  ===========  =================================================================

The cam reflects holders as of the end of the previous cycle; the pipe
itself covers the ops one and two stages ahead of S2.


4. Bank pipeline
----------------

======  ==================================================================================
stage   work
======  ==================================================================================
S0      pick one op: C message > MSHR work (replay, victim, fill) > round-robin over A
        candidates, DMA and CMO > prefetch > scrub, but a FILL held for a Release goes
        before C (below); book its tag sub-bank, data sub-bank
        beats and D slot; tag read address out; A-side ops reserve their MSHR here
S1      tag/dir/PLRU row read (one macro read); cam of the line and set against every
        lock holder
S2      row (registered) plus rows forwarded from ops ahead; cam result; tag compare and
        parity, hit way, directory decode, victim choice, action; outcome to the MSHR
        unit; data request for beat 0
S3      whole row written back; data macro access of beat 0 (later beats follow a cycle
        apart)
S4      SECDED decode and correct
S5      corrected beat to the D slot, writeback entry, DMA return or AMO result
======  ==================================================================================

Booking rules (S0 issues nothing that would meet a busy sub-bank, so there
are no structural replays):

- Tag: an op taken at S0 in cycle t reads sub-bank s in t and writes it in
  t+3. S0 takes no op of sub-bank s in a cycle in which the op in S3 writes s.
  Ops one and two behind a row writer of the same set take the row forwarded
  from S3 or the last written row.
- Data: an op using BEATS beats of sub-bank s requests in t+2.. and uses the
  macro in t+3..t+2+BEATS; a busy shift register per sub-bank records
  bookings; an RMW also books its write slot t+2+RMW_LAT.
- S0 looks at every A candidate and takes the first, in round-robin order,
  whose tag and data slots are free, so one sub-bank conflict does not stall
  the pipe. A-side ops also need ``can_alloc`` and a free D slot.

Order. All C messages of one client to one bank pass S0 in arrival order.
A clean hit is granted from the pipe and its MSHR frees at S2; everything
else (probes, miss, DMA, AMO, CMO, prefetch) continues in its MSHR. A request
whose line is locked parks in its own MSHR, linked behind the holder; when
the last holder frees, the first waiter to have taken its place at the line
(arrival order, not MSHR age: the MSHR file's arrival matrix, written by the
outcome that makes an MSHR a holder or waiter of a line it was not in line
for) re-enters S0 as a REPLAY; a replay in line is ranked by that order in
the lock cam. New ops that find waiters park behind them. A miss whose every candidate way is
locked, or claimed, parks on the set and replays when a holder of the set frees.

Set waiters. A miss parked on its set claims its partition's ways (the
outcome's ``claim_ways``, kept in its MSHR until its next outcome, so through
its wakeup and replay). The lock cam removes from an op's candidates every way
claimed by a set waiter of its set that took its place before the op (the
arrival matrix; a new op is behind every waiter), so a way that frees goes to
the first waiter that may take it, in arrival order, and a waiter of another
partition still takes a way of its own. A claimed way also takes no new
holder: a hit of a line in it that would hold the way (an acquire hit; an
atomic hit that recalls L1 copies) parks on the set instead, so a hot line's
way drains to the waiter; a replay that already holds its way is not held
back. A parked set/way operation claims its way, from its first pass only (a
by-address pass after OUT_RELINE never claims), against every op. Each holder
that frees wakes every waiter of its set; a claim that shrinks or ends wakes
the set's waiters that parked for a claim (``claim_blocked``: a way was free
but claimed), if a way it drops is free then. A waiter's wait is bounded by
the waiters ahead of it and the holders' times; claims form no wait cycle, as
a set waiter waits only on older claims and on holders, and a set/way
operation's first pass only on its way's holders.

Fairness. A candidate is skipped when other A-class work issues while its own
slots are busy; after two skips it is urgent, and while any candidate is
urgent S0 issues only urgent candidates (no other A, DMA, CMO, prefetch or
idle-slot scrub) until it has issued. C, MSHR work and forced scrub slots keep
their priority, so a periodic sub-bank pattern (two clients on one tag
sub-bank, a third on another) cannot starve a client. A FILL pass waits for
every Release (of any line) between S1 and its merge report, and C outranks
MSHR work, so Releases every other cycle would keep the FILL, and the work
register behind it, out for ever: once a FILL has been held for a Release, C
waits (its reservation dropped) until the FILL is taken; the Releases ahead
drain in BEATS + 1 cycles. C then waits at most 2·BOOK_LEN + BEATS + 1 cycles
(``c_head_taken_in_bound``).

Scrub (``pyl2_pipe_scrub``, one per bank):

- Queue of four {set, way, beat} entries, pushed at S5 when a demand, victim
  or AMO read returns ``rd_ce``; a full queue drops the new beat. Entries are
  reread whatever SCRUB_EN holds, one in flight at a time; the reread logs
  nothing.
- Walker over (set, way, beat), set fastest so consecutive beats rotate over
  the sub-banks, while SCRUB_EN; its reads log DATA_CE or DATA_UE with the
  line from the row.
- A scrub op takes idle S0 slots (no A candidate wants to go), or, with
  SCRUB_EN and SCRUB_INTERVAL n > 0, one slot above the A candidates after
  max(n, SCRUB_MIN) cycles without one (``pyl2_pipe_pkg``: 3 at BEATS 2, 4 at
  BEATS 4). It reads the tag row (no row write) and books the RMW data slots.
- The scrub source registers the distance to the forced slot and to the one
  after it; from SCRUB_LEAD (BEATS + RMW_LAT - 1) cycles ahead S0 keeps A and
  prefetch ops off what the slot will need (line reads whose port cycles reach
  it, RMWs and DMA line merges on its sub-bank, tag reads of its sub-bank that
  would write their row in its cycle), and MSHR work whose row write would
  meet it waits one cycle. While the slot is due no A or prefetch op issues;
  an idle slot within SCRUB_LEAD of it goes to scrub only after SCRUB_LEAD
  cycles with no A or prefetch op (a take restarts the interval). The held
  cycles are not skips. SCRUB_MIN is the smallest interval that still
  leaves a line read (BEATS port cycles) and a DMA line merge a slot between
  two forced ones.
- At S2 it issues DATA_SCRUB only to a valid way with good parity that no
  lock holder (``set_locked_ways``) or op ahead holds; otherwise its slots are
  handed back. A walk op moves on (that way is skipped on this pass); a queued
  beat of a held way stays queued and is tried again. The data arrays cancel
  the rewrite if another write of the beat came between its read and write.
- The cam sees a scrub op as the tag-0 line of its set; only
  ``set_locked_ways`` is used.


5. RAMs
-------

Per bank, default build (SETS 512, WAYS 16, CLIENTS 8, TAG_W 23, DATA_BITS
256):

==================  ===================================================  =========================
array               organisation                                         default size per bank
==================  ===================================================  =========================
tag/dir             4 one-port sub-banks, sub-bank = ``set[1:0]``; row   4 x 128 rows x 591 bits
                    per set: per way {tag, state I/Clean/Dirty, owned,   = 302,592 bits
                    sharers[CLIENTS], prefetched} and odd parity per
                    way, plus PLRU
                    (WAYS_P2-1 bits); read S1, whole row written S3
data                4 one-port sub-banks; word = one beat + (72,64)      4 x 4,096 words x 288 bits
                    SECDED per 64 bits; word address {set[SET_W-1:2],    = 4,718,592 bits
                    way, beat}; a line is BEATS consecutive words
fill queue          flops, FILLQ lines, one write path per memory port   20 lines, 10,240 data bits
writeback buffer    1R1W register file, WB_ENTRIES lines of BEATS words  16 lines, 8,192 data bits
                    plus poison per word
C ingress           flops, CINGRESS lines                                2 lines, 1,024 bits
D pool              flops, DPOOL whole messages                          4 messages of 2 beats
MSHRs, grant-ack    flops                                                16 each
==================  ===================================================  =========================

Tag row width: ``WAYS * (TAG_W + 2 + 1 + CLIENTS + 1 + 1) + (WAYS_P2 - 1)``.

Macro mapping: with ``PYL2_ASAP7_MACROS``, ``pyl2_sram_1p`` arrays over 4,096
bits are tiled over the fakeram7 macro kind with the least placed area
(2048x39, 256x256, 256x32, 128x64, 64x256); smaller arrays stay in flops. In
the default build a tag sub-bank (128 x 591) takes 10 macros of 128x64 and a
data sub-bank (4,096 x 288) 16 of 2048x39: 40 + 64 macros per bank, 416 for
the four banks (worked from the wrapper's table; the prefetched bit took the
row past 576 bits, from 9 macros to 10; not synthesized since). The writeback buffer maps onto the platform register file.

Directory. ``owned`` means one client holds E or M (sharers has one bit; L2
data may be stale). The directory is a superset of the holders: L1s may drop
clean lines silently. After reset each bank writes every tag row invalid,
four rows a cycle, and accepts nothing until done. Data RAMs are never
initialised; a line is read only after it was filled.

Victim choice. PLRU is a tree over the next power of two of WAYS. Candidates
are ``part_mask[client] & existing ways`` (all existing ways if that is
empty), minus ways held by a lock holder of the set, minus victim ways of ops
ahead, minus ways claimed by set waiters ahead and parked set/way operations
(Set waiters, section 4). An invalid candidate is taken first, else the PLRU
pick among the candidates. None left: the miss parks on the set (a prefetch is
dropped).


6. Line lock, holders and grant-ack table
-----------------------------------------

A present line has one copy in L2, in the array: ProbeAckData and
ReleaseData are written into the line's way by their S0 pass before the ack
counts. Inclusion keeps the way there: a victim keeps its tag until its
eviction is done.

======================  =====================================  ===========================
holder                  holds                                  frees when
======================  =====================================  ===========================
MSHR                    its request line; its victim line      outcome DONE, or fill
                        while evicting                         handed over, or DMA B
fill-queue entry        the filled line                        fill pass written and its
                                                               D slot done (DMA read: every
                                                               beat sent)
grant-ack entry         the granted line and way               E arrives (any time after
                                                               the grant started)
writeback entry         the victim line, for memory writes     memory B
======================  =====================================  ===========================

The line stays locked while any holder lives. Grant-ack table: MSHRS entries
per bank, each {line, way, client, E seen}; an entry is taken before the
first beat of its grant (clean hit at S2, fill before beat 0) and its index is
the sink. E clears its entry whenever it arrives, even before the grant's
fill is written. A clean hit with no free entry continues in its MSHR
(outcome RETRY, carrying its hit way, which the MSHR keeps from same-set
victim choice while it waits) and replays when one frees.

Allocation, one entry a cycle from the next-free register: fill entries ask
through a round robin in the fill queue (the pointer passes each entry served),
and the pipe and the fill side take turns when both wait.

Retry waiters. An entry is kept for each woken retry waiter, from its wake to
its replay's S2 outcome, whatever that outcome is. The table counts free and
kept entries (F, K) and wakes the oldest retry waiter (arrival order) when an
entry beyond the kept ones is free after this cycle and the fill side is not
owed it; while a fill entry asks, only when nothing is kept. One wake every
other cycle, so a burst of frees wakes that many waiters in turn.
``gack_avail`` is a flop written while the op is in S1, from the S1 cam
request (replay, MSHR):

=====================  ===================================================
S2 op                  ``gack_avail``
=====================  ===================================================
woken retry replay     F >= 1 after this cycle (its kept entry)
any other op           F > K + this cycle's wake, and no fill turn
                       (a replay at S2 now still counts in K)
fill entry (same       F > K, and the pipe does not take this cycle
cycle, not registered)
=====================  ===================================================

So no fresh hit, other replay or fill entry takes a kept entry, a woken replay
never retries for want of one (``due_replay_finds_its_entry``,
``kept_entries_are_free``, ``pyl2_gack_turn_sva``), and no waiter is left
asleep beside a free entry that is neither kept nor owed
(``retry_waiter_woken_for_free_entry``). The fill turn: a take by any op but a
woken replay (whose entry its wake gave it), or a wake, while a fill entry
asks gives the next free entry to the fill side; a fill grant ends it. A fill
entry asks until served, so the turn never leaves an entry idle, and with no
fill entry asking the pipe takes every free entry (hit bandwidth unchanged).
With nothing kept, at most one fill grant comes between two wakes
(``one_fill_grant_per_retry_wake``): a waiter with n waiters ahead is woken
within n + 1 wakes, each after at most two frees made while nothing is kept,
plus the replay trips of the waiters ahead. A waiting fill entry sees at most
FILLQ-1 fill grants, two pipe takes before each fill grant (the one that gives
the turn and one woken replay) and, once, the replays woken before it asked
(at most MSHRS): it is served within 3·FILLQ-1+MSHRS cycles that have a free
entry beyond the kept ones (``fill_gack_wait_in_bound``, ``pyl2_gack_sva``).
How soon entries free depends on the clients' E.

Races the lock resolves:

- Release(Data) meeting a locked line (request or victim): absorbed: data
  into the array (or into the live fill entry), the sender's bit cleared,
  ReleaseAck at once; never parked.
- ProbeAck(Data) is matched by (bank, line), unique under the lock.
- A read of a line in the writeback buffer takes the whole line from there.
- A memory write of a line with an older write in flight waits for its B.
- A DMA write miss holds its MSHR and lock until its B and never enters the
  writeback buffer.


7. Miss, eviction and fill
--------------------------

::

   cycle  0   1   2   3 ...                 ~68  69  70
   A    S0  S1  S2 -> MSHR: AR out now        R0  R1
                     victim: ProbeI to sharers | acks | VICTIM pass (dirty ->
                                               | in   | wb entry, way cleared)
   fill entry taken at R0; grant-ack entry taken; GrantData beat 0 .. from the
   fill slot as beats arrive; MSHR frees in the cycle of the last R beat or
   victim done (later of the two), offered to S0 from the next cycle; the fill
   entry then issues a FILL pass (row + data into the victim way) and frees
   when written and its D slot is done

Steps:

1. S0 takes the A with its MSHR reserved. S2 finds a miss, picks the victim
   and reports OUT_MISS; a Clean victim with no sharers is cleared at S3 and
   needs no eviction.
2. The MSHR sends AR at once (no second pass; it waits only for a fill
   credit), or forwards from the writeback buffer on a writeback match. In
   parallel it evicts: ProbeI to the victim's sharers (back-invalidation);
   once every ack is in, a VICTIM pass reads a Dirty line into a writeback
   entry, taken then, and clears the way.
3. R beats land in a fill-queue entry, taken at a line's first beat. A read
   (AR or forward) starts only with a fill credit, an entry neither live nor
   reserved by an earlier read, so every beat has a place and RREADY stays
   high: a partial burst never waits on an entry, and an entry that waits on
   its D slot (which a client's D return may hold behind a partial burst)
   delays only later reads, never R. GrantData may stream from the first
   beat, with the grant-ack entry taken before it.
4. At the last R beat, or when the victim is done if later, the MSHR frees
   and the fill entry carries the rest: the FILL pass writes the directory
   entry ``{tag, Clean or Dirty, owned for E/M, sharers = the entry's live
   sharer vector}`` and the data into the victim way (secondary misses below).
5. The writeback entry writes memory and frees on B.

Hits with probes: an AcquireS of a line owned elsewhere gets OUT_PROBE
(ProbeS to the owner); an AcquireM with other holders gets ProbeI to them; the
MSHR collects acks and replays; the replay ignores its own MSHR in the cam and
now hits clean. AMOs recall every copy (ProbeI, the requester too), fill on a
miss, and do one RMW pass; the line ends L2 Dirty with no sharers. An AMO's
MSHR holds its line and way through the fill and replays only once its fill
entry has freed: a replay that met its own live fill entry in the cam would
park, free the way and let another miss evict the line before the RMW pass.

DMA line operations. Each line operation of the I/O adapter (``pyl2_dma_if``:
request, write-byte lookup, read beats, done) is the I/O candidate of S0 and
reserves an MSHR like an acquire; it needs no D slot.

==================  ==========================================================================
S2 finds            then
==================  ==========================================================================
tag parity error    OUT_DMA_ERR: the MSHR sends done with SLVERR; no beats, nothing changes
line locked         park, replay when woken
read, owner in L1   OUT_PROBE: ProbeS to the owner; its dirty data lands in the array (R3);
                    replay
write, any holder   OUT_PROBE: ProbeI to every holder, dirty data merged first; replay
read hit            BEATS beats from S5 to the adapter (rd_error per uncorrectable word);
                    done with the last beat; MSHR frees at S2
write hit           BEATS RMW beats with the adapter's bytes and strobes (a partial write
                    keeps a poisoned word poisoned); line Dirty; done at S5 of the last beat
read miss           OUT_MISS without a victim: AR (or the writeback entry's line) into a
                    fill entry, which sends the beats to the adapter and frees without a
                    FILL pass; no allocation, PLRU untouched
write miss          OUT_DMA_WRITE: after any writeback entry of the line frees, one memory
                    write with the adapter's strobes (AW tag {1, MSHR}); MSHR and lock held
                    until B (R4); done with SLVERR on a BRESP error
==================  ==========================================================================

Booking: a read books BEATS data cycles like an acquire; a write books its
BEATS request cycles and the sub-bank from the first read to the last RMW
write (BEATS + RMW_LAT cycles). The lookup, read-beat and done ports go to the
pipe first (its cycles are fixed at S0); fill entries and MSHRs take the
cycles left, so a continuous stream of DMA hits in one bank delays read-miss
beats, write-miss W beats and B dones; once one of these three users has
waited 8 cycles, S0 takes no new DMA request until it is served
(``pyl2_bank_dma``). Memory writes
of the writeback buffer and of DMA write misses share the bank's write port,
AW alternating when both wait, W in AW order. Writeback entries whose data is
complete send AW in round robin, so an entry waits at most WB_ENTRIES-1 AWs.

Secondary misses. A *lead* is an MSHR in M_MISS for an AcquireS or a
prefetch whose fill has taken no R beat yet. The cam reports the line's lead
(``lead_match``, ``lead_mshr``) and whether another MSHR waits on the line
(``line_waiters``); in S2 the MSHR unit answers ``merge_join_ok`` and
``merge_adopt_ok`` from this cycle's state, so an R beat that came after the
cam closes the window in time and no recorded merge is undone.

=====================================  ==============================================================
S2 finds (line locked by a lead,       then
no waiter on the line, window open)
=====================================  ==============================================================
lead AcquireS, op AcquireS             OUT_JOIN: the op's MSHR waits (M_FILLWAIT, joined) in the
                                       lead's join list; the lead's cap becomes S; HITS counts
                                       it; no AR
lead prefetch, op AcquireS or          OUT_ADOPT: the op's request replaces the lead's (cap E for
AcquireM (fromI or fromS)              AcquireS, M for AcquireM) and its MSHR frees; the line is not
                                       marked prefetched; HITS and PF_USEFUL count it; no AR
anything else (AcquireM of an          OUT_PARK, as before
AcquireS lead, Atomic, DMA, CMO,
a waiter on the line, window shut)
=====================================  ==============================================================

===========================  ===================================================================
window                       event
===========================  ===================================================================
opens                        the lead's OUT_MISS (seen by ops two or more stages behind it)
closes                       the lead's fill entry takes R beat 0 (``merge_*_ok`` low that cycle)
shut while                   any MSHR waits on the line (R24)
===========================  ===================================================================

The window closes at the first R beat, before the hand-off and long before
the FILL pass (R22): at that beat the fill entry copies the lead's request,
cap and join list (its MSHRs and their clients), and the cap is fixed. A
late secondary parks and is served from the array after the fill.

Grants from the fill entry's one D slot, one message after another:

====  =========================================================================================
step  D slot
====  =========================================================================================
1     primary (the adopter, if any): grant-ack entry taken, GrantData S if joined, else E or M
2..   after the previous message's done: the oldest joined MSHR (allocation order, the order
      the requests reached the bank) is loaded (client, source, cap S) and frees; a new
      grant-ack entry is taken before beat 0; each grant has its own sink and E
end   after the last done the entry frees once its FILL pass is written
====  =========================================================================================

Every grant reads the entry's beats and poison flags, so merged grants carry
the primary's corrupt beats. The line stays locked by the lead, then the
fill entry, then each grant-ack entry until its E; when the entry frees,
its grant-ack entries that still wait become the line's last holders.

Live sharer vector, one per fill entry (R23), written by the FILL pass (and
by its rewrite after a late Release merge):

=================  ==================================================================
event              vector
=================  ==================================================================
R beat 0           primary (if it grants) and every joined client
grant loaded       sets its client
Release merged     clears the sender
FILL pass          writes the vector; owned only when the lead's cap is E or M (sole grant)
=================  ==================================================================

A client releases only after its grant, which comes after R beat 0, when
the window is shut, so its next AcquireS parks and there is no rejoin of the
same fill; the vector is still kept in event order. Bound checks (pyl2_fillq,
pyl2_mshr checkers): one memory read per line in flight, one grant per
joined MSHR, no S grant of a fill beside an E or M grant of it, and the
FILL pass's sharers cover every requester granted or still to be granted.


8. Other units
--------------

- pyl2_mem: per port, round-robin AR and AW over the banks; an ID pool of 64
  read and 64 write IDs, one per outstanding burst, and an ID table that
  routes R and B back to {bank, tag}; register slices on AR, AW, W and R that
  pass a beat through in the cycle it arrives while empty; W in
  AW order. No reliance on AXI same-ID order; interleaved R beats are fine.
  An R or B with no outstanding burst is dropped and reported.
  R beats are counted per ID, so a fill always gets its BEATS beats: an
  early RLAST's missing beats are inserted as RRESP-error beats while RREADY
  is low; beats past a late RLAST are dropped and the ID stays busy until
  RLAST; both are reported as protocol errors.
- Probe engine (MSHR unit): multicast ProbeS/ProbeI for one line to a sharer
  mask; collects acks (their data already in the array) and reports the new
  directory image to the MSHR.
- AMO: RISC-V AMOs on the data path's RMW (``pyl2_amo`` in the data
  pipeline), after the MSHR has recalled all L1 copies.
- I/O adapter (``pyl2_dma``, fabric): splits AXI4 bursts into line
  operations, one per line a burst touches, each sent to its bank (address
  hash) and serving as that bank's I/O candidate of S0:

  ::

     AW -> burst table (8) -> W walker -> write line buffers (16) -+
     AR -> AR queue (2) -> splitter -> runs (18) -> R sender -> R  |
                              |        read line buffers (16) <----+-- per bank:
                              +-> per-bank read / write tag queues -> request
                                                       (alternating)

  ===================  =========================================================
  part                 behaviour
  ===================  =========================================================
  tags                 ``{0, index}`` read, ``{1, index}`` write; a tag names a
                       line buffer in flops (bytes, strobes or read beats and
                       per-word errors) from its request to its done
  W walker             beat addresses come from the burst, one beat a cycle; a
                       buffer takes beats while the burst stays in its line and
                       closes when it leaves it or at WLAST (request the next
                       cycle); W waits only for its AW and a free buffer
  splitter             one beat a cycle; a run is the beats of a burst in one
                       line; its line read is sent when the run opens
  R sender             head run waits for its done, then sends its beats from
                       the buffer through a two-entry register slice; SLVERR
                       where the beat's bytes meet a flagged 64-bit word
  B                    in AW order, once every line operation of the burst is
                       done; SLVERR on a refused burst or any done with error
  refused bursts       rules of the DMA port table: no line operation; W beats
                       taken and dropped, R beats of zeros; logged as DMA
                       protocol errors (source 3), AR held a cycle when a read
                       and a write error meet
  ===================  =========================================================

  R and B leave in burst order over all IDs, which keeps same-ID order; a
  slow line (a miss) therefore also delays later bursts of other IDs.
  Operations of one line from two bursts reach the bank in issue order and
  are served in order by the line lock. A WRAP that comes back to its first
  line makes one operation of it: the adapter holds that line's buffer aside
  for the return.
- pyl2_cmo: line operations each take an MSHR and the line lock, probe
  holders (ProbeS for clean, ProbeI otherwise) and write back dirty data
  unless invalidating; whole-cache walks run in all banks in parallel at CMO
  priority under traffic. Detail below.

- pyl2_pf: see section 12.
- pyl2_csr: registers of the interface specification; error reports
  (``err_rpt_t``) come from each bank (pipe, MSHR unit), the fabric, each
  memory port direction and the DMA port, registered on entry. Event
  counters take each bank's event record; PROBES counts the client ports' B
  handshakes (one per B message), registered on entry.

Error paths: pipe reports DATA_CE, DATA_UE, TAG_PARITY, PROTOCOL; the MSHR
unit MEM_READ, MEM_WRITE, POISON_IN, PROTOCOL (E, ack mismatch); the fabric
malformed A messages; pyl2_mem stray R and B.

Maintenance (``pyl2_cmo``, ``pyl2_cmo_if`` per bank):

::

   CMO_CMD write -> pyl2_csr: BUSY, start ---> pyl2_cmo
                                                 | per bank: req (valid/take), at most
                                                 | MSHRS/2 in flight; a walk sends one
                                                 | row op per set, queues its answers (4)
                                                 | and sends set/way ops for their ways
                      S0: one more A candidate  <+  (round-robin, MSHR reserved)
                      S2: row op -> OUT_ROW: the ways with work (valid; clean: Dirty or
                          owned), held (set_locked_ways, ops in S3/S4) or with a parity
                          error; MSHR frees, answer to the engine (R25)
                          by set/way: way held and valid -> OUT_PARK as a waiter of the
                          way's line, woken on the set; held and invalid -> OUT_PARK_WAY
                          (park on the set); either claims the way from every miss and
                          repeats this pass when woken; valid ->
                          OUT_RELINE (replay by address on the way's line); invalid -> done
                          by address: locked -> park; absent -> done; holders -> OUT_PROBE
                          (ProbeS to an owner for clean, ProbeI to all otherwise), replay;
                          Dirty and not invalidate -> OUT_CMO_WB; else invalid (or Clean kept)
                      MSHR M_CMO_WB: VICTIM pass reads the line into a writeback entry and
                          sets it Clean (clean) or invalid (flush); done with the pass
   ends (2 per bank per cycle), row answers --> count; all banks idle: snapshot of the
                                                 writeback entries awaiting B; DONE/ERROR
                                                 when the snapshot has drained

=============================  ==================================================
case                           result
=============================  ==================================================
op or scope 3; WAY >= WAYS     ERROR at once, no operation
tag parity error               logged (TAG_PARITY), row left as is; the command
                               runs to its end and ends with ERROR
BRESP error                    on any writeback while the command runs: ERROR
                               (DONE covers every writeback in the buffer,
                               victims of demand misses too)
=============================  ==================================================


9. Budgets (default build)
--------------------------

Idle load hit. A handshake (cycle 0), fabric dispatch (1), S0..S5 (2..7),
ask and lane register (8), fabric D return register (9): first beat at the
client port in cycle 10; limit 12.

Hit bandwidth. Bank peak is one beat a cycle (32 B). 96 B/cycle over four
banks is 0.375 lines a cycle per bank: 0.75 of the D output, 0.375 tag reads
plus 0.375 row writes over four tag sub-banks, 0.75 beat reads over four data
sub-banks. A FIFO D output would cap a bank near 0.82 beat a cycle
(head-of-line blocking with 4 banks and 8 clients); the D pool removes that
cap. The hit test's L1s drop clean lines silently (a Release per eviction
would add a C pass and a ReleaseAck per hit, over the D budget); a line
granted E to a reader that then dropped it costs one ProbeS on its next
reader, so the figure is taken after warm-up.

Miss bandwidth. Two ports at one beat a cycle carry one line a cycle; 85%
needs 0.85 lines a cycle, so with 64 MSHRs the mean hold must stay under
64 / 0.85 = 75.3 cycles. Hold = S0..S2 (2) + S2 to AR (1) + memory (64) +
second beat (1) + hand-off (1) + free to S0 (0) = 69 cycles plus queueing:
0.93 lines a cycle, leaving 6 cycles for S0 waits, port arbitration and R
queueing (phase table below). This rests on
AR from S2, reservation at S0 entry and release at the last R beat; an MSHR
held until E (about 78 cycles) would give 0.82. Each miss costs up to three
S0 passes (A, a victim's ProbeAck, fill write): 0.64 of the pipe at the
target. Eight clients with 16 sources each keep 128 acquires available for 64
MSHRs.

MSHR hold by phase (``bench_miss_bw`` prints the measured mean of each):

=========================================  ====  ===============================================
phase                                      dsgn  how
=========================================  ====  ===============================================
S0 reservation to S2 miss decision         2     pipe stages
S2 to AR handshake at the port             1     read register, then the AR slice passes it
                                                 through when empty
AR to first R beat (fixed model)           64    memory
first to last R beat (256-bit: 2 beats)    1
last R beat to MSHR free                   1     R slice passes through; hand-off and free in
                                                 the cycle the beat reaches the fill entry
free to the next reservation at S0         0     the allocation pick counts MSHRs handing off
                                                 in that cycle as free (their own encoder,
                                                 used when no other MSHR is free)
=========================================  ====  ===============================================

A read waits for a fill credit only when every fill entry is live or promised;
FILLQ = MSHRS + 4 leaves four entries for finished fills that still wait on
their FILL pass or D slot.

Fairness. Banks take A candidates round-robin, line waiters are FIFO, MSHR
work never waits on new A, and the writeback buffer has an entry per MSHR,
so every wait is bounded by the requests ahead times the transaction time.
The 2,000-cycle target is the min build's (32 sources on 4 MSHRs: about 31/4
transactions ahead); the saturating test fixes its memory latency range
before measuring. Crowd (256 sources on 8 MSHRs) reports its worst wait
without a target.


10. Verification layout
-----------------------

``dv/``: behavioural L1 models (MESI, data, loads, stores, AMOs, releases),
AXI4 memory model (random latency and backpressure, fixed 64-cycle mode,
error and poison injection), DMA model, APB driver, golden memory with a
per-line coherence order and the four invariants, bound checkers per unit,
test inputs in ``dv/tests/cases/``. ``dv/protocol/``: the rumur model for the
invariants and deadlock freedom, run by ``make protocol`` in two reduced
configurations (races, io; a two-line one, eviction, outside CI; Protocol
model, Configurations). The bank has its own testbench in ``dv/unit/bank``;
the arrays, MSHR unit, pipe, fabric, memory ports, registers, prefetcher,
maintenance engine and I/O adapter have unit tests in ``dv/unit/<unit>``.


11. Departures from the reference architecture
----------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - where
     - change
     - why
   * - fill queue (section 6)
     - FILLQ = MSHRS + 4 lines per bank instead of 4; a read (AR or
       writeback-buffer forward) is issued only with a fill credit; entries
       outlive their MSHRs by the FILL pass and the D slot, hence the four
       more
     - AXI interleaves R bursts: with 4 lines held by partial bursts, a fifth
       burst's first beat blocked the port and the partial bursts' beats
       behind it; without the credit, entries left by freed MSHRs and waiting
       on their D slots did the same with FILLQ = MSHRS (design review R13)
   * - Release meeting a fill (section 6)
     - merged into the live fill entry (data and directory image); the FILL
       pass rewrites the line if a merge lands after it was loaded
     - a grant can complete before its fill is written; absorbing into the way
       lost the store when the fill overwrote it (R14)
   * - ReleaseAck
     - sink = {bank, 0}; ReleaseAcks of one bank reach a client in the order
       of its Releases
     - C has no source field, so this is how a client matches a ReleaseAck
       to its Release
   * - pipe stages (section 4)
     - six stages, S0 to S5, where the requirements name a four-stage
       lookup pipeline
     - a 3.1 ns cycle allows one macro read per stage: the tag row read
       (S1) and the data read (S3) take one each, ECC decode its own (S4),
       and S5 registers the corrected beat
   * - Release and its ReleaseAck (section 4)
     - a Release(Data) at the C head waits for a D-pool slot for its
       ReleaseAck, and the bank's C messages behind it wait too (interface
       specification, rule H1)
     - S0 books the ReleaseAck's D slot with the Release so its pass never
       stalls; D drains (C2) and a freed slot goes to the waiting Release
       first, so the wait is bounded (known issue ``c-waits-on-dpool``)
   * - AMO unit
     - the AMO ALU (pyl2_amo) sits in the data arrays' read-modify-write
       path
     - the RMW pass already reads, corrects and re-encodes the word there
   * - CMO by set/way (section 8)
     - a first pass reads the way and, if valid, replays as an operation by
       address on its line (OUT_RELINE); a way held by a miss, fill, probe or
       grant-ack entry (``set_locked_ways`` or the ops in S3, S4) parks and
       repeats the first pass when a holder of the set frees: a valid way
       makes it a waiter of the way's line (OUT_PARK, so later requests of
       that line queue behind it and cannot keep the way held; its wait is
       bounded by the holders and older waiters of the line), an invalid
       way parks it on the set only (OUT_PARK_WAY, no waiter of any line);
       parked, it claims its way, so no miss places a new line there
     - the S1 lock cam needs the line address, known only after the tag read;
       a fill may be granted before its FILL pass writes the way, so a way
       read as invalid or as the evicting victim can still receive a line
       granted before the command (R20)
   * - whole-cache walk (section 8)
     - one row op per set of each bank (OUT_ROW: no lock, no row write); its
       answer names the ways with work (valid for invalidate and flush, Dirty
       or owned for clean), every way held by a lock holder of the set or an
       op in S3 or S4, and every way with a parity error; each gets a set/way
       operation, so held ways go through the set/way park rule
     - a line granted before the command may still sit in its fill entry
       with its way invalid or holding the evicting victim (R25, as R20); S0
       passes per bank: 1 per set, 2 per way operated on, 1 VICTIM pass per
       Dirty line under clean or flush, 1 per ProbeAck and 1 replay after a
       line's probes, 1 per park (R21); 512 for an empty default cache,
       at least 16,896 for a full clean one, 25,088 for a full dirty one
   * - D lanes (section 3)
     - the lane select ``pyl2_d_lanes`` sits beside each bank in
       ``pyl2_top`` (one per bank), not inside ``pyl2_bank``
     - the bank bench, its reference model and the formal bank harness keep
       the slot interface; the fabric bench and the top-level tests cover
       the lanes
   * - CMO in flight
     - at most MSHRS/2 line operations per bank
     - leaves MSHRs to demand traffic while a walk runs
   * - bank CMO port
     - flat ports on pyl2_bank and pyl2_pipe (idle by default);
       ``pyl2_cmo_if`` joins them to the engine in pyl2_top
     - the bank and pipe benches and the formal harness instantiate the bank
       without an engine
   * - secondary misses (section 7)
     - the merge window closes at the lead's first R beat, not at its FILL
       pass
     - the fill entry copies the request, cap and join list at that beat,
       which also fixes the cap; joins and adopts stay possible for the whole
       memory latency, the grant sequence stays out of the hand-off, and no
       join can meet a FILL pass (R22) or a release of the same fill (R23)
   * - tag row (section 5)
     - one ``prefetched`` bit per way
     - PF_USEFUL counts exactly the first demand hit on a prefetched line;
       the row write of that hit clears it
   * - prefetcher training (section 12)
     - trained on demand misses and on first demand hits of prefetched
       lines
     - once prefetches cover a stream its misses stop; the hits on
       prefetched lines stand for them, so the stream keeps running


12. Prefetcher
---------------

``pyl2_pf``, one per bank (``PF_STREAMS`` = CLIENTS, ``PF_DEGREE`` = 4,
``PF_STRIDE_W`` = 7 in ``pyl2_pkg``)::

   S2 demand miss, or first demand hit      +---------------------+   pf_valid, pf_req
   of a prefetched line (client, idx) ----->| stream c = client c |-----------------> S0, below A,
                       (registered)         | last, stride, next, |<----------------- above scrub
                                            | budget, confirmed   |   pf_take
                                            +---------------------+

Training, per event (registered, so the update is one cycle after S2):

=====================================  ===================================================
event                                  stream update
=====================================  ===================================================
client's stream not live yet           live: last = idx, stride 0, not confirmed,
                                       budget 0 (stream c is client c's: a decode, no
                                       search and no replacement)
delta = idx - last is 0                nothing
delta = stride, stream not confirmed   confirmed; next = idx + stride; budget = PF_DEGREE
  or next not ahead of idx
delta = stride, confirmed, next ahead  budget + 1, at most PF_DEGREE (one more kept ahead)
other delta                            stride = delta if it fits 7 bits signed, else 0;
                                       not confirmed; budget 0
=====================================  ===================================================

last = idx on every event with a nonzero delta. So three misses at equal
strides confirm a stream and issue four prefetches; after that each demand
miss, or each first hit on a prefetched line (the misses the prefetcher
took away), keeps one more in flight. Strides are in bank-local lines: a
sequential stream is sequential in each bank, but with BANKS > 1 the bank
hash turns other strides into irregular bank-local deltas (stride 2 in the
odd build: 3, 2, 1, 3, 1, ...), which never confirm.

Issue: a stream with budget left whose ``next`` is in the 4 KiB page of its
last event (``idx >> (6 - log2 BANKS)`` equal) is a candidate; a round-robin
pick over the CLIENTS streams loads one registered request, which waits for S0; each take advances
``next`` by the stride and spends one budget. PF_EN low drops the waiting
request and all budgets; training stops.

Per stream the update is its own logic (the client decodes to its stream);
the only select over all streams is the round-robin pick into the request
register. ``pyl2_pf`` alone, pnr build, laid out by ``make pnr-check
PNR_UNIT=pf``: 7,076 cells, worst setup slack +640.3 ps at the slow corner.
Crowd build (16 clients), synthesis and netlist timing with the same flow
and SDC, measured by hand, no target: 26,133 cells, +720 ps.

Pipe: S0 takes a prefetch only when no C, MSHR work, due scrub or A candidate
goes, no A candidate is urgent, its tag sub-bank is free and ``can_alloc_pf``
(free MSHRs exceed PF_THRESHOLD) holds; it reserves an MSHR as an acquire
does. At S2 a prefetch whose line is present, locked, in the writeback buffer,
whose row has a parity error or whose set has no unlocked candidate way is
dropped (OUT_DONE; it wakes no waiter). Otherwise it is a miss (OUT_MISS, PF_ISSUED):
AR at once, the victim evicted as for a demand miss, the MSHR frees at hand-off
and the fill entry writes ``{tag, Clean, no sharers, prefetched}`` with no grant.
A demand acquire that meets the line before its first R beat adopts the
fill (section 7, secondary misses); later, or an Atomic, parks behind the lock
and replays after the fill. A demand clean hit or in-pipe AMO clears
``prefetched`` in its row write and counts PF_USEFUL.
