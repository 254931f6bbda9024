Coverage and mutants
====================

Two sign-off targets of the requirements (verification and sign-off): ``make
coverage`` and ``make mutants``, both run by ``.ci/run``.

Coverage
--------

``make coverage`` is ``make test`` on coverage builds: the top-level
testbench of every test-target build is verilated once with
``--coverage-line --coverage-user`` (``dv/run_tests.py --coverage``), the
builds named in ``TOGGLE_BUILDS`` (``min``) also with ``--coverage-toggle
--coverage-max-width 32``, and the same runs give the tests' verdicts
(the runner's ``N passed, N failed`` line, known failures matched as in
``make test``) and the coverage data. The unit benches run as in ``make
test``; their data is not merged. The report (``dv/coverage/report.py``)
merges the data of all seven builds and the two size builds with ``verilator_coverage --write`` and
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
cover or toggle points, or an exclusion is stale or matches no point. A
shortfall against the target (lines or branches below 90 %, a cover point not
hit) that the known-issues list names as ``coverage:line``,
``coverage:branch`` or ``coverage:<cover point>`` is printed as
``KNOWN`` and does not fail the target, as a listed failing test does not fail
``make test``; missing or unreadable data always fails. The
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
merged over the ``TOGGLE_BUILDS`` (``min`` in CI) and their instances: toggle
points made a min coverage run about three times slower (rand_mix 1.39 s
against 0.48 s of CPU without them, ``cmo_all_traffic`` 2.16 s against
1.18 s), and the big builds' runs are most of the coverage stage's CPU time; a bit counts as toggled when it went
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
     - ``dma_narrow``, ``dma_random`` and four more DMA tests (min)
   * - ``cover_flush_under_traffic_mask_change``
     - CMO_STATUS reads DONE without ERROR after a maintenance command
       during which a partition mask was written, with A traffic
     - ``cmo_setway_mask`` (a default-build-only run missed it)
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
     - ``dma_write_miss_error`` (min; ``rand_memerr`` on min does not)
   * - ``cover_scrub_with_error``
     - a corrected error reported while the scrub walk is enabled
     - ``scrub_walk``
   * - ``cover_a_backpressure``
     - an A channel held not ready for 8 cycles
     - ``rand_hot``
   * - ``cover_inject_two_array_writes``
     - ERR_INJECT armed for the data array of a bank while two of its data
       sub-banks are written in one cycle (an AMO or scrub rewrite beside a
       fill, release or probe data write); taken at the data RAM wrappers'
       ports, not at the top's
     - ``rand_inject`` (its phase in one bank)
   * - ``cover_reset_under_traffic``
     - reset asserted with an acquire outstanding
     - ``reset_traffic``

Measured
~~~~~~~~

``make coverage`` in the clean-clone ``.ci/run`` of f3455bc (the seven
builds and the two size builds merged, 933 top-level test runs, unit benches
not merged; target 90 %):

======  ================  ==================
unit    lines             branches
======  ================  ==================
arrays  58/58 100.0 %     68/68 100.0 %
bank    26/26 100.0 %     27/28 96.4 %
cmo     21/21 100.0 %     38/38 100.0 %
common  9/9 100.0 %       24/24 100.0 %
csr     62/62 100.0 %     63/66 95.5 %
fabric  109/110 99.1 %    200/204 98.0 %
mem     26/26 100.0 %     56/56 100.0 %
mshr    208/208 100.0 %   404/406 99.5 %
pf      23/23 100.0 %     21/22 95.5 %
pipe    166/173 96.0 %    297/304 97.7 %
pkg     13/16 81.2 %      3/6 50.0 %
all     721/732 98.5 %    1201/1222 98.3 %
======  ================  ==================

All 16 cover points are hit (the fewest: ``cover_ue_victim_poisoned`` 7,
``cover_reset_under_traffic`` 12, ``cover_amo_shared3`` 105). Control-state
toggles on the min build: 214 of 259 bits in 68 registers, none stuck.
Continuous assignments carry no Verilator line point (their ``?:`` arms are
branch points), so these figures are coarser than a simulator's statement
coverage.

CI time
-------

``.ci/run`` runs three groups side by side, each stage in its own subshell:
lint then elab (two builds at a time, as the max build's elaboration needs
about 12 GB); protocol, formal and mutants; the unit folders (``make
units``). Once elab is done, ``make coverage`` follows with ``JOBS=$(nproc)`` and
``UNIT_FOLDERS=none``, which takes the place of ``make test`` (one verilation
per build gives the verdicts and the coverage). It prints each stage's wall and
CPU minutes (user + sys of the stage's children, from the shell's ``times``)
and their sum, and fails if any stage fails. ``dv/run_tests.py`` writes the
CPU seconds of every testbench build, test (all seeds) and unit folder to
``<build root>/cpu_times.txt``, largest first, and each run's to
``cpu_runs.txt`` as it finishes; a test run is stopped at 900 s of CPU time
(``prlimit``), not of wall time, so a loaded machine does not time it out.

Levers, measured in CPU seconds (user + sys) on the loaded machine:

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - lever
     - measured
     - effect
   * - one coverage build serves ``make test`` and ``make coverage``
     - min build verilation and C++ at ``-O1``: 297 s plain, 322 s with line
       and user coverage, 354 s with toggles too; the five runs above: 2 s,
       3 s and 7 s
     - one verilation per build saved against test then coverage; coverage
       costs about 20 % on the build
   * - mutants' unit benches at ``-O0``
     - pipe bench, min: 147 s at the bench's ``-Os``, 80 s at ``-O0``, 19
       passed both
     - 25 of the 30 rows and the baseline build a unit bench
   * - ccache (Debian package, installed by ``.ci/run``)
     - pipe bench at ``-O0``: 89 s in a first copy of the tree; 57 s in a
       second copy with one RTL line changed, as a mutant's copy (9 of 12
       compiles from the cache; that fault was killed, so its run was
       shorter too)
     - the mutants' copies repeat compiles within one run, and with the unit
       folders at ``-O0`` the mutants' baseline repeats those of ``make units``:
       pipe bench, min, 75 s in a copy of the tree, then 38 s in the work tree
       (9 of 12 compiles from the cache)
   * - unit folders at ``-O0`` (arrays, bank, mshr, pipe; the others were
       already)
     - whole folder (``make -C dv/unit/<folder>``, no ccache), ``-Os`` / ``-O0``:
       arrays 776 / 352 s, bank 793 / 611 s, mshr 540 / 293 s, pipe 480 /
       278 s, the same passes; runs alone 4 / 20 s, 49 / 294 s, 0.3 / 0.8 s
       and 1.7 / 11.5 s
     - 2,589 to 1,534 s over the four folders
   * - elab: no ``opt_clean``, ``demuxmap`` before ``check``
     - yosys CPU time, old / new sequence (``make elab-<build>``): default
       284 / 183 s (``check`` 170 / 103 s), odd 49 / 34 s, min 16 / 14 s; peak
       memory unchanged (2.96 / 2.84 GB on default). Mapping the muxes wider
       than 512 bits to gates too (``simplemap``) gave 153 s on default but
       4.55 GB. On throwaway copies (min) a planted latch (``always_comb``
       and ``always_latch``), loop and second driver fail both sequences; a
       variable left without a driver passes both (``read_slang`` drives it
       with x), and lint's Verilator ``-Wall`` (UNDRIVEN) fails it
     - max and solo not run here
   * - elab: no optimization (``read_slang --no-proc``, ``proc -noopt``),
       bitwise cells wider than 64 bits cut into 64-bit slices before
       ``check`` (``rtl/lint/elab_split.v``)
     - ``check`` was 63 % of the default build's elab (102 of 164 s), most
       of it in building its bit-to-bit edges, which costs about the
       square of a cell's width (one copy of the port per edge); the
       two ``opt_expr`` runs 18 s. Per build below
     - CPU 29 to 56 % lower on every build (default 161 to 75 s, solo 741
       to 328 s, max 1,017 to 556 s), peak memory 5 to 15 % higher (solo
       7.62 to 8.16 GB, max 10.32 to 11.52 GB)
   * - ``victim_choice_ahead`` rounds
     - 20 rounds instead of 48 on the 16-client, 8-bank build (the max build,
       801 s with 48); on min 9,768 against 21,010 cycles and on odd 16,512
       against 35,335, the case formed in both (two memory reads of one set
       within 2 cycles: 11 and 12 times; PF_ISSUED 21 and 22)
     - max at 20 rounds: 277 CPU seconds in the ``.ci/run`` of 3f05cb3
       (71 pairs of reads within 2 cycles, PF_ISSUED 17)
   * - clang++ (Debian's clang 14) for the top-level testbench builds, in
       place of g++ 12 (tried through a makefile read after Verilator's that
       swapped the compiler and its flags; removed again)
     - default build as ``make coverage`` builds it, one verilation, then the
       C++ of the same sources at ``-O1`` (three groups, ``-j3``, no ccache):
       g++ 1,402 s, clang++ 846 s; one compile's peak memory 2.83 / 0.97 GB.
       Runs on the two binaries (``rand_mix`` three seeds, ``rand_hot`` two,
       ``cmo_all_traffic``, ``pf_threshold``, ``victim_choice_ahead``): 218 /
       167 s, all passed on both, merged coverage data byte for byte the same.
       Min build (toggles too), same sources: 238 / 273 s, the loss in the group
       holding the testbench classes (95 / 156 s). Min at ``-O0``, as the mutants'
       top-level runs build it: 88 / 81 s. With clang++, ``dv/run_tests.py
       --coverage --toggle-builds min``: min (``--jobs 2``) verilation and
       build 306 s, test runs 91 s (g++ with ``--jobs 1``: 257 s and 94 s,
       the same verdicts and merged data byte for byte); default (``--jobs
       3``) 913 s and 619 s; 105 and 114 passed, one known failing each;
       ``dv/coverage/report.py --builds "min default"``
       passes: 98.5 % of lines, 98.0 % of branches, all cover points. Max
       with clang++ (``--jobs 2``, two groups), stopped unfinished: 425 s of
       verilation, 746 s of finished compiles and one group at 1,133 s, 38.4
       minutes in all, against 34.1 for the whole g++ build in ``.ci/run``
       (four groups, another load); g++ on the same max sources not run.
       A clean-clone ``.ci/run`` with clang++ on every build (eight cores,
       beside the two-core run below and a layout) passed, with its seven
       builds at crowd 1,097, default 1,017, max 2,593, min 374, odd 421, pnr
       390 and solo 1,236 CPU seconds (7,129 in all; one max file took about
       20 CPU minutes alone), against g++ in the two-core run of the same
       hour 554, 1,814, 2,433, 265, 388, 303 and 1,710 (7,468), and in the
       eight-core run before 416, 1,194, 2,047, 185, 289, 206 and 1,160
       (5,497); its coverage stage took 199.6 CPU minutes
     - not taken: clang++ wins on the bank-heavy default and solo builds and
       loses on the five others, and the machine's load moved the totals
       more than the compiler did; a per-build choice is not built
   * - clang++ for the unit benches (``-O0``)
     - ``make -C dv/unit/csr`` (four configurations, no ccache): g++ 180 s,
       clang++ 251 s, 11 passed each on both; bank bench, min build: 76 /
       113 s. At ``-O0`` clang's coroutine splitting of the testbench's timed
       tasks takes most of a file's time (``CoroSplitPass`` 12 s of the csr
       bench's 18 s group, g++ 6 s)
     - not taken: the unit folders and the mutants' unit benches stay on g++
   * - ccache for Verilator's runtime library (``verilated.cpp``,
       ``verilated_cov.cpp``, ``verilated_timing.cpp``, ``verilated_threads.cpp``,
       ``verilated_covergroup.cpp``)
     - the five compiled in a second object folder of the default build: 5 of
       5 from the cache (the flags are the same in every coverage build);
       24 s for the five with clang++
     - already in ``.ci/run`` (``OBJCACHE=ccache``): one compile serves all
       seven builds
   * - precompiled headers, ``OPT_SLOW``, ``OPT_GLOBAL``, output groups
     - Verilator already precompiles the model header once per build and kind
       (fast, slow: 3 to 4 s each with clang++ on default); the slow groups
       (no optimisation) took 13 to 16 s each of clang++'s 846 s, so
       ``OPT_SLOW`` has nothing left to win; ``OPT_GLOBAL`` (``-Os``) is the
       runtime library's, from ccache after the first build. Verilator groups
       the ``.cpp`` files into as many as its ``-j`` (4 in CI); ungrouped
       (``--output-groups 0``), the pipe bench's min build with ccache took
       80 s in a fresh cache and 31 s in a mutant's copy (m22), against 59 s
       and 27 s grouped; one group (``-j 1``) 51 and 56 s in two fresh caches
       and 29 s in the copy, within the loaded machine's spread
     - left as they are

The elab sequence (``make elab-<build>``): ``read_slang`` elaborates the
whole design flat (every instance its own copy), ``proc -noopt`` lowers the
processes, a latch fails the ``select -assert-none`` of latch cells,
``demuxmap`` and the slices of ``rtl/lint/elab_split.v`` narrow the wide
cells, and ``check -assert`` fails on a combinational loop anywhere in the
flat design, a bit with two drivers or a used bit with none. Nothing is
optimized on the way: folding or removing logic could only hide a loop or
an undriven bit. The slices keep every bit-to-bit path and every driver of
the cells they replace. yosys's own figures (``End of script`` line of
``build/<build>/elab.log``; CPU is user + sys), before (the sequence with
``demuxmap`` and without ``opt_clean``) and after:

.. list-table::
   :header-rows: 1
   :widths: 12 30 30 28

   * - build
     - before: wall / CPU / peak
     - after: wall / CPU / peak
     - run
   * - min
     - 13.4 s / 10.6 s / 0.34 GB
     - 7.6 s / 7.5 s / 0.39 GB
     - this machine, two builds at a time
   * - pnr
     - 20.0 s / 16.2 s / 0.47 GB
     - 10.5 s / 10.3 s / 0.50 GB
     - as min
   * - odd
     - 35.7 s / 27.6 s / 0.76 GB
     - 18.1 s / 18.1 s / 0.87 GB
     - as min
   * - crowd
     - 34.6 s / 26.8 s / 0.69 GB
     - 16.1 s / 16.1 s / 0.74 GB
     - as min
   * - default
     - 164.4 s / 161.1 s / 2.67 GB (``check`` 102 s)
     - 74.8 s / 75.4 s / 2.89 GB (``check`` 22 s, slices 11 s)
     - this machine, alone
   * - solo
     - 2,161.5 s / 741.0 s / 7.62 GB (``check`` 507 s)
     - 353.6 s / 328.1 s / 8.16 GB (``check`` 129 s)
     - before: the clean-clone ``.ci/run`` pinned to two cores, two builds
       at a time beside its other stages; after: this machine, alone
   * - max
     - 2,879.8 s / 1,017.2 s / 10.32 GB (``check`` 547 s)
     - 888 s / 556 s / 11.52 GB
     - before: as solo; after: the eight-core ``.ci/run`` of 3f05cb3, the
       five small builds beside it

On throwaway copies of the tree (min build, ``make elab-min`` of each
sequence), every planted fault fails both sequences with the same report: a
latch (``always_latch`` in the CMO engine, caught by the latch select; an
``always_comb`` leaving ``grant_index_o`` of ``pyl2_rr_arb`` unassigned, a
loop in each bit of each arbiter: 24), a loop across two units through their
ports (CSR start into the CMO engine's finish and back: 1), a loop through a
256-bit mux that crosses its 64-bit slices (1), a second driver on a
top-level net, on a module's output variable and on bit 100 of a 256-bit
mux's output (1 each), and a 256-bit net with 156 bits undriven and read
(156). The known undriven case (known issue ``elab-undriven``:
``plain_grant`` of ``pyl2_rr_arb`` left without a driver) passes both, as
``read_slang`` drives a variable without a driver with x. The slices were
checked equivalent to the cells they replace on one 200-bit cell of each
kind (``equiv_simple``, run by hand, no make target). ``read_slang --keep-hierarchy`` was tried to run
the passes once per module: it emits one module per instance (195 on odd),
so nothing is shared, and ``flatten`` alone took 5.7 of the odd build's
19 CPU seconds.

Not measured: ``-O0`` or ``-O2`` for the coverage builds, ``--threads``,
other output split and group sizes, a per-build choice of compiler, clang
versions other than Debian's default. CPU time on this machine depends on
its load as much as on these levers: the same g++ builds took 5,497 CPU
seconds in an eight-core run and 7,468 in the run pinned to two cores
beside other work (known issue ``ci-time`` gives the runs).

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

``make mutants`` in the eight-core ``.ci/run`` of 3f05cb3 (four at a time,
beside the other stages): 13.9 minutes wall and 33.0 CPU minutes, the named
tests' baseline included; all 30 faults had a verdict.

=======  =====  ======  ======  ======  ====
unit     share  killed  proved  waived  open
=======  =====  ======  ======  ======  ====
arrays   2      2       0       0       0
cmo      1      0       0       1       0
common   1      1       0       0       0
csr      2      2       0       0       0
fabric   5      4       1       0       0
mem      1      1       0       0       0
mshr     8      5       2       1       0
pf       1      1       0       0       0
pipe     9      9       0       0       0
all      30     25      3       2       0
=======  =====  ======  ======  ======  ====

``m24``'s drawn line (a DMA read's park) had moved past another line with
the same text, so the runner's nearest-line rule mutated a maintenance park
instead, which its test does not reach; the table now names the line where
the DMA park is.
``m03``'s eqy proof stops in eqy's partition step since the engine has its
row-answer queue, so ``m03`` is waived with the same argument (its note).

Every unit's share is in CI (``MUTANT_UNITS``); none is still to come. 26
rows name a unit-bench test, one a top-level test (``m17``,
``dma_write_hit_miss`` on min, for the DMA write miss's memory data), three
an eqy proof. The two waivers, ``m16`` (the fill queue's default free pick,
read only while an entry frees) and ``m03`` (the engine's error bit before
its first command), are argued in the table's note column and not proved
(known issue ``mutants``).

The earlier draw's two survivors: arming data-error injection while both
data ports write is caught by the arrays bench's
``data_inject_every_write_kind`` (run on a copy with that fault), and a
younger writeback of a line kept waiting after its older entry frees is
caught by the MSHR bench's new ``write_release`` (run on a copy).
