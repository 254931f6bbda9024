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
make formal-deep        # the longer proofs, not in CI (dv/formal/README.rst)
make mutants            # the 30 planted faults of dv/mutants/mutants.tsv, each on a copy
```

`make synth` synthesizes and times the full default design; `make pnr` routes
the one-bank, 256 KiB, four-client build (the `pnr` row below) from the same
config and SDC.

Documents: `doc/interface.rst` (ports and registers, the specification to
verify from), `doc/architecture.rst`, `doc/design_review.rst`,
`doc/known_issues.rst`. Software sees the registers through
`include/pyl2_regs.h`.

## State

Built and running end to end in all seven builds: the client fabric (A
candidates per bank, C/E ingress, B multicast, D return arbiters), the bank
(six-stage pipe with sub-bank booking, same-set forwarding and skip counters
for fairness, tag/directory arrays with parity and tree PLRU under partition
masks, data arrays with (72,64) SECDED, poison, read-modify-write and scrub
rewrites, MSHRs with line lock and ordered wakeup, fill queue, grant-ack
table, probes with back-invalidation, writeback buffer with read-after-evict
forwarding, background scrub with a queue of corrected beats), far atomics
through the bank, the two AXI4 memory ports with ID pools, and the APB
register block (error logs fed by every error source, data-error injection,
interrupt, partition masks, counters), the I/O-coherent DMA port (the AXI4
slave adapter and the banks' DMA line operations), maintenance commands (clean,
invalidate and flush by address, by set/way and for the whole cache, all banks
walked in parallel under traffic) and a per-bank stride prefetcher (one
stream per client, into L2 only, throttled by free MSHRs).

CI (`.ci/run`) runs lint and elab, the protocol model, `make formal` and
`make mutants`, and `make coverage` in place of `make test` (the same tests,
verdicts and known-failure matching, on builds that also count coverage),
three groups side by side; it prints each stage's wall and CPU time. `make formal` proves one MSHR per request line and single
writer in the directory by k-induction and checks one bank by BMC, completion
only for the early acquires. `make mutants` applies 30 drawn one-line faults,
each to a copy of the tree, and fails on a survivor neither proved nor waived
(doc/coverage.rst).
`doc/known_issues.rst` is the list, with the failing tests and the missed
miss-bandwidth target.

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

## Measured results

Performance figures are printed by the benchmarks of `make test` (default
build unless noted).

| figure | target | result |
|---|---|---|
| idle load hit, first beat after the accepted acquire (`make test`, `bench_hit_latency`) | <= 12 cycles | 9 cycles before the D lanes; with them 10 on the min build (its testbench binary, `+test=bench_hit_latency`); default not rerun |
| uniform random hits, 8 clients (`make test`, `bench_hit_bw`) | >= 96 B/cycle | 102.5 B/cycle before the D lanes; not rerun since |
| streaming read misses, 8 clients, 64-cycle memory, PF_EN off (`make test`, `bench_miss_bw`) | >= 85% of the two ports | 78.1% with fill credits (80.6% before); not rerun after the D lanes and the miss-path changes (missed, known issue) |
| streaming read misses as above, PF_EN on (`make test`, `bench_miss_bw`, second window) | reported | not measured yet |
| max build elaboration (`make elab-max BUILDS=max` under `/usr/bin/time -v`) | reported | before the D lanes: 9.18 GB peak, killed by the out-of-memory killer after 42 min on the loaded machine; after: not measured |
| worst wait, min build, saturating random test (memory latency 32..96 cycles) | <= 2,000 cycles | 330 cycles |
| worst wait, crowd build | reported | 1,772 cycles |
| protocol model check, 3 clients, 2 lines, 2 data values (`make protocol-full`; reduced runs `make protocol`, in CI) | no invariant violation or deadlock | `make protocol-full`: unfinished, 27.4 million states without a violation after 2 hours on 2 threads (known issue); `make protocol`: races (153,269 states, 31 s CPU) and io (508,192 states, 131 s CPU) pass, 1 line only; the two-line run left CI, unfinished (dv/protocol/README.rst) |
| synthesis, pnr build (`make pnr-synth`, `make pnr-synth-sta`) | no negative slack | 147,191 cells; netlist-only setup slack +1079 ps at the slow corner; hold -52 ps before clock tree and repair |
| synthesis and timing, default build (`make synth`, hierarchical) | no negative slack | 1,181,992 cells, 424 macros; netlist-only setup slack +861 ps at the slow corner; hold -52 ps before clock tree and repair (timing run by hand on that netlist, syn/README.rst) |
| layout (`make pnr`, unit by unit) | routed, no DRC, no negative slack | csr unit (`make pnr-check PNR_UNIT=csr`): 8,374 cells routed, 0 DRC violations, 0 unrouted nets, setup slack +1164 ps (slow corner) and +1673 ps (fast), hold +52.9 ps and +1.1 ps; tagdir unit (`make pnr-check PNR_UNIT=tagdir`): 4,060 cells with 20 macros, 0 DRC violations, 0 unrouted nets, setup +698 ps and +1430 ps, hold +55.9 ps and +3.2 ps; other units not routed yet (known issue) |
| line and branch coverage (`make coverage`, all seven builds merged, in CI) | >= 90%, every cover point | not measured on today's RTL (known issue `coverage`); last: 97.2% lines, 97.2% branches, 12 of 15 cover points on the min, odd and pnr builds of older RTL |
| CI time (`.ci/run`, stage times printed at its end) | <= 200 CPU minutes; aim 30 minutes on eight cores | 303 CPU minutes and 69-72 minutes before `make coverage` replaced `make test`; since then not measured end to end (loaded machine; known issue `ci-time`) |
| whole-cache flush, CMO_CMD to DONE (`make test`: `cmo_all` idle, `cmo_all_traffic` under random traffic; one seed) | reported | min 1,335 / 4,650 cycles; odd 909 / 4,083; pnr 807 / 8,637; solo 120 / 183; crowd, default and max not run since walks go by row (known issue `cmo-walk-time`) |
| formal (`make formal`; `make formal-deep`) | proved | unbounded (k-induction): one MSHR per request and victim line (MSHRS 2 in `make formal`, 4 in `make formal-deep`), directory single writer; one bank by BMC to depth 18..28 with inclusion; completion within 22 cycles for acquires accepted by cycle 6 only, every acquire not proved (known issue); `make formal` 40 min 56 s wall, 17 min 26 s CPU on the machine at load average 40 |
| mutants (`make mutants`, in CI) | 30, at most 2 waived | 25 killed, 4 proved by eqy, 1 waived by reading (doc/coverage.rst) |

## Tools

Verilator 5.052, slang, Yosys with `read_slang`, rumur, SymbiYosys,
OpenROAD-flow-scripts on ASAP7, Icarus Verilog. No tool named in the
requirements has been replaced. rumur is installed from its Debian package
by `.ci/run`.
