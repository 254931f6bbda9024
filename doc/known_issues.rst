Known issues
============

The one list of features not built, missed targets and failing tests. Each
entry starts with a stable name; failing tests appear as
``test:<name>@<build>``.

- ``top``: ``pyl2_top`` is not assembled yet (bank pipeline, MSHR unit and
  memory ports not integrated); no top-level test runs.
- ``dma-port``: the I/O adapter is not built; the DMA port answers SLVERR to
  every burst.
- ``amo``: far atomics (the AMO unit and the MSHR recall flow) are not built.
- ``cmo``: the maintenance engine is not built; every CMO_CMD write ends at
  once with CMO_STATUS.ERROR and IRQ CMO_ERR.
- ``prefetch``: the stride prefetcher is not built; CTRL.PF_EN has no effect
  and the prefetch counters stay 0.
- ``scrub``: background scrub is not built; CTRL.SCRUB_EN and
  SCRUB_INTERVAL have no effect, and a corrected single-bit error is not
  written back.
- ``targets``: the four performance targets of the interface specification
  are not measured yet.
- ``synth``: ``make synth`` (full default design on ASAP7) has not been run.
- ``pnr``: ``make pnr`` (one-bank, 256 KiB, four-client build) has not been
  run.
- ``coverage``: the coverage target and its merged report do not exist yet.
- ``formal``: the SymbiYosys proofs do not exist yet.
- ``mutants``: the mutant table and its runs do not exist yet.
