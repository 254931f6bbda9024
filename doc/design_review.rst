Design review
=============

Findings of the review of the plan, each with the failing case it was shown
with, its severity, the fix now in the architecture, and the test or run that
covers it. R13 and R14 were found later, by the bank testbench and by the
protocol model, and changed the architecture in the same way. A second review
of the plan against the requirements found five cases: two were R13 and R14
again (their rows name the top-level tests added for them) and three are R15
to R17. A third review, of the DMA port, maintenance engine, prefetcher and
fill credits as planned, found R18 to R21; each was then checked against the
RTL. A fourth review, of secondary-miss merging as planned, found R22 to
R24, and of the walks by row R25; their top-level tests are the ``merge_*``
cases and ``cmo_flush_granted_fill_pending`` of
``dv/tests/cases/tests_merge.svh``, and the protocol model reaches R22 to R24
(each has a planted protocol mutant: Protocol model, Deliberate test bugs). Test names are
top-level tests (``dv/tests/cases``), bank testbench tests (``dv/unit/bank``),
unit tests (``dv/unit/<unit>``) and protocol runs (``dv/protocol``).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - Min build: three victims owned by one client, two dirty in L2 and
       holding both writeback entries; the third victim's ProbeAckData has
       nowhere to go, C stalls, and the acks the two entries wait for sit
       behind it: deadlock, or lost data if sunk anyway.
     - critical
     - Probe and release data go into the line's own way (inclusion keeps it
       until the eviction is done); a Release meeting a live fill entry merges
       into that entry instead (R14). A writeback entry is taken only after
       all acks and frees on memory B alone.
     - top: ``rand_evict`` (every build), ``evict_modified`` (every build
       with two clients); bank: ``evict_dirty``, ``random_stress``;
       protocol: ``make -C dv/protocol eviction`` (deadlock check; outside
       CI, last run on the previous model, liveness unfinished: known issue
       ``protocol-model``)
   * - R2
     - A fill sends GrantData while the MSHR still waits on a slow victim; the
       client's E arrives before any grant-ack entry exists and is dropped as
       an unknown sink; the entry made later is never freed and the line and
       way stay locked.
     - critical
     - The grant-ack entry is taken before the first grant beat and its index
       is the sink; E is recorded whenever it arrives; the line stays locked
       while any holder lives.
     - mshr unit: ``early_e``; bank: ``release_after_fill``; top:
       ``release_before_fill_slow_victim`` (E and the Release come while the
       fill waits 300 cycles on its victim; fails as "case not formed"
       otherwise); mshr checker: ``gack_freed_only_by_e``,
       ``gack_freed_by_its_e``, ``e_always_sunk``, and the hang bound
       ``gack_entry_freed_in_bound`` (20,000 cycles in simulation; deliberate
       bug ``e_route_drops_contended``; no proof, known issue
       ``review-r2-bound``)
   * - R3
     - AMOSWAP to a line Modified in an L1: the recalled data lands in the
       MSHR but the read-modify-write reads the stale array beat; a DMA read
       of a dirty L1 line returns stale data the same way.
     - critical
     - The array holds the one copy of a present line: probe data is written
       there before any data pass.
     - top: ``amo_basic`` (its first AMO, an AMOSWAP from client 1 on the
       line client 0 holds Modified; old value checked against the golden
       memory; every build with two clients), ``rand_amo`` (AMO part);
       ``dma_read_dirty_l1`` (DMA part). ``amo_shared3`` holds no Modified
       copy at its AMO (client 0's M turns S at the first load)
   * - R4
     - A 4-byte DMA write to an uncached line goes to memory with strobes; an
       AcquireS of that line before B takes 60 never-loaded bytes from the
       writeback buffer, or its AR overtakes the W.
     - critical
     - A DMA write miss holds its MSHR and line lock until B and never enters
       the writeback buffer; only whole victim lines forward.
     - top: ``dma_write_miss_acquire``, ``dma_random``
   * - R5
     - A client holding S sends AcquireM fromS and then drops the line
       silently; the stale sharer bit earns a dataless Grant and the client
       writes M over data it does not have.
     - major
     - Client rule: a line under AcquireM fromS is kept until the grant;
       the L1 model and the protocol model check it.
     - protocol: ``upgrade_drop`` seeded bug caught (``make -C dv/protocol
       mutants``, outside CI); top: ``upgrade``, ``upgrade_race`` (L1 model
       rule check); bank: ``upgrade``
   * - R6
     - Both memory ports deliver an R beat to one bank in the same cycle
       while a ProbeAckData beat arrives: three writes into a one-write-port
       buffer with RREADY high.
     - critical
     - R beats land in a per-bank fill queue in flops with one write path per
       port; C data goes to the array (a Release meeting a live fill merges
       into its entry, R14); a read starts only with a fill credit, so RREADY
       stays high (R13).
     - bank: ``miss_burst``, ``random`` (both memory lanes to one bank at once); top: ``bench_miss_bw``
   * - R7
     - R beat 0 OKAY leaves as an undenied GrantData M; beat 1 returns SLVERR
       and the grant is denied and the way freed: the client holds M with no
       directory entry and a second client is granted E: two writers.
     - critical
     - A fill is never denied: errored beats go out corrupt and are stored
       poisoned; the line is installed as usual.
     - top: ``fill_rresp_error`` (single-writer check); bank: ``mem_error`` (error on the last beat)
   * - R8
     - A poisoned beat given to a client comes back in ReleaseData with fresh
       ECC, and a read-modify-write over a poisoned word re-encodes it as
       good: a double-bit error turns into silent wrong data.
     - major
     - C beats carry a corrupt flag; a write into a poisoned 64-bit word keeps
       the poison unless it covers the whole word.
     - top: ``fill_poison``; arrays unit: poison and RMW rules; bank: ``mem_error``, ``random_errors``
   * - R9
     - Odd build (12 ways): a partition mask of 0xF000 is not empty but selects
       no existing way; every miss of that client waits on its set forever and
       the bank stops.
     - major
     - Mask bits at or above WAYS read as zero; the empty-mask rule applies
       after ANDing with the existing ways.
     - top: ``apb_regs`` (mask bits at or above WAYS read as zero, odd build); ``part_mask_traffic`` (masks with bits at or above WAYS, empty masks and masks changed under traffic)
   * - R10
     - Miss bandwidth: with the MSHR held from bank entry to the grant,
       queueing pushes the hold time past 75.3 cycles; about 0.77 to 0.82 of
       the ports.
     - major
     - The MSHR is reserved when the acquire enters S0 and frees at the last
       R beat (or when its victim is done), handing grant and fill write to
       its fill-queue entry: about 70 cycles plus queueing.
     - top: ``bench_miss_bw`` (``make test``, default build): 85.62 % of
       the two ports, target 85 %
   * - R11
     - Hit bandwidth: FIFO D outputs into eight client ports saturate near
       0.82 beat a cycle per bank; tag sub-bank conflicts cap the pipe near
       0.89; L1 release traffic would exceed the D budget.
     - major
     - D messages wait in the bank's slots (DPOOL pipe slots, FILLQ fill
       slots); each client's D return asks one bank a cycle and the bank's
       lane select serves up to DLANES = 2 beats a cycle, one client each
       (architecture, section 3); S0 takes the first A candidate with free
       sub-bank slots; the hit test's L1s drop clean lines silently and
       measure after warm-up.
     - top: ``bench_hit_bw`` (``make test``, default build): 111.6 B/cycle
       on 5a7819a, target 96
   * - R12
     - Worst wait: 256 sources on 4 MSHRs in the crowd build wait about 4,650
       cycles; min with two writeback entries and a long random memory
       latency passes 2,000.
     - major
     - The 2,000-cycle target is the min build's; crowd has 8 MSHRs and
       reports its worst wait; the writeback buffer has MSHRS entries; the
       saturating test's latency range is fixed before measuring.
     - top (``make test``): ``bench_worst_wait`` on min, 318 cycles, target
       2,000; ``bench_worst_wait_report`` on crowd, 1,739 cycles (reported)
   * - R13
     - Default build, 16 misses in flight on one bank, four fill-queue lines:
       the memory interleaves R bursts; all four lines hold partial bursts,
       the next beat on a port is the first beat of a fifth burst, RREADY
       stays low and the partial bursts' remaining beats sit behind it on the
       same port: deadlock.
     - critical
     - FILLQ = MSHRS + 4 fill-queue lines per bank (the four for finished
       fills waiting on their FILL pass or D slot) and a read is issued only
       with a fill credit, so every R beat has a place and RREADY never
       needs to drop. The credit also counts entries whose MSHR has freed:
       without it the pnr build hung when new reads of freed MSHRs took the
       last entries, the port's next beat was a first beat with none free,
       and a finished fill could not leave its entry because its client's D
       return was held by one of the partial bursts behind that beat.
     - bank: ``miss_burst`` (interleaved bursts, default build); top:
       ``interleaved_r_beats`` (memory returns the first beat of every
       outstanding burst before any second beat); mshr unit:
       ``fill_credit`` (fills held by D, no AR without a credit);
       fill-queue checker: ``memory_r_never_held`` and
       ``fill_credits_account_for_every_entry`` (with the credit check
       removed from a copy, the first fired on the pnr hang and the second
       in the mshr unit test: a run by hand on the RTL of the fix, when
       FILLQ was MSHRS; no ``dv/faults`` script repeats it, known issue
       ``checkers-unproven``)
   * - R14
     - A fill's GrantData completes before the fill is written (the victim is
       slow); the client stores and sends ReleaseData; the data is absorbed
       into the way, and the fill write then overwrites it: a lost store.
     - critical
     - A Release that meets a live fill entry merges into that entry (data and
       directory image); a Release merged after the FILL pass was loaded makes
       the entry write the line again. (The protocol model now uses this fix
       too: merging needs grants before the FILL pass.)
     - bank: ``release_after_fill``; mshr unit: ``release_merge``;
       protocol: ``fill_overwrites_release`` seeded bug caught (``make -C
       dv/protocol mutants``, outside CI); top:
       ``release_before_fill_slow_victim``, ``release_before_fill_fast_victim``
   * - R15
     - Scrub reads a beat of a line whose owner holds it Modified and corrects
       a single-bit error; before scrub's write the owner's ReleaseData
       writes the new beat; scrub then writes the old corrected beat back
       with good ECC: a lost store that logs only a corrected error.
     - critical
     - A scrub rewrite (DATA_SCRUB) uses the read-modify-write slots and is
       cancelled in the data arrays when any other write of the same beat
       came between its read and its write; scrub skips ways under a
       transaction.
     - arrays unit: ``data_scrub_cancelled_by_newer_write``,
       ``data_scrub_rewrites_single_bit_error``; top:
       ``scrub_race``, ``scrub_queue``, ``scrub_walk``
   * - R16
     - A whole-cache flush walks the last set just after a demand miss
       evicted dirty L, whose write still waits at the memory port; the walk
       finds no L and reports done; a non-coherent reader then gets old
       data.
     - major
     - DONE waits for the memory B of every writeback that was in the
       writeback buffer when the command's last line operation finished
       (interface specification, section 6, maintenance commands).
     - cmo unit: ``whole_cache_slow_b`` (stand-in banks whose writebacks
       outlive the walk; a copy of the engine that skips the drain fails it);
       top: ``cmo_done_after_b``
   * - R17
     - One bank, 256-bit data: clients 0 and 1 hit sets of tag sub-bank 0,
       client 2 sets of sub-bank 1; S0 skips client 1 whenever its tag read
       would meet client 0's row write, takes client 2, and round-robin then
       returns to client 0: client 1 never issues while the streams last.
     - major
     - The pattern does not form with this pipe's booking (an op reads its
       tag sub-bank in its S0 cycle and writes it three cycles later, so hits
       two cycles apart never meet), but S0 now guards against any periodic
       pattern: a candidate passed over twice while other A-class work
       issued becomes urgent, and while one is urgent only urgent candidates
       (and C and MSHR work) issue.
     - pipe unit: ``s0_fairness``; top: ``s0_starvation`` (worst hit
       latency of the squeezed client within its bound). Neither reaches the
       case: the pattern does not form, so neither can fail on the fault,
       and no top-level build has one bank, 256-bit data and three clients
       (known issue ``s0-fairness``)
   * - R18
     - Fill credits all taken by fills waiting on D; a miss of L matches
       writeback entry E and waits for a credit to forward; E gets its B and
       frees, a new victim M takes E; the forward then copies M's data into
       L's fill: wrong data granted (a DMA read miss the same).
     - critical
     - None needed in the RTL: an entry with B seen frees only when no
       forward of it is pending or pinned and no cam hit or forward request
       for it is in the cycle, so it keeps its line from the match to the
       forward's last beat.
     - top: ``wb_forward_after_b`` (D backpressure, fast B, slow R, dirty
       lines evicted and read again at once)
   * - R19
     - A clean CMO writes back L from entry W1; L is stored again in an L1
       and evicted into W2 while W1 waits for B; a read of L matches both
       entries and a lowest-index pick forwards W1's stale data.
     - critical
     - None needed in the RTL: an older entry of the same line is marked
       superseded when the younger entry's VICTIM pass has its data, and only
       an entry not superseded matches; writes still go in order (an entry's
       AW waits for older entries of its line). The mark is set and cleared
       per entry: a reservation in the cycle another entry's VICTIM pass
       marks the line's older writes clears its own entry's mark (the whole
       vector written after the clear once kept a mark from the entry's
       previous line, and that line's read went to memory with the write
       outstanding; found by ``rand_evict`` on sets32k).
     - top: ``wb_two_entries_same_line``, ``rand_evict`` (sets32k); unit:
       ``reserve_at_supersede`` (dv/unit/mshr: two marked entries freed,
       reservations swept against a VICTIM pass's done; fails on the RTL
       before); checker ``pyl2_evict_sva`` (``reserved_entry_not_superseded``,
       ``one_matchable_entry_per_dirty_line``)
   * - R20
     - A miss grants L into way w while its victim there is still evicting
       (or already cleared); a set/way or whole-cache flush reads w, finds
       the victim (or nothing), ends, and sets DONE; L's store stays in the
       L1.
     - major
     - A set/way or walk operation whose way is held by a lock holder, or by
       an op one or two stages ahead, parks on the set (OUT_PARK_WAY) and
       repeats its first pass when woken; a line granted before the command
       counts as valid at its start (interface specification, section 6).
     - top: ``cmo_flush_pending_fill`` (victim ProbeAck 500 cycles late,
       flushes by set/way, whole cache and address in the window): pass on
       min, pnr, odd, solo, crowd, default and max; its solo failure was the
       testbench's periodic inclusion check meeting the fill before its FILL
       pass (known issues, ``inclusion-held-probe``), not the RTL
   * - R21
     - The whole-cache walk was documented at one S0 slot per set and way;
       a valid way takes two passes, a dirty one a VICTIM pass more, holders
       probe passes: a test written from the figure fails.
     - minor
     - Cost stated per invalid way, valid way, dirty line, probe and park
       (interface specification, section 6; architecture, maintenance).
     - no test: a documentation fix; ``cmo_all`` and ``cmo_all_traffic``
       report walk times in cycles, and pipe slots are not seen at the
       ports (known issue ``cmo-walk-time``)
   * - R22
     - Client 0's AcquireS misses into fill entry F, client 1 joins (cap S);
       the FILL pass writes sharers {0, 1} while F still waits to send both
       grants; client 2's AcquireS reaches S2 after it, joins, and the row
       never records it; a later AcquireM probes {0, 1} only. Same gap: a
       cap fixed as E after a FILL pass that wrote "not owned", and an adopt
       one cycle behind a prefetch's FILL pass.
     - critical
     - Joins and adopts are taken only until the lead's first R beat, which
       comes before its hand-off and FILL pass and fixes its cap; the MSHR
       unit checks that at S2 against the cycle's state; later requests park
       (architecture, section 7, secondary misses).
     - top: ``merge_join_fill_pass``; mshr unit: ``join`` (closed at the
       first beat, FILL sharers); checker ``fill_sharers_cover_requesters``
   * - R23
     - Client 1 joins, gets S, sends E, then Release(S) merges into F; its
       new AcquireS joins F again and is granted S; the FILL pass writes
       {0, 1} minus {1} = {0}; a later AcquireM does not probe client 1.
     - critical
     - F keeps one live sharer vector in event order (a grant sets, a merged
       Release clears), which the FILL pass writes; a rejoin cannot happen,
       as a grant and so a Release come only after the window has shut.
     - mshr unit: ``join`` (primary's Release merged before the FILL);
       checker ``fill_sharers_cover_requesters``. top:
       ``merge_release_rejoin`` does not reach the case, which cannot form,
       and fails on every build (known issue
       ``test:merge_release_rejoin@all``)
   * - R24
     - Crowd build: client 15's AcquireM parks behind F; clients 1 to 5 join,
       take S, drop silently and join again faster than F's D slot drains
       them, so F never frees and the AcquireM never replays.
     - major
     - A join or adopt is taken only while no MSHR waits on the line (the cam
       reports ``line_waiters``), and only before the first R beat (R22).
     - top: ``merge_joins_starve_parked``; mshr unit: ``join_behind_waiter``;
       pipe unit: ``merge``
   * - R25
     - Whole-cache flush by row: a line granted M before the command sits in
       its fill entry, way 3 still invalid, when the walk's row op passes S2;
       a row op returning only valid ways gives way 3 no operation; the FILL
       pass writes the line afterwards and DONE is reported with memory
       stale.
     - critical
     - The row op also returns every way held by a lock holder of the set or
       by an op in S3 or S4 (and every way with a parity error); those get
       set/way operations and so go through the set/way park rule (R20).
     - pipe unit: ``cmo_row`` (answer with a scripted lock, per op kind);
       cmo unit: ``whole_cache``, ``whole_cache_full_rows``,
       ``whole_cache_empty_rows`` (one row op per set, one set/way operation
       per named way). top: ``cmo_flush_granted_fill_pending`` (whole-cache
       and set/way flush with the granted line's victim answer held back)
       does not reach the case: its held way still holds the valid victim,
       so the row op names it anyway, and it passes with the row-op fault
       in (known issue ``checkers-unproven``); only ``cmo_row``'s scripted
       lock holds an invalid way


Maintenance engine and merging, as built
----------------------------------------

One reviewer read the RTL of the maintenance engine (``rtl/cmo``), its S2
cases in ``pyl2_pipe_decide``, the MSHR file, lock cam and wakeup, the fill
queue and the grant-ack table against the interface specification and the
architecture, and worked through: a walk's row op against each kind of way
holder (MSHR, fill entry, grant-ack entry, ops in S3 and S4); set/way parks
and their wakes; DONE's writeback snapshot and ERROR capture, cycle by cycle;
a maintenance operation waiting on a line against joins and adopts; the merge
window against a first beat on either memory lane or the forward lane in the
S2 cycle; join list, live sharer vector, grant order, one grant-ack entry per
merged grant, chained entries and their wakes; reset in mid-walk; registers
not reset; and MSHRS 2, 4 and 32 (in-flight limit, count and credit widths),
one bank (CMO_SETWAY BANK masked to 0), WAYS 12 (WAY >= WAYS refused before
the row is indexed), 1 and 16 clients. No lost or duplicated grant, coherence
hole or hang was found; the findings are below (line numbers of the RTL this
section was written on).

The cases are top-level tests in ``dv/tests/cases/tests_review_cmo.svh``,
listed for min and default; all seven pass on both in CI (``make coverage``,
which runs the tests of ``make test``). ``review_cmo_flush_fill_bad_way``
failed on min before the M1 fix. Three more seeds of each were run on min
only, with the same results. Two were shown to fail on min on a planted
fault in a copy: without the waiter check of a join
(``pyl2_pipe_decide.sv`` line 130) ``review_cmo_waiter_blocks_join`` fails
(the primary gets S); with the set/way park blind to the cam's held ways (line
238) ``review_cmo_walk_merged_fill`` fails in both rounds (the merged line is
still held at DONE), and so does ``cmo_flush_granted_fill_pending``;
``review_cmo_walk_gack_held`` still passes there, as its by-address pass parks
on the grant-ack entry's line lock. Not done: the planted faults on
default and the unit benches. Timing: the S2 merge check and the walk's take path (S0's ``cmo_take_o``,
``pyl2_pipe_s0_arb.sv`` line 394, sets the engine's offer register, row-queue
pop and next request in the same cycle, ``pyl2_cmo.sv`` lines 139 to 143) have
at least +149.5 ps at WC in ``make synth`` on c2321a4 (netlist timing).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - Client 0's store misses on L (victim dirty in client 1, whose answer
       comes 500 cycles late); its GrantData M comes at once and the client
       stores again. ERR_INJECT TAG flips another way of the set on the
       miss's row write. A flush by address of L then ends at S2 with ERROR:
       ``pyl2_pipe_decide.sv`` line 493 tests ``any_parity_err`` (L is not
       in the row yet) before the lock at line 497. L counts as present
       (interface, maintenance commands) and its own way is good (a hit is
       served whatever the other ways hold), but it is never probed: after
       the command client 0 still holds it M and memory is stale. Min, seed
       3231: grant at cycle 312, command ERROR before the victim's answer at
       803, at 1004 client 0 holds L in M.
     - minor
     - For a maintenance operation by address, park on the lock before the
       any-way parity test (a maintenance operation picks no victim, the
       reason that test exists); after the replay the FILL and VICTIM passes
       have rewritten the row.
     - ``review_cmo_flush_fill_bad_way`` (failed on min; fixed as proposed,
       ``pyl2_pipe_decide``: passes on min and default)
   * - M2
     - An AcquireS adopts a prefetch's fill and an AcquireS of another
       client meets it 20 cycles later. The interface's secondary-miss table
       gives no row for it (its primary is still the prefetch, whose row says
       "adopts ... GrantData E"); the RTL joins it (architecture, section 7:
       the adopter is now an AcquireS lead), so the adopter gets S, not E.
     - minor
     - Add the row to the interface's table (adopted by an AcquireS: a later
       AcquireS joins, both S; by an AcquireM: it waits).
     - ``review_merge_adopt_then_join`` (accepts both readings; one memory
       read, PF_USEFUL once): both S in 3 of 3 rounds on min and default
   * - M3
     - A set/way operation parked on a held way (OUT_PARK_WAY) is woken by
       every holder of its set that frees (``pyl2_mshr_wake.sv`` line 72,
       ``pyl2_mshr_file.sv`` line 433), repeats its first pass and parks
       again while its way is still held: a way held by a grant-ack entry
       whose E comes 800 cycles late, in a set where hits on other ways free
       entries every few cycles, costs a slot per free. The interface's walk
       table (section 6) counts one slot per wait.
     - minor
     - Proposed, not taken: count one slot per wake in the table, or wake a
       PARK_WAY waiter only when its own way frees (known issue
       ``cmo-park-way``).
     - no test: pipe slots are not seen at the ports.
       ``review_cmo_walk_gack_held`` reaches the park with no other traffic,
       and the pipe unit's ``cmo_held_way`` checks the park at S2, but
       neither counts wakes
   * - M4
     - The architecture's table of ``pyl2_pipe_mshr_if`` (section 3) lists
       the outcomes DONE, PARK, PARK_SET, MISS, PROBE, RETRY, JOIN and ADOPT;
       the RTL also has RELINE, CMO_WB, DMA_WRITE, DMA_ERR, PARK_WAY and ROW
       (``pyl2_pkg.sv`` lines 380 to 393).
     - minor
     - Fixed: the table lists all fourteen (architecture, section 3).
     - no test: a documentation fix
   * - M5
     - No bound checker covers a maintenance operation or command:
       ``pyl2_bank_progress_sva`` bounds client acquires, ``pyl2_cmo_sva``
       counts operations but does not bound them; a stuck operation shows
       only as a test's BUSY time-out.
     - minor
     - Fixed in the checker: ``pyl2_cmo_sva`` bounds each operation's end
       (matched to takes in order), each offer's take and the drain (20,000
       cycles each, plusargs) and BUSY by the bound they give (known issue
       ``checkers``).
     - cmo unit bench and the top-level cmo tests with the checker bound;
       deliberate test bugs ``cmo_run_never_over`` (``busy_in_bound``, cmo
       unit bench) and ``cmo_wb_end_lost`` (``op_ends_in_bound``, top
       ``cmo_all``, min)
   * - M6
     - ``merge_adopt_prefetch`` passes whether its demand adopts the fill or
       waits behind it and hits the prefetched line after the FILL pass (E or
       M, one read and PF_USEFUL once either way). On min, with
       PF_THRESHOLD 0, its prefetches hold three of four MSHRs; the same setup
       with a second demand had that demand wait in the fabric for an MSHR
       and reach S2 after the data.
     - minor
     - Check what only an adopt gives (a join after it, or the adopter's
       first beat a few cycles after the prefetch's first R beat) and keep
       half the MSHRs free of prefetches.
     - ``review_merge_adopt_then_join`` (PF_THRESHOLD MSHRS/2; both S shows
       adopt then join)
   * - M7
     - Two clients keep re-acquiring line L (AcquireS, E at once, then a
       silent drop or a Release, and again) while a set/way clean, flush or
       invalidate of L's way runs. The operation parked on the held way as
       no waiter of L (OUT_PARK_WAY), was woken when a holder of the set
       freed, and a new clean hit of L took the way again before its replay
       reached S2. Min, seed 43189: 4 of 6 commands BUSY through 5,000 cycles
       of traffic, L granted 238 times; DONE 57 to 70 cycles after the
       traffic stopped. Found by the starvation probe after this review.
     - major
     - Fixed: on a held valid way the operation parks as a waiter of the
       way's line (OUT_PARK, still woken on the set), so later requests of
       the line park behind it, and it keeps that place when it goes on by
       address; one that leaves the line's queue without holding the line
       wakes the next waiter. A held invalid way parks on the set as before
       (known issue ``cmo-park-way`` for what is left).
     - ``cmo_setway_hot_line`` (failed on min; passes on min, seeds 43189,
       1234, 7, 99, 5, worst BUSY 71 cycles); pipe unit ``cmo_held_way``

Prefetcher and DMA line operations, as built
--------------------------------------------

A review of the RTL, not the plan: ``rtl/pf``, the tag row's ``prefetched``
bit and PF_USEFUL, the prefetch rules of S0 and S2, the I/O adapter
(``rtl/fabric/pyl2_dma*``), ``pyl2_bank_dma`` and the DMA paths of the pipe
and the MSHR unit (probes of L1 copies, invalidation, partial writes, same-ID
order, errors), worked case by case against the interface specification and
the architecture page, at the sizes of the seven test builds. Line numbers are
those of the reviewed RTL. The top-level tests named are in
``dv/tests/cases/tests_review_pf.svh``, listed for min and default, and pass
on both in CI (``make coverage``, which runs the tests of ``make test``); the
ones that passed from the start were also run on min against a copy of the
RTL with the rule they check removed, and failed there.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - P1
     - Timing. The DMA write bytes cross two unit boundaries in one cycle:
       the DMA write in S2 (or its running merge) names tag and beat
       (``pyl2_pipe_dpath.sv`` 171-173), ``pyl2_bank_dma`` passes them
       (47-54) to the adapter, which selects one of 16 line buffers of 64
       bytes and then the beat (``pyl2_dma_write.sv``, ``g_lookup``), and the
       bytes come back through the bank into the data arrays' request
       registers (``pyl2_pipe_dpath.sv`` 165-167, ``pyl2_data.sv`` 123).
       The write-miss W path does the same round trip into its W FIFO
       (``pyl2_mshr_dma.sv`` 163-164). In the default build the adapter
       serves four banks from the fabric; the adapter has not been
       synthesized (known issue ``dma-buffers``) and a unit laid out alone
       sees 30% of the cycle per port, so no run has timed this path.
     - major
     - Proposed: look the bytes up a cycle ahead (the tag is in the request
       from S0, so beat 0 at S1 and beat k at S1 + k) into a register in
       ``pyl2_bank_dma``; the MSHR side reads one beat ahead into its W
       FIFO likewise.
     - ``make synth`` on c2321a4: the bank and the I/O adapter timed
       together, every path at least +149.5 ps at WC (netlist timing, no
       wires; known issues ``timing-dma-lookup``, ``synth``)
   * - P2
     - The architecture page (section 7, DMA line operations, booking) says
       a stream of DMA hits delays fill-entry read beats, write-miss W
       beats and B dones with "no bound is enforced"; ``pyl2_bank_dma.sv``
       82-111 holds new DMA requests out of S0 once one of those users has
       waited 8 cycles, until it is served.
     - minor
     - Fixed: the architecture page states the hold (section 7, DMA line
       operations: 8 cycles, then no DMA request enters S0 until the
       waiting user is served).
     - no test: the hold is not visible at the ports; ``dma_hit_stream``
       makes the traffic and bounds client operations at 2,000 cycles, but
       does not show that the hold engages (known issue ``dma-guard``)
   * - P3
     - The interface specification (registers: prefetcher, partition masks)
       calls a prefetch a miss with no client and gives no mask for it; the
       RTL uses the mask of the client that trained the stream
       (``pyl2_pf.sv`` 216 and 223, ``pyl2_pipe_decide.sv`` 167-169). Min,
       PART_MASK[0] = way 0, PART_MASK[1] = ways 1 to 3: client 0's stream
       prefetches X into way 0; client 1's AcquireS adopts X, which stays
       in way 0, outside client 1's ways, having evicted client 0's line.
       The same client fills the CLIENT field of a MEM_READ or POISON_IN
       log of a prefetch's fill (``pyl2_fillq.sv`` 572), where the
       specification's "fields that do not apply read 0" asks for 0.
     - minor
     - Taken in the specification: a prefetch is a miss on behalf of the
       client that trained its stream (its partition mask, its name in an
       error log); lines already placed stay (interface specification,
       Registers, Prefetcher and Partition masks).
     - no test: the way a prefetch takes under the trainer's mask and the
       log's CLIENT field are not tested
   * - P4
     - Victim policy. A prefetch takes its victim as a demand miss does
       (``pyl2_pipe_decide.sv`` 528-547): a line an L1 holds, even
       Modified, gets ProbeI and is written back, and the prefetched line
       is made most recently used (541). A speculative fill thus
       back-invalidates lines in active use and pushes out demand lines
       before its own first use; it may also take the way a miss parked on
       the set waits for. Legal by the specification (registers:
       prefetcher), so no fault.
     - minor
     - Not taken: a prefetch still takes its victim as a demand miss does
       and makes its line most recently used (architecture, section 12;
       known issue ``pf-victims``). Proposed: only an invalid way or a
       Clean way with no sharers (else dropped), PLRU bits left as they are.
     - top: ``pf_victim_in_l1`` (min and default: each of two prefetches
       into sets full of client 1's Modified lines took one of them: 2
       probes, 2 writebacks, data correct; on min it fails with the
       prefetch's eviction removed)
   * - P5
     - A DMA write miss that met writeback entry e waits for e by index
       (``pyl2_mshr_dma.sv`` 101, 223, 244): when e frees on its B, e is
       not live for one cycle only, and e, as the lowest free entry, can be
       reserved by the next VICTIM pass (``pyl2_evict.sv`` 153-157). If the
       AW register is busy in that one cycle (another write miss's AW
       waiting on the port), the write miss then waits for that unrelated
       victim's B, and again each time the coincidence repeats. No data is
       harmed; the wait has no bound.
     - minor
     - Fixed: the wait ends in the cycle after its entry is first seen
       free (``pyl2_mshr_dma.sv`` 227). An entry frees only after its B, and
       a reservation takes only an entry that is not live, so every
       occupant change has such a cycle and the write never goes ahead of
       its line's writeback.
     - unit: ``dma_wait_reuse`` (dv/unit/mshr; default, min, odd; failed on
       the RTL before the fix: no AW within 200 cycles of the port opening,
       bound 20); checkers ``dma_wait_ends_when_entry_frees`` and
       ``dma_wait_starts_on_live_entry`` (``pyl2_mshr_dma_sva``)
   * - P6
     - The interface specification (section 3.6, secondary misses) lists
       no waiter condition for an adopt, and its rule "once a request waits
       on the line, no later request joins the fill" names joins only. A
       DMA write parked on a line whose prefetch is in flight, then a
       client AcquireS: by that table it adopts and takes the fill's data
       ahead of the DMA write that came first, against H4. The RTL refuses
       the adopt while a request waits (``pyl2_pipe_decide.sv`` 130-133).
     - minor
     - Proposed: the table's prefetch row and the rule also name adopts.
     - top: ``dma_meets_prefetch`` (the acquire sees the DMA write's bytes;
       DMA read and write of the line read and write no memory)
   * - P7
     - PROBES counts probe decisions, not B messages: a bank's event is one
       bit per probe outcome (``pyl2_pipe_decide.sv`` 377, 401, 468, 509,
       546, 571) and the register block adds one per bank a cycle
       (``pyl2_csr.sv`` 648-656); the interface specification (registers:
       counters) counts B messages, one per target client. Min, seed 64458,
       cycle 577: a DMA write of a line clients 0 and 1 share and an atomic
       on another such line send 4 B messages; PROBES counts 2.
     - minor
     - Fixed: ``pyl2_top`` gives ``pyl2_csr`` the client ports' B
       handshakes, counted into a register and then added to PROBES; the
       bank event's probe bit is gone.
     - top: ``probes_count_targets`` (failed; passes on min and default)
   * - P8
     - An atomic that misses counts in MISSES at its miss and again in HITS
       at its read-modify-write pass after the fill: a missed atomic
       replays once its fill entry frees (``pyl2_mshr_file.sv`` 474-475)
       and the in-pipe AMO branch raises the hit event on every pass
       (``pyl2_pipe_decide.sv`` 390); the interface specification counts
       each client Atomic once, as a hit or a miss. Min, seed 17925, cycle
       400: an atomic on an absent line: HITS +1 and MISSES +1, expected
       +0 and +1.
     - minor
     - Fixed: the MSHR file marks an entry at OUT_MISS and the work issue
       carries the mark on its replay (``work_t.missed``); that pass raises
       no hit or PF_USEFUL event.
     - top: ``atomic_counted_once`` (failed; passes on min and default)
   * - P9
     - A DMA write whose W beat count is not AWLEN+1 (found by reading,
       then run on the RTL before the fix). Late: INCR AWLEN 3 at line L
       with eight W beats; the adapter wrote beats 4 to 7 into line L+1
       (min, seed 29120, ``dma_wlast_error``: the L1's Modified copy of L+1
       probed away and overwritten, B OKAY, nothing logged). Early: WLAST
       on beat 2 of AWLEN 7 got B OKAY with five beats unwritten. Early on
       a WRAP that started inside a line and had not come back to it: the
       first line's buffer was never sent and stayed held, so B came
       without that line and a later burst to the line reopened the stale
       buffer.
     - major
     - Fixed: W beats are counted against AWLEN. The data ends at beat
       AWLEN or at an earlier WLAST; beats past AWLEN are taken and dropped
       up to WLAST. B is SLVERR and waits for the WLAST; ERR_PROTOCOL is
       logged (source DMA port, the burst's AWADDR line), registered, with
       AW held for the cycle it goes out. A held first line is sent after
       the last one, W waiting meanwhile.
     - unit: ``wlast_early``, ``wlast_late``, ``wlast_missing``,
       ``wlast_random`` (dv/unit/dma, seven configurations); top:
       ``dma_wlast_error`` (all builds); checkers ``b_slverr_on_bad_count``,
       ``bad_count_logged``, ``b_in_aw_order``, ``w_only_after_aw``,
       ``b_after_wlast``
   * - P10
     - An AXI slave sends RLAST on beat k < BEATS-1 (found by reading, then
       run on the RTL before the fix in the memory unit bench):
       ``pyl2_mem_rd`` freed the read ID at RLAST while the fill queue waits
       for BEATS beats, so the fill never completed and its MSHR hung; once
       the ID was reused, further beats of the burst landed in another
       read's fill. A late RLAST's extra beat took a fresh fill entry
       without a credit, and nothing was logged.
     - critical
     - Fixed: beats are counted per ID in registered tables; an early RLAST
       is padded with RRESP-error beats while RREADY is low, then the ID
       frees; beats past a late RLAST are dropped and the ID stays busy
       until RLAST; both are logged as PROTOCOL from the memory port
       (interface specification, memory ports and errors).
     - unit: ``early_rlast``, ``late_rlast`` (dv/unit/mem; default, max,
       pnr, odd; both failed on the RTL before the fix); checker
       ``pyl2_mem_rd_sva``
   * - P11
     - Found by reading for the grant-delivery proof: a miss's fill entry
       wants a grant-ack entry while clean hits to other lines reach S2 each
       time one frees (by E), or while lower fill entries refilled by new
       misses want one. ``pyl2_gack`` serves the pipe first and fill entries
       by index with no age, so the GrantData can wait without bound.
     - major
     - Fixed: fill entries ask through a round robin in the fill queue, and
       a pipe take while a fill entry asks gives the next free entry to the
       fill side (``gack_avail`` low to the pipe until a fill entry takes
       one; the hit retries). A waiting fill entry is served within 2·FILLQ
       cycles with a free entry; no fill asking, the pipe takes every entry.
     - mshr unit: ``gack_hits_vs_fill`` (a hit at S2 each time an entry
       frees) and ``gack_fill_order`` (the lower entry refilled by a new
       miss before each free), min, default and odd; both failed on the RTL
       before the fix (min: 18 entries freed, the fill never served). Checker
       ``pyl2_gack_sva`` (``fill_gack_wait_in_bound``). ``grant.sby
       fill_ind`` without the fairness hold (bound 664)

Checked without a finding (by reading where no test is named):

- A DMA read and a DMA write miss of one line in flight together (the read's
  AR before the write's B): the bank orders them on the line lock in the
  order S0 takes them; a read taken first reads memory and the write goes to
  memory after the read's MSHR frees, so the read returns the old value, as
  the interface specification allows (DMA port). Run: ``dma_random``, solo,
  seed 88658 (it failed while the golden memory lacked the old version: a
  DMA write miss now records the line before memory changes).
- The allocation request taken at S1 (known issue ``pipe-port-paths``): an
  MSHR's request in M_PIPE is first read at S2 (outcome, lock releases, CMO
  ends), except by the wake unit's S1 set match, which takes the incoming
  request's line; the lock cam reads the line only under holds, waits, way
  locks, probes or a lead, all clear in M_PIPE (``alloc_request_into_pipe_entry``,
  ``lock.lock2``, unit, bank and top-level runs; the bypass case itself is
  not formed by a directed test: ``alloc-s1-bypass``).
- The fill queue's last-beat flop per MSHR: one read per MSHR is in flight
  and every valid beat is taken, so the flop read by the R tag marks the same
  beat as the entry count (``lane_last_by_count``; deliberate bug
  ``fill_last_after_first_beat``; ``bench_miss_bw`` and its phase means
  unchanged).
- A prefetch of a line that a DMA write miss holds until its memory B is
  dropped, and the stream goes on past it (``prefetch_meets_dma_write``; with
  the prefetch's lock check removed from a copy, ``one_read_burst_per_line``
  fires). A DMA read or write of a line being prefetched waits for the fill
  and reads no memory (``dma_meets_prefetch``; with the waiter check removed
  from the merge rule of a copy, the acquire reads the old bytes).
- PF_USEFUL: one count per prefetched line, at the first client acquire or
  atomic served from it (clean hit, in-pipe AMO or adopt); DMA reads and
  writes leave the bit; no path grants a prefetched line without clearing it.
- The prefetcher: a take and a training event of one stream in one cycle,
  the page check, PF_EN changes, reset and unloaded payload, one and
  sixteen streams.
- The I/O adapter: WRAP bursts that come back to their first line (one line
  operation, its tag kept for the second run), FIXED bursts, B and R in burst
  order, refused bursts, error reports of both sides in one cycle, one done
  per line operation on every S2 outcome.
- A DMA write hit sends its done at S5 of its last beat, two cycles before
  that beat's RMW write reaches the macro, and frees its MSHR at S2; every
  later reader of the line books the sub-bank behind it at S0, so none reads
  the old bytes. A partial write keeps a poisoned word poisoned.
- A DMA operation denied for a tag parity error on a locked line answers at
  once and wakes the line's first waiter without a holder freeing; the
  waiter finds the lock and parks again in its place.

The merge check at S2 from the memory R lane, which an adopt depends on, has at
least +149.5 ps at WC in ``make synth`` on c2321a4 (netlist timing).

D lanes, miss path and walks by row, as built
---------------------------------------------

A review of the RTL of e097ddd, read in full against the interface
specification (3.4, 3.7, 5, 6 and 8) and the architecture page (3, 6 to 8):
the D lanes (``pyl2_d_lanes``, ``pyl2_d_order``, ``pyl2_d_return``, the pipe's
D pool ``pyl2_pipe_dpool`` and the fill queue's D slots); the miss path
(``pyl2_mshr_file``, ``pyl2_mshr_work``, ``pyl2_mshr_wake``, ``pyl2_mem``,
``pyl2_mem_rd``, ``pyl2_id_pool``, ``pyl2_mem_slice``, ``pyl2_fillq``,
``pyl2_gack``, ``pyl2_evict``, ``pyl2_rr_arb``, ``pyl2_fifo``, and the acquire,
prefetch and maintenance cases of ``pyl2_pipe_decide`` with the S0 needs of
``pyl2_pipe_s0_arb``), including the grant-ack turns, the fill queue's round
robin and the writeback buffer's superseded mark; and the maintenance engine
``pyl2_cmo``. Cases worked cycle by cycle: ops meeting on one slot, entry or
MSHR in one cycle (done and reuse, free and allocation, hand-off at the last
beat, reservation and supersede, E and take); full D pool, fill queue, ID
pool, grant-ack table and row queue; back-pressure at D, AR, R, the forward
lane and the work port; early and late RLAST, stray R, RRESP and BRESP errors,
tag parity errors and reset in mid-walk; the count, credit and pointer widths
at their wrap; CLIENTS 1 and 16, BANKS 1 and 8, MSHRS 4 and 32 (walk limit 2
and 16), DATA_BITS 128 and 256. One finding; line numbers are of e097ddd.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - A clean hit that finds no grant-ack entry retries (OUT_RETRY,
       ``pyl2_pipe_decide.sv`` 405-410) and loses every entry freed while a
       fill entry asks. E frees an entry in cycle t; ``avail_q`` is set at
       t+1 and the waiting fill entry takes it then (``pyl2_gack.sv`` 117:
       no pipe take at t+1). The retry waiter is woken from the registered
       free (``pyl2_mshr_wake.sv`` 38, 76) at t+1, is M_READY at t+2
       (``pyl2_mshr_file.sv`` 472-474) and reaches S2 at t+5 at the
       earliest, with the table full again: it retries. A pipe take makes the
       next entry the fill side's (``fill_turn_q``), but nothing gives one to
       a retry waiter. Min: the table full of hits whose E is held, two
       fills waiting, client 0's hit retries; each round one E and one new
       miss of another client: 18 of 18 freed entries went to fills, the hit
       retried at each (max: 74 of 74). With no new misses it is served
       once the two waiting fills are. Its wait has no bound while other
       clients' misses keep a fill entry waiting (interface specification
       3.4, H3; the architecture gives a bound for the fill side only).
     - major
     - Fixed: from a retry waiter's wake to its replay's S2 outcome
       ``pyl2_gack`` keeps a free entry for it from every other taker, and
       a wake while a fill entry asks gives the fill side the next entry,
       so the two sides alternate (architecture, grant-ack table; row G1
       below).
     - ``gack_retry_vs_fill`` (the probe, bounded to two freed entries;
       failed on min before the fix, 18 of 18 to fills), with
       ``gack_retry_two_freed`` and ``gack_retry_two_waiters`` (MSHR unit
       bench, min, odd, default, max); ``pyl2_gack_turn_sva``
       (``one_fill_grant_per_retry_wake``)

Checked without a finding (by reading):

- D lanes: one beat per client and cycle over all banks; a slot's beats in
  order and whole before the client's next message; done with the last beat
  and a slot's next message counted young in the age matrix (pool: free at
  done+1; fill slot: low from done+1 until the next merged grant has its
  entry); an ask that is not served repeats and no lane is taken; the D
  return's two entries never overflow (room counts the beat in flight); the
  rotations with one client or one bank; slot and beat widths at FILLQ 36
  and BEATS 4.
- Miss path: one read request register and a round robin over queued reads,
  each with a fill credit taken with it; credits, live entries and reads in
  flight within FILLQ, so every R beat and forward beat is taken and the
  last-beat pulse needs no accept; the late hand-off offered to S0 the cycle
  after the MSHR frees; the merge window shut by a beat on any lane in the
  S2 cycle; the AR and R slices (AXI valid held, RREADY from flops); ID pool
  offer and free in one cycle; early RLAST padded while RREADY is low and
  the ID freed once; the writeback buffer's dependency capture one cycle
  after reservation, ahead of any VICTIM done (three or more cycles later),
  and a reservation that clears an old superseded mark; the grant-ack
  turn never idle (a fill entry asks until it is served).
- Walks by row: row credits bound the queue (push needs no ready); a row
  answer leaves the in-flight count as it enters the queue, so no cycle is
  idle between them; the popped row's set is read for its last way before it
  changes; the walk ends after set SETS-1; up to three ends a cycle; DONE's
  snapshot taken two cycles after the last end, when a CMO writeback's entry
  is live from its reservation; a parity or BRESP error registered before
  DONE is reported; BANK masked for one bank.

Not done: no top-level test and no planted fault for these units. The probe
is in the suite since the L1 fix, as the MSHR bench's ``gack_retry_vs_fill``.


Fabric request paths and memory writes, as built
------------------------------------------------

A review of the RTL of 2ae42ed, read in full against the interface
specification (2, 3, 5, 8 and 9) and the architecture page (3, 8 and 9): the
fabric's A, B, C and E paths (``pyl2_fabric``, ``pyl2_client_a``,
``pyl2_b_deliver``, ``pyl2_client_c``, ``pyl2_c_arb``, ``pyl2_e_route``, with
``pyl2_fifo`` and ``pyl2_rr_arb``) and the memory write side
(``pyl2_mem_wr`` with ``pyl2_mem_slice``, ``pyl2_id_pool`` and the port
select in ``pyl2_mem``). Cases worked cycle by cycle: push and pop of one
entry or FIFO in one cycle, two port entries for one bank or two, full
FIFOs and back-pressure at every ready (client A, B, C, E, bank take, bank C,
AWREADY, WREADY), a C message's beats with ``valid`` dropping between them,
routing at BANKS 1, 2, 4 and 8, CLIENTS 1 and 16, malformed A messages, E
with a bad entry or bank, reset in mid-message, AXI4 write order, WLAST,
WSTRB, WUSER, B by ID, BRESP errors and stray B, and the count, pointer and
beat widths at their wrap. One finding; line numbers are of 2ae42ed.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - B delivery's per-client round robin over the banks stops rotating
       while the client's B queue is full, so one bank's probes starve
       another's. A pick refused by the full queue (``pyl2_fifo.sv`` 31) is
       held (``pyl2_b_deliver.sv`` 78, 85) and delivered the cycle a slot
       frees, with ``advance_i`` low (96): the priority does not move. Client
       0 takes B one cycle in two (a client answering each probe with a
       two-beat ProbeAckData at full C rate, C3), banks 0 and 1 keep a probe
       for it (the probe engine's FIFO presents its next probe the cycle
       after ``bank_ready_o``, 49): t, queue full, bank 0 picked and
       refused; t+1, a slot is free, bank 0 delivered, no advance, bank 0
       loads its next probe; t+2, queue full again, bank 0 picked again.
       Bank 1 waits as long as bank 0 has probes for client 0. A probe of
       only this module, default build, 3,000 cycles: bank 1 got 1 of 1,499
       (one in three: 1 of 999; full rate: 1,499 each); max build, all eight
       banks probing client 0, one in two: bank 2 1,497, banks 3 to 7 none.
       The module's own comment (29) and the architecture's fairness bound
       (9, Fairness) say banks cannot starve each other. Builds with one
       bank (min, pnr, crowd) are not affected.
     - major
     - Fixed as proposed: while refused, the arbiter sees only the held pick
       (``arb_request``) and advances on every delivery.
     - fabric bench ``b_bank_rr`` (failed on default before the fix: bank 1
       got 4 of the first 40 probes to client 0; passes on min, odd, default
       and max); the probe above gives 375 or 374 each of four banks at one
       in two

Checked without a finding (by reading):

- A decode (``pyl2_client_a``): opcodes 3 to 7 and AcquireM param above 1
  answered Grant denied, Atomic with param above 8, size not 2 or 3 or an
  address misaligned for its size answered AtomicAck denied (3.3, 8); one
  error report per malformed A, in the cycle it enters its bank FIFO, two
  malformed entries leaving one at a time, one report source per client.
- A order: the port buffer's age bit in every push and pop combination;
  two entries for different banks leave together, for one bank in age order
  (3.7); ``a_ready`` from flops; candidates held back until the bank's tag
  walk is done; one A a cycle into a bank FIFO at count 1.
- Routing: ``bank_of`` against section 2 at BANKS 1 (constant 0), 2, 4
  and 8, and the worked example recomputed (banks 0, 1, 3, 2, 1, 0; ports
  1, 1, 0, 0, 0, 0); A and C route by it, E by the sink's top BANK_BITS
  (none for one bank), as the pipe and the fill queue build the sink; an E
  entry at or above MSHRS is dropped by the grant-ack table's range check.
- C: a message's bank and header taken from its first beat, last beat by
  opcode at BEATS 2 and 4; the C arbiter holds the bank from a message's
  first beat shown to its last beat taken, also while ``valid`` drops
  between beats, and rotates at each message start, so it cannot freeze as
  F1 does; a head waits only on ``c_ready`` or another client's message
  (H1).
- E: one E per bank a cycle, the round robin advancing every cycle; a
  client's head goes to one bank; 16 clients to one bank each get one cycle
  in 16.
- B: a multicast's copies queued per target, a bank's next probe loaded
  only after all copies of the last (per-bank order), payload held while a
  pick is refused.
- Reset: every valid the units drive (client B, AW, W) is 0 from the first
  edge with ``rst_ni`` low: FIFO counts, slice valids and the ID pool's
  offer are reset; payload flops are read only under a valid.
- Memory writes: W in AW order through an order FIFO of BANKS entries that
  cannot overflow (a bank's data phase masks its next AW on both ports from
  the cycle after its AW to the cycle after its last W beat); WLAST from the
  beat count; WSTRB and WUSER as the bank gives them; AW and W held with
  stable payload in the slices, neither valid depending on AWREADY or
  WREADY; one ID per outstanding burst, take and free of different IDs in
  one cycle, the ID table written at take and read at B, B routed to {bank,
  tag}; BRESP ``1x`` an error, EXOKAY good; a B whose ID is not busy dropped
  and reported, freeing nothing; no free ID stalls AW only; burst
  attributes as section 5.
- Widths: ``pyl2_fifo`` at depths 1, 2 and 8, ``pyl2_rr_arb`` at N 1 and
  16, the beat and order counts at their wrap.

Not done: no top-level test and no planted fault for these units beyond
``b_bank_rr``. The comment at ``pyl2_fabric.sv`` 102 (the I/O
candidate "idle until the DMA adapter lands") was stale (the pipe takes the
I/O adapter's request, ``pyl2_pipe.sv`` 179) and is corrected; no fault.

Pipe and arrays, as built
-------------------------

A review of the RTL of 2ae42ed, read in full against the interface
specification (3.3, 3.6, 6, 8, 9) and the architecture page (4, 5, 7): the
rest of the pipe (``pyl2_pipe``, ``pyl2_pipe_s0_arb``, the stage registers,
same-set forwarding and the ahead locks, ``pyl2_pipe_decide`` beyond the miss
and maintenance cases, ``pyl2_pipe_dpath``, ``pyl2_pipe_scrub``,
``pyl2_pipe_cin``), the arrays in ``rtl/arrays`` (``pyl2_tagdir``,
``pyl2_plru_pick``, ``pyl2_plru_touch``, ``pyl2_data``, the SECDED package,
encoder and decoder, ``pyl2_amo``), the RAM wrappers ``pyl2_sram_1p`` and
``pyl2_sram_1r1w`` with the unit bench's macro models and the ASAP7 platform's,
and, for the probe-answer path, ``pyl2_mshr_lock``. Cases worked cycle by
cycle: same-set and same-line ops at stage distances 1 to 5 (row forwarding,
locks, data bookings), a read and a write of one row in a cycle, SECDED at
every data and check bit, double errors and poison, poison through merges,
AMOs and writebacks, PLRU with a mask of one way and of all ways at WAYS 4, 12
and 16, sub-bank bookings of reads, early fills, RMWs and DMA line merges, the
scrub against traffic, reset in mid-operation, DATA_BITS 128 and 256. Two
findings, each shown by a probe on a copy of a unit bench (not in the suite);
line numbers are of 2ae42ed.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - PA1
     - A ReleaseData that passes S0 one cycle after the prefetch miss which
       takes its line as victim is lost. Client 1 holds V Modified (L2 Clean,
       owned); a prefetch miss in V's set picks V (S2 in cycle t: OUT_MISS,
       ``victim_dirty_q[m] <= 0``, ``pyl2_pipe.sv`` 381, V Clean then). A
       prefetch books no data cycles (``pyl2_pipe_s0_arb.sv`` 341-345), so
       client 1's ReleaseData of V can take S0 in t-1 (a demand acquire's
       booked beats keep it two behind). Its cam lookup in t sees MSHR m
       before its outcome is registered, and ``probe_match`` has no bypass
       of the S2 outcome (``pyl2_mshr_lock.sv`` 137, 153), so at t+1 the
       data is written and V marked Dirty but ``c_dirty_mshr`` stays low
       (``pyl2_pipe_decide.sv`` 750; ``pyl2_pipe.sv`` 383). The ProbeI is
       answered ProbeAck I; the VICTIM pass is taken with no data cycles
       (``pyl2_pipe_s0_arb.sv`` 254), finds V Dirty, writes nothing back
       and clears the way (``pyl2_pipe_decide.sv`` 694, 697). Expected
       (architecture 7, step 2): the Dirty line goes to a writeback entry.
       Seen: the next read of V returns memory's stale copy.
     - critical
     - Fixed: the lock cam bypasses this cycle's OUT_MISS whose victim has a
       probe mask into ``probe_match``, ``probe_mshr`` and ``probe_op``
       (``pyl2_mshr_lock``, ``bypass_probe``), as it does for
       ``line_locked``, so the ReleaseData one behind counts as crossing the
       victim probe and marks the victim Dirty.
     - bank bench ``pf_victim_release`` (the probe above, kept: min, seed 1,
       PF_EN, V's way the only one in client 0's partition, the Release's
       delay swept 0 to 19 cycles): failed on the RTL before the fix
       (``victim_data_booked`` at cycle 32,455), passes with it
   * - PA2
     - A tag parity error in one way is erased, unlogged, by the next row
       write of any other way of the set, and the corrupted entry is then
       trusted. Way b holds B (Clean) and way g holds G; bit 0 of way b's
       stored tag flips. An AcquireS of G hits g with good parity, so it is
       served (``pyl2_pipe_decide.sv`` 349: only the hit way's parity counts)
       and writes the row back for its PLRU update (411-421) with no report;
       the tag arrays make fresh parity for every way (``pyl2_tagdir.sv``
       89). An AcquireS of B', whose tag is B's with bit 0 flipped, then hits
       way b and gets B's data, not denied and not logged; a flipped sharer
       bit would likewise drop an L1 holder from the directory, and a
       flipped Dirty state bit the line's only copy. Any row-writing op does
       the same (C messages, VICTIM, FILL, atomic and DMA hits). Expected
       (interface 8, error table): the request denied, TAG_PARITY logged,
       the row left as is. Seen: wrong data, no log. The specification allows
       it (6, error injection: "until the row is written again"; 8: a hit
       is served "whatever the other ways hold").
     - major
     - None yet. Carry the S2 row's per-way parity errors for ways the op
       does not rewrite into the S3 write and store those ways' parity
       inverted, and log TAG_PARITY once for them; the specification's
       sentence becomes "until that way is written". Known issue
       ``tag-parity-rewrite``.
     - no test in the suite. Probe on a copy of the pipe bench (min): after
       the flip and the hit on g, the AcquireS of B' is answered GrantData,
       not denied, with B's data and no error logged

Checked without a finding (by reading; the SECDED table by a short script):

- Row forwarding: one ahead from S3, two ahead from S4 (S3 over S4, and the
  older row when the op one ahead writes none); three ahead cannot form, as
  S0 takes no op of the tag sub-bank the S3 op writes; from four on the
  macro holds the row. Parity is masked on forwarded rows only.
- Data bookings: read beats from S2, a FILL's from S1, an RMW's write slot at
  S2+RMW_LAT, a DMA line merge's BEATS reads and writes; a missing acquire
  hands back beats 1.. at once and every booked op that starts no burst
  unbooks; same-line ops behind an atomic (five behind at the earliest), a
  DMA write, a release or a fill read after the last write; BEATS 2 and 4.
- The cam's bypass of the S2 outcome for line and set locks, the ahead locks
  for victims and victim ways, and a clean Release one behind a probe (the
  L1's ProbeAck still comes, C4).
- S0: C, work, forced scrub, A round robin, prefetch, idle scrub; the
  reservations of a waiting C or work op; the op payload from the picked
  source only; one MSHR allocation per A-side take.
- Scrub: queue push and clear in one cycle, one reread in flight, a held
  way retried, a way with bad parity dropped; the walk's wrap at WAYS 12 and
  BEATS 2 and 4; the interval counter. A rewrite cannot meet another write
  of its word (the sub-bank is booked from its read to its write slot), so
  the arrays' cancel is a second guard.
- C ingress and data path: entry states, every dropped data message frees its
  entry; request fields from registered state; write data from the C entry,
  fill entry or DMA bytes; the AMO word at DATA_BITS 128 and 256; one
  POISON_IN per message; S5 routing and the scrub push.
- SECDED: 64 distinct odd-weight columns (the 56 of weight 3, 8 of weight
  5), 26 per check row; every single data or check bit flip is corrected,
  every double flip is uncorrectable, poison (check bits inverted) is
  uncorrectable for any data; poison plus one flip reads correctable at 16
  of the 72 positions, as the package says.
- Data arrays: read out at t+3 and the RMW write at t+5 in the slot of a
  request at t+4; byte merge and the poison rule (kept unless all eight
  bytes are written); AMO lanes for .W and .D; injection on either write;
  the scrub write only for a correctable beat with no uncorrectable word;
  the word address at WAYS 12 (a word count that is no power of two).
- Tag arrays and PLRU: odd parity per way, injection on the next row write,
  the init walk (restarted by a reset in mid-walk); pick and touch at WAYS
  4, 12 and 16 (at 12 the empty right subtree is never chosen); a partition
  mask of one way takes that way or parks on the set, an empty mask every
  way.
- RAM wrappers: read data is used only in the cycle after its read (the
  ASAP7 platform models drive X while a macro is idle); no sub-bank is read
  and written in one cycle (bound checkers); the register file is read only
  from whole writeback entries, so its read-during-write rule is not relied
  on.
- Reset in mid-operation: every control flop of these units is reset; data
  registers load only under a valid that is.

Not done: ``pyl2_pipe_dpool`` was not read again (previous section); no
top-level test and no planted fault for these findings.

Waiter order and scrub's forced slot, as built
----------------------------------------------

Two faults found by runs of the RTL of 5a7819a against the interface
specification (client ports, H4; Registers, SCRUB_INTERVAL and counters;
Errors, Scrub), each with a test that fails on that RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - Solo build: an Atomic to line L misses (MISSES + 1, victim way 0, AR);
       its FILL pass writes way 0; a set/way flush of way 0, parked on the
       set since before, replays, finds the way held and valid and parks as
       a waiter of L; the Atomic's read-modify-write replay meets that
       waiter, older by MSHR allocation, and parks behind it, so way 0 is no
       longer held; an AcquireS of another line of the set takes way 0 as
       victim and L is dropped; the Atomic misses again. One Atomic counted
       three times in MISSES and its line read three times. An AcquireM that
       had sent its probes parked behind such an operation the same way and
       probed again.
     - major
     - Waiters are ranked by arrival at the line, not by MSHR allocation: the
       MSHR file keeps an arrival matrix written when an outcome makes an MSHR
       a holder or waiter of a line it was not already in line for; the lock
       cam ranks an in-line replay by it and puts any other op behind every
       waiter; the wake unit wakes the first arrival. The fill queue keeps
       allocation order for merged grants (a joined MSHR is never a waiter).
     - top: ``amo_setway_park`` (solo, min, default), ``amo_setway_random``
       (solo); mshr: ``setway_behind_atomic``, ``setway_behind_probe``,
       ``wake_by_arrival``; checkers ``line_waiters_in_arrival_order``
       (arrival at the line) and the MSHR file's total arrival order
   * - S1
     - Default build, CTRL.SCRUB_EN with SCRUB_INTERVAL 1, 2 and 4 while
       seven clients keep 16 AcquireS hits each outstanding to one bank: a
       DATA_CE from walk errors 256 slots apart came every 1,405 to 1,655
       cycles, 5.5 to 6.3 cycles a slot whatever n (4.7 to 5.3 on a
       128-bit build). A due scrub yielded to urgent A candidates, and it
       reserved nothing, so A ops issued before it kept its tag sub-bank,
       data port and data sub-bank booked. Reserving only at the due cycle
       was not enough (the data port is booked BEATS cycles ahead), and
       below BEATS a forced slot every n + 1 cycles leaves no room for a
       line read: no hit issued at n = 1.
     - major
     - The forced slot comes after max(n, SCRUB_MIN) cycles without one
       (SCRUB_MIN 3 at 256 bits, 4 at 128); the scrub source registers the
       distance to it and to the next, and S0 keeps A and prefetch bookings
       off its needs from SCRUB_LEAD cycles ahead; a due scrub goes above
       urgent candidates; MSHR work whose row write would meet it waits one
       cycle; the held cycles are not skips.
     - top: ``scrub_interval_load`` (default, odd); pipe:
       ``scrub_forced_rate`` (n = 1, 2, 4 and SCRUB_MIN, hits' waits
       bounded); checkers ``scrub_forced_slot_in_interval``,
       ``scrub_due_holds_back_a``

Set waiters and the forced-scrub checker, as built
--------------------------------------------------

Two faults found by random runs of the RTL of 7195d6a against the interface
specification (client ports, H3 and H4; maintenance commands; Registers,
SCRUB_INTERVAL), each with a test that fails on that RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - W2
     - Solo build, one client with 16 requests in flight over a small pool
       of lines, many in set 0x26 of bank 6: ten MSHRs park on the set. A
       holder frees; every set waiter replays, in MSHR index order through
       the work round-robin, new requests in between; the first to reach
       S2 takes the way, the rest park again with no memory of their wait.
       An AcquireM in MSHR 14 is woken 542 times in 20,000 cycles and never
       answered (``a_answered_in_time``).
     - critical
     - Set waiters claim their partition's ways, kept from the victim choice
       of every op that arrived after them (arrival matrix), so a freed way
       goes to the first waiter that may take it; a claimed way takes no new
       holder (a hit that would hold it parks on the set); a claim that ends
       wakes the waiters parked for it when a way it drops is free.
     - top: ``set_wait_bound`` (solo, min, default, odd, pnr; fails on
       all five on 7195d6a), ``set_wait_bound_mask`` (min, default, odd,
       pnr; fails on default and odd); mshr: ``set_waiters_in_order``, ``set_claim_partition``,
       ``claim_freed_wakes``; pipe: ``park_set_claim``; checkers
       ``miss_takes_no_claimed_way``, ``hit_holds_no_claimed_way`` and the
       claim-state assertions; formal: the same two properties in the lock
       and directory harnesses (Formal checks)
   * - W3
     - Same build: a flush by set/way of set 8 in bank 5 parks from cycle
       5,038, alternately as a waiter of its way's line and on the set,
       because its way is held at each replay, by that line's holders or by
       a new line that a miss placed there; ``op_ends_in_bound`` fires at
       25,312.
     - major
     - A set/way operation's first-pass park claims its way from every op:
       no miss places a line there and no request takes a new hold on it
       until the operation's next outcome.
     - top: ``cmo_setway_wait_bound`` (solo, min, default, odd, pnr; fails
       on all five on 7195d6a); mshr:
       ``setway_claim_victim``; pipe: ``cmo_park_claim``
   * - S2
     - Three-client build, SCRUB_EN with SCRUB_INTERVAL 32 under traffic;
       bank 1 takes a scrub slot at 5,417; the write of 0 takes effect at
       5,427 and ``scrub_forced_slot_in_interval`` stops the run (gap 9,
       bound 4): the checker used the new interval in the cycle it changed,
       while its armed state still counted the old one.
     - minor
     - The checker leaves out the cycle the register changes; armed and gap
       restart from the next scrub op.
     - top: ``scrub_interval_change`` (min, default, odd, solo)

Review of the way claims
------------------------

One reviewer, from the requirements, the architecture and interface
specifications and a description of the claims, without the RTL, worked
cases through the first version (set waiters' and set/way claims against
victim choice only). Rows C1 to C5 are its findings as checked against the
design; the table above gives the tests.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - C1
     - A set/way operation relined to its way's line and parked there by
       address still claims the way; an older AcquireS of that line replays
       after the line's eviction, misses, and waits on the claim, while the
       operation waits behind the AcquireS on the line: deadlock.
     - none as built
     - OUT_RELINE clears the request's by-way flag, so only a first-pass
       park claims; a first-pass park waits on its way's holders alone and
       is woken on the set. Stated in the architecture (Set waiters) and
       in the interface's wait-cycle argument.
     - checker ``claim_only_after_a_park``; top ``cmo_setway_wait_bound``
   * - C2
     - Client 0 may use way 0 only; line L in way 0 is kept held by two
       other clients taking turns. Each grant-ack free wakes L's next waiter
       and the set waiter; the line waiter's clean hit holds way 0 again
       first, every round: the set waiter waits without bound.
     - major
     - A hit that would take a new hold on a claimed way parks on the set
       (claim 0, blocked) until the claim ends, so the way drains to the
       waiter; a replay that already holds its way is not held back.
     - top ``set_wait_bound_mask``; checker ``hit_holds_no_claimed_way``;
       formal ``hit_holds_no_claimed_way``, ``hit_way_not_claimed``
   * - C3
     - A reset while an MSHR is parked leaves its claim on a free MSHR; the
       next miss to the set parks on it for ever.
     - none as built
     - The claim registers are reset and written at every outcome, and an
       MSHR frees only after an outcome that is no park, so a free MSHR
       claims nothing.
     - checker ``claim_only_after_a_park``; top ``reset_traffic``
   * - C4
     - The first waiter takes the freed way; its claim ends and wakes every
       waiter parked for a claim, which all park again: up to 2N - 1
       replays per freed way.
     - minor
     - A claim that ends wakes only if a way it drops is free then (not
       held in the op's cam answer, not the way its miss takes).
     - mshr ``claim_freed_wakes``; known issue ``set-wait-replays``
   * - C5
     - ``claim_blocked`` read as "some way unlocked" leaves a free way
       unused when the only unlocked way was an op ahead's victim.
     - none as built
     - Blocked means some partition way is neither locked nor an op
       ahead's, and every such way is claimed: the reviewer's own fix.
     - pipe ``park_set_claim``

Checked without a finding: a set waiter is in line (holds its request line,
arrival at its first park), the arrival matrix orders MSHRs of different
lines, hit ways of the ops ahead count as held; claim order within the pipe,
lost wakeups, partition masks changed while waiters are parked, shared and
empty masks, prefetches, atomics, DMA, joins, adopts and grant-ack retries.
Not done: the claim logic's timing was not reviewed (see the layout results).

Waits passed over by later requests, as built
---------------------------------------------

A hit waiting for a grant-ack entry was passed over by later hits (G1). The
design was then read, with the RTL, for every resource that frees for a
waiter and that a later request can take first: line locks and waiters, set
ways and claims, MSHR allocation and the prefetch threshold, fill credits and
entries, writeback entries and the write port, C ingress, D slots and lanes,
data-path bookings, DMA slots, memory IDs, B and E routing, and the S0 work
port. G2 and G3 are its findings; the rest were found ordered (arrival
matrix, round robin, a reservation at the wake, or a waiting op's
reservation).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - Min build: client 1 holds every grant-ack entry of bank 0 and sends
       each E with its next AcquireS hit of a present line; client 0's hit,
       waiting for an entry (OUT_RETRY), is woken by each freed entry, but
       client 1's hit already in the pipe reaches S2 first and takes it.
       Client 0 is never answered (``a_answered_in_time``); the same on
       default and odd.
     - critical
     - The table keeps one free entry per woken retry waiter until its
       replay's S2 outcome; ``gack_avail`` is answered per op from the S1
       cam (the woken replay takes its kept entry; any other op and the fill
       side only an entry beyond the kept ones); a waiter is woken whenever
       such an entry is free and the fill side is not owed it.
     - top: ``gack_wait_bound`` (min, default, odd, pnr, crowd),
       ``gack_wait_bound_mix`` (default, odd, pnr, crowd; crowd passes on
       the RTL before too); checkers ``due_replay_finds_its_entry``,
       ``due_replay_never_retries``, ``kept_entries_are_free``,
       ``retry_waiter_woken_for_free_entry``; MSHR bench
       ``gack_retry_two_waiters``
   * - G2
     - Default build, bank 0: clients 1 to 7 loop on present lines (hit,
       E, clean Release), so a Release is in S1 or S2 in every cycle; the
       FILL pass of client 0's miss waits for a cycle with none, and C
       outranks MSHR work at S0. The FILL, and every replay behind it in
       the work register, waits as long as the loop runs; client 0's next
       acquire of the line waits with it.
     - major
     - A FILL held for a Release goes before C from the next cycle until
       it is taken (C's reservation dropped meanwhile); C's wait bound
       becomes 2·BOOK_LEN + BEATS + 1 (``c_head_taken_in_bound``).
     - top: ``fill_release_stream``; pipe bench ``release_before_fill``;
       bank bench ``release``
   * - G3
     - Default build: dirty victims in every bank, memory taking write
       data about half the time with B 64 cycles later; writeback entries
       send AW lowest index first and freed entries are refilled lowest
       first, so entry 15 of a bank waits as long as the traffic lasts; a
       DMA write or a later writeback of its line waits behind it.
     - major
     - AW from the writeback buffer in round robin over the entries whose
       data is complete.
     - ``wb_write_order``

Review of the grant-ack keep
----------------------------

One reviewer, from the requirements, the architecture and interface
specifications and a description of the change, without the RTL, worked
cases through the first version (one woken waiter at a time) by hand and in
a cycle model of the description. Rows K1 to K4 are its findings as checked
against the design.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 36 12

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - K1
     - Four entries taken, three retry waiters, an E in each of four
       cycles: with one waiter woken at a time, the second and third sleep
       beside free entries for a replay trip each, and fresh hits that came
       later take those entries first.
     - medium
     - Each woken waiter keeps its own entry (a count); a waiter is woken
       every other cycle while an entry beyond the kept ones is free and
       the fill side is not owed it; while a fill entry asks, only when
       nothing is kept.
     - checkers ``kept_count_matches_woken``,
       ``retry_waiter_woken_for_free_entry``; top ``gack_wait_bound_mix``
   * - K2
     - The first version's bound "served within (waiters ahead) x 2
       frees" fails: frees made while a replay is due go to others, and a
       lone waiter behind an owed fill turn needs two frees.
     - low
     - Restated: woken within n + 1 wakes with n waiters ahead, each after
       at most two frees made while nothing is kept, plus the replay trips
       ahead (architecture, grant-ack table).
     - ``one_fill_grant_per_retry_wake``
   * - K3
     - A fill entry asks while a clean hit takes an entry; the next hit,
       in S1, is answered "none" by the fill turn and retries with 13 of 16
       entries free (a second pipe pass, about 5 cycles).
     - low (before the change too)
     - None: the turn is what bounds the fill side; listed
       (``gack-turn-retry``).
     - known issue ``gack-turn-retry``
   * - K4
     - A hit decides RETRY in the cycle an E frees an entry; it is not yet
       in M_RETRY, nothing is woken, and the fresh op behind it takes the
       entry.
     - low
     - None: one overtake per retry; the next free wakes the waiter, as
       it then is in M_RETRY. Listed with K3.
     - ``retry_waiter_woken_for_free_entry``

Checked without a finding: a woken replay always finds its entry, nothing
else takes a kept entry, two pipe takes at most before each fill grant,
an E in the same cycle as a take, the S1 answer against every take and E up
to the end of that cycle, reset of the new state. Not reviewed: the count
version's timing, and the two audit fixes (G2, G3).
