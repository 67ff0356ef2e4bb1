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
| Host read translation with read locks, and a 4-entry retry buffer so that a read held by an apply lets later reads go ahead | built, tested |
| Power-fail debounce, freeze, drain, plain apply, summary record, `quiesce_done` | built, tested |
| Replay with CRC and sequence checks, idempotent apply, zeroing of the free ring | built, tested |
| Power-cut campaign of 2,000 cut points (warned, hard and during replay), half of the seeds with released PPAs granted again | built, passing |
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
make gls         # synthesized netlist in the simulator, and reset from unknown state (outside CI)
make pnr         # layout of every unit at both corners, and equivalence of the routed netlists (outside CI)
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
| Last program completion to completion posted | 300 cycles | 130 cycles worst | `make test` (`target_latency`) |
| `power_fail_n` to `quiesce_done`, 64 slots of 32 entries | 4,096 cycles | 2,175 cycles worst of five mixes | `make test` (`power_quiesce_bound`) |
| Same-range stream of 32-entry commands | reported only | 203 cycles per command | `make test` (`target_same_range`) |
| Read of a clear range while a read is stepped aside | 300 cycles (the specification's bound) | 142 cycles worst | `make test` (`read_step_aside`) |
| Power-cut campaign | 2,000 cut points, no mismatch | 2,000 cut points, no mismatch | `make test` (`power_cut_campaign`) |
| Worst setup slack, ideal clocks, ASAP7 slow corner, full size | 0 ps or more at 2,350 ps | +34.9 ps, 231,773 cells (layout estimate: met with 62 ps to spare) | `make synth` |
| Layouts with every net routed and no router DRC violation | every unit | 15 of 15 (0 unrouted nets, 0 violations) | `make pnr` |
| Worst setup slack over the layouts, WC corner | 0 ps or more at 2,350 ps | +147.2 ps (`bza_commit_seq`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, WC corner | 0 ps or more | +4.1 ps (`bza_intake`), total negative slack 0 | `make pnr` |
| Worst setup slack over the layouts, BC corner | 0 ps or more at 2,350 ps | +864.6 ps (`bza_prog_tracker`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, BC corner | 0 ps or more | +2.7 ps (`bza_journal_wr`), total negative slack 0 | `make pnr` |
| Routed netlists proved equal to their RTL | every layout | 15 of 15 | `make pnr` |
| Synthesized netlist in the top-level harness | one test passes | `smoke` and `random_mix` (seed 101) pass | `make gls` |
| Control outputs known after reset from unknown state | all | 17 of 17, in all 417 samples | `make gls` |
| Line and branch coverage of `rtl/` | 90% each | 96.9% lines, 97.5% branches | `make coverage` |
| Mutants killed | every mutant, at most two waived | 47 of 49 killed, 2 proved equivalent and waived | `make mutants` |
| Formal proofs at 4 slots and 8 shadow entries | all four properties | window exclusion, read-lock safety and free-list uniqueness proved unbounded; the quiesce bound proved from the power-loss controller's end condition, through replay, the memory port and the apply window, with the other drain links assumed (see the known issues); 17 tasks | `make formal` |

The rates are measured on random non-overlapping ranges with program
latencies of 200 to 2,000 cycles, 100 cycles of DRAM latency and 25% random
AXI backpressure. The synthesis figure moves by about 150 ps from run to run,
because the tool re-picks cells for any change of the source text.

The synthesized netlist passes `smoke` and `random_mix` (seed 101) in the
simulator with the platform's cell models, and it leaves reset from unknown
state with all 17 valid, ready, `quiesce_done`, `irq`, `pready` and `pslverr`
outputs known (`make gls`).

## Layout

`make pnr` lays out each unit of the block on its own, because the whole
design synthesizes to about 232,000 cells and one layout takes at most 40,000.
Every child of the top is synthesized, placed and routed under the stock
OpenROAD-flow-scripts flow from one config (`syn/config.mk`) and one SDC
(`syn/bza_awc.sdc`), and its routed netlist is then proved equal to its RTL
at the same size. The RAM macros are the platform's register files, as in
`make synth`. The run needs `FLOW_HOME` to point at the flow folder of
OpenROAD-flow-scripts, takes about 18 minutes on eight cores and runs outside
CI. `syn/units.mk` lists the units and the reduced sizes, which are set by
module parameters, so the shipped build keeps its full sizes:

* `bza_range_lock` is laid out with 32 slots (64 synthesize to about 47,800
  cells).
* `bza_shadow_map` is laid out with 256 rows (see the known issues).
* `bza_apply` is laid out around its forwarding history `bza_ap_history`,
  which is laid out first and placed in it as a block. Each is proved equal
  to its RTL, with the history compared at its pins inside `bza_apply`.

A layout passes when every net is routed with no router DRC violation, setup
and hold slack are not negative at the slow (WC) and fast (BC) corners at
2,350 ps with separate minimum and maximum delays on every port, and the
equivalence check proves the routed netlist. Paths between units are not
timed as one layout. Each unit's ports are budgeted a quarter of the period
outside the unit, as the SDC states. `syn/pnr_report.py` prints the table
below from the flow's reports. Slack is in ps. Total negative slack was 0,
unrouted nets 0 and router DRC violations 0 in every layout, and every routed
netlist was proved equivalent.

| Unit | Size | Cells | Macros | Area (um2) | Util. | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|---|
| `bza_ap_history` | full | 36,960 | 0 | 5,276 | 43.6% | +1110.0 | +57.4 | +1471.0 | +26.9 |
| `bza_shadow_map` | 256 rows | 38,580 | 12 | 8,600 | 30.6% | +468.6 | +75.1 | +1106.1 | +34.0 |
| `bza_apply` (history as a block) | full | 46,512 | 2 + block | 19,917 | 43.2% | +209.4 | +52.9 | +905.3 | +16.8 |
| `bza_range_lock` | 32 slots | 23,666 | 0 | 3,494 | 43.4% | +822.8 | +74.8 | +999.0 | +34.1 |
| `bza_prog_tracker` | full | 25,878 | 4 | 4,726 | 45.3% | +467.8 | +63.2 | +864.6 | +18.2 |
| `bza_journal_wr` | full | 29,438 | 8 | 5,544 | 49.2% | +193.2 | +34.8 | +914.5 | +2.7 |
| `bza_replay` | full | 18,962 | 2 | 3,081 | 44.8% | +469.9 | +19.9 | +1137.3 | +15.0 |
| `bza_l2p_read` | full | 18,956 | 2 | 3,059 | 46.5% | +185.5 | +48.4 | +1051.1 | +16.8 |
| `bza_csr` | full | 10,893 | 0 | 1,489 | 46.1% | +498.1 | +25.0 | +1136.6 | +19.0 |
| `bza_commit_seq` | full | 10,464 | 2 | 1,752 | 51.3% | +147.2 | +36.8 | +948.6 | +9.6 |
| `bza_axi_port` | full | 5,501 | 0 | 697 | 51.3% | +986.2 | +18.7 | +1082.0 | +20.2 |
| `bza_intake` | full | 2,092 | 0 | 272 | 46.7% | +726.5 | +4.1 | +989.7 | +19.8 |
| `bza_cpl_arb` | full | 1,401 | 0 | 190 | 50.8% | +981.1 | +15.2 | +1081.1 | +26.1 |
| `bza_rel_arb` | full | 1,165 | 0 | 151 | 54.8% | +1048.3 | +27.3 | +1112.0 | +32.3 |
| `bza_pwr_ctl` | full | 107 | 0 | 15 | 57.4% | +1354.4 | +57.7 | +1571.4 | +31.4 |

Cells are the placed standard cells without fill and tap cells, repair
buffers included, which is why `bza_apply` passes 40,000 after a synthesis of
32,521 cells. Area includes the macros and, for `bza_apply`, the history
block. All figures are from one run of `make pnr`.

## Release 1.0

This is release 1.0 of Bzura-AWC. Every feature above is built. For the
release these were run on the final RTL: `make ci` from a clean clone with an
empty `HOME` (lint, test, elab, coverage, mutants and formal), `make synth`,
`make gls` and `make pnr`. `make model` was run after the last change to the
protocol models and passed in every configuration. The figures above come
from those runs.

## Known issues

| Issue | Reason |
|---|---|
| The quiesce bound is not proved through every unit that acts after a power failure | the proof chain closes when replay was running at the take. In the normal mode it assumes that the commit sequencer, the journal writer, the apply engine's backlog and the L2P reader's read locks reach the power-loss controller's end condition within the budget of the architecture. The memory port, the apply window grant and the apply write data are proved links. Two attempts did not close the rest. The power tests measure 2,175 cycles worst at full size against 4,096 |
| `bza_shadow_map` does not route clean at its full 512 rows | best of three macro placements was 1,830 router DRC violations at the register-file pins; it is laid out at 256 rows, where it routes clean |
