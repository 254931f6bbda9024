Known issues
============

The one list of features not built, missed targets, failing tests and known
weaknesses. Each entry starts with a stable name; failing tests appear as
``test:<name>@<build>`` (``@all`` for every build) and the test runner
(``dv/run_tests.py``) reports them as known instead of failing the run;
unit tests appear as ``unit:<folder>/<test>@<config>``.

Failing tests
-------------

- ``test:bench_miss_bw@default``: streaming read misses reach 78.1 % of the two
  ports' read bandwidth (80.6 % before fill credits) against the 85 % target
  (see ``targets``).
- ``test:cmo_all_traffic@max``: wall-clock time-out (900 s) in the test
  runner, not the testbench's cycle watchdog: the whole-cache walks of the
  max build (8 banks of 1,024 sets and 16 ways) under traffic take longer
  than that in simulation. Passes on the other six builds (``cmo-walk-time``).
  The other five maintenance tests rerun on max after the set/way park
  (``cmo_setway``, ``cmo_all``, ``cmo_setway_mask``, ``cmo_done_after_b``,
  ``cmo_flush_pending_fill``) pass there.

- ``test:err_tag_acquire@all``, ``test:err_tag_dma@all``,
  ``test:err_tag_cmo@all``: tag-parity injection (ERR_INJECT TAG and WAY) has
  its register side only; the bank and tag-array side is not merged, so ARM
  stays 1 after the tag-row write, nothing flips and nothing is denied (first
  error on min: ``ERR_INJECT 00010005 still armed after a tag-row write in
  bank 0``). Waiting on that RTL (``tag-parity-inject``).

- ``test:victim_choice_ahead@default``: failed (seed 34076, cycle 60529,
  ``1033 grants for 1059 acquires``): a testbench fault, the burst tags of
  two rounds that hit one set overlapped with eight clients, so some of the
  burst's operations were L1 hits with no acquire; the tags are now unique
  per round, not rerun on default since.

Missed targets
--------------

- ``targets``: streaming miss bandwidth, best figure 80.7 % (``make test``,
  ``bench_miss_bw``, default build) against the 85 % target, after two changes
  to the pipe (no data cycles for a clean victim's pass, fill beats written into
  the data cycles a missing acquire hands back), which took it from 79.1 %. Per
  miss the bank now spends two S0 passes and three data-port cycles; the rest
  of the gap is in the MSHR hold (about 80 cycles against the 75.3-cycle budget
  of the architecture), to which the memory ports' register slices add one
  cycle on AR and one on R. A trial with four more fill-queue lines than MSHRs
  gave the same 80.72 %, so fill-queue lines are not the limit. Since then a
  read waits for a fill credit (an entry of a finished fill frees only after
  its D slot): with it ``bench_miss_bw`` measured 78.1 % (``make test``'s
  runner, ``dv/run_tests.py --only bench_miss_bw``, default build), so finished
  fills waiting on D now hold back reads. The other three targets are met
  (README).

Features not built
------------------

- ``coverage``: ``make coverage`` (doc/coverage.rst) was run once on the min,
  odd and pnr builds only (``BUILDS="min odd pnr"``): 97.2 % of Verilator line
  points and 97.2 % of branch points against the 90 % target; the default,
  max, solo and crowd builds were not run (a run on the loaded shared machine
  was stopped), so the merge over all builds is not measured. The target
  fails: cover points ``cover_dma_partial_write_ok`` (DMA port not built),
  ``cover_flush_under_traffic_mask_change`` (maintenance engine not built) and
  ``cover_write_error`` (no test makes dirty victims while memory answers
  BRESP errors: ``rand_memerr``'s 96 lines fit in the cache) are not hit.
  Missed points: tag-parity handling of the pipe's decision stage (no
  top-level test injects a tag parity error), memory responses with unknown
  IDs, the writeback buffer's BRESP error path, the DMA stub's burst rules,
  event-counter reads and CMO register accesses at the top level. The unit
  benches are not merged; toggle coverage is not measured; continuous
  assignments carry no line point. Not in ``.ci/run`` (CI time: one build's
  coverage run took 1.5 minutes on an idle machine and over 20 on the loaded
  one).
- ``cover-flush-mask``: ``cmo_setway_mask`` now writes PART_MASK while each
  set/way flush is BUSY (46, 32 and 33 writes seen in flight on min, pnr and
  odd, at the ports), the
  case ``cover_flush_under_traffic_mask_change`` samples; no coverage run was
  made since (machine time), so the point is not shown hit.
- ``mutants``: ``make mutants`` (in ``.ci/run``; doc/coverage.rst): ``m03``
  (maintenance engine, ``error_q`` reset value) is proved through a
  proof-only wrapper that reads the engine's error only with ``finish_o``, as
  the register block does (the wrapper's gating is argued from the register
  block's source, not proved with it). ``m07`` is proved on the min
  build only, with the DMA write line buffers' storage cut from both designs.
  ``m16`` (the fill queue's default free pick, read only while no entry
  frees) is waived by reading, not proved: an eqy proof through a
  proof-only wrapper of the MSHR unit's reads of the freed entry left five
  partitions unproved (the wrapper's gated outputs among them) and was not
  finished. ``m14``'s proof
  cuts the fill-data flops to one shared input in both designs (sound for a
  fault on a reset line; it does not check the data write logic). ``m20``'s
  proof takes about 4 minutes on an idle machine. A whole ``make mutants``
  took 23 minutes on the loaded machine (four at a time, baseline included).
- ``formal``: ``make formal`` (dv/formal/README.rst) proves by k-induction,
  unbounded, one MSHR per request line on the MSHR file, work issue and
  line-lock cam with the pipe reduced to its lock rule (MSHRS 2 and 4), and
  single writer in the directory on the pipe's S2 decision (every row write and
  every E or M grant, from any row read that keeps the rule). Not in those
  proofs: victim lines (the lock harness has no tag array), inclusion, and the
  step from row writes to rows read (the RAM and S3/S4 forwarding returning
  what was written), which is argued, not proved. Victim lines are checked by
  the bank harness's BMC only, to depth 21 (MSHRS 2), 18 (MSHRS 4) and 28 (one
  line), where no eviction or writeback, and no second grant after a probe, is
  reached; inclusion only in simulation. The data arrays are a stand-in with
  zero data. Of the proofs' simulation checkers only
  ``grant_exclusive_to_sole_holder`` and ``holder_is_busy`` were shown firing
  by a planted fault (once, by hand, not in ``make formal``). ``make formal`` passes end to end
  in 9 min 56 s on the loaded shared machine and in 4 minutes in the last
  ``.ci/run``, which runs it.
- ``formal-progress``: bounded completion is a bounded proof of the early
  acquires only: the ``progress`` task (one line, no atomics, MSHRS 2, every
  accepted A answered within 22 cycles) passes to depth 28, so it checks the
  acquires accepted by cycle 6, among them the first of each client (one
  missing, the other parked behind it). Bounds of 20 and 18 fail on legal
  traces (an acquire parked behind a miss whose fill entry first takes the
  other client's ReleaseData). Four lines, evictions and later acquires are
  not checked for completion; each further cycle about doubles the solver
  time, and abc pdr on the same task proved nothing in 15 minutes.

Implementation
--------------

- ``cmo-untested``: a tag parity error on a CMO operation is tested by
  ``err_tag_cmo`` (by address, and a whole-cache clean that meets a bad way),
  which waits on the tag-parity injection RTL (``tag-parity-inject``); ERROR
  from a BRESP error is tested only at the engine's unit level (stand-in
  banks).
- ``cmo-walk-time``: the whole-cache walk issues one operation per set and
  way, invalid ways included, and the engine is one A candidate in S0's
  round-robin, so a walk slows with the demand traffic of its bank:
  ``cmo_all_traffic``'s flush took 11,880 cycles on min (2,048 operations per
  bank), 57,633 on pnr (4,096), 33,738 on odd (6,144), 303 on solo (256),
  59,958 on default (8,192) and 137,433 on crowd (2,048, about 67 cycles
  each); idle (``cmo_all``) it took
  4,140 on min and 16,413 on max (16,384), about one cycle an operation.
  The pipe-slot count of the interface specification (section 6) is worked
  out by reading, not counted by a test. Not built: one walk pass per set
  that reads the row once and issues line operations only for the ways that
  need one (the pipe's S2 would report the row's valid and held ways to the
  engine).
- ``cmo-park-way``: the park of a set/way operation on a held way
  (OUT_PARK_WAY) is checked at S2 by the pipe bench (``cmo_held_way``, a
  scripted lock); no bank bench test drives a set/way flush against a pending
  miss and its fill, and whether the random CMO tests reach the park has not
  been measured.
- ``fill-credit-bw``: a memory read or writeback-buffer forward starts only
  with a fill credit (an entry neither live nor promised), and a finished
  fill's entry frees only after its D slot, so reads wait on finished fills
  waiting for D: ``bench_miss_bw`` fell from 80.6 % to 78.1 %. Untried: hand
  over in the cycle of the last R beat, and let the allocation pick include
  MSHRs handing over in that cycle (about 2 cycles a miss, by reading);
  FILLQ above MSHRS costs D slots (``fill-slots``).
- ``dma-errors``: the DMA SLVERR of a tag parity error (S2) is tested by
  ``err_tag_dma`` (read, full and partial write of a line in the bad way),
  which waits on the tag-parity injection RTL (``tag-parity-inject``). The other
  DMA error paths and the poison rule of a partial DMA write are tested at the
  top level (``dma_slverr``, ``dma_read_miss_error``, ``dma_read_hit_error``,
  ``dma_write_miss_error``, ``dma_partial_poison``; test plan). A DMA partial
  write miss over a poisoned memory beat is not tested: the memory model keeps
  poison per memory beat and clears it only on a whole-beat write, while the
  golden memory keeps it per 64-bit word.
- ``dma-bresp-model``: the DMA model expects B SLVERR when any line of the
  burst had an errored memory B while the burst was open, so a failing victim
  writeback of one of its lines in that window would be counted against the
  burst (no test makes that case). The memory model keeps the data of a write
  it answers with an error, so the golden memory takes a DMA write at its B
  whatever the response.
- ``dma-guard``: ``dma_hit_stream`` runs one-beat DMA read hits into one bank
  (AR on consecutive cycles, RREADY high, write misses among them) while
  clients miss into other sets of that bank, and checks that every client
  operation finishes within 2,000 cycles and that all data is right. Whether
  the S0 hold of DMA requests (fill-entry beats, write-miss W beats or MSHR
  dones kept waiting 8 cycles) engages is not visible at the ports and was not
  measured. The stream got 0.12 (pnr, crowd) to 0.44 (solo) DMA R beats a
  cycle: the port took 16 ARs back to back, then one for each R burst sent, so
  back-to-back DMA hits at S0 are likely only in the first cycles of the
  stream; the worst client wait was 114 cycles.
- ``dma-bank-bench``: the bank unit bench and the formal bank harness tie the
  DMA port off; the bank reference model has no DMA.
- ``dma-order``: the I/O adapter sends R bursts and B responses in burst
  order over all IDs (AR order, AW order), which keeps same-ID order; a burst
  waiting on a miss therefore also delays later bursts of other IDs. No DMA
  bandwidth or latency figure is measured, and no target is set.
- ``dma-buffers``: the adapter's 32 line buffers (16 read, 16 write: 64 bytes
  each, write strobes, per-word read errors) are flops, with one read mux per
  bank on the write side; the adapter has not been synthesized or timed
  (``make synth`` was not run with it).
- ``dma-empty-strobes``: a line that a write burst touches only with beats
  whose strobes are all zero still becomes a line write operation: its L1
  copies get ProbeI, although no byte changes.
- ``dma-read-check``: the DMA model checks every beat of one line operation
  (a read's run of beats in one line) against one version of the line, one
  that was the latest at some time since the read's AR; which version is not
  known at the ports, and a run whose window starts before the eight versions
  kept per line is counted as undecided, not checked (``dma_random`` reports
  the count: 0 on min, pnr and odd).
- ``tag-parity-inject``: the three ``err_tag_*`` tests are written from the
  interface specification (ERR_INJECT TAG, WAY; errors) before the bank side
  exists and have not passed yet. Two readings they rely on: a Release's
  directory update is a tag-row write (``err_tag_cmo`` makes its second flip
  with one), and a whole-cache clean writes no row for a Clean line with no
  holder (else the walk could rewrite the bad row before reaching its way).
  The CLIENT and SOURCE fields of a DMA or CMO tag parity log are not checked.
- ``dma-miss-lock``: when S2 sends a DMA miss to its MSHR, the lock cam treats
  way 0 of that set as locked for one cycle; this only narrows the victim
  choice of a same-set miss in that cycle.
- ``pf-review``: the prefetcher, its tag-row bit and its S0 rules have not
  been through a design review of their own; nor have the DMA line operations
  and the maintenance engine's set/way and walk rules (architecture,
  departures).
- ``synth``: ``make synth`` synthesizes the full default build hierarchically
  (one bank module mapped once, syn/README.rst): 1,181,992 cells, 424 macros,
  1.06 mm^2, in about 110 minutes. Its netlist was timed with the target's
  timing commands run by hand, without its stale-netlist check, on RTL of the
  work tree of that morning (other units' edits in progress): worst setup
  slack +860.8 ps (slow corner), +1585.1 ps (fast); hold -1.5 ps and
  -51.5 ps before clock tree and hold repair; pin loads only, no wires.
- ``pnr``: the pnr build is 3.7 times the 40,000-cell line, so ``make pnr``
  lays it out unit by unit (syn/README.rst). Two units are routed, each with
  no router DRC violation and no unrouted net: csr (``make pnr-check
  PNR_UNIT=csr``, RTL with the maintenance engine's command logic): 8,374
  cells, worst setup slack +1164.0 ps (slow corner) and +1672.9 ps (fast),
  worst hold slack +52.9 ps and +1.1 ps; tagdir (``make pnr-check
  PNR_UNIT=tagdir``, RTL of this landing's tag row with the prefetched bit):
  4,060 cells with 20 macros, setup +698.4 ps and +1430.3 ps, hold +55.9 ps
  and +3.2 ps (46 minutes with two threads). The data unit's layout passed
  clock-tree synthesis and global route with its macros in rows
  (syn/macro_grid.tcl); its detail routing was killed by the out-of-memory
  killer at 14 GB with other builds running. pipe, mshr, fabric (with
  the DMA adapter), mem and cmo are not laid out; wrappers exist for data,
  tagdir and csr (the csr wrapper ties the maintenance engine's ports, so its
  command never finishes there). The gate-level test (``make pnr-gatesim``)
  was not rerun with the DMA port, maintenance engine and prefetcher.
- ``fill-slots``: one fill-queue line per MSHR (interleaved R bursts must
  never block a port) makes every bank expose DPOOL + MSHRS D slots, so each
  client's D return arbiter selects over BANKS * (4 + MSHRS) slots; in the max
  build that is 288 slots of 256 bits per client, and the max build's
  elaboration needs about 9 GB. A two-lane bank-side selection was built and
  passed lint on all builds and the default and min suites, but is not
  merged: it cost one cycle on every fill's GrantData (miss bandwidth 80.46 %
  against 80.7 %), and the bank testbench and elab were not run on it.
- ``ci-time``: ``.ci/run`` on a clean clone took about 25 minutes for lint
  and elab (the max build's elab most of it, about 10 GB), 4 for the protocol
  runs, 35 for ``make test`` (seven testbench builds, 589 top-level runs and
  the unit benches) and 4 for ``make formal``; ``make mutants`` took
  20 minutes beside it (two at a time, on a loaded machine): about 90
  minutes in all, against the ten-minute aim for lint, elab and test and
  half an hour with coverage, formal and mutants.
- ``protocol-model``: rumur runs three reduced configurations (3 clients and
  1 line; 2 clients and 2 lines) because 3 clients with 2 lines did not finish;
  the model merges some bank passes into single steps (dv/protocol/README.rst).
- ``inclusion-held-probe``: the testbench's periodic inclusion check (every
  1,024 cycles, lines quiet for 400) skips every line of a set for 400 cycles
  after a probe answer that a test held back in that set leaves (and while it
  is held). A fill waits for its victim's probe answer before its FILL pass
  writes the line into its way, so until then a granted line is in its fill
  entry and in no way of the set; ``cmo_flush_pending_fill`` holds the answer
  500 cycles, and on solo the check at cycle 2048 (seed 43673) found line
  0x2291 granted M at cycle 1546 and written into way 3 at cycle 2054, 17
  cycles after the victim's ProbeAckData. The final check at the end of a test
  still covers every line; a fill that is never written while a test holds
  answers is caught only there.
- ``checkers``: the directory-row single-writer rule is a testbench monitor
  only, and the port-level single-writer check (an associative array) runs in
  simulation only. ``c_head_taken_in_bound`` and ``c_accepted_in_bound`` (C
  sunk within BOOK_LEN cycles at S0 and BOOK_LEN + BEATS + 3 at the ingress)
  do not count cycles in which a Release waits on a full D pool, so that wait,
  which depends on the fabric's D return, has no bound assertion.
  ``line_waiters_in_arrival_order`` checks the wake logic's line wakes only: a
  park decided in the pipe after its holder freed replays at once, and set and
  retry waiters have no order check.
- ``checkers-unproven``: bound assertions not yet shown firing by a deliberate
  test bug (``dv/faults`` has those that are): ``one_evictor_per_victim``, the
  bank D-slot rules other than ``grant_holds_its_entry``, the memory R, port,
  lane and one-burst rules, the A/C/E and DMA handshakes, the FIFO valid/ready
  rules. ``d_return_youngest`` is caught by ``release_ack_order`` on min
  (``release_acks_in_release_order`` fired). ``victim_ignores_ahead`` (victim
  choice blind to the ops one and two stages ahead) still survives, so
  ``make -C dv/faults`` fails: ``miss_same_set_b2b`` on min makes misses of one
  set back to back from both clients under one- and two-way partition masks,
  with an atomic right behind an acquire, and takes the same cycles with and
  without the bug, so no victim choice met a same-set op one or two stages
  ahead (dv/faults/README.rst says why by the architecture page; not decided).
  ``victim_choice_ahead`` (prefetches between same-set acquires, one- and
  two-way masks) does not catch it either on min: same cycle count with and
  without the bug; nor did a variant (not kept) that also held the other ways
  by unacknowledged grants. Its script now runs that test
  (dv/faults/README.rst).
  The planted fault that issued AR for a line being forwarded from the
  writeback buffer was never committed (it is in neither ``dv/faults`` nor the
  history), so it has not been rerun against ``wb_forward``, which fails on any
  memory read of such a line while its writeback is open; it needs writing
  again as a ``dv/faults`` script run with ``top min wb_forward``.
  ``make -C dv/faults`` was not run whole: a run on main's RTL caught 8 of the
  12 (named assertion fired), ``gack_reuses_taken``'s assertion fired but the
  script missed it (a command-line ``BUILD`` sent the bench's logs outside the
  copy; fixed in ``run_fault.sh``, not rerun), and the run was stopped before
  ``victim_ignores_locks`` and ``wake_youngest`` (machine time); the scripts'
  lines still match main's RTL (dv/faults/README.rst).
- ``wb-forward-credits``: ``wb_forward_after_b`` cannot see at the ports
  that every fill credit was taken while a reread waited; it shows only that
  each reread was asked while its victim's write was open and answered after
  that write's B (fast B, 1..3 cycles), under 70 % random D backpressure and
  150..300-cycle R. No cover point counts two live writeback entries of one
  line (design review 3, R19); ``wb_two_entries_same_line`` infers the case
  from one open memory write and one AW of the line when the read starts.
- ``verilator-past``: Verilator 5.052 evaluates ``$past`` of a signal declared
  inside a generate loop from the loop's first iteration (a draft D-pool
  assertion fired on slots 1 to 3 for that reason alone). Checkers use
  registered copies, or ``$past`` of a port indexed by the genvar, which it
  evaluates correctly; the existing checkers were searched for the pattern and
  have none.
- ``s0-fairness``: the starvation pattern of design review R17 did not form
  with this pipe's timing either before or after S0's skip counters; the
  counters are a guard no test has shown to be needed.
- ``tag-row``: the tag row carries one ``prefetched`` bit per way (PF_USEFUL):
  in the default build a tag sub-bank is 591 bits wide instead of 575, which
  by the RAM wrapper's table takes 10 macros of 128x64 instead of 9, so 416
  macros in the four banks' tag and data arrays instead of 400. The ``synth``
  and ``pnr`` figures predate it; nothing was synthesized since.
- ``prefetch-strides``: streams train on bank-local indices (architecture,
  prefetcher), so with more than one bank a stride other than one line
  reaches each bank as irregular deltas and is mostly not prefetched
  (``pf_stream``, stride 2: none on odd, 60 prefetches for 128 acquires on
  default, where some deltas repeat by chance; stride 1: 244 and 232 of 256).
  Training on the whole stream would need every bank's misses in every
  bank's prefetcher.
- ``prefetch-streams``: four streams per bank, one per client, reused
  round-robin: when more than four clients miss in one bank in turn (the
  default build's eight clients), streams are replaced before they confirm
  and those clients get few prefetches. Not measured.
- ``prefetch-gain``: no benchmark measures what prefetching gains.
  ``bench_miss_bw`` (PF_EN off) gave 80.62 % on the default build after the
  prefetcher went in (twice), as before; a run of it with PF_EN and PF_THRESHOLD 0
  set by a local change to the testbench (not committed) gave 80.80 % with
  68 prefetches, since the streams keep every MSHR busy.
- ``sram-tables``: the two RAM wrappers repeat their macro tables (duplicates
  report); a shared package is written but not merged because every unit
  file list would change with it.
- ``pipe-bench-dma``: the pipe bench's ``dma_read`` reaches a DMA read
  parked on a locked line with the holder's replay two stages behind only
  with 256-bit data (min, solo, default); on odd (128-bit) it passes without
  reaching that case.
- ``fabric-d-order``: the fabric bench (``d_reset_release``, ``d_bank_rr``)
  expects the lower D slot of a bank first when several of one client become
  valid in one cycle; the specification does not fix that order.
- ``bank-bench-output``: the bank unit bench prints no ``== <unit> <config>``
  header and names tests as ``rtl-<config> <test> seed N``, so neither the
  mutants runner nor the test runner's known-failure matching can read it; no
  mutant names it.
- ``rand-inject-two-writes``: top-level ``rand_inject`` now has a phase that
  keeps the injection armed in one bank (re-armed 1 to 8 cycles after each
  write that takes it) while every client stores, releases and misses in four
  sets of that bank, so ReleaseData beats and fill beats enter its arrays
  together (interface specification: both are array writes); whether an
  injection met two array writes in one cycle is not visible at the ports and
  was not measured. The arrays bench's ``data_inject_every_write_kind`` is
  still the test that catches a fault arming the second write too (run on a
  copy).
- ``duplicates``: the duplicates report over the changes since c535ee2 lists
  189 pairs: mostly port lists of the DMA adapter, its unit-bench harness and
  checker repeating those of ``pyl2_top``, unit-bench Makefiles and harnesses
  copied from one another, and repeated directed sequences in the benches. In
  the RTL, the prefetch miss decision repeats the acquire miss decision in
  ``pyl2_pipe_decide`` (about 16 lines), and the DMA write-miss W path
  repeats the writeback buffer's beat loop; none is factored yet. Over the
  changes since eb33f75 the report lists 71 pairs, none with both sides in the product RTL: the proof-only eqy wrappers repeat the port lists of the modules they wrap (23 pairs),
  the formal lock harness wires the MSHR file, work issue and line lock as
  ``pyl2_mshr`` does, the new write-mux bench repeats the MSHR bench's
  clock, reset and memory model, and the formal file lists share their heads.
