Test plan
=========

Last full run: the ``.ci/run`` of e2ab5c4 on a clean clone, all seven
builds: 775 top-level runs passed, 6 known failures (``merge_release_rejoin``
on the six builds with two or more clients; known issues, failing tests),
none failed; 609 unit-bench tests passed (``make units``). Its RTL is this
one but for the MSHR file's next-allocation split (10216b9), not yet run.
Status columns below are of that run; a unit-bench
row names the configurations its folder runs.

Review cases, error injection and scrub
---------------------------------------

Top-level tests (``dv/tests/cases``) written for the design-review cases and
the error-injection and scrub behaviour of the interface specification
(registers: ERR_INJECT; errors: scrub). A build with fewer clients than a
test needs skips it (testlist clients column).

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - case
     - test
     - status
   * - ReleaseData before the fill write: a store miss takes a victim
       Modified in another client that answers its ProbeI slowly; memory is
       fast, so GrantData is complete before the victim is done; the
       requester stores and releases at once; a later reader sees the store
     - ``release_before_fill_slow_victim`` (probe answer held 300 cycles),
       ``release_before_fill_fast_victim``
     - pass on the six builds with two or more clients (both variants)
   * - Interleaved R beats: one memory port returns the first beat of every
       outstanding burst before any second beat, with more misses in flight
       to one bank than MSHRS/4; every grant arrives with the right data
     - ``interleaved_r_beats``
     - pass on all seven builds (with the fill credit)
   * - RLAST on a wrong beat (memory unit bench): early at each beat k and
       late by 1 to 3 beats, IDs reused within a few cycles, then under
       backpressure, errors and poison; every fill gets BEATS beats, an
       early one's missing beats as errors with no R handshake while they
       are inserted; late beats dropped; one PROTOCOL report per burst
     - unit: ``early_rlast``, ``late_rlast`` (dv/unit/mem)
     - failed on the RTL before the fix; pass on default, max, pnr and odd
   * - S0 starvation: one bank, clients 0 and 1 hit sets of tag sub-bank 0,
       client 2 sets of sub-bank 1, clean hits back to back, four in flight
       per client; client 1's worst A-valid to first-beat latency stays
       within 12 + 2 x (11 other requests) x BEATS cycles
     - ``s0_starvation`` (3 clients or more)
     - pass on the five builds with three or more clients; client 1's worst
       latency with four in flight 29 cycles (default, max, bound 56) and 51
       (pnr, odd, crowd, bound 100)
   * - Single-bit error on a dirty victim: ERR_INJECT armed before the
       ReleaseData; the eviction writes golden data to memory; CE log
       (kind, bank, set, way, address, count 1), IRQ CE and ``irq_o``
     - ``ecc_single_bit``
     - pass on all seven builds
   * - Double-bit error on a dirty victim: the writeback beat carries WUSER
       poison; UE log DATA_UE, IRQ UE
     - ``ecc_double_bit_victim``
     - pass on all seven builds
   * - Scrub queue: a single-bit error injected into a fill is corrected on
       the first read (one CE) and rewritten; a later read logs nothing
     - ``scrub_queue``
     - pass on all seven builds
   * - Scrub walk: with SCRUB_EN the walk logs an injected error once and
       rewrites it; a further pass and a read log nothing new
     - ``scrub_walk``
     - pass on all seven builds
   * - Scrub rewrite against newer release data: the walk runs while the
       owner of lines whose L2 copies carry injected single-bit errors
       writes them back again and again; the newest data survives (the
       exact cycle race is a unit-level case)
     - ``scrub_race``
     - pass on all seven builds
   * - Flush done while a dirty line is still on its way to memory: a
       whole-cache or set/way flush reports DONE only when every writeback
       live when its last line operation finished has its memory B
     - top: ``cmo_done_after_b``; cmo unit: ``whole_cache_slow_b``
     - top: pass on all seven builds; cmo unit: pass on min, odd and default
       (engine with stand-in banks)
   * - Random traffic with single-bit injections at random times and banks,
       then a phase with the injection re-armed 1 to 8 cycles after each
       write that takes it, in one bank where every client stores, releases
       (L1s of four lines, no C gaps) and misses (four sets of WAYS + 4 lines,
       5..30-cycle memory, 30 % AMOs), so read-modify-writes land beside
       fill and ReleaseData writes; golden data, no UE, CE count bounded, one
       CE per controlled injection. An injection meeting two array writes in
       one cycle is counted by ``cover_inject_two_array_writes``
     - ``rand_inject`` (two seeds)
     - pass on all seven builds, two seeds each, with the AMO one-bank phase
       (the cover point: 634 hits in the merged coverage)
   * - Tag parity on acquires (ERR_INJECT TAG and WAY, the flip made by one
       hit's row write): a hit on the bad way and a miss into its set get
       Grant denied; UE log TAG_PARITY with bank, set, way, client; IRQ UE and
       ``irq_o``; a hit on another way of the set is served, and after its row
       write the bad way and the miss are served; WAY = WAYS flips nothing
     - ``err_tag_acquire``
     - pass on all seven builds
   * - Tag parity on DMA: a read (SLVERR on every beat), a full and a
       partial write (B SLVERR, nothing written) of the line in the bad way;
       a read of another way of the set OKAY; read and write OKAY after the
       row is written again
     - ``err_tag_dma``
     - pass on all seven builds
   * - Tag parity on maintenance: flush and clean by address of the line in
       the bad way end with ERROR and CMO_ERR, log TAG_PARITY, write nothing;
       a clean of another way of the set ends DONE and clears it, the flush
       then writes the line back; a whole-cache clean meeting a bad way ends
       with ERROR and still cleans every other line
     - ``err_tag_cmo``
     - pass on all seven builds


DMA port, maintenance commands, prefetcher
------------------------------------------

Top-level tests written from the interface specification (DMA port; registers:
maintenance commands, CTRL, PF_THRESHOLD, counters) before the three features
were built. Expected data is the golden memory's or is computed in the test
from the written bytes; memory accesses are counted per line by the memory
model (AR, AW, B with cycles). The DMA model predicts every response: an R
beat is SLVERR exactly when its bytes meet a poisoned or double-bit 64-bit
word of the golden line (memory beats read with RUSER poison or an RRESP error
count as poisoned), and B is SLVERR when one of the burst's lines had an
errored memory B while the burst was open; anything else must be OKAY. The
error tests also state each beat's expected response from the words they
poisoned.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - case
     - test
     - status
   * - DMA read miss reads memory once and does not allocate (next acquire
       reads memory); hit reads no memory; a four-line INCR half present;
       DMA_READS counts line operations
     - ``dma_read_hit_miss``
     - pass on all seven builds
   * - DMA write miss: full line written to memory with no read, partial
       line with strobes; B after the memory B; no allocation; write hit
       merges into L2 with no memory write; DMA_WRITES
     - ``dma_write_hit_miss``
     - pass on all seven builds
   * - Narrow (sizes 0..4), unaligned, line-crossing INCR, WRAP 2/4/8/16,
       FIXED, random and empty strobes; absent and present lines; reads of
       every burst kind against per-byte expected data, then acquires
     - ``dma_narrow``
     - pass on all seven builds
   * - Order per ID with slow memory: a same-ID hit after a miss is answered
       after it (writes and reads); different IDs complete
     - ``dma_id_order``
     - pass on all seven builds
   * - Read of a line M (and E) in an L1 returns the L1's data; owner to S;
       a later store is seen by the next read
     - ``dma_read_dirty_l1``
     - pass on all seven builds
   * - Partial DMA write to a line dirty in an L1 (requirements corner case):
       merged over the L1's data, owner invalidated, no memory write
     - ``dma_write_dirty_l1``
     - pass on all seven builds
   * - Partial DMA write miss, then AcquireS or AcquireM of the line before
       its memory B: merged bytes over old memory data, no AR before that B
     - ``dma_write_miss_acquire``
     - pass on all seven builds
   * - Refused bursts (4 KiB-crossing INCR, WRAP of 3 or unaligned, FIXED of
       17, AxBURST 3, AxSIZE 5 and 7) between legal ones: SLVERR, no probe, no
       memory access, no change, one DMA protocol error each, counters count
       legal line operations only
     - ``dma_refused``
     - pass on all seven builds
   * - Random legal bursts beside random client traffic on the same lines;
       DMA writes placed in each line's golden order; reads checked against
       the versions since their AR; counters against line operations
     - ``dma_random`` (two seeds)
     - pass on all seven builds
   * - DMA read of a line in the writeback buffer (memory B delayed 2,000
       cycles) takes the victim's data with no memory read; a DMA partial
       write of it writes memory only after the victim's B, merged over it
     - ``dma_wb_race``
     - pass on all seven builds
   * - A write burst whose W beat count is not AWLEN+1: a late WLAST (INCR,
       eight beats for AWLEN 3) and an early one, then a whole burst of the
       same ID: B SLVERR, SLVERR, OKAY, a DMA protocol error logged with the
       burst's line, nothing written outside each burst's range (the
       neighbouring line's Modified L1 copy kept)
     - ``dma_wlast_error``; unit: ``wlast_early``, ``wlast_late``,
       ``wlast_missing``, ``wlast_random`` (dv/unit/dma)
     - failed on the RTL before the fix (min, seed 29120: BRESP OKAY, line
       L+1 overwritten); pass on all seven builds
   * - MSHR bench: a DMA write miss waits for its line's writeback entry;
       that entry's B frees it while the AW register is held at a closed
       port and a waiting victim takes the entry at once; once the port
       opens the write goes within 20 cycles, after its line's B
     - ``dma_wait_reuse`` (dv/unit/mshr)
     - failed on the RTL before the fix; passes on min, odd and default
   * - MSHR bench: two writeback entries marked superseded by younger writes
       of their lines free; two dirty victims are reserved with their gap
       swept over 0 to 7 cycles, so that a reservation of a marked entry meets
       another entry's VICTIM done; both victims' lines must match the cam
       while their B is held
     - ``reserve_at_supersede`` (dv/unit/mshr)
     - failed on the RTL before the fix (gap 2, second victim not found;
       ``reserved_entry_not_superseded`` fires first with the checker bound);
       passes on min, odd and default
   * - MSHR bench, grant-ack table: clean hits take each freed entry while a
       fill entry waits; and a fill entry waits while lower entries are
       refilled by new misses; each counted in freed entries
       (``fill_gack_wait_in_bound``: at most 2 x FILLQ - 1 cycles with a free
       entry pass a waiting fill entry)
     - ``gack_hits_vs_fill``, ``gack_fill_order`` (dv/unit/mshr)
     - failed on the RTL before the fix (18 entries freed, the fill never
       served); pass on min, odd and default
   * - MSHR bench, wakeup around an allocation's S1: a clean hit's
       grant-ack entry holds way 1 of a set; its E is swept from 4 cycles
       after a new op's S1 to 4 before (offsets read at the ports, S1-2 to
       S1+2 required). A miss whose only candidate way is way 1 parks on the
       set exactly when its E came at S1 or later, then replays once, after
       the E; a new acquire of the entry's line parks behind an older waiter,
       which is granted first, and replays at least once and at most once
       per free of the line since its S0
     - ``free_near_alloc_s1`` (dv/unit/mshr)
     - passes on min, odd and default (``make -C dv/unit/mshr``, seed 1,
       commit 6c350d7; not in the run above); fails with deliberate bug
       ``pipe_set_free_dropped`` (min: set waiter lost at E in S1); passes
       with ``alloc_s1_old_line`` (known issues, ``alloc-s1-bypass``)
   * - MSHR bench, grant-ack table, retry waiters against fill entries: a
       clean hit that found the table full retries while two fill entries
       wait; each round one entry frees and a new miss keeps a fill entry
       waiting; the woken replay must get an entry within two freed entries.
       Two entries freed in consecutive cycles: the replay takes one, a fill
       entry the other. Two retry waiters: each served within three freed
       entries. Three retry waiters and three entries freed in a row: all
       three woken, oldest first, before any replay's S2; a fresh hit then
       finds no entry; each replay finds its own. ``pyl2_gack_turn_sva``
       checks the kept entries and, with nothing kept, at most one fill
       grant per wake
     - ``gack_retry_vs_fill``, ``gack_retry_two_freed``,
       ``gack_retry_two_waiters``, ``gack_retry_burst`` (dv/unit/mshr)
     - ``gack_retry_vs_fill`` failed on the RTL before the fix (min: 18 of
       18 freed entries to fill entries, the hit retried at each); all
       pass on min, odd and default (max not run this round);
       ``gack_retry_burst`` fails on the RTL before (the fresh hit takes a
       freed entry) and on a version that woke one waiter at a time
   * - Response rules: legal bursts of every kind, exclusive ones and other
       AxCACHE/AxPROT values included, get OKAY on every beat (never EXOKAY
       or DECERR); each refused kind gets SLVERR on every R beat or on B, with
       no memory access; a read gets SLVERR on exactly the beats in a poisoned
       memory beat, as a miss and as a hit; a write miss whose memory write
       fails gets B SLVERR, and OKAY once memory answers OKAY. (An earlier version
       checked a placeholder port that answered SLVERR to every burst.)
     - ``dma_slverr``
     - pass on all seven builds
   * - Read miss with an RRESP error, then RUSER poison, on each memory beat
       in turn: whole-line, one-byte, one-word and two-line reads get SLVERR on
       exactly the beats in the errored memory beat and right data elsewhere;
       one memory read per DMA read (no allocation); UE log MEM_READ or
       POISON_IN with bank, set and address
     - ``dma_read_miss_error``
     - pass on all seven builds
   * - Read hit of a double-bit word (ERR_INJECT into a released dirty line),
       a RUSER-poisoned fill and an RRESP-errored fill: whole-line, narrow and
       WRAP reads get SLVERR on exactly the beats whose bytes meet a bad word;
       no memory read; UE log DATA_UE
     - ``dma_read_hit_error``
     - pass on all seven builds
   * - Write miss whose memory write gets BRESP SLVERR (full line, partial,
       and the middle line of a three-line burst whose other lines hit): B
       SLVERR after the memory B, the hit lines written and not sent to
       memory; a burst of hits and a miss with memory OKAY get OKAY; UE log
       MEM_WRITE
     - ``dma_write_miss_error``
     - pass on all seven builds
   * - Poison under partial DMA writes into a present line with every word
       poisoned (RUSER fill): a word written whole clears, also from two
       beats of one burst; 4 bytes, an empty-strobe beat, or two 4-byte
       bursts keep it; a word-per-beat read gets SLVERR on exactly the kept
       words. A double-bit word stays bad under a 4-byte write and is cleared
       by an 8-byte one
     - ``dma_partial_poison``
     - pass on all seven builds
   * - Back-to-back DMA read hits against misses: one bank takes one-beat
       DMA read hits with AR on consecutive cycles and RREADY high, a write
       miss every 64th, while clients (up to half the MSHRs, one operation
       each) miss and store into other sets of that bank, until every client
       operation is done; each within 2,000 cycles of being queued, all data
       checked. Whether the S0 hold of DMA requests engages is not visible at
       the ports and was not measured; the run reports the DMA R beats it got
     - ``dma_hit_stream``
     - pass on all seven builds; DMA R beats a cycle during the stream 0.37
       (min), 0.15 (odd), 0.12 (pnr), 0.44 (solo), 0.12 (crowd), 0.15
       (default), 0.04 (max); worst client wait 72 to 183 cycles
   * - Clean, flush, invalidate by address of lines M in an L1, Dirty in L2
       only, E, shared and absent: memory contents, L1 states, memory writes
       per line, reread hit or miss, WRITEBACKS
     - ``cmo_addr``
     - pass on all seven builds
   * - By set/way with lines placed by partition mask; empty way; SET and BANK
       bits above the build ignored; WAY >= WAYS and reserved OP or SCOPE end
       with ERROR and no probe, write or state change
     - ``cmo_setway`` (WAY >= WAYS not expressible with 16 ways)
     - pass on all seven builds (odd since CMO_SETWAY kept WAY bit 19; before,
       ways 8..11 went to way - 8)
   * - Whole-cache flush, clean, invalidate over lines in every bank
     - ``cmo_all``
     - pass on all seven builds
   * - Whole-cache flush and clean under random traffic: lines outside the
       traffic written back (and gone) at DONE
     - ``cmo_all_traffic``
     - pass on all seven builds (flush times: known issue ``cmo-walk-time``)
   * - Set/way flushes under traffic in one set while partition masks change
       (requirements corner case): one to three PART_MASK writes between each
       flush's CMO_CMD write and DONE (a write followed by a status read that
       still shows BUSY counts as in flight; none in a run fails it); a dirty
       line pinned in way 0 flushed at the end
     - ``cmo_setway_mask``
     - pass on all seven builds, with 40 (solo) to 94 (default) mask writes
       seen in flight
   * - Starvation probes, against a stated bound of 5,000 cycles of
       continuing hot traffic (the specification gives none): a set/way
       clean, flush or invalidate of the way of a line two clients keep
       re-acquiring; a whole-cache walk meeting such a line; a miss into a
       set whose ways are all held, and a clean hit waiting for a grant-ack
       entry, while other clients keep hitting the set
     - ``cmo_setway_hot_line``, ``cmo_walk_hot_line``, ``set_full_hot_hits``
     - pass on min (run on min only): worst BUSY 67 cycles, walks 1,379 to
       1,399 against 1,302 idle, held-set misses 54 to 105, grant-ack waits
       182 to 221; ``cmo_setway_hot_line`` failed before the set/way park
       became a line waiter (design review M7)
   * - DONE only after the B of every writeback (memory B delayed 1,500
       cycles): by address, set/way, whole cache, and a demand victim's
       writeback started just before the command
     - ``cmo_done_after_b``
     - pass on all seven builds
   * - CMO_CMD written while BUSY: PSLVERR, CMO_CMD keeps the running
       command, neither refused invalidate runs
     - ``cmo_busy``
     - pass on all seven builds
   * - A sequential read stream (stride 1, sequential in every bank) and a
       stride of two bank-local indices in one bank, with PF_EN and
       PF_THRESHOLD 1: PF_ISSUED (and for stride 1 PF_USEFUL) above 0; HITS + MISSES = acquires; memory reads =
       MISSES + PF_ISSUED; no read outside the stream's pages
     - ``pf_stream``
     - pass on all seven builds (stride 1: 208 to 250 of 256 acquires hit
       prefetched lines)
   * - PF_THRESHOLD = MSHRS and 63, and PF_EN off: no prefetch; register reset
       and width
     - ``pf_threshold``
     - pass on all seven builds
   * - Random traffic with PF_EN and a streaming client over shared lines:
       golden data, PF_ISSUED above 0
     - ``pf_random``
     - pass on all seven builds
   * - Read of a line in the writeback buffer (memory B delayed 3,000
       cycles): AcquireS and AcquireM get the data with no memory read
     - ``wb_forward``
     - pass on all seven builds
   * - A reread of a dirty victim while fill credits are all taken (70 %
       random D backpressure, R 150..300 cycles) and its write gets a fast
       B (1..3 cycles), the entry then free for the next dirty victim:
       client AcquireS and DMA reads get the victim's data
     - ``wb_forward_after_b``
     - pass on all seven builds
   * - Two writeback entries of one line (memory B delayed 3,000 cycles):
       a clean by address or an eviction makes the first, client 0 stores
       again and the line is evicted into the second; a client or DMA read
       gets the second's data with no memory read, and memory ends with it
     - ``wb_two_entries_same_line``
     - pass on all seven builds
   * - Flush while a fill waits for its victim (victim's probe answer held
       500 cycles, grant and store before it): whole cache, set/way of the
       fill's way, by address; then the same with the line released before
       the command. At DONE memory holds the store, no L1 holds the line
     - ``cmo_flush_pending_fill``
     - pass on all seven builds (solo runs the first three rounds only: one
       client)

Not covered yet by these tests: that lines allocated behind a whole-cache walk are
left alone; that a prefetch is dropped for a present or locked line and
that a demand waits behind its line's prefetch (both seen only through
memory-read counts and golden data). DMA reads are checked per line operation (a read's
run of beats in one line): every beat of it must fit one version of the line,
one that was the latest at some time since the AR; which version (the
operation's serialization point) is not known at the ports. The golden
memory takes a line's value from memory at its first use, or just before a
DMA write miss changes memory, whichever is first, so a read ordered before
that write is checked against the old value. With this check
the DMA tests (and ``wb_forward_after_b``, ``wb_two_entries_same_line``,
``err_dma_bad``) pass on all seven builds.

The DMA tests were also run against the testbench's behavioral L2
(``tb_l2_stub``, built with ``TB_STUB``; one burst at a time, misses
allocate, no memory writes, registers read 0): every data check passes there,
and its two planted faults (``+stub_bug=5``: a DMA read does not snoop the
owner; ``+stub_bug=6``: WSTRB ignored) are caught by ``dma_read_dirty_l1``,
``dma_write_dirty_l1``, ``dma_narrow`` and ``dma_random``.

I/O adapter unit bench
----------------------

``dv/unit/dma``: the adapter alone, against an AXI4 master with a golden byte
memory (beat addresses and lanes from the AXI4 rules) and a bank model per
bank (random accept, latency and beat order; poisoned words and failing
writes by line). Every test also checks one line operation per line touched.
Status: all eleven (the seven below and ``wlast_early``, ``wlast_late``,
``wlast_missing``, ``wlast_random``) pass on each of the seven
configurations, seed 1 (77 runs).

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - case
     - test
     - status
   * - Full, narrow, unaligned, line-crossing INCR; WRAP of two and four lines
       starting inside a line; FIXED with later beats winning; reads back
     - ``directed``
     - pass
   * - Rounds of random legal writes (random strobes) then reads, 16 IDs
     - ``random``
     - pass
   * - Reads of one region while another is written
     - ``concurrent``
     - pass
   * - Refused bursts among legal ones: SLVERR, no operation, one DMA
       protocol error each
     - ``refused``
     - pass
   * - Poisoned words on reads (SLVERR only where the beat's bytes meet one),
       failing line writes (B SLVERR)
     - ``errors``
     - pass
   * - Slow banks (15 % accept, up to 120 cycles) and 30 % BREADY/RREADY
     - ``slow_bank``
     - pass
   * - 256-beat INCR bursts: more lines than line buffers
     - ``long``
     - pass

Same-set misses, ReleaseAck order, mutant tests
-----------------------------------------------

Top-level tests written to reach cases that planted faults (``dv/faults``)
and mutants (``dv/mutants``) showed unreached, and unit-bench tests named by
the mutants table.

.. list-table::
   :header-rows: 1
   :widths: 50 22 28

   * - case
     - test
     - status
   * - A set full of dirty or L1-Modified lines; every client misses several
       new tags of it at once under one-way, two-way and full partition
       masks; golden data, one grant and one E per acquire, one memory read
       per missed line, inclusion, no tag in two ways
     - ``miss_same_set_b2b``
     - pass on all seven builds
   * - Victim choice with same-set ops one and two stages ahead: every set
       full, every client's mask one or two ways; client 0 streams reads in
       one bank with PF_EN and PF_THRESHOLD 0, and after each demand the other
       clients miss new tags of the set a prefetch is asked for, A on
       consecutive cycles (a prefetch books no data cycles, so it can pass S0
       between two acquires of one set); golden data, single writer, one grant
       and one E per acquire, inclusion each round; formed: memory reads of
       two lines of one set within 1 and 2 cycles, one of them a prefetch
     - ``victim_choice_ahead``
     - pass on all seven builds (max at 20 rounds); 5 to 46 prefetches, up to
       five pairs of reads within one cycle, each with a prefetch, 17 to 85
       within two; does not catch ``victim_ignores_ahead`` on min (Deliberate
       test bugs for the bound checkers); a testbench fault on default (burst
       tags overlapping between rounds with eight clients) was fixed
   * - Same-set misses into free ways: every client misses new tags of one
       set at once while the set has invalid ways (never used, or Clean lines
       released by their holder); golden data, one grant and one E per
       acquire, one memory read per missed line, inclusion, reread golden;
       formed: memory reads of the burst within 2 cycles
     - ``victim_ahead_free_ways``
     - pass on all seven builds (close reads: min 54, pnr 132, odd 123, solo
       52, default 270, crowd 304, max 354); with ``victim_ignores_ahead``
       planted, min and pnr take the same cycle counts: not caught
   * - A prefetch between same-set acquires of a free set: client 0's third
       stride-one miss confirms its stream, another client misses new tags of
       the first prefetched line's set 0 to 9 cycles later; inclusion each
       round, one read per line, one grant and one E per acquire; formed:
       PF_ISSUED and an acquire's read within 1 cycle of the prefetch's
     - ``victim_ahead_prefetch``
     - pass on all seven builds (160 prefetches and 18 to 26 reads within 1
       cycle on min, pnr, odd, default and max; crowd 15 rounds: 60 and 7; solo
       7 rounds: 11 and 5); with ``victim_ignores_ahead`` planted, min and pnr
       take the same cycle counts: not caught
   * - A miss right behind a clean hit of its set, its one allowed way
       holding the hit's unacknowledged grant (0 to 3 cycles behind, AcquireS
       and AcquireM hits); no probe against an open grant, inclusion, one
       grant and one E per acquire; formed: hit with no read, miss read once
     - ``victim_ahead_clean_hit``
     - pass on all seven builds (32 of 32 formed); with
       ``victim_ignores_ahead`` planted, min and pnr take the same cycle
       counts: not caught
   * - A flush by address one stage ahead of a same-set miss: a line Dirty
       in the L2 with no L1 copy, the set's other allowed way held (client
       0's partition mask allows that way only, or that way and one held by
       its own open grant with GrantAck held back); the flush through APB and
       a same-set AcquireS swept from -4 to 20 cycles around the CMO_CMD
       write (50 rounds); golden data, one grant and one E per acquire, the
       flushed line written once with its latest data, the new line read
       once, DONE with no write waiting for its B, inclusion each round;
       formed: the first offset whose acquire waits behind the flush
     - ``victim_ahead_cmo``
     - pass on all seven builds (a boundary at offset 1 in the mask rounds and
       0 in the held rounds on each); with ``victim_ignores_ahead`` planted
       (min) ``one_evictor_per_victim`` fires at cycle 879, the mask round at
       offset 1: caught
   * - One client holds D ready low while it sends two or three Releases to
       one bank; ReleaseAck count, sink and per-bank order after the hold
     - ``release_ack_order``
     - pass on all seven builds
   * - As ``release_ack_order``, one bank, four to six Releases and
       ReleaseDatas waiting while D is held, more than the client's D return
       holds, so the bank picks the order of the rest
     - ``release_ack_order_deep``
     - pass on all seven builds (6 of 6 rounds formed); catches
       ``d_return_youngest`` on min
   * - Three atomics miss into one set where each client may use one way;
       each completes, its line read once
     - ``amo_miss_one_way``
     - failed on min, pnr, odd, solo, crowd and default on the RTL before the
       fix (each fill evicted by another atomic's miss before its read-modify-
       write); with the fix (an atomic replays once its fill entry frees)
       passes on all seven builds
   * - Pipe bench: DMA read hit beats and done carry the request's tag; a
       parked DMA read does not stop the holder's replay behind it
     - ``dma_read`` (dv/unit/pipe)
     - pass on min, odd, solo and default
   * - Pipe bench: a clean hit with no free grant-ack entry retries with its
       hit way; same-set misses right behind it and later park on the set
       instead of evicting that way; the replay hits and grants E with the
       line's data
     - ``retry_way`` (dv/unit/pipe)
     - failed on the RTL before the fix (the retry carried way 0, a later
       same-set miss evicted the hit way and the replay missed); passes on
       min, odd, solo and default
   * - Pipe bench: a demand miss and the first hit of a prefetched line train
       the prefetcher; a second hit does not
     - ``pf_train`` (dv/unit/pipe)
     - pass on min, odd, solo and default
   * - Pipe bench: a dataless Release offered in the cycle of its fill
       entry's FILL; the FILL is taken after the merge report
     - ``release_before_fill`` (dv/unit/pipe)
     - pass on min, odd, solo and default
   * - Pipe bench: a tag parity error in another way of the set denies a miss
       (TAG_PARITY) and lets a hit on a good way through
     - ``parity_other_way`` (dv/unit/pipe)
     - pass on min, odd, solo and default
   * - MSHR bench: the younger writeback of a line leaves once the older
       one's B frees its entry, while other lines still wait; AW alternation
       of DMA writes and writebacks, W in AW order
     - ``write_release``, ``wr_mux_alternate`` (dv/unit/mshr)
     - pass on min, odd and default
   * - Fabric bench: D slots valid in the first cycle after reset
     - ``d_reset_release`` (dv/unit/fabric)
     - pass on all six bench configs
   * - Bank bench: a prefetch miss takes as victim a line Modified in an L1
       whose ReleaseData follows 0 to 19 cycles later; the dirty data reaches
       memory (design review PA1)
     - ``pf_victim_release`` (dv/unit/bank)
     - passes on min and default (seed 1); failed on min before the fix
       (``victim_data_booked``)
   * - Fabric bench: every bank keeps a probe for client 0 while its B queue
       takes one copy in two cycles; the banks take turns (design review F1)
     - ``b_bank_rr`` (dv/unit/fabric)
     - pass on min, odd, default and max (seed 1; default seeds 1 to 5);
       failed on default before the fix (bank 1: 4 of the first 40)
   * - Arrays bench: no parity flag without a read; 1R1W RAM read data holds
       while the read port idles
     - ``tagdir_no_parity_flag_without_read``,
       ``regfile_1r1w_read_data_holds`` (dv/unit/arrays)
     - pass on min, odd, default and macros

Secondary misses, D held by one client, flush of a granted fill
---------------------------------------------------------------

Top-level tests (``dv/tests/cases/tests_merge.svh``) written from the
interface specification (client ports: secondary misses; rules H2 to H4;
registers: maintenance commands, PF_USEFUL) before merging, D return by lanes
and walks by row were in the RTL. The model checks every run of these tests:
each grant's sink unused by any grant not yet acknowledged (all tests),
grants of a line in the order their acquires were accepted when accepted more
than 16 cycles apart (``order_check``; first-valid cycle of the first beat),
and no second memory read of a line while an acquire accepted before the
previous read's data still waits and no ProbeI, Release or memory write of
the line came since (``fill_read_check``). Expected caps, probes and read
counts are the specification's tables. Memory latency is fixed (300 to 784
cycles) so that every acquire of a group reaches its bank inside the merge
window, unless a row says otherwise.

Status in the ``.ci/run`` of e2ab5c4 (the figures are those of 3f05cb3
too): every test of this section passes on
every build it runs on but ``merge_release_rejoin`` (its case cannot form,
every build; known issues, failing tests). ``bench_merge_stream`` (default) printed 1.00 reads
per line, 134.60 cycles to the first beat for primaries and 134.92 for merged
secondaries; ``bench_pf_gain`` (default) 0.03 and 0.13 lines a cycle for one
client with PF_EN off and on, 0.21 and 0.69 for eight; ``bench_adopt_latency``
(default, demanding each prefetch read it sees): 65.96 cycles for 352 demands
that met their prefetch in flight, 73.22 for 32 plain misses.
``merge_gack_short`` with E held 600 to 900 cycles passed on min, pnr, odd,
default, crowd and max (4, 8, 6, 16, 8 and 32 grants unacknowledged at once:
every entry). ``merge_adopt_prefetch`` with two training misses per bank and the
stream walking on formed 4 of 4 rounds on all seven builds.
``d_lane_hold`` passes without lanes as well: no planted fault has
shown that it fails on a D return that blocks a bank.

.. list-table::
   :header-rows: 1
   :widths: 46 22 32

   * - case
     - test
     - requirement or review row
   * - Two, three and all clients AcquireS one absent line 20 cycles apart:
       every one GrantData S (the primary too), one memory read, no probe, in
       arrival order; a second round with 40 % D backpressure and late E
     - ``merge_two``, ``merge_three``, ``merge_all``
     - secondary-miss merging (requirements, pyl2_mshr); spec secondary
       misses, join row
   * - AcquireS after the primary's E grant: ProbeS to the E holder, S; once
       with the fill waiting on a dirty victim answered 500 cycles late
     - ``merge_late_after_e``
     - spec secondary misses, "granted E: waits" row
   * - AcquireM after AcquireS (and a joiner) on a pending fill: S grants,
       ProbeI to each reader, GrantData M; an AcquireS after the AcquireM
       waits behind it (ProbeS to the writer)
     - ``merge_acquirem_parks``
     - spec secondary misses, "once a request waits, no later request joins"
   * - PF_EN, trained stream that walks on against a 700-cycle memory until a
       prefetch read leaves; a demand (AcquireS, then AcquireM) of the line
       whose prefetch is in flight: GrantData E or M, one
       memory read, PF_USEFUL +1, a later acquire of the line counts nothing
     - ``merge_adopt_prefetch``
     - spec secondary misses, adopt row; registers, PF_USEFUL
   * - Merge while the fill's victim is evicted from a dirty L1 copy
       (answered at once and 300 cycles late): S to every reader, one read,
       the victim written back once with the holder's data
     - ``merge_victim_dirty``
     - requirements corner case (inclusive eviction of a Modified line while
       a miss waits on the set), with merging
   * - Join, Release into the fill and rejoin while the FILL pass waits on a
       victim answered 600 cycles late: S, S, S with one read and no probe;
       inclusion after the fill; a writer's AcquireM probes the rejoined
       client
     - ``merge_release_rejoin``
     - design review R23
   * - Second AcquireS issued 28 to 47 cycles after the primary's AR
       (40-cycle memory), sweeping the fill's arrival and FILL pass, grants
       held back by a held (D low 120 cycles) or stalled (70 %) D return:
       joined (S, S, no probe) or parked (E, ProbeS, S), nothing else;
       inclusion; the next AcquireM probes every holder
     - ``merge_join_fill_pass``
     - design review R22
   * - Readers of a fill drop and acquire again, back to back, 20 times,
       while an AcquireM and a DMA write wait on the line: the AcquireM's
       grant and the DMA write's B each within memory latency + 2,000 cycles
       of their issue
     - ``merge_joins_starve_parked``
     - design review R24; worst-wait figure of the requirements as the bound
   * - Fill with an RRESP-errored and a RUSER-poisoned beat merged into up to
       four readers: each grant S, not denied, both beats corrupt (per-beat
       model compare); UE log MEM_READ or POISON_IN
     - ``merge_fill_errors``
     - spec secondary misses ("same corrupt beats"); errors, RRESP and poison
   * - Up to twelve lines of one bank each acquired by up to eight clients at
       once, E held back 600 to 900 cycles: more grants than the bank's
       grant-ack entries; unique sinks, one read per line, the first line's
       readers all S with no ProbeS, at least MSHRS grants unacknowledged at
       once
     - ``merge_gack_short``
     - spec secondary misses ("each has its own sink"); R2
   * - Random loads, stores, atomics, releases and drops by every client on
       six lines of one set, two ways allowed (constant misses on shared
       lines), 40..150-cycle memory with backpressure; golden memory
     - ``merge_rand_hot`` (two seeds)
     - the four invariants of the requirements, with merging
   * - Eight clients read one stream together (64-cycle memory): memory
       reads per distinct line (must be 1.00), mean A-to-first-D cycles of
       primaries and of secondaries accepted before the primary's grant
     - ``bench_merge_stream`` (default)
     - architecture, section 7 (secondary misses); README, Measured results
   * - One client walking fresh pages a line at a time, PF_EN, 64-cycle
       memory, demanding each prefetch read seen at the memory port while it
       is in flight: mean A-to-first-D cycles of demands that met their
       prefetch in flight, against plain misses; fails if none met one or
       PF_USEFUL rose by less than their number
     - ``bench_adopt_latency`` (default)
     - architecture, section 7 (secondary misses); README, Measured results
   * - One client, then eight, streaming with two acquires in flight each,
       PF_EN off and on: lines granted a cycle
     - ``bench_pf_gain`` (default)
     - requirements, pyl2_pf (a reported figure); README, Measured results
   * - Client 0 holds D low 10,000 cycles with a hit, a miss and a Release
       answered meanwhile; the others run loads and stores in the same banks:
       none waits more than 2,000 cycles for D; client 0's answers arrive
       afterwards and are checked
     - ``d_lane_hold``
     - D return by lanes; rule C2; worst-wait figure as the bound
   * - Whole-cache (two lines) and set/way flush started while lines granted
       M before the command wait for their FILL pass (victims answered 500
       cycles late), the lines dirty in client 0: DONE only after each line's
       writeback B, memory holds client 0's data, no L1 holds the lines
     - ``cmo_flush_granted_fill_pending``
     - design review R25; spec maintenance commands ("a line granted before
       the command counts as present")
   * - Pipe bench: an AcquireS meeting an AcquireS lead joins it (HITS), any
       acquire meeting a prefetch lead adopts it (PF_USEFUL, HITS, training
       once); an AcquireM or Atomic, a waiter on the line or a shut window
       parks; no grant-ack entry, D message or row write at S2
     - ``merge`` (dv/unit/pipe)
     - pass on min, odd, solo and default
   * - MSHR bench: joins until the first R beat (one read; GrantData S to the
       primary, then each secondary in arrival order, a sink each; the
       primary's Release merged before the FILL clears only its bit; no join
       offered after the first beat); a demand adopting a prefetch's miss
       (GrantData M, owned, not prefetched); a waiter on the line shuts the
       window
     - ``join``, ``adopt``, ``join_behind_waiter`` (dv/unit/mshr)
     - pass on min, odd and default
   * - Bank bench: loads of one line from up to four clients within the
       memory latency: one read, all S, no probe; a load behind a parked
       store is served after it (ProbeS to the writer)
     - ``merge_join`` (dv/unit/bank)
     - pass on min and default

Maintenance under traffic, memory-port faults, DMA W lead, sizes, register header
---------------------------------------------------------------------------------

Added after the ``.ci/run`` of e2ab5c4; status from runs of each test on its
builds (``python3 dv/run_tests.py --only``) and ``make test BUILDS=min``.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - case
     - test
     - status
   * - Invalidate by address, by set/way and whole cache, clean by address
       and by set/way, flush by address, under random traffic of every client
       in the commanded set and one-line DMA bursts. Line scopes: 24
       commands, alternately on a line pinned Dirty in the way every
       partition mask leaves out (checked exactly) and on a traffic line or
       way; whole cache: three walks over Modified, L2-Dirty and clean lines
       in sets the traffic does not use. A command counts as formed when a
       status poll finds a traffic line of its set Modified or with an
       acquire in flight; BUSY within 5,000 cycles (line scopes) and 40,000
       (walk), the tests' bounds
     - ``cmo_inval_addr_traffic``, ``cmo_inval_setway_traffic``,
       ``cmo_inval_all_traffic``, ``cmo_clean_addr_traffic``,
       ``cmo_clean_setway_traffic``, ``cmo_flush_addr_traffic``
     - pass on min, odd and default (``cmo_flush_addr_traffic`` on min also
       on 10 more seeds); every command formed; worst BUSY 132 to 252 cycles
       (285 on the extra seeds), walks 4,860 to 10,209. A traffic line's
       memory copy at DONE may also be a version since the start with a DMA
       write miss of the line merged whose B has not come (the golden memory
       places a DMA write at its B); a copy left undecided by dropped
       versions fails
   * - Early RLAST on chosen fills and at a rate (missing beats corrupt,
       poisoned, MEM_READ and PROTOCOL logged, interrupt); late RLAST by 1 to
       3 beats (extra beats SLVERR and poisoned, dropped, PROTOCOL logged);
       stray R beats and stray B, idle and between fills or during a flush's
       late B (dropped, PROTOCOL logged, the fills and the flush unaffected);
       BRESP SLVERR under clean and flush by address, flush by set/way and a
       whole-cache clean (ERROR, CMO_ERR, MEM_WRITE logged); then fault-free
       traffic logs nothing
     - ``mem_rlast_early``, ``mem_rlast_late``, ``mem_stray_rid``,
       ``mem_stray_bid``, ``cmo_bresp_error``
     - pass on min and default; ``mem_rlast_early`` and ``mem_rlast_late``
       also on odd and pnr (128 bits: one to three beats missing, each
       poisoned beat's DATA_UE may count, MORE then set)
   * - W before AW (AXI4): W offered before or with its AW, AW 0 to 12 cycles
       behind, random writes and reads beside clients, R and B backpressure;
       no W taken before its AW, data by the golden memory and a full
       read-back; per ID a write miss then hit and a read miss then a shorter
       read hit under slow memory and R and B ready at 30 %
     - ``dma_w_before_aw``, ``dma_w_id_order``
     - pass on min and default; an undecided DMA read beat now fails every
       DMA test (0 on min, odd and default)
   * - Lines at address 0 and at the top of a 32- and a 56-bit space, set 0
       and the last set, tag 0 and the highest tag, in every bank: stores,
       loads, atomics, maintenance by address and set/way, DMA partial writes
       and WRAP reads, an RRESP error's log address; every source ID of 1 and
       6 bits in flight
     - ``sizes_addr_extremes``, ``sizes_all_sources`` and 20 tests of the
       list on ``sets16`` and ``sets32k``
     - sets16 and sets32k: 22 of 22 pass each (``make coverage`` in the
       ``.ci/run`` of 91560a8); ``rand_evict`` failed on sets32k before the
       writeback buffer's superseded-mark fix
   * - PF_THRESHOLD between its ends: prefetch reads at the ports while
       memory holds every read, against MSHRS - threshold - busy demand
       MSHRs, and not throttled when fewer are busy
     - ``pf_threshold_middle``
     - pass on min and default
   * - Register header against the block: every offset, reset value, field
       mask and W1C, RO and RW rule of ``include/pyl2_regs.h``, through
       DPI-C on ``pyl2_csr``
     - ``hdr_*`` (dv/unit/csr)
     - pass on default, min, max and odd
   * - C data beats marked corrupt by an L1 (client rule C7): a ProbeAckData
       answering a DMA write's ProbeI and a ReleaseData, each with one corrupt
       beat, log one POISON_IN with the sender, bank, set and address (a
       DMA write's merge may add a DATA_UE); the line reads back with that
       beat corrupt and the rest golden, one DATA_UE per read of it, DMA
       SLVERR on its bytes only. A ProbeAckData answering another client's
       AcquireS logs POISON_IN first (CLIENT the sender or the requester),
       then at most the grant's DATA_UE. ``fill_rresp_error`` and
       ``fill_poison`` also count 2 or 3 UE errors (fill, ProbeAckData,
       the grant's read)
     - ``c_corrupt_beat_logs``
     - pass on min, odd, pnr and default
   * - C of every client offered at one bank beside one client's stream
       (home rule H1: C is always sunk): per round the streamer (client 0,
       then the last client) releases enough Modified lines at once that
       its C is offered without a gap for 3,000 cycles or more, and
       re-acquires each line as its ReleaseAck comes; every other client
       releases lines of the bank (Release, ReleaseData) and answers DMA
       reads' and writes' probes (ProbeAck, ProbeAckData) at random times
       beside it, for 6,000 cycles. Every C message taken within 2,000
       cycles of its first offer (the test's bound, as the specification
       gives none; port monitor), every operation done, C messages per
       client equal to its releases and probes, memory golden after a
       whole-cache flush, every line read back
     - ``c_stream_wait``
     - pass on min, default and crowd, seeds 42918, 7 and 1234: worst wait
       9, 9 and 10 cycles (min), 28, 31 and 28 (default), 188, 167 and 168
       (crowd). Fails on testbench emulations (copy of ``tb_top``, min) of
       a fixed-priority C arbiter, lowest or highest client first (a
       release waited 4,529 cycles), and of a client whose C is never
       taken; no RTL fault run (known issue ``c-stream-wait``)

Waiter order at the line and scrub's forced slot
------------------------------------------------

Status from runs of each test on its builds (``python3 dv/run_tests.py
--only``) and the unit benches.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - case
     - test
     - status
   * - An Atomic's miss and a set/way flush, then clean, of its way: the
       command parked behind an AcquireS's fill while the Atomic takes the
       way ahead of it, and woken by a fill into another way just before the
       Atomic's fill (31 offsets); a clean run adds an AcquireS that takes
       the way while the Atomic waits. Per run: one memory read of the line,
       MISSES +1 per request and HITS +0, the AtomicAck's old value, DONE
       without ERROR, the written-back data in memory, the line reread golden
     - ``amo_setway_park`` (126 runs)
     - pass on solo, min and default; failed on the RTL that ranked waiters
       by MSHR allocation when the other fill landed 0 to 10 cycles ahead
       (line read twice, MISSES +1 more)
   * - Client 0's AcquireS, AcquireM, stores, releases and Atomics to ten
       lines of one set, under backpressure; a set/way flush or clean of a
       random way about every 100 cycles, PART_MASK[0] changed before half
       of them. HITS + MISSES equal the grants and AtomicAcks; every memory
       read falls inside one request's A-to-D window, at most one per
       request; MISSES at least the requests that read
     - ``amo_setway_random`` (3 seeds, 100 commands)
     - pass on solo; seeds 97213 and 5132 failed on the RTL before
   * - A set/way flush allocated before an Atomic parks on the Atomic's line
       between its FILL pass and its read-modify-write replay: the replay
       finds the line free, one memory read, the flush after the Atomic; the
       same with an AcquireM hit that sent its probes; a set/way op
       allocated first that parks after an AcquireS is woken after it
       (MSHR unit bench)
     - ``setway_behind_atomic``, ``setway_behind_probe``,
       ``wake_by_arrival``
     - pass on the MSHR bench's builds; the first two and
       ``wake_by_arrival`` failed on the RTL before (min)
   * - Scrub's forced slot under load: one bank kept busy with AcquireS hits
       (16 outstanding per client, CLIENTS - 1 clients up to seven, silent
       drops); an error in every beat of every way of two sets SETS/2 apart;
       at SCRUB_INTERVAL 1, 2 and 4 two DATA_CE logs at most SETS/2 x
       (max(n, SCRUB_MIN) + 1) + 16 cycles apart (16: the specification's
       error-to-log limit); no load waits over 2,000 cycles; grants and
       contents checked
     - ``scrub_interval_load``
     - pass on min, default and odd (gaps 1,024 / 1,024 / 1,280 on default,
       worst wait 161); failed on the RTL before on default (1,386 to 1,581
       cycles), and with the first forced-slot reservation (no grant at
       n = 1, a load open 2,544 cycles)
   * - SCRUB_INTERVAL and SCRUB_EN written under traffic: random client 0
       and DMA traffic (half its lines in the last bank) beside the AcquireS
       hits of ``scrub_interval_load`` on that bank (none on solo); SCRUB_EN
       with SCRUB_INTERVAL 32, then at random times 0, back to 32, 4, 1..3
       (clamped), 5..31, SCRUB_EN cleared and set (each once, then at random;
       12 writes on default, 16 on the others); a double-bit error in every
       beat of every way of sets 16 (min, solo), 64 (default) or 128 (odd)
       walk slots apart, logged DATA_UE on each visit; with SCRUB_EN and
       n > 0, from the first log after a write, two logs at most slots x
       (max(n, SCRUB_MIN) + 1) + 16 cycles apart, plus 2 x BEATS + 4 per C
       message and memory burst of the bank in the gap (C and MSHR work go
       above a forced slot, with no figure in the specification); no log
       64 cycles after SCRUB_EN is cleared; SCRUB_INTERVAL reads back;
       loads, DMA reads and the final reread golden; no checker fires
     - ``scrub_interval_change``
     - pass on min, default, odd and solo, seeds 5994 (testlist) and 1 to
       4: worst gap / bound before the allowance 1.02 / 1.11 (n = 32 /
       n <= 4, min), 1.06 / 1.21 (odd), 1.03 / 1.08 (default), 0.09 / 0.56
       (solo); 15,000 to 108,000 cycles, at most 22 s CPU (solo). With the
       checker of 4ac5008 (``scrub_forced_slot_in_interval`` judged the
       changing cycle by the new interval) it stops on all five seeds of
       min, odd and default and on seed 4 of solo, 4 cycles after a write
       of 0, 1 or 4. Also fails on testbench emulations (min) of a lowered
       interval not taken and of a SCRUB_EN clear not taken
   * - The forced rate at the pipe: hits from every candidate slot (two on
       one tag sub-bank, a third on another) at n = 1, 2, 4 and SCRUB_MIN;
       widest gap between scrub ops at most max(n, SCRUB_MIN) + 1, every hit
       issued within (CANDS + SKIP_LIMIT + 1) x 2 x (m + 1) + BOOK_LEN
       cycles of its offer, hit data once scrub is off (pipe unit bench)
     - ``scrub_forced_rate``
     - pass on default, min, odd and solo; failed on the RTL before (gaps
       17 to 22 on default) and at n = 1 with the first reservation (no hit
       in 400 cycles)
   * - AcquireS hits waiting for a grant-ack entry: every line of one bank
       present, Clean, in no L1; client 1 sends a hit every 16 cycles until
       it holds all MSHRS sinks of the bank, each GrantAck 16 x MSHRS cycles
       after its grant; then client 0 (mix: every client but 1) sends a hit,
       and client 1 sends each GrantAck in the same cycle as its next hit,
       releasing each line after its GrantAck. Bound, the test's own (the
       specification gives none): (ceil(W / MSHRS) + 1) x (16 x MSHRS +
       40) cycles for W waiters, from the first cycle A is valid to the
       first cycle the grant is; 208 (min), 592 (default), 272 (odd), 336
       (pnr, crowd) for one waiter, 504 for crowd's fifteen. Golden data,
       one grant per acquire (port monitor); formed: every sink held by
       client 1 and no GrantAck before the waiters' A
     - ``gack_wait_bound``, ``gack_wait_bound_mix`` (three or more
       clients)
     - pass on min, default, odd, pnr and crowd at the testlist seeds and
       seeds 1 to 6 (mix: not on min, seeds 1 to 4); worst 23 (min), 24
       (default), 27 (odd, pnr, crowd); mix 130 (default), 41 (odd), 54
       (pnr), 279 (crowd). Failed on the RTL before the kept grant-ack
       entry at every seed, on its bound: ``gack_wait_bound`` on all five
       builds, the mix on default, odd and pnr (crowd's mix passed there:
       its waiters outnumber the sinks and take them from client 1). With
       the stop at the bound taken out (min, one run), client 0 waited
       15,000 cycles while 790 of client 1's hits were granted

Set waiters and set/way operations on a held way
------------------------------------------------

Top-level tests (``dv/tests/cases/tests_set_wait.svh``) written from the
interface specification (rule H4: a way that frees goes to the first set
waiter that may use it; registers: partition masks, maintenance commands).
The specification gives no time bound; each test states one in its file:
``sw_cap`` x 150 cycles, ``sw_cap`` the sources its traffic uses (min(16,
MSHRS) in all, client 0 the most) plus two DMA bursts, plus the command in
flight for the set/way test; 150 cycles is one holder's time (memory 20 to
60 cycles, no stalls; every GrantAck 30 cycles after its grant). A wait is
A handshake to the last D beat; acquires are also checked while in flight.
Status from ``python3 dv/run_tests.py --only`` with the set-waiter claims
of 417e376 in the RTL (testlist seeds), more seeds run by hand, and the same
tests on a copy of the tree with the RTL of 67cf412 (before the claims), at
the testlist seeds unless a seed is named.

.. list-table::
   :header-rows: 1
   :widths: 40 22 38

   * - case
     - test
     - status
   * - Every client's AcquireS, AcquireM, Atomics, Releases and drops on
       6 x WAYS lines of one set, probes between clients and of L2 victims
       held in an L1, DMA reads and writes of the lines; three rounds from
       an idle bank with every partition mask one way, then two, then all;
       each round opens with client 0's misses to fresh lines of the set
       issued in sequence, then two bounds of traffic. Every answer within
       the bound: 2,700 cycles (solo, default), 900 (min), 1,200 (odd),
       1,500 (pnr). Formed: of each round's burst misses beyond the ways,
       half read memory 30 cycles or more after their A
     - ``set_wait_bound``
     - pass on solo, min, default, odd and pnr (seed 16603; worst 1,616,
       470, 1,565, 582 and 769 cycles; solo 17 s of CPU); also seeds 1 to 3
       (solo), 1 to 12 (min) and 1 to 6 (default), worst 1,725, 418 and
       1,921. Failed before the claims on all five: solo, an AcquireS burst
       miss accepted at cycle 63 unanswered after 2,705 cycles while 20
       requests of the set accepted after it were answered; min 906 cycles
       (6 later requests answered), default 2,708 (25); also on 9 of seeds
       1 to 10 (min), 3 of 3 (default), seeds 1 and 2 (odd, pnr)
   * - Two partitions: the first half of the clients may use way 0 (ways
       0, 1 in the second round), the rest way 2 (ways 2, 3), on lines of
       their own; the second group's traffic runs first and on, so its
       partition is full and its waiters are the oldest; then the first
       group's traffic and client 0's burst. Where the bank has an MSHR for
       every source and burst (default) the first group's bound counts its
       own sources and the DMA's only (1,350 cycles); otherwise every
       request has the bound of all (1,500 on min, 2,100 on odd, 2,700 on
       pnr)
     - ``set_wait_bound_mask`` (two or more clients)
     - pass on min, default, odd and pnr (seed 42206; worst 390, 708, 833
       and 888); also seeds 1 to 6 on min and default (worst 422 and 760).
       Failed before the claims on default (client 0's AcquireS unanswered
       after 1,352 cycles, 15 later requests answered; seeds 1 to 6 too)
       and odd (seeds 1 and 2 too); passed there on pnr at 42206 and seed 1
       (failed at seed 2) and on min at 42206 and 9 of seeds 1 to 10: it
       does not catch that fault on min
   * - A set/way flush, then a clean, of each way of the set in turn under
       the traffic above, every client allocating into that way only, so
       misses keep placing new lines there; BUSY within 3,300 cycles (solo,
       default), 1,500 (min), 1,800 (odd), 2,100 (pnr); requests within
       150 cycles more than above, one over its bound reported and the
       commands going on; at the end every L1 line released and every way
       of the set flushed, and memory holds the golden data of every line
       of the set. Formed: the way held by a miss at CMO_CMD, or BUSY half
       a holder's time past an idle flush of a Modified line
     - ``cmo_setway_wait_bound``
     - pass on solo, min, default, odd and pnr (seed 82149; worst BUSY 207,
       303, 391, 263 and 539 cycles, an idle flush 57 to 81); also seeds 1
       to 3 (solo), 1 to 12 (min) and 1 to 6 (default), worst BUSY 1,719,
       363 and 1,539. Failed before the claims on all five, by requests
       over their bound (solo 2,854 cycles, min 1,214, default 2,858), and
       by a command BUSY past its bound on solo (command 4, 3,908 cycles)
       and odd (command 7, 2,280), on default at seeds 1 to 3 (4,335 to
       4,562; not at 82149, worst 3,135) and on pnr at seed 1 (2,775); on
       min no command went past its bound in 11 runs
   * - Set waiters parked in the reverse of their MSHR index order, holders
       freeing one way at a time while new misses arrive: each freed way
       goes to the first waiter to arrive, a waiter with k ahead served by
       the (k + 1)-th free after its park, within 16 cycles of it; a way
       freed in partition B goes to B's waiter past an older waiter of A; a
       parked set/way operation keeps its way from new misses; a waiter
       parked for a claim is woken when the claim ends (MSHR unit bench,
       the bench playing the pipe's victim choice, expected winners from
       its own arrival record)
     - ``set_waiters_in_order``, ``set_claim_partition``,
       ``setway_claim_victim``, ``claim_freed_wakes``
     - pass on the MSHR bench's builds (default, min, odd); all four failed
       on the RTL before the claims (min: 19 of 94 and 10 of 64 checks in
       the first two)
   * - The only free way claimed: the op parks on the set with
       ``claim_blocked`` and its partition as ``claim_ways`` (also with an
       empty mask, and an invalid way passed over when claimed); set/way
       parks claim their way (pipe unit bench)
     - ``park_set_claim``, ``cmo_park_claim``
     - pass on default, min, odd and solo; both failed on the RTL before
