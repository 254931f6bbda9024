Known issues
============

The one list of features not built, missed targets, failing tests and known
weaknesses. Each entry starts with a stable name; failing tests appear as
``test:<name>@<build>`` (``@all`` for every build) and the test runner
(``dv/run_tests.py``) reports them as known instead of failing the run.

Failing tests
-------------

- ``test:ecc_single_bit@all``: the interface specification defines no way to
  inject a data-array bit error, so the single-bit error on a dirty victim
  cannot be produced at the ports; the test fails until an injection hook is
  specified. The SECDED paths themselves are tested in ``dv/unit/arrays``.
- ``test:bench_miss_bw@default``: streaming read misses reach 80.7 % of the two
  ports' read bandwidth against the 85 % target (see ``targets``).
- ``test:release_not_held@crowd``: a Release of a line the sender does not
  hold, meeting the line while another client's grant still locks it, gets its
  ReleaseAck but no protocol-error log or interrupt.
- ``test:release_not_held@odd``: the same fault in the odd build.
- ``test:release_not_held@pnr``: the same fault in the pnr build.

Missed targets
--------------

- ``targets``: streaming miss bandwidth, best figure 80.7 % (``make test``,
  ``bench_miss_bw``, default build) against the 85 % target, after two changes
  to the pipe (no data cycles for a clean victim's pass, fill beats written into
  the data cycles a missing acquire hands back), which took it from 79.1 %. Per
  miss the bank now spends two S0 passes and three data-port cycles; the rest
  of the gap is in the MSHR hold (about 80 cycles against the 75.3-cycle budget
  of the architecture), to which the memory ports' register slices add one
  cycle on AR and one on R. The other three targets are met (README).

Features not built
------------------

- ``dma-port``: the I/O adapter is not built; the DMA port answers SLVERR to
  every burst (one burst at a time). The MSHR unit has no DMA line operations.
- ``cmo``: the maintenance engine is not built; every CMO_CMD write ends at
  once with CMO_STATUS.ERROR and IRQ CMO_ERR.
- ``prefetch``: the stride prefetcher is not built; CTRL.PF_EN has no effect
  and the prefetch counters stay 0.
- ``scrub``: background scrub is not built; CTRL.SCRUB_EN and
  SCRUB_INTERVAL have no effect, and a corrected single-bit error is not
  written back.
- ``coverage``: the coverage target and its merged report do not exist yet.
- ``formal``: the SymbiYosys proofs do not exist yet.
- ``mutants``: the mutant table and its runs do not exist yet.

Implementation
--------------

- ``synth``: ``make synth`` on the full default build did not finish in the
  session that wrote it (technology mapping of about 800,000 nodes); no
  default-build timing figure exists. The pnr build was synthesized
  (``make pnr-synth``: 147,191 cells, 55 macros) and timed on its netlist only
  (``make pnr-synth-sta``: worst setup slack +1079 ps slow corner, hold -1.7 ps
  slow and -51.7 ps fast corner before clock-tree and hold repair).
- ``pnr``: the pnr build is 3.7 times the 40,000-cell line, so ``make pnr``
  lays it out unit by unit (syn/README.rst); no unit has been routed yet and
  only the data-array unit has a flat-port wrapper.
- ``fill-slots``: one fill-queue line per MSHR (interleaved R bursts must
  never block a port) makes every bank expose DPOOL + MSHRS D slots, so each
  client's D return arbiter selects over BANKS * (4 + MSHRS) slots; in the max
  build that is 288 slots of 256 bits per client. A bank-side selection into a
  few D lanes would shrink it.
- ``ci-time``: ``.ci/run`` took 42 minutes on an 8-core machine against the
  ten-minute aim: lint and elab take 22 (the max build's elab alone most of
  it), the protocol runs 5, and ``make test`` 15 (seven testbench builds and
  the unit testbenches).
- ``protocol-model``: rumur runs three reduced configurations (3 clients and
  1 line; 2 clients and 2 lines) because 3 clients with 2 lines did not finish;
  the model merges some bank passes into single steps (dv/protocol/README.rst).
