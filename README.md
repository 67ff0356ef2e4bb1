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
| Power-fail debounce, freeze, drain, plain apply, summary record, `quiesce_done` | built, unit-tested; top-level campaign in progress |
| Replay with CRC and sequence checks, idempotent apply, zeroing of the free ring | built, unit-tested; top-level campaign in progress |
| APB4 registers, counters, error log, interrupt, C register header `sw/bza_awc_regs.h` | built, unit-tested |

## Running the checks

```
make ci          # lint, test and elab, as CI runs them
make lint        # Verilator -Wall and slang on both builds, format check
make test        # unit tests and the top-level suite under the simulator
make elab        # synthesis lint: no latch, loop, undriven or multiply driven net
make synth       # full-design synthesis at the ASAP7 slow corner, 425 MHz
make model       # Murphi protocol models (outside CI)
```

`.ci/run` installs what is missing and runs `make ci`. The tools used by each
step are listed in `tools/README.rst`.

## Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Single-entry commit rate | 1 per 64 cycles | 64.0 cycles per command | `make test` (`target_single`) |
| 32-entry commit rate | 1 per 160 cycles | 160.0 cycles per command | `make test` (`target_32`) |
| Last program completion to completion posted | 300 cycles | 129 cycles worst | `make test` (`target_latency`) |
| Same-range stream of 32-entry commands | reported only | 203 cycles per command | `make test` (`target_same_range`) |

The rates are measured on random non-overlapping ranges with program
latencies of 200 to 2,000 cycles, 100 cycles of DRAM latency and 25% random
AXI backpressure.

## Known issues

| Issue | Reason |
|---|---|
| Top-level tests `read_states_dense`, `random_gc` and `program_fail` fail against the reference model | the specification was relaxed for read ordering, GC visibility and release order; the model is being updated to the revised rules |
| The applied pointer can pass a RELEASE record whose releases have not all left the release port | RELEASE records are released by the journal writer, not the apply engine; a checkpoint taken at that moment followed by a power cut would leak those PPAs |
| `make synth` misses 425 MHz with ideal clocks (worst slack -318 ps) | the program-issue and shadow-map entry-state paths need pipelining |
| Power-cut campaign, `quiesce_done` target and top-level replay tests | not yet written |
| Coverage, formal and mutant targets | not yet in CI |
| Place and route | not run |
