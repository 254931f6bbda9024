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
- ``test:err_burst@default``: malformed A messages, now logged by the client
  port, logged BANK 0 instead of their line's bank in the last full run; the
  register block takes the bank from the line since (odd build rerun: pass),
  but this build has not been rerun.
- ``test:err_burst@max``: the same.
- ``test:err_burst@solo``: the same.
- ``test:err_bad_inputs@solo``: the same.
- ``unit:pipe/s0_fairness@min``: in the pipe unit bench's min build (four
  MSHRs), candidate 1 has 36 of its 40 hits issued when the other two streams
  are done and 50 more cycles have passed (its worst wait, 10 cycles and 4
  picks of others, is within the bound); not yet analysed (bench or S0).
- ``unit:pipe/timeout@solo``: in the pipe unit bench's solo build, the
  ``scrub_interval`` test (hit streams from the two A candidates with a forced
  scrub slot every 8 cycles) does not finish before the bench's time limit;
  not yet analysed (bench or S0). Before this test had hit streams in every
  build it checked scrub slots under load without making any load there.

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

- ``dma-port``: the I/O adapter is not built; the DMA port answers SLVERR to
  every burst (one burst at a time) and logs bursts that break the port's
  burst rules. The MSHR unit has no DMA line operations.
- ``cmo``: the maintenance engine is not built; every CMO_CMD write ends at
  once with CMO_STATUS.ERROR and IRQ CMO_ERR. The rule that DONE waits for
  earlier victims' writebacks (design review R16) is specified and in the
  test plan only.
- ``prefetch``: the stride prefetcher is not built; CTRL.PF_EN has no effect
  and the prefetch counters stay 0.
- ``coverage``: the coverage target and its merged report do not exist yet.
- ``mutants``: the mutant table and its runs do not exist yet.
- ``formal``: ``make formal`` (dv/formal/README.rst) runs bounded model checks
  of one bank at 2 clients, 2 sets and 2 ways: single writer, one MSHR per line
  and the probe rules pass to depth 21 (MSHRS 2), 18 (MSHRS 4) and 26 (one
  line); at these depths no eviction or writeback, and no second grant after a
  probe, is reached. Nothing is proved unbounded. The data arrays are a
  stand-in with zero data.
- ``formal-progress``: bounded completion is undecided: the ``progress`` task
  (bound 40 cycles, depth 44) times out at cycle 22 after 300 s, so
  ``make formal`` fails; the target is not part of CI.

Implementation
--------------

- ``synth``: ``make synth`` synthesizes the full default build hierarchically
  (one bank module mapped once, syn/README.rst): 1,181,992 cells, 424 macros,
  1.06 mm^2, in about 110 minutes. Its netlist was timed with the target's
  timing commands run by hand, without its stale-netlist check, on RTL of the
  work tree of that morning (other units' edits in progress): worst setup
  slack +860.8 ps (slow corner), +1585.1 ps (fast); hold -1.5 ps and
  -51.5 ps before clock tree and hold repair; pin loads only, no wires.
- ``pnr``: the pnr build is 3.7 times the 40,000-cell line, so ``make pnr``
  lays it out unit by unit (syn/README.rst); no unit has been routed yet. The
  data unit's first layout failed in clock-tree synthesis (hold -1.4 ns from
  macro clock skew with the macros packed edge to edge); with the macros in
  rows with 10 um channels (syn/macro_grid.tcl) a rerun passed floorplan,
  placement, clock-tree synthesis and global route; detail routing was killed
  by the out-of-memory killer after 19 minutes at 14 GB, with other builds
  running on the machine. Wrappers exist for data, tagdir and csr.
- ``fill-slots``: one fill-queue line per MSHR (interleaved R bursts must
  never block a port) makes every bank expose DPOOL + MSHRS D slots, so each
  client's D return arbiter selects over BANKS * (4 + MSHRS) slots; in the max
  build that is 288 slots of 256 bits per client, and the max build's
  elaboration needs about 9 GB. A two-lane bank-side selection was built and
  passed lint on all builds and the default and min suites, but is not
  merged: it cost one cycle on every fill's GrantData (miss bandwidth 80.46 %
  against 80.7 %), and the bank testbench and elab were not run on it.
- ``ci-time``: ``.ci/run`` took 53 minutes on an 8-core machine against the
  ten-minute aim (the session's last full run, with other jobs on the
  machine): lint and elab about 20 (the max build's elab alone most of it,
  about 9 GB), the protocol runs 5, ``make test`` about 28 (seven testbench
  builds and the unit testbenches).
- ``protocol-model``: rumur runs three reduced configurations (3 clients and
  1 line; 2 clients and 2 lines) because 3 clients with 2 lines did not finish;
  the model merges some bank passes into single steps (dv/protocol/README.rst).
- ``checkers``: no bound assertion yet for C and E always being sunk at the
  bank, or for line waiters served in arrival order; the directory-row
  single-writer rule is a testbench monitor only, and the port-level
  single-writer check (an associative array) runs in simulation only;
  ReleaseAck order per bank is not checked.
- ``checkers-unproven``: new bound assertions not yet shown firing by a planted
  fault: ``one_evictor_per_victim``, ``gack_taken_only_when_free``, the bank
  D-slot rules other than ``grant_holds_its_entry``, the memory R, port, lane
  and one-burst rules, the A/C/E and DMA handshakes, the FIFO valid/ready
  rules. A planted fault that issues AR for a line being forwarded from the
  writeback buffer survived ``read_after_evict`` (no assertion fired, the
  test passed): a test that counts memory reads of such a line is missing.
- ``dpool-beats``: a draft assertion that a valid D-pool slot's beats are only
  added until done fired in min runs with traffic (pipe slots 1 to 3; golden
  data correct); the cause (a slot reopened in the cycle its done pulses is
  suspected) is not found, and the property is not in the checker.
- ``s0-fairness``: the starvation pattern of design review R17 did not form
  with this pipe's timing either before or after S0's skip counters; the
  counters are a guard no test has shown to be needed.
- ``sram-tables``: the two RAM wrappers repeat their macro tables (duplicates
  report); a shared package is written but not merged because every unit
  file list would change with it.
- ``duplicates``: the duplicates report over this session's changes lists 87
  pairs, mostly bound checkers whose port lists repeat those of the module
  they bind to, and repeated directed sequences in the arrays and formal
  benches; none is factored yet.
