Test plan: review cases, error injection and scrub
==================================================

Top-level tests (``dv/tests/cases``) written for the design-review cases and
the error-injection and scrub behaviour of the interface specification
(registers: ERR_INJECT; errors: scrub). Status is the last full ``make test`` run
read for this table: the default, min, odd and pnr builds (max, solo and
crowd were still running when it was written). A build with fewer clients than a test needs skips it (testlist
clients column).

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
     - pass on default, min, odd and pnr (both variants)
   * - Interleaved R beats: one memory port returns the first beat of every
       outstanding burst before any second beat, with more misses in flight
       to one bank than MSHRS/4; every grant arrives with the right data
     - ``interleaved_r_beats``
     - with the fill credit, pass on default, min, odd, pnr, solo and crowd
       (max not rerun since)
   * - S0 starvation: one bank, clients 0 and 1 hit sets of tag sub-bank 0,
       client 2 sets of sub-bank 1, clean hits back to back, four in flight
       per client; client 1's worst A-valid to first-beat latency stays
       within 12 + 2 x (11 other requests) x BEATS cycles
     - ``s0_starvation`` (3 clients or more)
     - pass on default, odd and pnr (min has two clients: skipped)
   * - Single-bit error on a dirty victim: ERR_INJECT armed before the
       ReleaseData; the eviction writes golden data to memory; CE log
       (kind, bank, set, way, address, count 1), IRQ CE and ``irq_o``
     - ``ecc_single_bit``
     - pass on default, min, odd and pnr
   * - Double-bit error on a dirty victim: the writeback beat carries WUSER
       poison; UE log DATA_UE, IRQ UE
     - ``ecc_double_bit_victim``
     - pass on default, min, odd and pnr
   * - Scrub queue: a single-bit error injected into a fill is corrected on
       the first read (one CE) and rewritten; a later read logs nothing
     - ``scrub_queue``
     - pass on default, min, odd and pnr
   * - Scrub walk: with SCRUB_EN the walk logs an injected error once and
       rewrites it; a further pass and a read log nothing new
     - ``scrub_walk``
     - pass on default, min, odd and pnr
   * - Scrub rewrite against newer release data: the walk runs while the
       owner of lines whose L2 copies carry injected single-bit errors
       writes them back again and again; the newest data survives (the
       exact cycle race is a unit-level case)
     - ``scrub_race``
     - pass on default, min, odd and pnr
   * - Flush done while a dirty line is still on its way to memory: a
       whole-cache or set/way flush reports DONE only when every writeback
       live when its last line operation finished has its memory B
     - none yet: planned as a top-level test with a slow memory B and a
       flush of lines dirty in the L2 and in L1s, checking that memory
       holds every flushed line when DONE is read
     - maintenance engine not built
