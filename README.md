# Bzura-AWC and Bzura-GC

This repository holds two blocks of an enterprise SSD controller's flash
translation layer. Bzura-AWC is at release 1.0.1. Bzura-GC, the drive's
garbage collector, is its first companion block, at release 1.0, and is
described in its own section below. The release notes are near the end.

Bzura-AWC is a power-fail-safe atomic write controller for one LBA shard of an
NVMe SSD's flash translation layer. It keeps 64 atomic writes of up to 32
mapping units in flight, programs their new PPAs into shadow entries, records
each finished command in a persistent journal, and only then changes the L2P
table, so an overlapping read or a power cut sees all of a command or none of
it. Host data never passes through the block. It moves mappings only.

The RTL is Verilog-2005 under `rtl/`, the testbenches are C++ harnesses under
`dv/`, and the documents are under `doc/`:

| Document | Contents |
|---|---|
| `doc/interface.rst` | Bzura-AWC's ports, record formats, ordering rules, registers (the specification) |
| `doc/microarchitecture.rst` | Bzura-AWC's units, their interfaces and pipelines |
| `doc/design_review.rst` | Bzura-AWC's review findings with their fixes and covering tests |
| `doc/verification.rst` | Bzura-AWC's testbench, cover points and the other checks |
| `doc/gc_interface.rst`, `doc/gc_microarchitecture.rst`, `doc/gc_design_review.rst`, `doc/gc_verification.rst` | the same for Bzura-GC |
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
make lint        # Verilator -Wall and slang on both builds of both blocks, format check
make test        # unit tests and the top-level suites of both blocks under the simulator
make elab        # synthesis lint of both blocks: no latch, loop, undriven or multiply driven net
make coverage    # line and branch coverage of both blocks under Verilator, 90% minimum,
                 # and the collector's cover points
make synth       # full-size synthesis of both blocks at the ASAP7 slow corner, 425 MHz
                 # (make synth-awc or make synth-gc for one block)
make model       # Murphi protocol models (outside CI)
make formal      # SymbiYosys proofs
make mutants     # the mutant table against its tests
make gls         # synthesized netlists of both blocks in the simulator, and reset from unknown state (outside CI)
make pnr         # layout of every unit of both blocks at both corners, and equivalence of the routed netlists (outside CI)
```

`.ci/run` installs what is missing and runs `make ci`, which took about 36
minutes on eight cores in its last run from a clean clone. Bzura-AWC's
power-cut campaign dominates `make test`. The tools used by each step are
listed in `tools/README.rst`.

## Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Single-entry commit rate | 1 per 64 cycles | 64.0 cycles per command | `make test` (`target_single`) |
| 32-entry commit rate | 1 per 160 cycles | 160.0 cycles per command | `make test` (`target_32`) |
| Last program completion to completion posted | 300 cycles | 130 cycles worst | `make test` (`target_latency`) |
| `power_fail_n` to `quiesce_done`, 64 slots of 32 entries | 4,096 cycles | 2,180 cycles worst of five mixes | `make test` (`power_quiesce_bound`) |
| Same-range stream of 32-entry commands | reported only | 181.4 cycles per command | `make test` (`target_same_range`) |
| Read of a clear range while a read is stepped aside | 300 cycles (the specification's bound) | 138 cycles worst | `make test` (`read_step_aside`) |
| Read of a clear range behind writes waiting for PPAs | 300 cycles (the specification's bound) | 163 cycles worst | `make test` (`read_behind_grant_wait`) |
| Power-cut campaign | 2,000 cut points, no mismatch | 2,000 cut points, no mismatch | `make test` (`power_cut_campaign`) |
| Worst setup slack, ideal clocks, ASAP7 slow corner, full size | 0 ps or more at 2,350 ps | +43.3 ps, 229,697 cells (layout estimate: met with 45 ps to spare) | `make synth` (`synth-awc`) |
| Layouts with every net routed and no router DRC violation | every unit | 15 of 15 (0 unrouted nets, 0 violations) | `make pnr` |
| Worst setup slack over the layouts, WC corner | 0 ps or more at 2,350 ps | +141.2 ps (`bza_l2p_read`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, WC corner | 0 ps or more | +4.1 ps (`bza_intake`), total negative slack 0 | `make pnr` |
| Worst setup slack over the layouts, BC corner | 0 ps or more at 2,350 ps | +889.9 ps (`bza_journal_wr`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, BC corner | 0 ps or more | +6.7 ps (`bza_commit_seq`), total negative slack 0 | `make pnr` |
| Routed netlists proved equal to their RTL | every layout | 15 of 15 | `make pnr` |
| Synthesized netlist in the top-level harness | one test passes | `smoke` and `random_mix` (seed 101) pass | `make gls` |
| Control outputs known after reset from unknown state | all | 17 of 17, in all 417 samples | `make gls` |
| Line and branch coverage of Bzura-AWC's RTL | 90% each | 96.9% lines, 97.1% branches | `make coverage` |
| Mutants killed | every mutant, at most two waived | 47 of 49 killed, 2 proved equivalent and waived (m15, m16) | `make mutants` |
| Formal proofs at 4 slots and 8 shadow entries | all four properties | window exclusion, read-lock safety and free-list uniqueness proved unbounded; the quiesce bound proved from the power-loss controller's end condition, through replay, the memory port, the apply window, the commit sequencer's summary offer and the L2P reader's lock release, with the journal writer and the apply engine's backlog assumed (see the known issues); 22 tasks | `make formal` |

The rates are measured on random non-overlapping ranges with program
latencies of 200 to 2,000 cycles, 100 cycles of DRAM latency and 25% random
AXI backpressure. The synthesis figure moves by about 150 ps from run to run,
because the tool re-picks cells for any change of the source text.

The synthesized netlist passes `smoke` and `random_mix` (seed 101) in the
simulator with the platform's cell models, and it leaves reset from unknown
state with all 17 valid, ready, `quiesce_done`, `irq`, `pready` and `pslverr`
outputs known (`make gls`).

## Layout

`make pnr` lays out each unit of both blocks on its own, because Bzura-AWC
synthesizes to about 230,000 cells and Bzura-GC to about 95,000, and one
layout takes at most 40,000. Every child of each top is synthesized from its
block's synthesis list, placed and routed under the stock
OpenROAD-flow-scripts flow from one config (`syn/config.mk`) and one SDC
(`syn/bza_awc.sdc`), and its routed netlist is then proved equal to its RTL
at the same size. The RAM macros are the platform's register files, as in
`make synth`. They are placed in columns by `syn/macro_columns.tcl`, each
column snapped to the M5 track grid so that no track runs along the macros'
pin edge, which otherwise left the collector's table and erase control with
over 2,000 router DRC violations each. The run needs `FLOW_HOME` to point at
the flow folder of OpenROAD-flow-scripts and runs outside CI. Its last run
took 44 minutes on four cores, two layouts at a time, while other work shared
the machine. `syn/units.mk` lists the units and the reduced sizes, which are
set by module parameters, so the shipped build keeps its full sizes:

* `bza_range_lock` is laid out with 32 slots (64 synthesize to about 47,800
  cells).
* `bza_shadow_map` is laid out with 256 rows (see the known issues).
* `bza_apply` is laid out around its forwarding history `bza_ap_history`,
  which is laid out first and placed in it as a block. Each is proved equal
  to its RTL, with the history compared at its pins inside `bza_apply`.
* Every collector unit is laid out at full size. `bza_gc_table` and
  `bza_gc_erase`, with 16 and 32 register files, get cores of 28% and 25%
  utilization so that their macro columns fit.

A layout passes when every net is routed with no router DRC violation, setup
and hold slack are not negative at the slow (WC) and fast (BC) corners at
2,350 ps with separate minimum and maximum delays on every port, and the
equivalence check proves the routed netlist. Paths between units are not
timed as one layout. Each unit's ports are budgeted a quarter of the period
outside the unit, as the SDC states. `syn/pnr_report.py` prints the tables
below from the flow's reports. Slack is in ps. Total negative slack was 0,
unrouted nets 0 and router DRC violations 0 in every layout, and every routed
netlist was proved equivalent.

Bzura-AWC:

| Unit | Size | Cells | Macros | Area (um2) | Util. | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|---|
| `bza_ap_history` | full | 36,960 | 0 | 5,276 | 43.6% | +1110.0 | +57.4 | +1471.0 | +26.9 |
| `bza_shadow_map` | 256 rows | 38,670 | 12 | 8,606 | 30.6% | +510.0 | +74.6 | +1058.9 | +32.4 |
| `bza_apply` (history as a block) | full | 46,512 | 2 + block | 19,917 | 43.2% | +209.4 | +52.9 | +905.3 | +16.8 |
| `bza_range_lock` | 32 slots | 23,666 | 0 | 3,494 | 43.4% | +822.8 | +74.8 | +999.0 | +34.1 |
| `bza_prog_tracker` | full | 26,385 | 7 | 5,502 | 44.8% | +563.0 | +58.1 | +906.3 | +19.9 |
| `bza_journal_wr` | full | 30,015 | 8 | 5,633 | 50.0% | +189.3 | +45.0 | +889.9 | +8.1 |
| `bza_replay` | full | 18,962 | 2 | 3,081 | 44.8% | +469.9 | +19.9 | +1137.3 | +15.0 |
| `bza_l2p_read` | full | 18,493 | 5 | 3,677 | 46.3% | +141.2 | +50.9 | +1048.3 | +15.3 |
| `bza_csr` | full | 10,893 | 0 | 1,489 | 46.1% | +498.1 | +25.0 | +1136.6 | +19.0 |
| `bza_commit_seq` | full | 10,252 | 2 | 1,749 | 51.2% | +145.7 | +38.4 | +929.4 | +6.7 |
| `bza_axi_port` | full | 5,501 | 0 | 697 | 51.3% | +986.2 | +18.7 | +1082.0 | +20.2 |
| `bza_intake` | full | 2,092 | 0 | 272 | 46.7% | +726.5 | +4.1 | +989.7 | +19.8 |
| `bza_cpl_arb` | full | 1,401 | 0 | 190 | 50.8% | +981.1 | +15.2 | +1081.1 | +26.1 |
| `bza_rel_arb` | full | 1,165 | 0 | 151 | 54.8% | +1048.3 | +27.3 | +1112.0 | +32.3 |
| `bza_pwr_ctl` | full | 107 | 0 | 14 | 57.4% | +1354.4 | +57.7 | +1571.4 | +31.4 |

Bzura-GC:

| Unit | Size | Cells | Macros | Area (um2) | Util. | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|---|
| `bza_gc_move` | full | 43,555 | 4 | 7,309 | 43.3% | +582.1 | +74.1 | +888.6 | +33.8 |
| `bza_gc_scan` | full | 26,413 | 0 | 3,868 | 43.9% | +397.1 | +45.6 | +1004.8 | +26.7 |
| `bza_gc_erase` | full | 24,559 | 32 | 12,019 | 28.6% | +92.9 | +23.1 | +919.2 | +13.7 |
| `bza_gc_csr` | full | 17,028 | 0 | 2,358 | 47.0% | +576.4 | +35.4 | +1188.2 | +24.2 |
| `bza_gc_table` | full | 14,286 | 16 | 6,536 | 30.6% | +189.5 | +61.8 | +823.2 | +26.5 |
| `bza_gc_axi_rd` | full | 1,484 | 0 | 181 | 51.7% | +1036.5 | +9.8 | +1107.0 | +22.9 |
| `bza_gc_select` | full | 1,079 | 0 | 136 | 48.0% | +1015.6 | +4.5 | +1391.3 | +22.5 |
| `bza_gc_flash` | full | 833 | 0 | 110 | 50.6% | +882.1 | +18.2 | +1033.8 | +28.5 |

Cells are the placed standard cells without fill and tap cells, repair
buffers included, which is why `bza_apply` and `bza_gc_move` pass 40,000
after syntheses of 32,521 and 38,770 cells. Area includes the macros and, for
`bza_apply`, the history block. All figures are from one run of `make pnr`.

## Bzura-GC

Bzura-GC is the garbage collector of the same drive. One instance works beside
the four Bzura-AWC instances, one per LBA shard. It keeps a signed valid count
and a state for each of 4,096 superblocks, picks the sealed superblock with
the fewest valid MUs as the victim, copies each valid MU to a new PPA and asks
the owning shard's Bzura-AWC to remap it conditionally, and erases the victim
only once no LPN can map into it again, even after a power cut and replay.
Like Bzura-AWC it moves PPAs and LPNs only. Its top is `rtl/bza_gc_top.v`, its
file lists are `rtl/bza_gc.f` and `rtl/bza_gc_syn.f`, and firmware sees it
through `sw/bza_gc_regs.h`.

```
  release lanes (4)     seal        free out      GC grant    flash cmd / cpl
        |                |             ^             |            ^    |
        v                v             |             v            |    v
 +-----------------------------+  +----------------+  +-----------------+
 | bza_gc_table                |<-| bza_gc_erase   |  | bza_gc_move     |  remap
 |  counts in 1,024 rows of 4, |  |  victims, wait |<-|  256 in-flight  |<-----> ports (4)
 |  one update pipeline        |<-|  queue, fence, |  |  entries, COPY, |
 +-----------------------------+  |  ERASE, free   |  |  retries        |
    |   ^ claim                   +----------------+  +-----------------+
    v   |                           |    ^   fence        ^       |
 +---------------+  victim          v    |                |       v
 | bza_gc_select |------------> +----------------+ valid  | +---------------+
 |  passes       |              | bza_gc_scan    |--------+ | bza_gc_flash  |
 +---------------+              |  LOAD_P2L,     |   MUs    |  LOAD_P2L,    |
                                |  summary, L2P  |          |  COPY, ERASE  |
                                +----------------+          +---------------+
                                        |
                                +----------------+
                                | bza_gc_axi_rd  |  AXI4 read master
                                +----------------+
   bza_gc_csr: APB4 registers, counters, error log, table access, power_fail_n debounce
```

### Features

| Feature | State |
|---|---|
| Valid-count table: 4,096 entries in a 1R1W RAM, reset sweep, one update per cycle with forwarding, round robin over four release FIFOs, seals and four clients, free count, count-limit errors | built, tested |
| Victim selection: passes at least every other read cycle, lowest count among SEALED, lowest index on a tie, VICTIM_MAX_VALID, claim through the pipeline, GC_LOW and GC_HIGH, FORCE | built, tested |
| Summary scanner: LOAD_P2L, four summary bursts and twelve L2P reads outstanding, count-only recount | built, tested |
| Mover: 256 in-flight entries, MAX_INFLIGHT, COPY with program-failure retries to COPY_RETRY, read failures, remaps on four shard ports, LANDED, DROPPED and ERROR, unknown tags | built, tested |
| Victim and erase control: two victims, LANDED and GC_SOURCE balance, SETTLE, rescans to RESCAN_LIMIT, STUCK, four-entry erase-wait queue with per-shard snapshots, floors, HEAD_SEQ, read fence, ERASE, BAD, 4,096-entry free FIFO | built, tested |
| AXI4 read master with 16 IDs, and one flash command stream with completion routing by tag class | built, tested |
| APB4 registers, counters, error log, table access with HOLD, interrupt, power-fail synchronizer, debounce and freeze, C register header | built, tested |
| Top-level testbench with its own reference model, shard, allocator, flash and DRAM models, and a power-cut campaign of 500 cut points | built, passing |
| A test with a real Bzura-AWC as shard 0 (`dv/gc_awc_tb`), with host reads behind writes that wait for PPAs | built, passing |
| Erase-safety protocol model in Murphi (`make model`) | built, passing; its variant without the HEAD_SEQ check fails as it must |

### Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Release intake, no selection pass | 1 per cycle | 1.02 per cycle | `make test` (`gc_targets`) |
| Release intake during a pass | 1 per 2 cycles | 0.50 per cycle | `make test` (`gc_targets`) |
| Selection pass over 4,096 superblocks, releases at 1 per 2 cycles | 2,100 cycles | 2,062 cycles | `make test` (`gc_targets`) |
| Scan of entries whose MU is no longer valid | 1 per 10 cycles | 9.08 cycles per entry | `make test` (`gc_targets`) |
| Relocation of valid MUs, 2,000-cycle copies, answers within 200 cycles | 1 per 16 cycles | 11.02 cycles per MU | `make test` (`gc_targets_move`) |
| ERASE after the three conditions hold (fence acknowledge) | 64 cycles | 2 cycles | `make test` (`gc_targets`) |
| Power-cut campaign | 500 cut points, no mismatch | 500 cut points, no mismatch | `make test` (`gc_cut_campaign`) |
| Top-level tests | all pass | 77 of 77, and 10 of 10 with a real Bzura-AWC as shard 0 | `make test` |
| Synthesized netlist in the top-level harness | one test passes | `gc_smoke` and `gc_random` (seed 1) pass | `make gls` |
| Control outputs known after reset from unknown state | all | 15 of 15, in all 2,417 samples | `make gls` |
| Line and branch coverage of the collector's RTL | 90% each, every plan cover point reached | 100.0% lines, 99.9% branches, 6 unreachable points excluded with reasons, 9 of 9 cover points | `make coverage` |
| Mutants killed | 30 rows, at most two waived | 28 of 30 killed, 2 proved equivalent and waived (m56, m60) | `make mutants` |
| Formal proofs at 8 superblocks, 8 in-flight entries, 2 active shards | table counts, erase rule, in-flight entries, freeze, progress | table counts, the erase rule, in-flight entries, the freeze, ERASE within 64 cycles of the fence acknowledge and the head's 59-cycle bound to its count read proved unbounded; 11 tasks | `make formal` |
| Worst setup slack, ideal clocks, ASAP7 slow corner, full size | 0 ps or more at 2,350 ps | +96.8 ps, total negative slack 0, 95,473 cells (layout estimate: met with 4 ps to spare) | `make synth` (`synth-gc`) |
| Layouts with every net routed and no router DRC violation | every unit | 8 of 8 at full size (0 unrouted nets, 0 violations) | `make pnr` |
| Worst setup slack over the layouts, WC corner | 0 ps or more at 2,350 ps | +92.9 ps (`bza_gc_erase`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, WC corner | 0 ps or more | +4.5 ps (`bza_gc_select`), total negative slack 0 | `make pnr` |
| Worst setup slack over the layouts, BC corner | 0 ps or more at 2,350 ps | +823.2 ps (`bza_gc_table`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, BC corner | 0 ps or more | +13.7 ps (`bza_gc_erase`), total negative slack 0 | `make pnr` |
| Routed netlists proved equal to their RTL | every layout | 8 of 8 | `make pnr` |
| Protocol models | every configuration passes | 23 of 23 configurations of both blocks' models as expected, in 11 minutes | `make model` |

The measurements use the DRAM model at 100 cycles of latency with 25% random
backpressure on AR and R. The synthesis figure moves by tens of picoseconds
from run to run, for the same reason as Bzura-AWC's.

## Release notes

### Bzura-GC 1.0

This is the first release of Bzura-GC, version 1.0. It contains the
collector's RTL (`rtl/bza_gc_*.v`, file lists `rtl/bza_gc.f` and
`rtl/bza_gc_syn.f`), its bound checkers, the register header
`sw/bza_gc_regs.h`, the specification, microarchitecture, design review and
verification plan in `doc/gc_*.rst`, the testbench with its reference model,
the test with a real Bzura-AWC, the erase-safety protocol model, the proofs,
the mutants and the layout settings that it shares with Bzura-AWC. Every
feature in the collector's table is built.

For the release these were run on the final RTL: `make ci` from a clean
clone with an empty `HOME` (lint, test, elab, coverage, mutants and formal,
which passed in 36 minutes), `make synth`, `make pnr`, `make gls` and `make
model`. The collector's figures above come from those runs. Its open points
are in the known issues.

The specification gained three rules while the collector was brought to
sign-off: the order in which two victims waiting for an erase-wait entry are
erased is free, an ERASE completion taken after a power failure leaves its
erase-wait entry in place, and firmware's rebuild of the table after a cut
is given step by step.

### Bzura-AWC 1.0.1

This release fixes a hold of host reads. The program tracker's job queue held
two jobs and the L2P reader's prefetch queue four, so a write waiting for its
PPAs, or a prefetch waiting for an overlapping apply, could fill its queue,
stop the intake and hold the reads behind it, which the specification does
not allow. Under the collector, with no free superblock, such a read waited
for an erase that waited at the read fence for that read, and the drive hung.
Both queues now hold one entry per slot, in three register-file macros each.
`read_behind_grant_wait` and the collector's `gc_awc_read_starve` cover the
case. The ports, registers and record formats are unchanged. All of Bzura-AWC's
figures above were measured again on this RTL by the runs listed for
Bzura-GC 1.0.

Since 1.0, the L2P reader also keeps one register where it had two equal
ones, and the commit sequencer has size parameters for its proofs.

### Bzura-AWC 1.0

This is release 1.0 of Bzura-AWC. Every feature above is built. For the
release these were run on the final RTL: `make ci` from a clean clone with an
empty `HOME` (lint, test, elab, coverage, mutants and formal), `make synth`,
`make gls` and `make pnr`. `make model` was run after the last change to the
protocol models and passed in every configuration. The figures above have
since been replaced by those measured for 1.0.1.

## Known issues

| Issue | Reason |
|---|---|
| Bzura-AWC: the quiesce bound is not proved through the journal writer and the apply engine | the proof chain closes when replay was running at the take. In the normal mode the commit sequencer's summary offer and the L2P reader's lock release are now proved links, but the journal writer's link (build, write and retire every accepted record) and the apply engine's backlog with its cycles per record are still assumed. At reduced sizes, bounded model checking of the journal writer reached step 50 without a counterexample and k-induction failed at its first step. The apply engine's link has no harness. This was the last attempt. The power tests measure 2,180 cycles worst at full size against 4,096 |
| Bzura-AWC: `cpl_ready` can hold `quiesce_done` | a host read takes its read lock's beat buffer only after the host has taken the previous read's beats, and the specification sets no bound on `cpl_ready` after the freeze, so a host that stops taking completions holds a read lock, the overlapping apply and `quiesce_done`. The lock-release proof assumes that a beat is taken within 3 cycles |
| Bzura-AWC: a second power failure right after replay | the summary-offer proof assumes that replay leaves the ring within its normal limit. A second power failure after replay and before firmware moves the head is not covered |
| Bzura-AWC: `bza_shadow_map` does not route clean at its full 512 rows | best of three macro placements was 1,830 router DRC violations at the register-file pins; it is laid out at 256 rows, where it routes clean |
| Bzura-GC: proof limits | the erase proof rules out a push into a full free FIFO, so FREE_FIFO_FULL is not proved, and the mover proof assumes that a completion or answer with a tag in use answers that entry's own command, so a stray answer that names a live entry is not covered. The head's bound holds while the table takes each request of the erase control within 2 cycles, which is not proved |
| Bzura-GC: thin synthesis margin | the layout estimate meets the clock with 4 ps to spare (scanner LPN to L2P address), and the ideal-clock slack moved between +9.8 ps and +96.8 ps over the last runs, so a small change can make it fail |
| Bzura-GC: limits of the test with a real Bzura-AWC | shards 1 to 3 are idle, collector destinations come only from superblocks not used before in the run, and it has no power cut, no collector reset and no injected AXI or flash failures |
| Bzura-GC: 12 checker cover properties outside the plan are not reached | `make coverage` lists them (for example four error-log races of the CSR block and a negative count at a finish) but does not require them, and one reachable branch of the erase slot's settle timer is not hit |
| Bzura-GC: unreachable frozen-completion code in the erase-wait head | the flash port drops ERASE completions after a power failure is taken, so the head's own handling of a frozen completion can never run. The coverage exclusions list it, and mutant m56, which sits in it, is waived as equivalent |
