# Bzura-AWC

Bzura-AWC is a power-fail-safe atomic write controller for one LBA shard of an
NVMe SSD's flash translation layer. It keeps 64 atomic writes of up to 32
mapping units in flight, programs their new PPAs into shadow entries, records
each finished command in a persistent journal, and only then changes the L2P
table, so an overlapping read or a power cut sees all of a command or none of
it. Host data never passes through the block. It moves mappings only.

The RTL is Verilog-2005 under `rtl/`, the testbench is a C++ harness under
`dv/`, and the documents are under `doc/`:

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, record formats, ordering rules, registers (the specification) |
| `doc/microarchitecture.rst` | units, their interfaces and pipelines |
| `doc/design_review.rst` | review findings with their fixes and covering tests |
| `doc/verification.rst` | testbench, cover points and the other checks |
| `tools/README.rst` | which tool runs each step, and their versions |

## Block diagram

```
            descriptors            completions        releases     GC port
                 |                      ^                 ^          |  ^
                 v                      |                 |          v  |
   +------------------------+    +------------+    +------------+  +---------------+
   | bza_intake             |--->| bza_cpl_arb|    | bza_rel_arb|  | bza_commit_seq|
   |  checks, slots, rows   |    +------------+    +------------+  |  sequence no. |
   +------------------------+          ^                 ^    ^    |  ring space   |
     |        |         |              |                 |    |    +---------------+
     v        v         v              |                 |    |           |
 +--------+ +---------+ +------------+ |  +------------+ |    |    +---------------+
 | bza_   | | bza_    | | bza_l2p_   |-+  | bza_apply  |-+    +----| bza_journal_wr|
 | range_ | | prog_   | | read       |    |  L2P write |           |  CRC-32C,     |
 | lock   | | tracker | | prefetch,  |    |  history   |<----------|  durability   |
 +--------+ +---------+ | host reads |    +------------+           +---------------+
     ^          |  ^    +------------+          |                        |
     |          v  |          |                 |       +-----------+    |
     |   program req/cpl      |                 |       | bza_replay|    |
     |                        v                 v       +-----------+    v
     |                  +-------------------------------------------------------+
     +----------------- |           bza_axi_port (AXI4 master, 128 bit)          |
      (lock requests    +-------------------------------------------------------+
       from reader and              L2P table in DRAM, journal ring in the
       apply engine)                persistent buffer
   bza_shadow_map: 512 rows x 4 lanes of new and old PPAs
   bza_pwr_ctl: power_fail_n synchronizer, debounce, quiesce    bza_csr: APB4
```

## Features

| Feature | State |
|---|---|
| Descriptor checks, 64 slots, 2,048 shadow entries in rows of four | built, tested |
| Range lock with two-stage overlap compare, dependency matrix, read locks, apply window | built, tested |
| Program issue, out-of-order completion counting, failure reissue, retire queue, abort | built, tested |
| COMMIT, GC and RELEASE journal records with CRC-32C, durable tail, completion at durability | built, tested |
| L2P apply with forwarding history, stale re-read, GC conditional remap, releases | built, tested |
| Host read translation with read locks | built, tested |
| Power-fail debounce, freeze, drain, plain apply, summary record, `quiesce_done` | built, tested |
| Replay with CRC and sequence checks, idempotent apply, zeroing of the free ring | built, tested |
| Power-cut campaign of 2,000 cut points (warned, hard and during replay) | built, passing |
| APB4 registers, counters, error log, interrupt, C register header `sw/bza_awc_regs.h` | built, tested |

## Running the checks

```
make ci          # lint, test, elab, coverage, mutants and formal, as CI runs them
make lint        # Verilator -Wall and slang on both builds, format check
make test        # unit tests and the top-level suite under the simulator
make elab        # synthesis lint: no latch, loop, undriven or multiply driven net
make coverage    # line and branch coverage under Verilator, 90% minimum
make synth       # full-design synthesis at the ASAP7 slow corner, 425 MHz
make model       # Murphi protocol models (outside CI)
make formal      # SymbiYosys proofs
make mutants     # the mutant table against its tests
```

`.ci/run` installs what is missing and runs `make ci`. The power-cut
campaign dominates `make test`, which takes about ten minutes on eight
cores. The tools used by each
step are listed in `tools/README.rst`.

## Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Single-entry commit rate | 1 per 64 cycles | 64.0 cycles per command | `make test` (`target_single`) |
| 32-entry commit rate | 1 per 160 cycles | 160.0 cycles per command | `make test` (`target_32`) |
| Last program completion to completion posted | 300 cycles | 129 cycles worst | `make test` (`target_latency`) |
| `power_fail_n` to `quiesce_done`, 64 slots of 32 entries | 4,096 cycles | 2,175 cycles worst of five mixes | `make test` (`power_quiesce_bound`) |
| Same-range stream of 32-entry commands | reported only | 203 cycles per command | `make test` (`target_same_range`) |
| Power-cut campaign | 2,000 cut points, no mismatch | 2,000 cut points, no mismatch | `make test` (`power_cut_campaign`) |
| Worst setup slack, ideal clocks, ASAP7 slow corner | 0 ps or more at 2,350 ps | +195.8 ps, 229,298 cells | `make synth` |
| Line and branch coverage of `rtl/` | 90% each | 97.0% lines, 97.4% branches | `make coverage` |
| Mutants killed | every mutant, at most two waived | 39 of 41 killed, 2 proved equivalent and waived | `make mutants` |
| Formal proofs at 4 slots and 8 shadow entries | all four properties | all proved unbounded (k-induction or PDR) | `make formal` |

The rates are measured on random non-overlapping ranges with program
latencies of 200 to 2,000 cycles, 100 cycles of DRAM latency and 25% random
AXI backpressure. The synthesis figure moves by about 150 ps from run to run,
because the tool re-picks cells for any change of the source text.

## Known issues

| Issue | Reason |
|---|---|
| No test reuses a released PPA after the head has passed its record (review case R-1) | the flash model never grants a PPA twice; the rule is in the release port's contract |
| No top-level test holds back a prefetch while its slot aborts (review case R-8) | the case is covered by the protocol model and the rollback's wait for prefetch completion, not by a directed test |
| A host read waiting for an apply holds the reads behind it | reads are translated in order; the apply backlog limit bounds the wait |
| Place and route, gate-level simulation and equivalence of the netlist | not run; they belong to a release, not to each landing |
