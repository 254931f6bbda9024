Coverage and mutants
====================

Two sign-off targets of the requirements (verification and sign-off): ``make
coverage`` and ``make mutants``, both run by ``.ci/run``.

Coverage
--------

``make coverage`` is ``make test`` on coverage builds: the top-level
testbench of every test-target build is verilated once with
``--coverage-line --coverage-user --coverage-toggle --coverage-max-width 32``
(``dv/run_tests.py --coverage``), and the same runs give the tests' verdicts
(the runner's ``N passed, N failed`` line, known failures matched as in
``make test``) and the coverage data. The unit benches run as in ``make
test``; their data is not merged. The report (``dv/coverage/report.py``)
merges the data of all seven builds with ``verilator_coverage --write`` and
reports per RTL unit:

- lines: Verilator line points (one per statement block, case item and
  ``if``/``else`` arm body);
- branches: Verilator branch points (both arms of every ``if`` and ``?:``);
- cover points: the SVA cover properties of ``pyl2_cover_points`` (below);
- control-state toggles, without a target (below).

Only RTL under ``rtl/`` counts; the testbench and the bound checkers are left
out by ``dv/coverage/coverage.vlt``. A point counts as hit when any instance
in any build hit it. The target fails when a test fails, lines or branches
are below 90 %, a cover point is not hit, a build has no data, a test run
left no data file (unless the run is a listed known failure, which the report
names), the merged file has a line it cannot read, there are no line, branch,
cover or toggle points, or an exclusion is stale or matches no point. The
report writes the merged data (``merged.dat``, lcov ``merged.info``), the list
of missed points (``missed.txt``), the control-state toggle table
(``toggle_control.txt``) and annotated sources under ``build/coverage``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` anchors each exclusion on the text of its
first and last source lines, so edits above it move it along and a changed
line fails the report. Only code that never runs in simulation by
construction is excluded:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - where
     - points
     - reason
   * - ``pyl2_sram_1p``, ``pyl2_sram_1r1w``: the macro-table functions
       (``macro_depth`` to ``best_kind``)
     - all
     - constant functions, evaluated at elaboration to pick the macro kind
   * - ``pyl2_pipe_s0_arb``: the booking-mask functions (``line_mask`` to
       ``line_rmw_subbank_mask``)
     - all
     - constant functions, evaluated at elaboration for localparams
   * - ``pyl2_data``, ``pyl2_tagdir``: ``if (ROWS == 1) return '0;``
     - branch
     - condition on the build parameter ROWS, constant within a build
   * - ``pyl2_mshr_file``: ``default: ;`` of the M_MISS victim-state case
     - line
     - the case names all four victim states
   * - ``pyl2_mshr_file``: ``default: ;`` of the M_CMO_WB victim-state case
     - line
     - an M_CMO_WB entry holds only V_READY or V_PASS (OUT_CMO_WB sets
       V_READY; the V_PASS arm frees it with V_NONE)
   * - ``pyl2_mshr_file``: ``default: state_q[i] <= M_FREE;`` of the state
       case
     - line
     - the unused state encodings; reset and every transition give a named
       state

Control-state toggles
~~~~~~~~~~~~~~~~~~~~~

Control state here is a flop (the RTL names flops ``*_q``) whose name says
FSM state, valid or occupancy bit, or counter or pointer: a name ending in
``state``, ``vstate``, ``phase``, ``valid``, ``live``, ``open``, ``pend``,
``pending``, ``busy``, ``inflight``, ``in_flight``, ``outstanding``,
``count``, ``counter``, ``credits``, ``ptr``, ``head``, ``tail``, ``beat``,
``left``, ``age`` or ``budget``, then ``_q`` (``CONTROL`` in
``dv/coverage/report.py``). Verilator's toggle points of those signals up to
32 bits wide (wider ones carry no toggle point in the coverage build) are
merged over all builds and instances; a bit counts as toggled when it went
both 0 to 1 and 1 to 0. The report gives per unit the bits toggled, the
registers and the registers with no bit toggled, and lists the latter. There
is no target.

Cover points
~~~~~~~~~~~~

Bound into ``pyl2_top`` for coverage builds only (``dv/coverage/cover.f``);
most are seen at the ports, with one tracked request per client, so they
under-count.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - cover point
     - case (test plan or requirements' corner cases)
     - test meant to hit it
   * - ``cover_probe_cross_release``
     - a Release or ReleaseData of a line while a probe of that line to the
       same client is unanswered
     - ``probe_cross_release``
   * - ``cover_dirty_victim_with_set_waiter``
     - ProbeAckData (a line Modified in an L1 recalled) while another
       client's acquire of another line of the same set waits
     - ``evict_modified``
   * - ``cover_release_while_victim_probed``
     - ReleaseData of a just-granted line while another client's probe is
       unanswered (release before the fill, slow victim)
     - ``release_before_fill_slow_victim``
   * - ``cover_amo_shared3``
     - an AtomicAck after ProbeI to three clients for the AMO's line
     - ``amo_shared3``
   * - ``cover_dma_partial_write_ok``
     - a partial DMA write answered OKAY
     - none (DMA port not built)
   * - ``cover_flush_under_traffic_mask_change``
     - CMO_STATUS reads DONE without ERROR after a maintenance command
       during which a partition mask was written, with A traffic
     - none (maintenance engine not built)
   * - ``cover_ce_dirty_victim_written_back``
     - a single-bit error reported on a line that is then written to memory
     - ``ecc_single_bit``
   * - ``cover_ue_victim_poisoned``
     - a writeback beat with WUSER poison
     - ``ecc_double_bit_victim``
   * - ``cover_ue_fill_granted_corrupt``
     - GrantData with corrupt after a poisoned or errored R beat
     - ``fill_poison``
   * - ``cover_rresp_error_later_beat``
     - RRESP error on a later beat of a burst
     - ``fill_rresp_error``
   * - ``cover_interleaved_r_beats``
     - an R beat of another burst inside a burst on one port
     - ``interleaved_r_beats``
   * - ``cover_write_error``
     - a BRESP error on a writeback
     - ``rand_memerr``
   * - ``cover_scrub_with_error``
     - a corrected error reported while the scrub walk is enabled
     - ``scrub_walk``
   * - ``cover_a_backpressure``
     - an A channel held not ready for 8 cycles
     - ``rand_hot``
   * - ``cover_reset_under_traffic``
     - reset asserted with an acquire outstanding
     - ``reset_traffic``

Measured
~~~~~~~~

``make coverage BUILDS="min odd pnr"`` (one run, on a shared and loaded
machine; the default, max, solo and crowd builds were not run, so this is not
yet the merge over all builds that the requirements ask for). Verilator line
points, branch points, hit over total, exclusions applied:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - unit
     - lines
     - branches
   * - arrays
     - 53/53, 100.0 %
     - 68/68, 100.0 %
   * - common
     - 9/9, 100.0 %
     - 24/24, 100.0 %
   * - csr
     - 54/57, 94.7 %
     - 57/62, 91.9 %
   * - fabric
     - 64/64, 100.0 %
     - 72/72, 100.0 %
   * - mem
     - 21/21, 100.0 %
     - 34/36, 94.4 %
   * - mshr
     - 146/147, 99.3 %
     - 261/264, 98.9 %
   * - pipe
     - 123/127, 96.9 %
     - 226/236, 95.8 %
   * - top (DMA stub)
     - 11/17, 64.7 %
     - 24/26, 92.3 %
   * - all
     - 481/495, 97.2 %
     - 766/788, 97.2 %

Each build alone: min 96.2 % lines and 96.7 % branches, odd 96.4 % and
96.6 %, pnr 96.6 % and 96.8 %. Continuous assignments carry no Verilator line
point (their ``?:`` arms are branch points) and toggle coverage is not
measured, so these figures are coarser than a simulator's statement coverage.

Twelve of the fifteen cover points are hit. Not hit: ``cover_dma_partial_write_ok``
(DMA port not built), ``cover_flush_under_traffic_mask_change`` (maintenance
engine not built) and ``cover_write_error`` (no test evicts dirty lines while
memory returns BRESP errors), so the target fails. Missed points, by cause:
tag-parity handling in the pipe's decision stage (no top-level test injects a
tag parity error), memory R and B responses with unknown IDs, the writeback
buffer's BRESP error path, the DMA stub's burst-rule cases, and a few CSR
paths (event-counter reads, CMO_CMD and CMO_STATUS accesses; the
csr unit bench covers them, but is not merged).

Mutants
-------

``make mutants`` (run by ``.ci/run``) applies each of the 30 faults of
``dv/mutants/mutants.tsv`` to its own copy of the tree
(``build/mutants/<id>``), never to the product: they are deliberate test
bugs. It first runs every named test on an unchanged copy (each must pass),
then per fault what its row names:

======================================  =========================================
test column                             run on the copy with the fault
======================================  =========================================
``unit:<folder>/<test>@<config>``       the unit bench ``dv/unit/<folder>``
``top:<test>@<build>``                  a top-level test, all its seeds
``eqy:<file>``                          an eqy equivalence check of the unchanged
                                        RTL (``@GOLD@``) against the copy
                                        (``@GATE@``)
======================================  =========================================

A failed check or the cycle watchdog is a kill and a passing eqy check a
proof; a build error, a wall-clock time-out, a missing verdict or an
undecided proof is neither and fails the target like a survivor. A survivor
gets a new test or an equivalence proof; at most two are waived, with the
reason in the note column. The target prints each fault's verdict, the counts
per unit and in all, and fails on any survivor neither proved nor waived.
``MUTANT_UNITS`` names the units whose share runs.

Draw
~~~~

The 30 lines were drawn once, at the commit named in the table, from the
statement lines that ``dv/mutants/candidates.sh <unit> control|data`` lists
from a unit's RTL folder (checkers left out). Each unit's share is its part
of the 2,858 candidate lines, rounded by largest remainder; each share is
split evenly between the two pools, the odd one of a share going to control
in the three units with the largest control fraction (common, fabric, mem),
so 15 faults are in control logic:

=======  ==========  =====  =======  ====
unit     candidates  share  control  data
=======  ==========  =====  =======  ====
arrays   165         2      1        1
bank     44          0      0        0
cmo      69          1      0        1
common   54          1      1        0
csr      220         2      1        1
fabric   500         5      3        2
mem      143         1      1        0
mshr     726         8      4        4
pf       67          1      0        1
pipe     869         9      4        5
top      1           0      0        0
=======  ==========  =====  =======  ====

::

  dv/mutants/candidates.sh <unit> <pool> | shuf -n <count> --random-source=<(yes 20261219)

The fault on each drawn line was then written by hand, before any run. The
line numbers are those of the draw; the runner follows a line that later
edits above it moved (the nearest line holding the old text once) and says
so.

An earlier draw of 30 lines over the whole tree, not shared by unit, was
replaced by this one; its two open survivors were kept as test gaps and got
tests (below).

Measured
~~~~~~~~

One ``make mutants`` on a clean clone (four at a time, on the shared machine
under load): 23 minutes, the named tests' baseline included; all 30 faults
had a verdict. ``m03`` and ``m14`` were proved after that run (their proofs
alone: under 10 seconds and 2 minutes), ``m16`` waived. With the later fill
queue change (an atomic replays once its fill entry frees) ``m14``,
``m18`` and ``m19`` were run again.

=======  =====  ======  ======  ======  ====
unit     share  killed  proved  waived  open
=======  =====  ======  ======  ======  ====
arrays   2      2       0       0       0
cmo      1      0       1       0       0
common   1      1       0       0       0
csr      2      2       0       0       0
fabric   5      4       1       0       0
mem      1      1       0       0       0
mshr     8      5       2       1       0
pf       1      1       0       0       0
pipe     9      9       0       0       0
all      30     25      4       1       0
=======  =====  ======  ======  ======  ====

Every unit's share is in CI (``MUTANT_UNITS``); none is still to come. 25
rows name a unit-bench test, one a top-level test (``m17``,
``dma_write_hit_miss`` on min, for the DMA write miss's memory data), four
an eqy proof (``m03`` through a proof-only wrapper that reads the engine's
error only with its finish, as the register block does). The one waiver,
``m16`` (the fill queue's default free pick, read only while an entry
frees), is argued in the table's note column and not proved (known issue
``mutants``).

The earlier draw's two survivors: arming data-error injection while both
data ports write is caught by the arrays bench's
``data_inject_every_write_kind`` (run on a copy with that fault), and a
younger writeback of a line kept waiting after its older entry frees is
caught by the MSHR bench's new ``write_release`` (run on a copy).
