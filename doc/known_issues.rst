Known issues
============

The one list of features not built, missed targets, failing tests and known
weaknesses. Each entry starts with a stable name; failing tests appear as
``test:<name>@<build>`` (``@all`` for every build) and the test runner
(``dv/run_tests.py``) reports them as known instead of failing the run;
unit tests appear as ``unit:<folder>/<test>@<config>``; a coverage shortfall
appears as ``coverage:<line|branch|cover point>`` (Coverage and mutants,
Coverage).

Failing tests
-------------

- ``test:merge_release_rejoin@all``: its case, a Release crossing a merged
  fill and then a rejoin of the same fill (design review R23), cannot form: the
  merge window closes at the fill's first R beat and a client's grant comes only
  after it (``merge-window``), so the test's own "case not formed" check fails
  on every build run (min, seed 58687, cycle 916: the victim's answer at 883
  came before the rejoin's grant at 916). The live sharer vector it aims at is
  checked by the MSHR unit bench (``join``) and ``fill_sharers_cover_requesters``.

- ``test:wb_write_order@default``, ``test:wb_write_order@min``,
  ``test:wb_write_order@odd``: with dirty evictions in every bank and a
  memory that takes beats in half the cycles (B 64 cycles after the data),
  a victim whose ProbeAckData is in waits for its writeback entry (VICTIM
  pass: its line stays in the directory) while later victims of its bank
  take the entries that free, until the evictions stop: 2,478 cycles on
  default (seed 41520, line ``0x6ca51`` of bank 1 evicted at cycle 1812, no
  AW by 3813 while 202 later evictions of the bank were written), 2,841 on
  min and 2,473 on odd (same seed), against the test's bound of 2,000. Once
  in an entry a writeback reaches its AW within 184 cycles (seeds 41520, 2,
  3).

Missed targets and unfinished checks
------------------------------------

- ``formal-progress``: completion of every acquire is proved only under
  assumptions, at formal sizes (MSHRS 2). The lock proof (``lock.sby`` task
  ``progress``, ``make formal-deep``) frees every allocated MSHR within 265
  cycles when the completions its harness leaves free come within 4 cycles
  each, S0 takes the work register at once and an allocation gets at most 4
  S2 outcomes. The grant proof (``grant.sby``: ``pool_ind`` in ``make
  formal``, ``fill_ind`` in ``make formal-deep``) delivers a pool slot's
  message within 20 cycles of its open and every grant of a fill entry within
  664 cycles of the entry's first beat; it assumes memory, the pipe's beats,
  FILL passes and clients answering at once, and at most 2 Releases and 2 cam
  hits per entry, with no retry waiter. With retry waiters (``fill_retry_ind``,
  ``make formal-deep``) every grant of a fill entry comes within 2,260 cycles,
  a woken replay assumed at S0 a cycle after its wake: its path from the wake
  to S2 is in neither harness. Together: 929 cycles from acceptance. Not discharged
  between the two proofs: the lock proof's wakeup (4) and fill-written (4)
  bounds (a fill entry's free, ``fill_freed_in_bound``, is unproved: an entry
  frees only after its last grant, so the figure to prove is above the grant
  bound, not 126; pdr undecided; k-induction fails its induction at depth 3,
  and with a tail invariant (827, on the harness before the grant-ack turns)
  at depth 26; that form needs a depth above 30; ``lock.sby progress_fill``
  with 126 stopped undecided), and the grant proof's
  hand-off (1, against 25) and FILL-load bounds. Unconditionally, the
  ``progress`` task of the bank harness (one line, no atomics, MSHRS 2,
  memory and clients answering at once, bound 22 cycles) passes BMC to depth
  28, which covers the As accepted by cycle 3; deeper BMC (``bmc3`` after
  ``scorr``) reaches depth 35 on one line and 30 on three, short of the first
  writeback sequences (near step 69 in the shortest walk found, ``make -C
  dv/formal walk``). Completion of later acquires, three and four lines and
  evictions without those assumptions is checked in simulation only
  (``acquire_done_in_bound``, 20,000 cycles, in every test: a hang bound; the
  min build's 2,000-cycle target is measured by ``bench_worst_wait``).
- ``formal``: ``make formal`` (Formal checks, Proofs) proves by k-induction,
  unbounded, one MSHR per line for request and victim lines on the MSHR file,
  work issue and line-lock cam, with the pipe reduced to its lock rule and its
  victim choice over an abstract tag array and fill queue (MSHRS 2; MSHRS 4 in
  ``make formal-deep``, about 9 minutes, not in CI), and single writer in the
  directory on the pipe's S2 decision, and, on the grant path (``grant.sby``
  task ``lemmas``, the fill queue, grant-ack table, D pool and D lanes as
  RTL), that every grant names a live grant-ack entry of its client, every E
  finds its entry and every memory beat is taken. The tag-array and fill-queue models
  stand for the RTL's tag array, row forwarding and ``pyl2_fillq`` by
  argument, not by proof, and the lock harness admits outcome codes up to
  ``OUT_PARK_WAY`` only, so joins and adopts are not in that proof. The
  way claims are in it (``miss_takes_no_claimed_way``,
  ``hit_holds_no_claimed_way``, by k-induction at MSHRS 2 and 4) except for a
  replay that keeps its way, which the cam gives no claim: that such a replay
  never misses is argued, not proved (Formal checks, Replays that keep their
  way); that every set waiter is served within a bound is checked in
  simulation only (``set_wait_bound``). Inclusion
  (the directory a superset of the holders) is checked by the bank BMC only
  (depths 21, 18 and 28, no eviction reached) and in simulation
  (``directory_includes_holders`` in every test), not unboundedly. The data
  arrays are a stand-in with zero data.
- ``protocol-model``: the requirements' configuration (3 clients, 2 lines, 2
  data values, with secondary-miss merging and the prefetcher; AMO and DMA
  off) runs as ``make protocol-full`` (2 threads, address space capped at
  5,720 MB, 6.0 GB) and has not run to the end. Clients, lines and the bank's
  tables are scalarsets under rumur's symmetry reduction (``races`` has 13.3
  times the states without it). The run stopped itself on the cap (rumur's
  ``out of memory``) after 4,449 s (7,714 CPU-seconds at a load average of 13
  to 31): 72,620,000 states explored, 395.9 million rules fired, 15.7 million
  queued and growing, 5.98 GB peak, no invariant, assertion or deadlock
  failure in the states expanded; its liveness pass was never reached. At
  about 67 bytes a state 6 GB holds about 72 million, fewer than the model
  has, and rumur has no hash compaction. ``make -C dv/protocol eviction`` (2
  clients, 2 lines, one MSHR, 2 requests outstanding) runs to the end with its
  liveness pass (1,456,001 states, 203 CPU-seconds with its compile); it is
  outside CI, so CI checks no two-line configuration. CI runs ``make
  protocol``: two reduced configurations of 3 clients and 1 line (``races``
  87,669 states, ``io`` 145,461, both with liveness). The model admits joins
  until the FILL pass, a superset of the RTL's window (which closes at the
  first R beat); the model merges some bank passes into single steps
  (Protocol model, Reductions).
- ``ci-time``: met. CI aims at half an hour (requirements,
  verification and sign-off) and must stay within 200 CPU minutes (100
  minutes on two cores). ``.ci/run`` on a clean clone of f3455bc (the RTL of
  this tree; later commits change documents only) with an empty HOME, eight
  cores, the machine otherwise idle: passed in 19.2 minutes wall and 126.9
  CPU minutes (user + sys), 12.1 GB peak. Per stage, CPU minutes with wall in
  brackets: lint 2.6 (0.9), elab 7.3 (6.2), units 16.7 (5.8), protocol 1.5
  (1.0), formal 7.8 (4.3), mutants 12.7 (4.2), test and coverage 78.3
  (12.0). 924 top-level runs passed, 9 known; 702 unit tests passed. Pinned
  to two cores (``taskset -c 0,1``), a clean clone of 538ea31 (before this
  change), beside a layout on the other cores for its first half: 62.2
  minutes wall and 123.7 CPU minutes.
- ``coverage``: met. ``make coverage`` in the eight-core ``.ci/run`` of
  f3455bc, the seven builds and the two size builds merged (933 test runs):
  98.5 % of lines (721 of 732) and 98.3 % of branches (1,201 of 1,222), all
  16 cover points hit (``cover_flush_under_traffic_mask_change`` 136 times,
  ``cover_inject_two_array_writes`` 672). Unit benches are not merged.
  Control-state toggles of the min build only; continuous assignments carry
  no line point.
- ``synth``: ``make synth`` (default build, hierarchical, the units kept as
  modules) meets setup on e8690ab, the RTL of this tree: worst setup slack WC
  +198.0 ps, BC +1197.3 ps, register to register WC +736.5 ps (syn/,
  Results). The worst paths are still the memory R hand-off, ``mem_rid_i``
  through 48 levels into the writeback buffer's ``dep_q``; earlier runs:
  +62.8 ps on 9c3029b, +212.1 ps on f6c2bab, -382.2 ps on 604ff53,
  -177.3 ps on 1c06dd7, +149.5 ps on c2321a4, +191.7 ps on ce8766f.
  Netlist timing has pin loads only, no wires and an ideal clock, so a layout
  adds to it. Hold is not met in the netlist, which has no clock tree and no
  hold repair: BC -35.6 ps on the paths between units, ``pyl2_data``'s read
  data flop through no logic to the writeback buffer's fakeregfile write data
  (50 ps hold time), and WC -6.3 ps at the ports (``apb_psel_i`` to
  ``pslverr_o``, the 40 ps minimum input delay). Hold between units is
  covered by the unit layouts' input checks only (Synthesis and layout, Hold
  between units); evict's layout, the receiver of that path, meets BC hold
  (+6.8 ps, ``pnr``). No run times the stitched design with a clock tree.
- ``pnr``: the pnr build (381,125 cells on e8690ab, the gate-level run's
  synthesis) is laid out unit by unit, and mshr (123,759 cells on 604ff53) and
  fabric with the I/O adapter (143,125) in parts cut at module boundaries; the
  fill queue and the adapter's read and write sides are single modules past
  40,000 cells at every legal size and are laid out at 4 of 12 entries and 8
  of 16 line buffers (a parameter each, product default the full size;
  Synthesis and layout, Layout parts). ``pyl2_mshr``'s own logic (the S2 merge
  check, report decodes, wake events, 188 error flops) and ``pyl2_dma``'s
  error merge (70 flops) are in no part. Every unit run this round has the
  minimum input delays of hold between units (Synthesis and layout); the
  README's layout table gives each run's commit, SDC and figures. Pass (0
  router DRC violations, 0 unrouted nets, positive setup and hold slack at WC
  and BC): cmo, pf, csr, dma_issue, mem, tagdir (10 ps hold margin),
  evict (e8690ab, round-robin AW; 12 ps hold margin) and mshr_ctrl
  (e8690ab, the kept grant-ack entries; 10 ps hold margin, as 5 ps left
  ``dma_wr_data_i`` into the DMA write-miss beat flops at -0.6 ps at BC).
  Failing or not finished:

  - pipe (whole, core at 18 % for its port bits), on e8690ab (a FILL held
    for a Release goes before C): global route ends at -0.1 ps at WC
    (estimated parasitics, -0.076 ps), ``tagdir_rd_set_o``, a port-to-port
    path through S0's pick against both ports' 30% budgets
    (``pipe-port-paths``); hold repaired to +5.0 ps. The run was stopped at
    the end of global route: its detailed routing needs over 16 GB (16.4 GB
    at 20 % of its first iteration on da6b26e, which ended global route at
    -10.8 ps), more than was free beside ``make synth`` and the mshr_ctrl
    layout. On f6c2bab global route gave -175.3 ps.
  - data, fabric_only, fillq, dma_read and dma_write: not run on this RTL
    or with these constraints; each reached 8.0 to 11.1 GB in detailed
    routing in earlier runs (data on 604ff53, the others on 604ff53 or the
    RTL before) and could not run beside the runs above.

  A unit laid out alone sees 30% of the cycle at each port, so a path that
  crosses units or parts with less logic than that in the real bank can
  still fail here (Synthesis and layout, Layout parts, lists the ones to
  watch), and evict has a combinational path from ``b_tag_i`` to
  ``err_line_o`` (about 600 ps at WC) that adds to its neighbours' port
  budgets.
- ``pipe-port-paths``: three kinds of ``pyl2_pipe``'s combinational
  input-to-output paths were cut with no cycle moved: ``mshr_alloc_req_o``
  comes from the S1 register (the MSHR file writes it at the end of S1, and
  in that cycle the wake unit takes that MSHR's line from it); S0's
  reservations for C and MSHR work no longer depend on whether those ops go
  (``pyl2_pipe_s0_arb`` proved equivalent to the module before by eqy, min
  build, from reset: ``dv/mutants/eqy/s0_reserve.eqy``); the data-array
  request fields other than ``req_valid`` and ``req_op`` select on
  registered state only. These stay by design: the MSHR work and S0 picks
  into ``mshr_alloc_valid_o``, the takes, ``mshr_work_ready_o`` and
  ``tagdir_rd_set_o``; the S2 decision into ``req_valid``, ``req_op``, the
  outcome, ``gack_take`` and ``fill_wr_*``; fill and DMA write data into
  ``data_req_wdata_o`` through a 3:1 select. Whether the pipe's unit layout
  now closes is in ``pnr``.
- ``gatesim``: ``make pnr-gatesim`` passes on e8690ab (pnr build, 381,125
  cells with 55 macros; 47 minutes wall with its synthesis; no unknown
  control output in the 2,000 cycles after reset from X, one AcquireS miss
  with its four GrantData beats checked), but it covers reset and that one
  miss only: no probe, writeback, DMA transfer, APB access or error, no SDF
  timing, and no run of the default build's netlist (Synthesis and layout,
  Gate-level simulation).
- ``release``: release 1.0 is not claimed. ``make synth`` meets setup on
  e8690ab with hold left to the unit layouts (``synth``); ``make pnr``
  passes for cmo, dma_issue, pf, csr, mem, tagdir, evict and mshr_ctrl, the
  pipe misses setup port to port at global route by 0.1 ps and its detailed
  routing was not run, and data and the other parts of mshr and fabric are
  not run with the hold constraints between units (``pnr``); the gate-level
  test passes on e8690ab (``gatesim``); completion of every acquire is
  proved only under assumptions (``formal-progress``) and the protocol
  model's full configuration has not run to completion (``protocol-model``);
  a victim waiting for a writeback entry can be passed over by later victims
  (``test:wb_write_order``); a tag parity error can be erased unlogged by a
  row write of another way (``tag-parity-rewrite``).

Implementation and test weaknesses
----------------------------------

- ``pipe-stages``: the requirements name a four-stage lookup pipeline; the
  pipe has six stages, S0 to S5, as a 3.1 ns cycle allows one macro read per
  stage (tag row S1, data S3) and ECC decode takes its own (S4)
  (architecture, bank pipeline and departures).
- ``merge-window``: joins and adopts are accepted from the primary's S2 miss
  until its fill takes its first R beat, not until the FILL pass as first
  planned (architecture, departures): a request reaching S2 after the first
  beat parks and is served from the array after the fill, and a released
  client cannot rejoin the same fill. The grant-ack entry of each merged grant
  is taken by the fill entry before the grant's first beat; a short table
  holds that grant back (no OUT_RETRY). Merged grants leave in MSHR
  allocation order, which is the order the requests reached the bank.
- ``merge-tests``: ``merge_gack_short`` holds E 600 to 900 cycles and has
  every grant-ack entry of its bank in use at once on the six builds it runs
  on (min 4 of 4, max 32 of 32 unacknowledged grants); that a
  fill then waits for an entry is not seen at the ports.
  ``merge_adopt_prefetch`` passes whether its demand adopts the fill or waits
  and hits the prefetched line afterwards (design review M6);
  ``review_merge_adopt_then_join`` and ``bench_adopt_latency`` show adoption.
  Adopt is reached at the top level by ``merge_adopt_prefetch`` (4 of 4 rounds
  met the prefetch in flight); ``bench_adopt_latency`` demands every prefetch
  read it sees while the read is in flight (352 adopting demands on
  default). ``merge_join_fill_pass``'s sweep around the first R beat joined 12
  and parked 28 on every build (both legal; the six builds with two or more
  clients, ``.ci/run`` of 3f05cb3). The order check of the merge
  tests is off where acquires may wait outside the bank (groups larger than
  MSHRS, ``merge_gack_short``, the sweep), and the one-read check assumes no
  DMA read and no clean prefetched line evicted unseen.
- ``miss-phases-unread``: the per-phase means of ``bench_miss_bw``'s MSHR
  hold in the README were last read from the benchmark's notes on the RTL
  of ec168d9; CI logs keep only its FIGURE and PASS lines (85.62 and 85.91 %
  in the ``.ci/run`` of e2ab5c4), so a phase that moved since is not seen.
  10216b9 changes which MSHR is offered after a hand-off.
- ``d-lanes``: the lane select (``pyl2_d_lanes``) sits beside each bank in
  ``pyl2_top``, not inside ``pyl2_bank``: the bank bench, its reference model
  and the formal bank harness keep the slot interface and do not cover it; the
  fabric bench and the top-level tests do. The lanes add one cycle to every D
  message (idle hit 9 to 10 cycles, limit 12). ``d_lane_hold`` passed on the
  RTL before the lanes too; no planted fault has shown that it fails on a D
  return that blocks a bank. It runs with the bank checker's completion bound
  raised to 20,000 cycles, as it holds one client's D for 10,000.
- ``c-waits-on-dpool``: a Release(Data) at a bank's C head waits for a D-pool
  slot for its ReleaseAck, and the bank's C messages behind it wait with it
  (interface specification, rule H1). One client holding D low while its
  messages fill the bank's D pool (four) stalls that bank's C, other
  clients' ProbeAcks included, until it takes D. Not a deadlock (C2 bounds the hold),
  but the pool has no per-client share. The C bound checks
  (``c_head_taken_in_bound``, ``c_accepted_in_bound``) leave this wait out,
  and no test forms it (``d_lane_hold``'s holder has one hit, one miss and
  one Release in flight). Found by reading.
- ``elab-max``: ``make elab`` of the max build took 888 s wall (556 s of
  CPU, user + sys) and 11.52 GB peak, and of the solo build 438 s (332 s) and
  8.17 GB, in the ``.ci/run`` of 3f05cb3 (yosys's own figures; solo runs
  after the others, the five small builds beside max). The run before, on
  the previous elab sequence: max 2,880 s (1,017 s) and 10.32 GB, solo 2,162
  s (741 s) and 7.62 GB, pinned to two cores. The sequence now runs no
  optimization and cuts bitwise cells wider than 64 bits into 64-bit slices
  before ``check`` (Coverage and mutants, CI time), whose loop search cost
  the square of a cell's width; peak memory is ``check``'s and 5 to 15 %
  higher with the slices.
  What is left follows BANKS x MSHRS: ``read_slang`` emits every bank
  instance separately, so ``check``, ``proc_prune`` and ``proc_mux`` work on
  each bank's line-wide fill-queue and MSHR arrays once per bank. The other
  five builds stay under 3 GB (default 156 s wall, 83 s CPU, 2.89 GB).
- ``elab-undriven``: ``make elab`` does not find a variable that nothing
  drives: ``read_slang`` drives it with x, so yosys's ``check`` sees a driver
  (a planted one in ``pyl2_rr_arb``, min build, passed the old and the new
  elab sequence alike). Lint finds it (Verilator ``-Wall``, UNDRIVEN, in
  ``make lint``), and slang's ``-Wunassigned-variable`` does too (no warning
  on the unchanged min build); ``read_slang`` given
  ``-Werror=unassigned-variable`` still passed the planted one.
  Latches, loops and second drivers planted the same way fail elab.
- ``cmo-walk-time``: a whole-cache walk reads each row once (one row op per
  set) and operates only on the ways its answer names, but the engine is
  still one A candidate in S0's round-robin with at most MSHRS/2 operations
  per bank in flight (row ops included), so a walk slows with its bank's
  demand traffic. Flush walk times, CMO_CMD to DONE in cycles, one seed each,
  before the row walk and now (``make coverage`` in the ``.ci/run`` of
  e2ab5c4):

  =======  ==============================  ==============================
  build    ``cmo_all`` (idle), before/now  ``cmo_all_traffic``, before/now
  =======  ==============================  ==============================
  min      4,140 / 1,335                   11,880 / 4,893
  odd      not recorded / 909              33,738 / 4,404
  pnr      not recorded / 807              57,633 / 8,310
  solo     not recorded / 120              303 / 189
  crowd    not recorded / 231              137,433 / 13,338
  default  not recorded / 798              59,958 / 4,431
  max      16,413 / 1,566                  time-out / 7,845
  =======  ==============================  ==============================

  The pipe-slot count of the interface specification (section 6) is worked
  out by reading, not counted by a test.
- ``cmo-park-way``: a set/way operation that finds its way held parks and
  repeats its first pass when a holder of its set frees. If the way is valid
  it parks as a waiter of the way's line (OUT_PARK), so later requests of
  that line queue behind it and its wait is bounded by the line's holders and
  older waiters (``cmo_setway_hot_line``, min, worst BUSY 71 cycles over five
  seeds; before this rule a hot line kept it BUSY for as long as the traffic
  lasted, design review M7). It is still woken by every holder of its set that
  frees and parks again while its way is held, so one wait can cost many pipe
  slots, where the interface's walk table counts one (design review M3; slots
  are not seen at the ports). While parked it claims its way, so no miss
  places a new line there and no request takes a new hold on it (architecture,
  bank pipeline, Set waiters; ``cmo_setway_wait_bound``). The park is checked
  at S2 by the pipe bench (``cmo_held_way``) and at the top level by
  ``cmo_setway_hot_line``, ``cmo_flush_granted_fill_pending``,
  ``review_cmo_walk_merged_fill`` and ``review_cmo_walk_gack_held``; whether
  the random maintenance tests reach it is not measured.
- ``set-wait-replays``: every holder of a set that frees wakes every waiter
  parked on the set, and each replays through S0 although only the first that
  may take the freed way does (the others park again, keeping their place);
  with N waiters one freed way costs N replays, on top of those of the
  waiters parked for a claim when it ends. Waits stay bounded (Set waiters);
  the slots are MSHR work, above A, and are not counted by any benchmark.
- ``cmo-invalidate-traffic``: invalidate runs under random client and DMA
  traffic in all three scopes (``cmo_inval_addr_traffic``,
  ``cmo_inval_setway_traffic``, ``cmo_inval_all_traffic``), beside clean by
  address and by set/way and flush by address (``cmo_clean_addr_traffic``,
  ``cmo_clean_setway_traffic``, ``cmo_flush_addr_traffic``), on min, odd and
  default. Exact results (an invalidate leaves memory's old value with no
  memory write and no holder; a clean or flush makes the one writeback and
  leaves no owner or no holder) are checked only on lines no traffic touches:
  a line pinned Dirty in the way every partition mask leaves out, and for the
  whole cache lines in sets the traffic does not use. Where an invalidate
  falls in a traffic line's order is not seen at the ports, so the golden
  memory accepts memory's value at any observation of a line the running
  command may cover (a walk may invalidate a line refilled into a way it has
  yet to operate on, so more than once), and after DONE decides a line no L1
  holds by its next observation: an invalidate that keeps a traffic line's
  dirty data is caught on the pinned and quiet lines only. A set/way clean
  of a traffic way has no check of its own beyond the golden memory. The BUSY
  bounds (5,000 cycles by address and set/way, 40,000 for a walk) are the
  tests', as the specification gives none.
- ``tag-parity-inject``: the ``err_tag_*`` tests rely on two readings of the
  specification: a Release's directory update is a tag-row write
  (``err_tag_cmo`` makes its second flip with one), and a whole-cache clean
  writes no row for a Clean line with no holder. The CLIENT and SOURCE fields
  of a DMA or maintenance tag-parity log are not checked. ERROR from a BRESP
  error during a maintenance command is tested at the engine's unit level
  only (stand-in banks).
- ``dma-errors``: a DMA partial write miss over a poisoned memory beat is not
  tested: the memory model keeps poison per memory beat and clears it only on
  a whole-beat write, while the golden memory keeps it per 64-bit word.
- ``dma-bresp-model``: the DMA model expects B SLVERR when any line of the
  burst had an errored memory B while the burst was open, so a failing victim
  writeback of one of its lines in that window would be counted against the
  burst (no test makes that case). The memory model keeps the data of a write
  it answers with an error, so the golden memory takes a DMA write at its B
  whatever the response.
- ``dma-read-check``: the DMA model checks every beat of one line operation
  against one version of the line, one that was the latest at some time since
  the read's AR; which version is not known at the ports. A beat that fits no
  kept version while its window starts before the eight versions kept per
  line is undecided and fails the test (``dma_random`` prints the count: 0 on
  min, odd and default; a copy keeping two versions fails on min, seed
  80739).
- ``dma-w-before-aw``: the DMA model's W lead mode (``+dma_w_lead=N``; run by
  ``dma_w_before_aw`` and ``dma_w_id_order``, min and default only) offers W
  up to four bursts ahead of AW and sends each AW 0 to N cycles after its own
  first W beat is valid, so an AW waits on the W of the bursts before it,
  never on its own WREADY. The port takes W only after its AW, so W leads by
  one burst at most. The model's check that no W is taken before or with its
  AW was shown failing with testbench faults only; no RTL fault taking W early
  is planted.
- ``dma-id-order-check``: ``dma_id_order``'s same-ID ``done_cycle`` order
  checks cannot fail, as the DMA model gives each R and B to the oldest burst
  of its ID; a reorder is caught by its memory-B check and its data
  compare.
- ``dma-guard``: ``dma_hit_stream`` runs one-beat DMA read hits into one bank
  while clients miss into other sets of that bank and checks that every
  client operation finishes within 2,000 cycles; whether the S0 hold of DMA
  requests engages is not visible at the ports and was not measured.
- ``dma-bank-bench``: the bank unit bench and the formal bank harness tie the
  DMA port off; the bank reference model has no DMA.
- ``dma-order``: the I/O adapter sends R bursts and B responses in burst
  order over all IDs, which keeps same-ID order; a burst waiting on a miss
  therefore also delays later bursts of other IDs. No DMA bandwidth or
  latency figure is measured, and no target is set.
- ``dma-buffers``: the adapter's 32 line buffers (16 read, 16 write: 64 bytes
  each, write strobes, per-word read errors) are flops, with one read mux per
  bank on the write side: synthesized in the pnr build (``make pnr-synth``;
  the two sides alone 52,183 and 61,946 cells, ``make pnr-unit-synth``), not
  timed across the bank and the adapter.
- ``dma-empty-strobes``: a line that a write burst touches only with beats
  whose strobes are all zero still becomes a line write operation: its L1
  copies get ProbeI, although no byte changes.
- ``dma-full-write-holder``: a full-strobe DMA write to a line an L1 holds
  is reached only by ``dma_random`` (random strobes beside client traffic);
  the directed ``dma_write_dirty_l1`` writes partial lines.
- ``dma-miss-lock``: when S2 sends a DMA read miss (``OUT_MISS``) or a DMA
  write (``OUT_DMA_WRITE``) to its MSHR, the lock cam's bypass treats way 0 of
  that set as locked for one cycle (neither outcome names a way); this only
  narrows the victim choice of a same-set op in S1 in that cycle (it takes
  another way, or parks on the set and replays). Found by reading; no test
  shows it.
- ``review``: reviewed as built, by reading the RTL against the
  specification (design review, the last three sections): the prefetcher
  (with its tag-row bit and S0 rules), the DMA line operations, the
  maintenance engine and secondary-miss merging (P1 to P8, M1 to M6; M7 was
  found later by a test), and, read in full on e097ddd, the D lanes
  (``pyl2_d_lanes``, ``pyl2_d_order``, ``pyl2_d_return``, the D pool and the
  fill queue's D slots), the miss path from the S2 outcome to the MSHR's free
  (``pyl2_mshr_file``, ``pyl2_mshr_work``, ``pyl2_mshr_wake``, ``pyl2_mem``,
  ``pyl2_mem_rd``, ``pyl2_id_pool``, ``pyl2_fillq``, ``pyl2_gack``,
  ``pyl2_evict``) and the walks by row (``pyl2_cmo``): L1. M1 and M7 are
  fixed; P2, P3, M2, M4 and P6 were fixed in the documents; the others are listed
  here. L1 (a clean hit that found no grant-ack entry lost every entry freed
  while a fill entry asked) is fixed (MSHR bench ``gack_retry_vs_fill``).
  Read for waits that later requests pass over (design review, Waits passed
  over by later requests): G1 to G3 fixed. Read in full on 2ae42ed (the last two
  sections): the fabric's A, B, C and E paths and ``pyl2_mem_wr`` (F1: B
  delivery's bank priority froze while a client's B queue was full; fixed,
  fabric bench ``b_bank_rr``), and the rest of the pipe with the arrays (PA1:
  a ReleaseData one stage behind a prefetch miss that takes its line as
  victim lost its data; fixed, bank bench ``pf_victim_release``; PA2 open,
  ``tag-parity-rewrite``). Units these sections do not name have not been
  read as built in full.
- ``timing-dma-lookup``: a DMA write hit's bytes go from the pipe's request
  through the I/O adapter's 16-to-1 line-buffer mux and back into the data
  arrays' request registers in one cycle, and a write miss's W beats make the
  same round trip (design review P1). ``make synth`` on c2321a4 times it with
  the rest of the design (every path at least +149.5 ps at WC, netlist
  timing, ``synth``), but no unit layout holds both sides, so it has no
  timing with wires; a fix would read the bytes a cycle ahead (the tag is
  known at S0) into a register in ``pyl2_bank_dma``.
- ``pf-victims``: a prefetch may choose as victim a line that an L1 holds
  Modified (it is back-invalidated and written back) and inserts the
  prefetched line as most recently used (design review P4; legal,
  ``pf_victim_in_l1`` passes with data checked).
- ``rlast-top-untested``: RLAST faults run end to end on min, default, odd
  and pnr (``mem_rlast_early``, ``mem_rlast_late``); stray R and B on min and
  default only (``mem_stray_rid``, ``mem_stray_bid``). On 128-bit builds one
  to three beats are missing; the tests allow one or more MEM_READ, DATA_UE
  and POISON_IN logs per message, with MORE either way, as the specification
  does not say whether each beat counts. The CLIENT, BANK, SET and address of
  an RLAST fault's PROTOCOL log are not checked; on min they read 0.
- ``rlast-after-early``: after an early RLAST the ID frees once the error
  beats are in. A slave that keeps sending beats of that burst gets them
  reported as stray while the ID is free, and once the ID is reused they are
  taken as the new burst's beats, which by AXI they are.
- ``mem-fault-checks``: ``r_id_outstanding`` and ``b_id_outstanding`` are
  off in ``mem_stray_rid`` and ``mem_stray_bid`` only (``+sva_mem_stray_r``,
  ``+sva_mem_stray_b``). The memory model chooses stray IDs among those with
  no burst outstanding and none on AR or AW in that cycle; an ID the cache has
  taken from its pool but not yet put on AR is not visible at the ports. In
  the rate phase of ``mem_rlast_early``, the DATA_UE logs from hits on
  poisoned lines are bounded from above only; the faults' own MEM_READ and
  PROTOCOL logs are counted exactly.
- ``poison-log-reads``: the interface's error table gives POISON_IN for a C
  beat marked ``corrupt`` and DATA_UE for a read of a poisoned beat, but does
  not say whether a line operation that reads a poisoned beat without
  returning it logs DATA_UE (a DMA write merging into the line, a DMA read of
  other bytes, the grant served right after the ProbeAckData that brought the
  poison). The RTL logs one DATA_UE in each case (``c_corrupt_beat_logs``);
  the tests accept at most one such DATA_UE, and as CLIENT of a ProbeAckData's
  POISON_IN the requester as well as the sender that the specification names.
  A ReleaseData with two or three corrupt beats logs one POISON_IN, a read of
  two or three poisoned beats one DATA_UE per beat (``mem_rlast_early`` on odd
  and pnr); the specification allows both.
- ``dma-wlast``: a W burst whose beat count is not AWLEN+1 gets B SLVERR
  and a DMA protocol error (interface specification, DMA port). AXI4 W
  carries no ID, so a missing WLAST takes the next bursts' beats as its
  excess up to the next WLAST, and the burst behind waits for beats of its
  own. After a count error AWREADY is low for one cycle, and a refused burst
  with a wrong count logs two errors. The top-level ``dma_wlast_error``
  covers INCR late and early only; FIXED, WRAP, missing WLAST and random
  wrong counts are covered by the unit bench only (``wlast_early``,
  ``wlast_late``, ``wlast_missing``, ``wlast_random``). The added logic has
  not been laid out (``pnr``: dma_write).
- ``starve-probes``: ``cmo_walk_hot_line`` and ``set_full_hot_hits`` pass on
  min (walks 1,379 to 1,399 cycles under the hot line against 1,302 idle,
  ``.ci/run`` of e2ab5c4;
  misses into a set of held ways granted in 54 to 105 cycles, hits waiting for
  a grant-ack entry in 182 to 221, none overtaken), each against a stated
  bound of 5,000 cycles of hot traffic, as the specification gives none. That
  the walk met the hot line while it was held rests on the walk reading set 0
  first, which the ports do not show. The three starvation tests run on min
  only.
- ``c-stream-wait``: ``c_stream_wait`` holds each C message to a stated
  bound of 2,000 cycles from its first offer, as the specification gives
  none (H1 says only that C is always sunk). It checks no order among
  clients: an arbiter that is unfair but serves every client within the
  bound passes, as does one that starves a client only while another offers
  C longer than this test's streamer (3,000 cycles or more without a gap).
  All its lines are in one bank. Shown failing only on testbench emulations
  of a fixed-priority C arbiter and of a client whose C is never taken (a
  copy of ``tb_top``, min), and on two RTL faults applied to a copy: the C
  arbiter granting the lowest client (``c_arb_lowest_first``) and never the
  last (``c_arb_last_client_never``), both on min (Deliberate test bugs for
  the bound checkers, C arbitration).
- ``alloc-s1-bypass``: the wake unit's line bypass (an allocation's request
  taken at S1) decides only whether a free reported in the allocation's S0
  cycle is flagged for it in S1, and the S1 lock cam no longer shows that
  holder (holders as of the previous cycle's end; the pipe's ahead locks
  are live holders too), so no waiter depends on the flag. This rests on
  reading; no equivalence check was run. The MSHR bench's
  ``free_near_alloc_s1`` sweeps a grant-ack entry's E from S1-4 to S1+4 of
  a new op in its set and on its line, and passes on min, default and odd
  (seed 1). With the bypass replaced by the MSHR's old line (deliberate bug
  ``alloc_s1_old_line``, min) it still passes: the line waiter at S1-1
  replays once instead of twice (the bypass's flag is a needless replay
  there). So no test fails without the bypass; the test's checks fail on
  ``pipe_set_free_dropped`` (min). Cover points ``alloc_s1_set_free`` and
  ``alloc_s1_set_free_bypassed`` (``pyl2_mshr_sva``, the entry's old line of
  another set; not among the test plan's cover points, so the coverage
  report does not count them) are reached in the MSHR bench on min only by
  the new test (2 and 1 times), and on min by ``rand_hot`` (two seeds: 3
  and 2, 6 and 4) and ``miss_same_set_b2b`` (13 and 4), counted by a
  coverage build of those three runs; other builds and tests not measured.
- ``pipe-bench-alloc``: the pipe unit bench records each allocation's
  request but does not check it; the stored request is checked through the
  MSHR file's ``alloc_request_into_pipe_entry`` and the bank and top-level
  tests only.
- ``dpath-request-fields``: the data-array request fields equal the decided
  burst's whenever ``req_valid`` is high only under
  ``one_data_burst_at_a_time`` and three facts of ``pyl2_pipe_decide`` that
  no assertion checks: every S2 burst writes C data, an atomic issues only an
  RMW burst, a DMA write issues only a line merge.
- ``fill-last-beat-credits``: ``pyl2_fillq`` reports a fill's last beat for
  every valid R or forward beat, taken or not, from a flop per MSHR (all but
  the last beat in), so it relies on the fill credits keeping every beat
  placeable (``memory_r_never_held``, ``forward_never_held``); a credit fault
  would first show as an early or missed MSHR hand-off.
  ``lane_last_by_count`` (the flop against the entry's count; deliberate bug
  ``fill_last_after_first_beat``, odd build, as a 2-beat build cannot show
  it) and the two never-held rules catch it in simulation only; the
  never-held rules have no deliberate bug of their own, and no proof binds
  the fill-queue checker.
- ``inclusion-held-probe``: the testbench's periodic inclusion check (every
  1,024 cycles, lines quiet for 400) skips every line of a set for 400 cycles
  after a probe answer that a test held back in that set leaves (and while it
  is held): a fill waits for its victim's probe answer before its FILL pass
  writes the line into its way. The final check at the end of a test still
  covers every line, and ``directory_includes_holders`` counts the fill
  entries' images.
- ``checkers``: the port-level single-writer check (an associative array)
  runs in simulation only. ``c_head_taken_in_bound`` and
  ``c_accepted_in_bound`` do not count cycles in which a Release waits on a
  full D pool, so that wait has no bound assertion (``c-waits-on-dpool``).
  ``line_waiters_in_arrival_order`` checks the wake logic's line wakes only: a
  park decided in the pipe after its holder freed replays at once, and set and
  retry waiters have no order check. Maintenance completion has hang bounds
  only (``pyl2_cmo_sva``: an operation's end, matched to takes in order, an
  offer's take and the drain within 20,000 cycles each, BUSY within the bound
  they give); a stuck walk operation overtaken by younger ends shows only
  through BUSY, whose walk bound no test reaches.
- ``review-r2-bound``: a grant-ack entry's life (design review R2) has only a
  hang bound in simulation, ``gack_entry_freed_in_bound`` (``pyl2_gack_sva``,
  20,000 cycles as the other hang bounds, ``+sva_gack_life_bound=N``): an
  entry frees only on its client's E, which the protocol does not bound, and
  no proof covers it. The deliberate bug ``e_route_drops_contended`` (an E
  lost in the fabric, unseen by ``gack_freed_only_by_e``,
  ``gack_freed_by_its_e`` and ``e_always_sunk``) fires it first in
  ``rand_evict``, min (2/2); in ``rand_mix`` and ``rand_hot``, min, the port's
  ``a_answered_in_time`` (also 20,000) fired first in one run each
  (Deliberate test bugs for the bound checkers). No false fire in the MSHR
  unit bench (min, default, odd: 72 passed), the bank unit bench (min, 37
  passed) or in ``merge_gack_short``,
  ``err_bad_inputs``, ``d_lane_hold`` and ``review_cmo_walk_gack_held`` on
  min and default; on min ``d_lane_hold`` keeps an entry live 9,000 to 12,000
  cycles (its run fails with ``+sva_gack_life_bound=9000``, passes with
  12000).
- ``checkers-unproven``: bound assertions not yet shown firing by a deliberate
  test bug (``dv/faults`` has those that are): ``one_mshr_per_line``
  (``victim_ignores_locks`` now trips ``directory_includes_holders`` first), the bank D-slot rules other than
  ``grant_holds_its_entry``, the D-lane rules other than ``lane_one_client``,
  ``message_whole`` and ``lane_beat_in_order``, the fabric's D-return rules,
  the merge rules of the fill-queue and MSHR checkers other than
  ``one_memory_read_per_line``, ``joined_mshr_owed_one_grant``,
  ``joins_only_under_an_s_lead`` and ``fill_sharers_cover_requesters``, the
  maintenance engine's row rules, ``dma_wait_starts_on_live_entry``
  (``pyl2_mshr_dma_sva``; ``dma_wait_ends_when_entry_frees`` fired on the
  RTL before the fix of design review P5, MSHR bench, min, run on a copy),
  the memory R, port, lane and one-burst
  rules, the A/C/E and DMA handshakes, the FIFO valid/ready rules. Since
  then sixteen more faults are caught by their named check
  (Deliberate test bugs for the bound checkers), each run alone:
  ``one_mshr_per_line`` (new test
  ``acquire_during_eviction``), the bank D slot's ``slot_held_until_done``,
  ``grant_sink_names_bank``, the D lanes' ``lane_only_when_asked``,
  ``lane_beat_written``, ``lane_last_by_opcode`` and
  ``done_after_every_beat``, ``oldest_one_hot``, the D return's
  ``beat_has_room`` and ``lane_beats_of_one_message``, the C, client A FIFO,
  DMA R FIFO and bank DMA request handshakes (new test
  ``c_backed_up_clients`` for C), and the one-read and one-write burst rules.
  Later, three more on the fabric unit bench, min, each first in its run:
  the FIFO's ``count_moves_by_handshakes`` (``fifo_pop_lost_on_push``) and
  ``full_means_not_ready`` (``fifo_ready_when_full``), and the D lanes'
  ``lanes_distinct_clients`` (``lane_mask_ignores_taken``; ``slot_one_lane``
  fails in the same cycle and fired in a scratch copy without
  ``lanes_distinct_clients``).
  Later, twelve more, each run alone on a unit bench or a top-level test on
  min, odd or default, each first in its run but one (Deliberate test bugs
  for the bound checkers): the bank D slot's ``beats_valid_in_order``, the D
  return's ``ask_one_bank``, ``beat_from_asked_bank`` and client D handshake,
  the D lanes' ``lane_one_slot`` and ``lane_reads_its_slot``, the A candidate
  handshake, the E route's ``e_waits_only_for_another_client``, the FIFO's
  ``empty_means_not_valid``, the maintenance engine's row rules
  (``row_ops_only_in_walks``, ``row_answer_has_a_place``) and the DMA R
  handshake (the bench's R data check fails first); then the memory R lane
  handshake (held-R) on the mem unit bench, whose banks hold R back.
  Still not shown: the bank D slot's ``done_only_when_valid`` (the lane
  checker fires first at the top level; in the bank bench a valid dropped
  before done also fails ``slot_held_until_done``, reasoning, not run) and ``one_release_ack_per_client_at_a_time``; the D return's
  ``d_beats_contiguous`` (its fault is equivalent: the ask rule keeps a beat
  from meeting a full second entry); the D lanes' ``slot_one_lane`` (only in
  the scratch copy above); the DMA B handshake (four faults tried: one hangs
  the B, two fail ``b_after_wlast`` or ``b_in_aw_order`` first, one passes the
  dma bench); ``dma_wait_starts_on_live_entry``; the memory R
  ``r_lane_one_bank`` (one lane by one index but for the pad path, whose fault
  fails ``id_freed_with_line_done`` first) and the FIFO's
  ``count_in_range`` (from a zero reset it follows from the other three FIFO
  rules; the two faults tried fire another check first). No random test
  holds C back while two clients offer C, so ``rand_hot`` passes with a C
  arbiter fault in; the directed ``c_stream_wait`` fails on two
  (``c-stream-wait``). The walk bug (a row op leaving out held ways) is
  caught by the pipe bench's ``cmo_row`` only: at the top level ``cmo_flush_granted_fill_pending``
  passes with it, as its held way is valid and named anyway; no top-level
  test holds an invalid way across a walk's row op. ``make -k -C dv/faults -j2`` ran whole
  in one invocation on this RTL's predecessor (33.5 minutes, 19 caught,
  ``victim_ignores_ahead`` KNOWN) and every script again after the D-lane
  and wakeup changes; since then ``victim_ignores_ahead`` is caught by its
  new test, and the three scripts naming ``pyl2_pipe_decide`` ran again after
  the retry's way change (Deliberate test bugs for the bound checkers).
- ``victim-ahead``: the deliberate bug ``victim_ignores_ahead`` (victim
  choice blind to the ways of the ops in S3 and S4) is caught by
  ``victim_ahead_cmo`` (``one_evictor_per_victim`` fires, min; ``make -C
  dv/faults victim_ignores_ahead``). The lock cam's bypass of the S2 outcome
  still leaves out a CMO writeback (``OUT_CMO_WB``), so the ahead term alone
  keeps that way from a miss one stage behind (``make formal-deep``,
  ``victim-ahead``). The S0 distance between the
  flush and the acquire is not
  visible at the ports: the test sweeps the acquire from -4 to 20 cycles
  around the CMO_CMD write and counts the first offset whose acquire waits
  behind the flush as the one-stage case; with the bug that round fails
  (cycle 879 on min). The fault was run on min only; the test passes on all
  seven builds (boundary at offsets 1 and 0 on each; ``make coverage`` in the
  ``.ci/run`` of 3f05cb3).
- ``wb-forward-credits``: ``wb_forward_after_b`` cannot see at the ports
  that every fill credit was taken while a reread waited; no cover point
  counts two live writeback entries of one line (R19).
- ``verilator-past``: Verilator 5.052 evaluates ``$past`` of a signal declared
  inside a generate loop from the loop's first iteration. Checkers use
  registered copies, or ``$past`` of a port indexed by the genvar.
- ``s0-fairness``: the starvation pattern of design review R17 did not form
  with this pipe's timing either before or after S0's skip counters; the
  counters are a guard no test has shown to be needed. No top-level build
  has one bank, 256-bit data and three clients, the finding's case.
- ``gack-turn-retry``: a clean hit answered "no grant-ack entry" by the fill
  side's turn (a fill entry asked while another op took an entry) retries
  with other entries free (a second pipe pass, about 5 cycles); and a hit
  that decides RETRY in the cycle an E frees an entry is not yet a retry
  waiter, so the op behind it may take that entry, and the hit waits for the
  next E (design review, K3, K4). The turn is what bounds the fill side's
  wait. Found by review; no test measures it.
- ``tag-row``: the tag row carries one ``prefetched`` bit per way
  (PF_USEFUL): in the default build a tag sub-bank is 591 bits wide instead of
  575, 10 macros of 128x64 instead of 9 by the RAM wrapper's table.
- ``prefetch-strides``: streams train on bank-local indices, so with more
  than one bank a stride other than one line reaches each bank as irregular
  deltas and is mostly not prefetched (``pf_stream``, stride 2).
- ``prefetch-streams``: one stream per client and bank (``PF_STREAMS`` =
  CLIENTS, indexed by the client): a client that interleaves two strided
  streams in one bank keeps retraining its one stream. The 16-client
  prefetcher (crowd build, unit alone, synthesis and netlist timing through
  ORFS; measured by hand, no target) has 26,133 cells against 7,076 in the
  pnr build, worst setup slack +720 ps and +913 ps.
- ``pf-throttle-middle``: ``pf_threshold_middle`` (min, default) counts
  prefetch reads at the ports while memory holds every read. Its bound assumes
  a miss keeps its MSHR until its memory read returns, which the specification
  does not state. Its exact count is relative to an unthrottled run of the
  same traffic. It sets thresholds of MSHRS/4 and MSHRS/2 only, and no other
  build runs it.
- ``sram-tables``: the two RAM wrappers repeat their macro tables.
- ``regs-header-unchecked``: the csr unit folder's header check (``hdr_*``,
  ``make -C dv/unit/csr``) compares ``include/pyl2_regs.h`` with ``pyl2_csr``
  in four configurations, on the unit alone, not through ``pyl2_top``'s APB
  port. PART_MASK is checked at clients 0 and CLIENTS-1 only. The header has
  no CMO_ADDR_HI width macro; the check uses the specification's width. A
  wrong top bit of a WAY field passes on min (4 ways) and fails on the other
  three configurations.
- ``pipe-bench-dma``: the pipe bench's ``dma_read`` reaches a DMA read
  parked on a locked line with the holder's replay two stages behind only
  with 256-bit data; on odd (128-bit) it passes without reaching that case.
- ``fabric-d-order``: the fabric bench expects the lower D slot of a bank
  first when several of one client become valid in one cycle; the
  specification does not fix that order.
- ``bank-bench-output``: the bank unit bench prints no ``== <unit> <config>``
  header, so neither the mutants runner nor the test runner's known-failure
  matching can read it; no mutant names it.
- ``rand-inject-two-writes``: ``rand_inject``'s one-bank phase (AMOs beside
  fill, release and probe data writes) reaches an armed injection meeting two
  data-array writes in one cycle (``cover_inject_two_array_writes``: 634
  hits over all seven builds in ``make coverage`` of the ``.ci/run`` of
  3f05cb3; measured by hand, no target: min 18 and 9, default 159 and 164 per
  seed). Which write takes
  the flip is not visible at the ports, so a fault arming both is caught only
  by the arrays bench's ``data_inject_every_write_kind``.
- ``mutants``: ``m07`` is proved on the min build only, with the DMA write
  line buffers' storage cut from both designs; ``m14``'s proof cuts the
  fill-data flops to one shared input in both designs; ``m20`` is proved from
  reset on the min build; ``m03`` (its eqy run stops in the partition step)
  and ``m16`` are waived by reading, not proved. The 30 drawn lines date
  from before later RTL changes; the runner finds each old text near its
  drawn line.
- ``duplicates``: a duplicate-code scan of the changes before 3f05cb3 lists
  80 pairs, mostly same-shape port lists and checker heads; with real repeated
  logic: the simulation checkers moved to ``rtl/`` repeat their formal
  harness copies (``pyl2_mshr_line_sva`` and ``pyl2_formal_mshr_check``,
  ``pyl2_dir_sva`` and ``pyl2_formal_dir_check``), and the prefetch miss
  decision repeats the acquire miss decision in ``pyl2_pipe_decide``;
  ``rtl/lint/elab_split.v`` (elab's techmap) repeats one slice module per
  cell type, as techmap picks its module by cell type. The layout wrappers
  (``syn/pyl2_*_flat.sv``) repeat the port lists of the modules they wrap,
  and ``pyl2_mshr_ctrl_flat`` repeats ``pyl2_mshr``'s wiring of its control
  modules; ``pyl2_fabric_flat`` and ``pyl2_mshr_flat`` (whole units, past the
  line, kept for their cell counts) overlap the part wrappers (77 pairs in a
  scan of the changes up to b43f5cf). A scan of the changes since cb964b4
  lists 26 pairs: the MSHR bench's three grant-ack retry tests repeat their
  setup (a full table, two waiting fills and a retried hit, about 17 lines
  each) where one task would serve; the rest are same-shape checker heads
  and port lists.
- ``illegal-builds``: ``make lint`` (``lint-illegal``) elaborates the 22
  illegal builds of dv/illegal/builds.txt with slang and passes only if each
  stops with exactly its listed ``$fatal`` messages and every ``$fatal`` in
  the RTL is reached: 22 of 22 and 10 of 10 in the ``.ci/run`` of e2ab5c4,
  10.7 s CPU. Slang
  rather than Verilator, which reports an elaboration ``$fatal`` as the
  warning ``USERFATAL`` (a waiver could hide it) and took 35 s CPU for one
  such build. Each case changes one to three keys of the default build
  (``mem_err_srcs`` a parameter of ``pyl2_mem`` alone). The 16..32768 limits
  on sets per bank can't be reached while KIB, WAYS and BANKS are all in
  range, so those two cases also carry the KIB message. Several illegal builds
  also give range or width errors beside their ``$fatal`` (CLIENTS=0,
  CLIENTS=17, BANKS=0, DATA_BITS=512); the check reads only the ``$fatal``
  messages.
- ``sizes-subset``: 16 and 32,768 sets per bank, ADDR_BITS 56 and 32 and
  SOURCE_BITS 6 and 1 (builds ``sets16`` and ``sets32k``, Makefile
  ``SIZE_BUILDS``) run a short subset in ``make test`` and ``make coverage``:
  the testlist rows that name them, 22 runs each (directed basics,
  ``evict_modified``, ``writeback_reread``, ``rand_evict``, ``rand_amo``,
  three DMA tests, ``cmo_setway``, ``cmo_all``, ``sizes_addr_extremes``,
  ``sizes_all_sources``), C++ at ``-O0``. The other tests and ``make elab``
  do not cover them. Measured by hand at ``-Og`` under ``/usr/bin/time`` on a
  loaded machine (user + sys): sets16 build 1,625 s, runs 43 s; sets32k
  build 532 to 565 s, runs 41 s (``cmo_all`` 16 s: three 32,768-set walks of
  about 49,000 cycles).
- ``tag-parity-rewrite``: a tag parity error in one way is erased without a
  log by the next row write of another way of the set (a hit's PLRU update,
  C messages, VICTIM, FILL), after which the corrupted entry is trusted:
  wrong data for the aliased tag, or a lost sharer or Dirty state (design
  review PA2; the specification allows it). Shown on a copy of the pipe
  bench (min); no test in the suite. Open.
