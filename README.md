# Pyay-L2

Inclusive, coherent, shared second-level cache IP in SystemVerilog for a
cluster of 1 to 16 cores. Default build: 2 MiB in four address-sliced banks,
16 ways, 64-byte lines, a full sharer directory, 16 MSHRs per bank, SECDED on
data, eight five-channel client ports, an I/O-coherent AXI4 DMA slave, an APB4
register port and two 256-bit AXI4 memory masters.

```
 CLIENTS x {A,B,C,D,E}        AXI4 slave 128b (DMA)       APB4 32b
        |                            |                       |
 +------v----------------------------v-----+           +-----v-----+
 | pyl2_fabric  client and I/O adapters,   |<--------->| pyl2_csr  |--> irq_o
 |  bank routing, queues, D return         |           +-----+-----+
 +--+------------+------------+------------+           +-----v-----+
    |            |            |                        | pyl2_cmo  |
 +--v-------+ +--v-------+ +--v-------+ <------------->+-----------+
 | bank 0   | | bank 1   | | bank B-1 |  pipe, tag/dir, data + SECDED,
 +--+-------+ +--+-------+ +--+-------+  MSHRs, probes, writeback, prefetch
    |            |            |
 +--v------------v------------v--------------+
 | pyl2_mem  port by address hash, ID pools  |==> AXI4 master 0
 |                                           |==> AXI4 master 1
 +-------------------------------------------+
```

## Use

```
bash .ci/run            # installs the Debian packages the checks use, then runs them
make lint elab test     # all seven builds; give CLIENTS= BANKS= WAYS= KIB= MSHRS= DATA_BITS= for one
make coverage           # make test on coverage builds, then lines, branches, cover points, toggles merged
make protocol           # rumur model check of the client protocol
make formal             # SymbiYosys proofs and bounded checks, and their SVA in Verilator
make formal-deep        # the longer proofs, not in CI (Formal checks, Proofs)
make mutants            # the 30 planted faults of dv/mutants/mutants.tsv, each on a copy
make units              # the unit benches of dv/unit alone (make test runs them too)
```

`make synth` synthesizes and times the full default design. `make pnr`
synthesizes the one-bank, 256 KiB, four-client build (the `pnr` row below)
whole and lays out one unit of it (`PNR_UNIT`, default `data`): the build is
past 40,000 cells, so it is laid out unit by unit from the same config and
SDC (layout table below).

Documents, in `doc/`: the interface specification (ports and registers, the
specification to verify from), the architecture, the design review, the test
plan, coverage and mutants, and the known issues. Software sees the
registers through `include/pyl2_regs.h`.

## State

Built and running end to end in all seven builds: the client fabric (A
candidates per bank, C/E ingress, B multicast, D return over two beat lanes
per bank), the bank (six-stage pipe with sub-bank booking, same-set
forwarding and skip counters for fairness, tag/directory arrays with parity
and tree PLRU under partition masks, data arrays with (72,64) SECDED, poison,
read-modify-write and scrub rewrites, MSHRs with line lock, secondary-miss
merging (AcquireS joins of an AcquireS miss, demand adopts of a prefetch),
ordered wakeup and set waiters served in arrival order within their
partitions (way claims), fill queue, grant-ack table, probes with back-invalidation,
writeback buffer with read-after-evict forwarding, background scrub), far
atomics through the bank, the two AXI4 memory ports with ID pools (R beats
counted per ID: a wrong RLAST is answered with error beats or dropped beats
and reported; R and B with no outstanding burst are dropped and reported), the APB
register block (error logs fed by every error source, data and tag-parity
error injection, interrupt, partition masks, counters), the I/O-coherent DMA
port (W beats counted against AWLEN: a wrong count gets SLVERR and is
reported), maintenance commands (clean, invalidate and flush by address, by
set/way and for the whole cache, walks by row in all banks in parallel, each
run under random client and DMA traffic; known issue
`cmo-invalidate-traffic` says what the golden memory can decide there) and a per-bank prefetcher trained on bank-local
strides (one stream per client, into L2 only, throttled by free MSHRs; with
more than one bank, the default build included, strides other than one line
are mostly not prefetched, known issue `prefetch-strides`; the throttle is
tested at its ends and at MSHRS/4 and MSHRS/2, `pf-throttle-middle`). Unit names are those of
the requirements (`pyl2_fabric`, `pyl2_pipe`, `pyl2_tagdir`, `pyl2_data`,
`pyl2_mshr`, `pyl2_probe`, `pyl2_evict`, `pyl2_mem`, `pyl2_amo`,
`pyl2_cmo`, `pyl2_pf`, `pyl2_csr`).

CI (`.ci/run`) runs lint and elab, the unit benches (`make units`), the
protocol model, `make formal`, `make mutants`, and `make coverage
UNIT_FOLDERS=none` in place of `make test` (the same top-level tests,
verdicts and known-failure matching, on builds that also count coverage);
coverage starts once elab is done, the rest side by side; it prints each
stage's wall and CPU time. Release 1.0 is not claimed (known issue
`release`). `make synth` meets setup on e8690ab (WC +198.0 ps), with hold
left to the layouts (`synth`). `make pnr` passes for cmo, dma_issue, pf, csr,
mem, tagdir, evict and mshr_ctrl with the hold constraints between units; the
pipe ends global route 0.1 ps short of setup port to port and its detailed
routing needs more memory than was free, and data and the other parts of
fabric and mshr are not run with these constraints (`pnr`). The gate-level test (`make
pnr-gatesim`) passes on e8690ab (`gatesim`). Completion of every
acquire is proved only under assumptions that the two proofs do not
discharge for each other (`formal-progress`), and the protocol model's full
configuration has not run to the end (`protocol-model`). Reviews of the RTL
as built found a retried hit starved by fill entries for grant-ack entries,
B delivery's bank priority frozen under a full B queue and a ReleaseData's
data lost one stage behind a prefetch miss that takes its line as victim,
all fixed with tests (design review, last seven sections, with a forced scrub
slot that hardly took slots under load, line waiters ranked by MSHR
allocation instead of arrival at the line, and requests waiting on a full set,
and set/way operations on a held way, passed over without bound, a hit waiting
for a grant-ack entry passed over by later hits, a FILL pass kept out by a
stream of Releases and writeback entries sent to memory lowest index first); a
victim waiting for a writeback entry passed over by later victims is open
(`test:wb_write_order`), and so is a tag parity error erased by a row write of
another way (`tag-parity-rewrite`). The
known-issues list (doc/) is the list.

## Configurations

| build | CLIENTS | BANKS | WAYS | KIB | MSHRS | DATA_BITS | purpose |
|---|---|---|---|---|---|---|---|
| default | 8 | 4 | 16 | 2048 | 16 | 256 | full run, performance targets |
| min | 2 | 1 | 4 | 128 | 4 | 256 | smallest build, 2,000-cycle wait target |
| max | 16 | 8 | 16 | 8192 | 32 | 256 | largest build |
| pnr | 4 | 1 | 8 | 256 | 8 | 128 | the layout build |
| odd | 3 | 2 | 12 | 768 | 6 | 128 | non-power-of-two clients, ways, MSHRs |
| solo | 1 | 8 | 4 | 128 | 32 | 256 | one client, 64 sets, 8 banks |
| crowd | 16 | 1 | 16 | 128 | 8 | 128 | 16 clients on one bank |

Legal: CLIENTS 1..16, BANKS 1/2/4/8, WAYS 4..16, KIB 128..8192, MSHRS 4..32,
DATA_BITS 128/256, sets per bank a power of two in 16..32768. Anything else
stops elaboration with a message. ADDR_BITS (32..56, default 40) and
SOURCE_BITS (1..6, default 4) can be given on the make line too.
`make lint` elaborates a value just past each end of each range, and sets per
bank neither exact nor a power of two, and checks that each stops with its own
message (`lint-illegal`, dv/illegal/builds.txt; known issue `illegal-builds`).
Two more builds hold the limits no test build above reaches: `sets16`
(CLIENTS 2, BANKS 8, WAYS 16, KIB 128, ADDR_BITS 56, SOURCE_BITS 6) and
`sets32k` (BANKS 1, WAYS 4, KIB 8192, ADDR_BITS 32, SOURCE_BITS 1; other keys
as in the default build); `make lint` lints them, and `make test` and `make
coverage` run a short subset on them, the test-list rows that name them
(known issue `sizes-subset`); with `BUILDS` given, only those builds run. A
make-line build with the parameters of a named build runs as that build, with
its tests.

## Measured results

Performance figures are printed by the benchmarks of `make test` (default
build unless noted); CI runs the same tests under `make coverage`. The
benchmark rows are from `make test`'s runs (`dv/run_tests.py`, all builds but
max) on the tree of e8690ab (the RTL of this README) unless their row names
another RTL or run; other rows name their run.

| figure | target | result |
|---|---|---|
| idle load hit, first beat after the accepted acquire (`make test`, `bench_hit_latency`) | <= 12 cycles | 10 cycles |
| uniform random hits, 8 clients (`make test`, `bench_hit_bw`) | >= 96 B/cycle | 112.3 B/cycle |
| streaming read misses, 8 clients, 64-cycle memory, PF_EN off (`make test`, `bench_miss_bw`) | >= 85% of the two ports | 85.62%; mean MSHR hold phases (the benchmark's notes, last read on the RTL of ec168d9, known issue `miss-phases-unread`): S0 to S2 2.00, S2 to AR 1.17, AR to first R 66.81, first to last R 1.00, last R to free 1.00, free to next S0 2.75 cycles; no read waited for a fill credit |
| streaming read misses as above, PF_EN on (`make test`, `bench_miss_bw`, second window) | reported | 86.39% |
| eight clients reading one stream at once (`make test`, `bench_merge_stream`) | reported (reads per line must be 1.00) | 1.00 memory reads per distinct line; mean A to first D 134.59 cycles for primaries, 134.92 for merged secondaries |
| demand adopting an in-flight prefetch (`make test`, `bench_adopt_latency`) | reported | 65.96 cycles for 352 demands that met their prefetch in flight, against 73.22 for 32 plain misses |
| prefetch gain, lines a cycle, PF_EN off / on (`make test`, `bench_pf_gain`) | reported | one client with two acquires in flight 0.03 / 0.13; eight clients with two each 0.21 / 0.69 |
| one client holding D low for 10,000 cycles (`make test`, `d_lane_hold`) | no other client waits over 2,000 cycles for D (the test's bound); this holds for clients that share no line with it and send no Release to its banks; with a shared line or a Release, rule H1 lets the bank's C wait for that client's D (known issue `c-waits-on-dpool`) | worst wait of the other clients 240 cycles (default), 122 (min), 1,182 (crowd); 566 (max) on e2ab5c4 |
| max build elaboration (`make elab`, yosys's figures in the `.ci/run` of 3f05cb3) | reported | 888 s (556 s CPU) and 11.52 GB peak (solo 438 s, 332 s and 8.17 GB, run after max; the other builds under 3 GB); with the elab sequence before this RTL's 2,880 s (1,017 s) and 10.32 GB in a two-core run |
| worst wait, min build, saturating random test (`make test`, `bench_worst_wait`) | <= 2,000 cycles | 299 cycles |
| worst wait, crowd build | reported | 1,503 cycles (`bench_worst_wait_report`) |
| whole-cache flush, CMO_CMD to DONE (`make test`: `cmo_all` idle, `cmo_all_traffic` under random traffic; one seed) | reported | min 1,335 / 4,902 cycles; odd 909 / 3,507; pnr 807 / 8,478; solo 120 / 213; default 798 / 4,899 (before the row walk 59,958 under traffic); crowd 231 / 13,251 (before 137,433); max 1,566 / 7,845 on e2ab5c4 (before: over the runner's limit) |
| protocol model check, 3 clients, 2 lines, 2 data values (`make protocol-full`; reduced runs `make protocol`, in CI) | no invariant violation or deadlock | not met (known issue `protocol-model`): `make protocol-full` (2 threads, 6.0 GB cap) stopped on its memory cap (rumur's out of memory) after 4,449 s at 72,620,000 states explored, 395.9 million rules fired, 15.7 million queued and growing, 5.98 GB peak, no violation in the states expanded; liveness not reached; `make protocol`: races (87,669 states) and io (145,461 states), both with liveness, pass, 1 line only; `make -C dv/protocol eviction` (2 clients, 2 lines, outside CI): 1,456,001 states, no violation, liveness pass complete (Protocol model, Results) |
| formal (`make formal`; `make formal-deep`) | proved | not met (known issues `formal`, `formal-progress`): by k-induction, one MSHR per request and victim line on the MSHR file, work issue and lock cam, with the pipe reduced to its lock rule over an abstract tag array and fill queue, joins and adopts left out (MSHRS 2 in `make formal`, 4 in `make formal-deep`), and single writer on the directory decision; the way claims (no miss takes, and no hit newly holds, a way claimed against it) in the lock and directory harnesses, a replay that keeps its way argued only; on the grant path (fill queue, grant-ack table, D pool and D lanes as RTL) the grant invariants, a pool slot's message within 20 cycles (`make formal`) and every grant of a fill entry within 664 cycles of its first beat (`make formal-deep`), both with memory and clients answering at once; with the lock proof's 265-cycle MSHR bound every acquire within 929 cycles under both proofs' assumptions, some not discharged; inclusion by the bank BMC only, depths 18 to 28, no eviction reached; victim choice without the ways ahead differs at step 22 (`victim-ahead`); `make formal` passes on this RTL (6 minutes 15 seconds, 8.6 CPU minutes) and the `make formal-deep` tasks that read the changed harnesses (lock4, progress, cover, walk; victim-ahead fails at step 22 as it must), the others on the RTL before (Formal checks, Results) |
| line and branch coverage (`make coverage`, all seven builds and the two size builds merged, in CI) | >= 90%, every cover point | 98.5% of lines (721 of 732), 98.3% of branches (1,201 of 1,222), 16 of 16 cover points (the eight-core `.ci/run` of f3455bc, all nine builds, 933 test runs) |
| mutants (`make mutants`, in CI) | 30, at most 2 waived | 30 run: 25 killed, 3 shown equivalent by eqy on reduced designs (m07 on min with the DMA write line buffers cut, m14 with the fill-data flops cut, m20 from reset on min), 2 waived by reading (m03, m16), 0 open (known issue `mutants`; the `.ci/run` of f3455bc: 4.2 minutes wall, 12.7 CPU minutes; Coverage and mutants, Mutants) |
| CI time (`.ci/run`, stage times printed at its end) | aim 30 minutes (requirements); at most 200 CPU minutes | met (known issue `ci-time`): eight cores, clean clone of f3455bc, empty HOME, machine otherwise idle: 19.2 minutes wall and 126.9 CPU minutes: lint 2.6, elab 7.3, units 16.7, protocol 1.5, formal 7.8, mutants 12.7, test and coverage 78.3; 924 top-level runs passed, 9 known; 12.1 GB peak; pinned to two cores (538ea31, before this change): 62.2 minutes wall, 123.7 CPU minutes |
| synthesis and timing, default build (`make synth`, hierarchical, units kept as modules) | no negative slack | setup met on e8690ab (the RTL of this README): worst setup slack WC +198.0 ps, BC +1197.3 ps; register to register WC +736.5 ps (`pyl2_fillq`'s `live_o` to `pyl2_pipe_dpool`, 49 levels); hold, with no clock tree or hold repair, WC -6.3 ps at the ports (40 ps minimum input delay) and BC -35.6 ps between units (`pyl2_data` read data to the writeback buffer's macro; known issue `synth`); the worst paths run from `mem_rid_i` through the memory unit, the fill queue and the MSHR file into the writeback buffer's `dep_q` (48 levels); 1,912,777 cells with 440 macros, 1,146,862.5 um^2; a clean clone beside unit layouts and test builds, 76 minutes, stopped on and off for 36 minutes for a layout's memory, 11.6 GB peak; earlier runs +62.8 ps (9c3029b), +212.1 ps (f6c2bab), -382.2 ps (604ff53), -177.3 ps (1c06dd7), +149.5 ps (c2321a4); cells and area per unit in "Synthesis and layout", section Results (syn/) |
| layout (`make pnr`, unit by unit) | routed, no DRC, no negative slack | not met (known issue `pnr`): cmo, dma_issue, pf, csr, mem, tagdir and mshr_ctrl pass (0 DRC violations, 0 unrouted nets, positive setup and hold slack at both corners; table below); evict fails hold at BC by 1.1 ps; the pipe's global route misses setup by 10.8 ps port to port (estimated) and its detailed routing was stopped at 16.4 GB; data, fabric_only, fillq, dma_read and dma_write not run with these constraints |
| gate-level test (`make pnr-gatesim`) | passes, control outputs known after reset | passes on e8690ab (known issue `gatesim`): 0 unknown control outputs in the 2,000 cycles after reset from X, one AcquireS miss with 0 errors (pnr build netlist, 381,125 cells, 55 macros; 47 minutes wall with its synthesis, stopped on and off for a layout's memory, 3.7 GB peak; reset and one miss only) |

Layout of the pnr build unit by unit (`make pnr-check PNR_UNIT=<unit>`,
ASAP7 at 3.1 ns, port budgets 30% of the cycle, minimum input delay 40 ps
from a flop of the unit; slack in ps, slow corner WC and fast corner BC;
cells and area from the unit's synthesis, macros included; RTL: the commit
the run had; SDC: cb39ff4's (budgets from the ideal edge), or d26be84's
(budgets from the unit's clock) with the final timing step run again with
cb39ff4's (`PYL2_STA_SDC`); "Synthesis and layout" (syn/) says why unit by
unit):

| unit | RTL | cells | area (um^2) | setup WC / BC | hold WC / BC | DRC | unrouted | state |
|---|---|---|---|---|---|---|---|---|
| cmo | cb39ff4 | 1,047 | 151 | +1720.3 / +1944.7 | +30.7 / +3.6 | 0 | 0 | passes (`make pnr-check PNR_UNIT=cmo`) |
| dma_issue | cb39ff4 | 2,978 | 338 | +1559.0 / +1861.1 | +49.3 / +5.6 | 0 | 0 | passes (core at 25 % for its ports; part of fabric) (`make pnr-check PNR_UNIT=dma_issue`) |
| pf | d26be84 | 7,076 | 853 | +621.0 / +1431.2 | +28.6 / +4.1 | 0 | 0 | passes (laid out with d26be84's SDC: +490.9 / +1051.7, the same hold; timed again with cb39ff4's) (`make pnr-check PNR_UNIT=pf`) |
| csr | b89efa5 | 8,585 | 1,256 | +1197.6 / +1734.9 | +29.2 / +5.6 | 0 | 0 | passes with a 10 ps hold margin (laid out with d26be84's SDC: +451.7 / +842.3, the same hold; timed again with cb39ff4's) (`make pnr-check PNR_UNIT=csr`) |
| mem | d26be84 | 20,457 | 2,734 | +1092.5 / +1632.0 | +22.0 / +4.0 | 0 | 0 | passes (laid out with d26be84's SDC: +204.6 / +691.4, the same hold; timed again with cb39ff4's) (`make pnr-check PNR_UNIT=mem`) |
| evict | e8690ab | 7,630 with 3 macros | 1,256 | +1504.0 / +1852.9 | +39.2 / +6.8 | 0 | 0 | passes with a 12 ps hold margin (27 minutes at `NUM_CORES=2`, 3.6 GB peak; on 545ab4b, before the round-robin AW, -1.1 ps hold at BC) (`make pnr-check PNR_UNIT=evict`) |
| tagdir | 13d7507 | 4,095 with 20 macros | 7,367 | +1578.8 / +1897.1 | +70.7 / +3.0 | 0 | 0 | passes with a 10 ps hold margin (5 ps: -1.3 ps at BC, `wr_row_i` into a macro; laid out with d26be84's SDC: +597.5 / +982.5, the same hold; timed again with cb39ff4's) (`make pnr-check PNR_UNIT=tagdir`) |
| mshr_ctrl | e8690ab | 31,709 | 4,108 | +1071.2 / +1622.2 | +29.6 / +5.0 | 0 | 0 | passes with a 10 ps hold margin (5 ps left `dma_wr_data_i` into the DMA write-miss beat flops at -0.6 ps at BC; core at 32 % for its ports; part of mshr; 55 minutes at `NUM_CORES=4`, 13.9 GB peak in detailed routing) (`make pnr-check PNR_UNIT=mshr_ctrl`) |
| pipe | e8690ab | 27,192 | 4,031 |  |  |  |  | not finished: global route -0.1 ps WC (estimated, -0.076 ps; `tagdir_rd_set_o` through S0's pick, port to port against both 30% budgets; known issue `pipe-port-paths`), hold +5.0 ps; stopped at the end of global route, as its detailed routing needs over 16 GB (16.4 GB at 20 % of its first iteration on da6b26e, global route -10.8 ps there); on f6c2bab -175.3 ps (`make pnr-check PNR_UNIT=pipe`) |
| data | 604ff53 | 11,938 with 32 macros | 108,793 |  |  |  |  | not run with these constraints; on 604ff53 global route converged with 20 um channels and detailed routing stopped at 11.1 GB for memory (`make pnr-check PNR_UNIT=data`) |
| fabric_only | 604ff53 | 22,907 | 3,498 |  |  |  |  | not run with these constraints; on 604ff53 detailed routing stopped at 8.0 GB in its first iteration for memory (part of fabric) (`make pnr-check PNR_UNIT=fabric_only`) |
| fillq (4 of 12 entries) | 604ff53 | 30,129 | 3,504 |  |  |  |  | not run on this RTL; on the RTL before, detailed routing stopped at 8.2 GB in its first iteration for memory (part of mshr) (`make pnr-check PNR_UNIT=fillq`) |
| dma_read (8 of 16 buffers) | 604ff53 | 29,046 | 4,056 |  |  |  |  | not run with these constraints; on 604ff53 detailed routing stopped at 8.0 GB in its first iteration for memory (part of fabric) (`make pnr-check PNR_UNIT=dma_read`) |
| dma_write (8 of 16 buffers) | 604ff53 | 33,437 | 4,487 |  |  |  |  | not run on this RTL; on the RTL before, stopped at the start of detailed routing (part of fabric) (`make pnr-check PNR_UNIT=dma_write`) |

## Tools

Verilator 5.052, slang, Yosys with `read_slang`, rumur, SymbiYosys,
OpenROAD-flow-scripts on ASAP7, Icarus Verilog. No tool named in the
requirements has been replaced. rumur is installed from its Debian package
by `.ci/run`.
