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
make protocol           # rumur model check of the client protocol
```

`make synth` synthesizes and times the full default design; `make pnr` routes
the one-bank, 256 KiB, four-client build (the `pnr` row below) from the same
config and SDC.

Documents: `doc/interface.rst` (ports and registers, the specification to
verify from), `doc/architecture.rst`, `doc/design_review.rst`,
`doc/known_issues.rst`. Software sees the registers through
`include/pyl2_regs.h`.

## State

Written so far, not yet assembled in `pyl2_top` and not yet run end to end:
the shared package and unit interfaces, RAM wrappers with ASAP7 macro tiling,
the tag/directory and data arrays (SECDED, PLRU, AMO ALU), the client-side
fabric adapters, and the APB register block. The rumur protocol model is in
`dv/protocol`.

Not built yet: bank pipeline, MSHR unit, memory ports, DMA port (specified to
answer SLVERR to every burst until built), AMO flow, maintenance commands,
prefetcher and scrub. `doc/known_issues.rst` is the list.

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
SOURCE_BITS (1..6, default 4) are set by the defines `PYL2_ADDR_BITS` and
`PYL2_SOURCE_BITS`.

## Measured results

| figure | target | result |
|---|---|---|
| idle load hit, first beat after the accepted acquire | <= 12 cycles | not measured yet (`make test`) |
| uniform random hits, 8 clients | >= 96 B/cycle | not measured yet (`make test`) |
| streaming read misses, 8 clients, 64-cycle memory | >= 85% of the two ports | not measured yet (`make test`) |
| worst wait, min build, saturating random test | <= 2,000 cycles | not measured yet (`make test`) |
| worst wait, crowd build | reported | not measured yet (`make test`) |
| synthesis and timing, default build, 320 MHz ASAP7 | no negative slack | not run yet (`make synth`) |
| layout, pnr build | routed, no DRC, no negative slack | not run yet (`make pnr`) |
| line and branch coverage | >= 90% | not measured yet (`make coverage`) |
| formal proofs | proved | not run yet (`make formal`) |
| mutants | 30, at most 2 waived | not run yet (`make mutants`) |
| protocol model check | no invariant violation or deadlock | not recorded yet (`make protocol`) |

The synth, pnr, coverage, formal and mutants targets are not in the Makefile
yet.

## Tools

Verilator 5.052, slang, Yosys with `read_slang`, rumur, SymbiYosys,
OpenROAD-flow-scripts on ASAP7, Icarus Verilog. No tool named in the
requirements has been replaced. rumur is installed from its Debian package
by `.ci/run`.
