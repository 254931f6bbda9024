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
- ``test:cmo_all_traffic@max``: time-out in the test runner (900 s, now of
  CPU time), not the testbench's cycle watchdog: the whole-cache walks of the
  ports' read bandwidth (80.6 % before fill credits) against the 85 % target;
  not rerun after the miss-path changes (see ``targets``).
- ``test:cmo_all_traffic@max``: wall-clock time-out (900 s) in the test
  runner, not the testbench's cycle watchdog: the whole-cache walks of the
  max build (8 banks of 1,024 sets and 16 ways) under traffic take longer
  than that in simulation. Passes on the other six builds (``cmo-walk-time``).
- ``test:cmo_all_traffic@max``: wall-clock time-out (900 s) in the test
  runner, not the testbench's cycle watchdog: the whole-cache walks of the
  max build (8 banks of 1,024 sets and 16 ways) under traffic took longer
  than that in simulation with one operation per set and way. Not rerun on
  max since walks go by row (``cmo-walk-time``). Passes on the other six
  builds (min, odd, pnr and solo rerun with the row walk).
  The other five maintenance tests rerun on max after the set/way park
  (``cmo_setway``, ``cmo_all``, ``cmo_setway_mask``, ``cmo_done_after_b``,
  ``cmo_flush_pending_fill``) pass there.

Tests waiting on RTL
--------------------

Tests written from the interface specification for secondary-miss merging
(client ports: secondary misses), D return by lanes and walks by row
(``dv/tests/cases/tests_merge.svh``, test plan), run against RTL that has
none of the three yet. Each fails where the feature is missing; the lines
that pass once the features are integrated come out of this list.

- ``test:merge_two@min`` ``test:merge_two@pnr`` ``test:merge_two@default``
  ``test:merge_two@odd``: no merging: the primary
  AcquireS is granted E and the second reader parks, gets ProbeS and S
  (min, seed 66560, cycle 637: client 0 cap E, expected S).
- ``test:merge_three@pnr`` ``test:merge_three@default`` ``test:merge_three@odd``: as ``merge_two`` (pnr, seed 37279, cycle 680:
  client 0 cap E, expected S).
- ``test:merge_all@min`` ``test:merge_all@pnr`` ``test:merge_all@default`` ``test:merge_all@odd``: as ``merge_two`` (pnr, seed
  2277, cycle 715: client 0 of 4 readers cap E, expected S).
- ``test:merge_acquirem_parks@pnr`` ``test:merge_acquirem_parks@default``
  ``test:merge_acquirem_parks@odd``: the joiner does not join, so the
  primary is granted E and gets a ProbeS (pnr, seed 46915, cycle 671: cap E,
  expected S); passes on min, where two clients leave no joiner.
- ``test:merge_victim_dirty@min`` ``test:merge_victim_dirty@pnr``
  ``test:merge_victim_dirty@default`` ``test:merge_victim_dirty@odd``: no join
  beside the dirty victim's eviction (min, seed 86484, cycle 884: client 0
  cap E, expected S).
- ``test:merge_release_rejoin@min`` ``test:merge_release_rejoin@pnr``
  ``test:merge_release_rejoin@default`` ``test:merge_release_rejoin@odd``: the
  joiner parks until the fill's victim answer (600 cycles), so no Release
  or rejoin meets the fill (min, seed 58687, cycle 1551: the victim's answer
  at 1514 came before the rejoin's grant; then caps E instead of S).
- ``test:merge_fill_errors@min`` ``test:merge_fill_errors@pnr``
  ``test:merge_fill_errors@default`` ``test:merge_fill_errors@odd``: the readers
  of the errored fill do not join (min, seed 56402, cycle 497: client 0 cap
  E, expected S); every grant carries the corrupt beats.
- ``test:merge_gack_short@min`` ``test:merge_gack_short@pnr``
  ``test:merge_gack_short@default`` ``test:merge_gack_short@odd``: the first
  line's readers do not join (min, seed 78436, cycle 2590: cap E, expected
  S), and with grants of a line one after another at most 3 grants are
  unacknowledged at once on min, pnr and odd and 4 on default (MSHRS 4, 8,
  6 and 16), so the case of every
  grant-ack entry in use is not formed.
- ``test:err_tag_acquire@all``, ``test:err_tag_dma@all``,
  ``test:err_tag_cmo@all``: tag-parity injection (ERR_INJECT TAG and WAY) has
  its register side only; the bank and tag-array side is not merged, so ARM
  stays 1 after the tag-row write, nothing flips and nothing is denied (first
  error on min: ``ERR_INJECT 00010005 still armed after a tag-row write in
  bank 0``). Waiting on that RTL (``tag-parity-inject``).

- ``merge-tests-builds``: the tests above were run on min, pnr, odd and
  default only; crowd and max were not run (a crowd build started on the
  shared machine was stopped). On solo the testbench with these tests
  verilates (after a fix of a constant client index that stopped the solo
  build), but its tests had not finished compiling when this was written.
- ``test:bench_adopt_latency@default``: measured no demand meeting its
  prefetch in flight in its first two forms (a 4-cycle gap after each
  load on default, seed 41193: 0 adopting demands, 40 misses; four acquires
  in flight on min: 0 and 304, no MSHR left for prefetches), so it fails as
  a check that could not measure; its present form (two acquires in flight)
  was run on min only (run by hand there: 126 adopting demands at 68.72
  cycles, 14 misses at 74.07), not on default.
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
  the data cycles a missing acquire hands back), which took it from 79.1 %; with
  fill credits it measured 78.1 % (``dv/run_tests.py --only bench_miss_bw``,
  default build). Since then the miss path was cut to the architecture's hold
  table (budgets): the AR and R register slices pass a beat through when empty,
  the MSHR hands off and frees in the cycle of its last R beat and is offered
  to S0 from the next cycle, and FILLQ = MSHRS + 4, so by the table a hold is
  69 cycles plus queueing against the 75.3-cycle budget. None of this is
  measured on the default build yet: its testbench build was started and
  stopped unfinished (40 minutes of compiling on the shared machine at a load
  of 40 to 50), so ``bench_miss_bw`` (which now prints the mean of each hold
  phase, the fill-credit wait per read and a second window with PF_EN on),
  ``bench_hit_latency`` and ``bench_hit_bw`` were not rerun after the D lanes
  and the miss-path changes there. On the min build (testbench binary of
  ``dv/run_tests.py --build min:... --opt=-O0``, run by hand with
  ``+test=bench_hit_latency`` and ``+test=bench_miss_bw``): idle hit 10 cycles
  (the lanes add one cycle to every D message; limit 12); streaming misses
  5.80 % of the two ports with PF_EN off and on, which with 4 MSHRs is 0.058
  lines a cycle, a mean hold of about 69 cycles by Little's law. Its phase
  means printed no misses: the monitor cleared a miss's mark when the MSHR was
  reserved again in the first cycle it read free, before timing it; fixed after
  that run (phases now timed first), not rerun. The worst-wait target is met
  (README).
- ``timing-miss-path``: two changed units were synthesized and timed alone
  (ORFS synthesis and netlist STA with ``PYL2_TOP`` set to the unit, default
  build, the SDC's 30 % port delays, pin loads only): ``pyl2_mem_rd`` 7,242
  cells, worst setup slack +640.2 ps (slow corner, port to port: ``rid_i``
  through the R slice passing through and the ID table to ``r_tag_o``) and
  +930.2 ps (fast), register to register +2,267.8 ps; ``pyl2_mshr_file``
  18,605 cells, +681.6 ps and +951.1 ps (the last-beat hand-off into the
  allocation pick is not among the ten worst); ``pyl2_fillq`` 142,564 cells,
  +196.3 ps and +707.8 ps (``r_tag_i`` to ``last_beat_o``, 21 levels). With
  the R slice passing through, one path runs from the port's RID through the
  ID table, the fill queue's entry match and the last-beat hand-off into the
  MSHR file's allocation registers; by the unit runs' logic times (about 0.6,
  1.0 and up to 1.5 ns) plus the port's input delay it may not close at
  3.1 ns end to end. Not timed as a whole; if it fails, the R slice keeps its
  flop and the hand-off moves a cycle. ``pyl2_d_lanes`` and ``pyl2_d_return``
  were not timed.

Features not built
------------------

- ``coverage``: ``make coverage`` (doc/coverage.rst) is now ``make test`` on
  coverage builds of all seven builds, merged, and is in ``.ci/run`` in place
  of ``make test``; the merge over all builds has not been measured: two
  clean-clone ``.ci/run`` attempts on the loaded machine did not reach its
  end. Last figures over several builds: 97.2 % lines, 97.2 % branches, 12 of
  15 cover points (``make coverage BUILDS="min odd pnr"``, RTL before the DMA
  port, maintenance engine and prefetcher). Not known for today's RTL: the 90 %
  line and branch figures over the suite. A min-build run of ten DMA, error
  and maintenance tests hit ``cover_dma_partial_write_ok`` and
  ``cover_write_error`` (``dma_write_miss_error``), not
  ``cover_flush_under_traffic_mask_change`` (``cmo_setway_mask`` misses it on
  min as on default). Control-state toggles are reported without a
  target; their list of never-toggled registers over the suite is not
  measured either. Unit benches are not merged.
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
  unbounded, one MSHR per line for request and victim lines on the MSHR file,
  work issue and line-lock cam, with the pipe reduced to its lock rule and its
  victim choice over an abstract tag array and fill queue (MSHRS 2; MSHRS 4 is
  proved by ``make formal-deep`` in about 10 minutes, so it is not in CI), and
  single writer in the directory on the pipe's S2 decision. The tag-array and
  fill-queue models stand for the RTL's tag array, row forwarding and
  ``pyl2_fillq`` by argument, not by proof; likewise the step from row writes
  to rows read. Inclusion (the directory a superset of the holders) is checked
  by the bank BMC only (depths 21, 18 and 28, where no eviction happens) and
  in simulation, not unboundedly. The data arrays are a stand-in with zero
  data. Of the proofs' simulation checkers only
  ``grant_exclusive_to_sole_holder``, ``holder_is_busy`` (planted faults, once,
  by hand) and ``acquire_done_in_bound`` and ``directory_includes_holders``
  (``make sva-selftest``) were shown firing. The lock harness admits outcome
  codes up to ``OUT_PARK_WAY`` only: the merging outcomes are not in the proof.
  The checkers now run in every top-level test; with them a smoke set of the
  min build (15 tests) and of the default build (11 tests) passes; the full
  suites were not run. ``make formal`` passed end to end in
  40 min 56 s wall and 17 min 26 s CPU at load average 40: over the CI aim of
  about 12 minutes wall on that run (9 min 56 s before this change, at load 25).
- ``formal-progress``: bounded completion is a bounded proof of the early
  acquires only: the ``progress`` task (one line, no atomics, MSHRS 2, memory
  and clients answering at once, every accepted A answered within 22 cycles)
  passes to depth 28, so it checks the acquires accepted by cycle 6, among them
  the first of each client (one missing, the other parked behind it). The
  requirement's completion of every acquire, whenever accepted, is not met:
  k-induction (smtbmc, bitwuzla, depth 24; stopped after 20 minutes) and abc
  pdr with the MSHR-file invariants (stopped after 28 minutes) left the bank
  harness undecided (dv/formal/README.rst), and BMC
  deep enough for two complete miss, eviction, writeback and refill sequences
  from reset was not reached (the covers of those sequences were not reached by
  step 22, at about 5 minutes a step). Four lines, evictions and later acquires
  are checked for completion in simulation only (2,000 cycles).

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
- ``cmo-untested``: no test reaches a tag parity error on a CMO operation,
  and ERROR from a BRESP error is tested only at the engine's unit level
  (stand-in banks). ERR_INJECT TAG can now place one from the register port
  (arrays unit: ``tagdir_inject_parity``); no top-level test uses it yet.
- ``cmo-walk-time``: a whole-cache walk reads each row once (one row op per
  set) and operates only on the ways its answer names, but the engine is
  still one A candidate in S0's round-robin with at most MSHRS/2 operations
  per bank in flight (row ops included), so a walk slows with its bank's
  demand traffic. Flush walk times, CMO_CMD to DONE in cycles, one seed each
  (``dv/run_tests.py --only cmo_all,cmo_all_traffic``, the runner of
  ``make test``), before the row walk and now:

  =======  ==============================  ==============================
  build    ``cmo_all`` (idle), before/now  ``cmo_all_traffic``, before/now
  =======  ==============================  ==============================
  min      4,140 / 1,335                   11,880 / 4,650
  odd      not recorded / 909              33,738 / 4,083
  pnr      not recorded / 807              57,633 / 8,637
  solo     not recorded / 120              303 / 183
  crowd    not recorded / not run          137,433 / not run
  default  not recorded / not run          59,958 / not run
  max      16,413 / not run                wall-clock time-out / not run
  =======  ==============================  ==============================

  The crowd, default and max testbenches were not run with the row walk
  (solo's testbench took an hour to build on the loaded shared machine).
  The pipe-slot count of the interface specification (section 6) is worked
  out by reading, not counted by a test.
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
  fill's entry frees only after its D slot; with FILLQ = MSHRS that made reads
  wait on finished fills (``bench_miss_bw`` 80.6 % to 78.1 %). Now FILLQ =
  MSHRS + 4, the MSHR hands off in the cycle of its last R beat and the
  allocation pick counts MSHRs handing off as free; ``bench_miss_bw`` prints
  the read-cycles spent waiting for a credit, not yet run on the default build
  (``targets``). ``make formal`` and ``make mutants`` were not rerun with these
  changes (the proofs at MSHRS 2 and 4 now have 6 and 8 fill entries), nor
  ``make elab`` on any build or lint on default, max and solo.
- ``dma-errors``: the DMA SLVERR of a tag parity error (S2) is reached by no
  top-level test: ERR_INJECT TAG is built in the banks (arrays unit test
  ``tagdir_inject_parity``, ``data_inject_tag_leaves_data``) but no top-level
  test arms it yet. The other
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
- ``ci-time``: before these changes ``.ci/run`` on a clean clone took 69 to
  72 minutes on eight cores and 303 CPU minutes (user + sys) without
  coverage; the requirement is at most 200 CPU minutes with coverage. After
  them (``make coverage`` in place of ``make test``, mutants' unit benches at
  ``-O0`` through ccache, groups side by side) it has not been measured end
  to end: on the shared machine (load average 35 to 50) the first clean-clone
  run was lost after 55 minutes (lint: 6.7 CPU minutes, 34.8 wall) and the
  second was stopped after 39 minutes with no stage finished. The corners' random run
  lengths are unchanged: no per-test CPU table of a whole suite exists yet
  (``dv/run_tests.py`` now writes one, ``cpu_times.txt``).
- ``protocol-model``: rumur runs three reduced configurations (3 clients and
  1 line; 2 clients and 2 lines) because 3 clients with 2 lines did not finish;
  the model merges some bank passes into single steps (dv/protocol/README.rst).
- ``fill-slots``: each bank's D slots (DPOOL + FILLQ) now reach the fabric
  through DLANES = 2 registered beat lanes (``pyl2_d_lanes``, architecture
  section 3), so each client's D return selects among DLANES x BANKS lanes (16
  in the max build, against 288 slots before) and nothing in the fabric grows
  with MSHRS, FILLQ or DPOOL. The lane select sits beside each bank in
  ``pyl2_top``, not inside ``pyl2_bank``: the bank bench, its reference model
  and the formal bank harness keep the slot interface, so they do not cover
  the lane select; the fabric bench (one lane select per bank in its harness)
  and the top-level tests do. Max build ``make elab-max BUILDS=max`` before the
  lanes: killed by the out-of-memory killer in its CHECK pass after 42 minutes
  of wall time at 9.18 GB peak resident memory (``/usr/bin/time -v``, machine
  loaded by other builds); after the lanes: not measured (no room on the
  machine in this session).
- ``ci-time``: ``.ci/run`` on a clean clone took about 25 minutes for lint
  and elab (the max build's elab most of it, about 10 GB before the D lanes;
  not measured since, ``fill-slots``), 4 for the protocol
  runs, 35 for ``make test`` (seven testbench builds, 589 top-level runs and
  the unit benches) and 4 for ``make formal``; ``make mutants`` took
  20 minutes beside it (two at a time, on a loaded machine): about 90
  minutes in all, against the ten-minute aim for lint, elab and test and
  half an hour with coverage, formal and mutants.
- ``protocol-model``: the requirements' configuration (3 clients, 2 lines,
  2 data values, with secondary-miss merging and the prefetcher) runs as
  ``make protocol-full`` (2 threads, 6 GB) and had not finished: 27.4 million states explored
  in 2 hours (about 4 million queued and growing, no violation) at the time
  of writing.
  Rumur has no hash compaction and stores every state whole (about 95 bytes
  with the seen set), so 6 GB holds about 65 million states; the run ends on
  that cap if the space is larger. CI runs ``make protocol``: two reduced
  configurations of 3 clients and 1 line (``io`` with at most 2 requests
  outstanding). The two-line run (``make -C dv/protocol eviction``, 2 clients,
  one MSHR, 2 requests outstanding) left CI: with merging it exceeds CI's
  CPU budget (stopped unfinished at 5.76 million states; with 1 request
  outstanding its 1.83 million states pass every invariant, but covers it
  cannot reach stop rumur before the liveness pass). So no two-line
  configuration is checked to completion, and races that need more requests
  at once are checked only by the unfinished runs. AMO and DMA are not
  in the full run, and prefetch (adopt with a victim) only there. The model
  merges some bank passes into single steps (dv/protocol/README.rst).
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
- ``prefetch-streams``: one stream per client and bank (``PF_STREAMS`` =
  CLIENTS, indexed by the client): a client that interleaves two strided
  streams in one bank keeps retraining its one stream and gets few
  prefetches. What the larger table gains with eight clients is not measured
  (``prefetch-gain``). The 16-client prefetcher (crowd build, unit alone,
  synthesis and netlist timing run by hand through ORFS, no make target)
  has 26,133 cells against 7,076 in the pnr build.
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
