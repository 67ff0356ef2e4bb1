# Bzura-AWC, Bzura-GC and Bzura-RR

This repository holds three blocks of an enterprise SSD controller. Bzura-AWC,
the flash translation layer's atomic write controller, is at release 1.0.3.
Bzura-GC, the drive's garbage collector, is its first companion block, at
release 1.0.2, and Bzura-RR, the NAND read-retry and soft-decoding path with
its LDPC decoder, is the second, at release 1.0.1. Each companion block is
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
| `doc/rr_interface.rst`, `doc/rr_microarchitecture.rst`, `doc/rr_design_review.rst`, `doc/rr_verification.rst` | the same for Bzura-RR |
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
make lint        # Verilator -Wall and slang on both builds of the three blocks, format check
make test        # unit tests, the top-level suites of the three blocks and the system test
                 # under the simulator
make elab        # synthesis lint of the three blocks: no latch, loop, undriven or multiply driven net
make coverage    # line and branch coverage of the three blocks under Verilator, 90% minimum,
                 # and the cover points of the collector and Bzura-RR
make synth       # full-size synthesis of the three blocks at the ASAP7 slow corner, 425 MHz
                 # (make synth-awc, synth-gc or synth-rr for one block)
make model       # Murphi protocol models (outside CI)
make formal      # SymbiYosys proofs
make mutants     # the mutant table against its tests
make system-long # the four-shard system test's long list, 72 power cuts and busy collector resets (outside CI)
make test-rr-long # Bzura-RR's correction runs over 2,000 codewords each (outside CI)
make gls         # synthesized netlists of the three blocks in the simulator, and reset from unknown state (outside CI)
make pnr         # layout of the units of the three blocks at both corners, and equivalence of the routed netlists (outside CI)
```

`.ci/run` installs what is missing and runs `make ci`, which took 46
minutes (2,754 s) on eight cores in its last run from a clean clone with an
empty `HOME`, with the proofs done after 1,620 s. Lint, elaboration,
the proofs and the mutants run alongside the tests and coverage. The unit tests
and the mutants' tests build with the simulator of `make test`, which took the
whole mutant table from 2,632 s to 708 s with four jobs, and each mutant's
copy and build are deleted once its result is written. Bzura-AWC's power-cut campaign
and the four-shard system test take most of `make test`. The tools used by each step are
listed in `tools/README.rst`.

## Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Single-entry commit rate | 1 per 64 cycles | 64.0 cycles per command | `make test` (`target_single`) |
| 32-entry commit rate | 1 per 160 cycles | 160.0 cycles per command | `make test` (`target_32`) |
| Last program completion to completion posted | 300 cycles | 130 cycles worst | `make test` (`target_latency`) |
| `power_fail_n` to `quiesce_done`, 64 slots of 32 entries | 4,096 cycles | 2,180 cycles worst of five mixes | `make test` (`power_quiesce_bound`) |
| Same, with 16 chained GC records held by APPLY_PAUSE and DEBOUNCE 255 | 4,096 cycles | 3,828 cycles (3,600 at DEBOUNCE 32) | `make test` (`power_quiesce_take`) |
| Take edge to `quiesce_done`, memory at the specification's limits | 4,096 cycles (the specification's bound) | 3,965 cycles worst, DEBOUNCE 255 and 32 | `make test` (`power_quiesce_take`) |
| Same-range stream of 32-entry commands | reported only | 182.6 cycles per command | `make test` (`target_same_range`) |
| Read of a clear range while a read is stepped aside | 300 cycles (the specification's bound) | 138 cycles worst | `make test` (`read_step_aside`) |
| Read of a clear range behind writes waiting for PPAs | 300 cycles (the specification's bound) | 163 cycles worst | `make test` (`read_behind_grant_wait`) |
| Read of a clear range with 64 writes claimed | 300 cycles (the specification's bound) | 204 cycles worst of 163 reads | `make test` (`ports_intake_stream`) |
| Power-cut campaign | 2,000 cut points, no mismatch | 2,000 cut points, no mismatch | `make test` (`power_cut_campaign`) |
| Worst setup slack, ideal clocks, ASAP7 slow corner, full size | 0 ps or more at 2,350 ps, 50 ps uncertainty | +18.3 ps, 230,467 cells (layout estimate: met with 47 ps to spare) | `make synth` (`synth-awc`) |
| Layouts with every net routed and no router DRC violation | every unit | 15 of 15 (0 unrouted nets, 0 violations) | `make pnr` |
| Worst setup slack over the layouts, WC corner | 0 ps or more at 2,350 ps, 50 ps uncertainty | +52.2 ps (`bza_l2p_read`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, WC corner | 0 ps or more, 20 ps uncertainty | +6.8 ps (`bza_rel_arb`), total negative slack 0 | `make pnr` |
| Worst setup slack over the layouts, BC corner | 0 ps or more at 2,350 ps, 50 ps uncertainty | +784.7 ps (`bza_apply`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, BC corner | 0 ps or more, 20 ps uncertainty | +9.9 ps (`bza_axi_port`), total negative slack 0 | `make pnr` |
| Routed netlists proved equal to their RTL | every layout | 15 of 15 | `make pnr` |
| Synthesized netlist in the top-level harness | one test passes | `smoke` and `random_mix` (seed 101) pass | `make gls` |
| Control outputs known after reset from unknown state | all | 17 of 17, in all 417 samples | `make gls` |
| Line and branch coverage of Bzura-AWC's RTL | 90% each | 98.0% lines (2,736 of 2,792), 97.5% branches (2,117 of 2,172) | `make coverage` |
| Mutants killed | every mutant, at most two waived | 47 of 49 killed, 2 proved equivalent and waived (m15, m16) | `make mutants` |
| Formal proofs at 4 slots and 8 shadow entries | all four properties | window exclusion, read-lock safety and free-list uniqueness proved unbounded; the quiesce bound, counted from the take edge, proved from the power-loss controller's end condition, through replay, the memory port, the apply window, the commit sequencer's summary offer and the L2P reader's lock release, with the journal writer and the apply engine's backlog assumed (see the known issues), and the summary offer also after a replay that stops anywhere in the ring; 23 tasks | `make formal` |

The rates are measured on random non-overlapping ranges with program
latencies of 200 to 2,000 cycles, 100 cycles of DRAM latency and 25% random
AXI backpressure. The synthesis figure moves by about 150 ps from run to run,
because the tool re-picks cells for any change of the source text.

The synthesized netlist of release 1.0.3 passes `smoke` and `random_mix`
(seed 101) in the simulator with the platform's cell models, and it leaves
reset from unknown state with all 17 valid, ready, `quiesce_done`, `irq`,
`pready` and `pslverr` outputs known (`make gls`).

## Layout

`make pnr` lays out each unit of the three blocks on its own, because
Bzura-AWC synthesizes to about 230,000 cells, Bzura-GC to about 95,000 and
Bzura-RR to about 128,000, and one layout takes at most 40,000. Every child
of each top is synthesized from its block's synthesis list, placed and
routed under the stock OpenROAD-flow-scripts flow from one config
(`syn/config.mk`) and one SDC (`syn/bza.sdc`), and its routed netlist is then
proved equal to its RTL at the same size. The RAM macros are the platform's
register files and, in Bzura-RR's sense buffer, its one-port 256x256 macro,
as in `make synth`. They are placed in columns by `syn/macro_columns.tcl`,
each column snapped to the M5 track grid so that no track runs along the
macros' pin edge, which otherwise left the collector's table and erase
control with over 2,000 router DRC violations each. The run needs `FLOW_HOME` to point at
the flow folder of OpenROAD-flow-scripts and runs outside CI.
`syn/units.mk` lists the units and the reduced sizes, which are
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
* Every Bzura-RR unit is laid out at full size. The decoder `bza_rr_ldpc`
  has no size parameter and synthesizes to about 57,000 cells, so it is laid
  out around its check-node lane `bza_rr_ldpc_lane`, which is laid out first
  and placed in it 64 times as a block. The decoder's 53 register files
  stand in columns on both sides of the logic, facing it, because with every
  column on the left the router stopped with 6,774 violations on M6 over the
  columns. `bza_rr_sense` gets a core of 35% utilization so that its 16
  one-port macros, 84 um high, stand four to a column.

A layout passes when every net is routed with no router DRC violation, setup
and hold slack are not negative at the slow (WC) and fast (BC) corners at
2,350 ps, and the equivalence check proves the routed netlist. The SDC
(`syn/bza.sdc`) gives every port separate minimum and maximum delays. Inputs
arrive 590 ps after the edge at the latest and 50 ps at the earliest, and
outputs are due 590 ps before the next edge and must hold for 50 ps after the
edge, which is what every input assumes of its driver. The clock has 50 ps of
setup and 20 ps of hold uncertainty for jitter and for the variation between
the clock trees of units laid out apart. `rst_n` is timed like a data input,
between 200 ps and 300 ps after the edge, so the recovery and removal checks
of every register with an asynchronous reset are part of the setup and hold
figures below. `syn/pnr_report.py` prints the tables below from the flow's reports.
Slack is in ps. Total negative slack was 0, unrouted nets 0 and router DRC
violations 0 in every layout, and every routed netlist was proved equivalent.

Paths between units are not timed as one layout. When you integrate a block,
you still time these at chip level:

* the path from your reset synchronizer flop on `clk` to `rst_n`, which must
  change between 200 ps and 300 ps after the edge at the clock root, so that
  every register leaves reset on the same edge;
* the paths between the units and to the block's neighbours, against the
  port budgets above;
* the skew between the clock trees of the units and of the neighbours,
  beyond the 50 ps and 20 ps of uncertainty;
* `power_fail_n`, which is asynchronous and enters a two-flop synchronizer,
  so its path is cut.

Bzura-AWC:

| Unit | Size | Cells | Macros | Area (um2) | Util. | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|---|
| `bza_ap_history` | full | 43,995 | 0 | 5,881 | 48.6% | +1047.1 | +53.1 | +1408.8 | +14.7 |
| `bza_shadow_map` | 256 rows | 40,095 | 12 | 8,725 | 31.0% | +488.4 | +55.1 | +949.8 | +14.3 |
| `bza_apply` (history as a block) | full | 51,111 | 2 + block | 20,236 | 43.9% | +91.5 | +45.4 | +784.7 | +13.3 |
| `bza_range_lock` | 32 slots | 23,845 | 0 | 3,514 | 43.4% | +806.0 | +56.9 | +967.6 | +15.5 |
| `bza_prog_tracker` | full | 28,977 | 7 | 5,736 | 46.7% | +495.1 | +44.7 | +879.9 | +13.8 |
| `bza_journal_wr` | full | 33,567 | 8 | 6,022 | 52.9% | +169.2 | +26.8 | +812.9 | +13.7 |
| `bza_replay` | full | 20,868 | 2 | 3,215 | 47.5% | +377.0 | +55.1 | +1070.3 | +11.7 |
| `bza_l2p_read` | full | 20,905 | 5 | 3,905 | 48.8% | +52.2 | +40.6 | +921.9 | +13.6 |
| `bza_csr` | full | 11,192 | 0 | 1,537 | 47.6% | +399.1 | +45.4 | +1058.8 | +13.8 |
| `bza_commit_seq` | full | 11,421 | 2 | 1,816 | 52.8% | +219.2 | +34.9 | +867.1 | +12.3 |
| `bza_axi_port` | full | 5,962 | 0 | 736 | 53.4% | +921.4 | +21.1 | +1022.1 | +9.9 |
| `bza_intake` | full | 2,247 | 0 | 292 | 47.8% | +493.6 | +12.5 | +818.9 | +12.9 |
| `bza_cpl_arb` | full | 1,578 | 0 | 203 | 54.3% | +935.9 | +10.8 | +1032.9 | +13.2 |
| `bza_rel_arb` | full | 1,230 | 0 | 159 | 54.2% | +992.6 | +6.8 | +1060.1 | +13.3 |
| `bza_pwr_ctl` | full | 113 | 0 | 15 | 55.6% | +1302.0 | +37.8 | +1520.0 | +10.0 |

Bzura-GC:

| Unit | Size | Cells | Macros | Area (um2) | Util. | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|---|
| `bza_gc_move` | full | 44,818 | 4 | 7,418 | 43.9% | +457.5 | +54.5 | +795.9 | +13.8 |
| `bza_gc_scan` | full | 27,306 | 0 | 3,968 | 44.6% | +447.5 | +53.2 | +934.9 | +13.1 |
| `bza_gc_erase` | full | 23,143 | 32 | 11,911 | 28.3% | +61.0 | +27.6 | +886.0 | +4.6 |
| `bza_gc_csr` | full | 17,225 | 0 | 2,378 | 47.7% | +534.0 | +42.2 | +1159.4 | +13.4 |
| `bza_gc_table` | full | 15,752 | 16 | 6,679 | 31.3% | +72.2 | +54.5 | +709.7 | +13.2 |
| `bza_gc_axi_rd` | full | 1,628 | 0 | 192 | 55.1% | +985.8 | +12.9 | +1055.4 | +13.7 |
| `bza_gc_select` | full | 1,134 | 0 | 141 | 49.8% | +933.1 | +10.8 | +1321.2 | +16.3 |
| `bza_gc_flash` | full | 929 | 0 | 117 | 52.7% | +842.4 | +16.2 | +986.7 | +12.9 |

Bzura-RR:

| Unit | Size | Cells | Macros | Area (um2) | Util. | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|---|
| `bza_rr_ldpc_lane` | full | 811 | 0 | 105 | 48.4% | +857.3 | +16.5 | +990.2 | +17.3 |
| `bza_rr_ldpc` (64 lanes as blocks) | full | 64,923 | 53 + 64 blocks | 44,426 | 28.0% | +187.2 | +25.2 | +1044.5 | +0.1 |
| `bza_rr_sense` | full | 38,361 | 16 | 49,768 | 36.6% | +114.9 | +49.5 | +759.4 | +11.9 |
| `bza_rr_csr` | full | 19,906 | 0 | 2,808 | 44.1% | +538.1 | +62.4 | +835.5 | +21.9 |
| `bza_rr_job` | full | 11,682 | 0 | 1,627 | 45.1% | +645.3 | +45.8 | +891.4 | +20.5 |
| `bza_rr_load` | full | 9,230 | 0 | 1,098 | 48.0% | +1012.0 | +34.0 | +1068.8 | +15.1 |
| `bza_rr_out` | full | 7,171 | 2 | 1,529 | 46.4% | +866.5 | +41.3 | +1001.3 | +10.9 |
| `bza_rr_seq` | full | 6,329 | 0 | 857 | 44.6% | +755.0 | +29.4 | +1048.2 | +14.4 |
| `bza_rr_hist` | full | 5,693 | 0 | 902 | 43.6% | +421.0 | +67.3 | +774.5 | +30.5 |

Cells are the placed standard cells without fill and tap cells, repair
buffers included, which is why `bza_ap_history`, `bza_shadow_map`,
`bza_apply`, `bza_gc_move` and `bza_rr_ldpc` pass 40,000. Most of those buffers delay the units' inputs
for hold, because a unit laid out alone gets its inputs 50 ps after the edge
at its port while its registers see the clock a whole tree later, and
`bza_rr_ldpc` also buffers the long wires between its register files and
lanes. Area includes the macros and, for `bza_apply` and `bza_rr_ldpc`, the
blocks. The hold slack in the tables is what is left after the 20 ps of hold
uncertainty.

Every row comes from the layouts of this release, all on the final RTL and
constraints. `make pnr` ran the 32 units four at a time on two cores each
while the CI checks shared the machine, and `bza_apply` and `bza_rr_ldpc`
ran beside it with their blocks copied from that run,
because the layout of a unit that waits for a block is started last. The
layouts took about 50 minutes. `bza_apply` was laid out a second time after
it was given the larger hold-repair budget, and `bza_rr_ldpc` a third time
with a hold margin of 30 ps, after its second layout ended 20.4 ps short of
hold at one register-file pin at the fast corner. The constraints and
settings of the final commit are those of every row.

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
| A system test of four Bzura-AWC shards under the collector (`dv/sys_tb`): superblocks reused for host writes and destinations, program, copy and erase failures, power cuts with replay and table rebuild, and a reset of the collector alone | built, passing |
| Erase-safety protocol model in Murphi (`make model`) | built, passing; its variant without the HEAD_SEQ check fails as it must |

### Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Release intake, no selection pass | 1 per cycle | 1.02 per cycle | `make test` (`gc_targets`) |
| Release intake during a pass | 1 per 2 cycles | 0.50 per cycle | `make test` (`gc_targets`) |
| Selection pass over 4,096 superblocks, releases at 1 per 2 cycles | 2,100 cycles | 2,062 cycles | `make test` (`gc_targets`) |
| Scan of entries whose MU is no longer valid | 1 per 10 cycles | 9.08 cycles per entry | `make test` (`gc_targets`) |
| Relocation of valid MUs, 2,000-cycle copies, answers within 200 cycles | 1 per 16 cycles | 10.98 cycles per MU | `make test` (`gc_targets_move`) |
| ERASE after the three conditions hold (fence acknowledge) | 64 cycles | 2 cycles | `make test` (`gc_targets`) |
| Power-cut campaign | 500 cut points, no mismatch | 500 cut points, no mismatch | `make test` (`gc_cut_campaign`) |
| Top-level tests | all pass | 92 of 92, and 10 of 10 with a real Bzura-AWC as shard 0 | `make test` |
| System test, four Bzura-AWC shards under the collector | at least 50 power cuts, no mismatch, every run collects | 58 cuts and 20 collector resets in 13 runs, no mismatch, each reset with flash commands and remaps outstanding; 417 superblocks erased and freed, 340 opened again for host writes or destinations | `make test` (`sys_cuts`, `dv/sys_tb`) |
| Longer system test | more cuts than `make test`, no mismatch | 72 cuts and 18 collector resets in 6 runs, no mismatch; the seventh run, `sys_cuts 21`, fails on the known issue of a busy collector's reset while a shard holds a remap | the long list of `make system-long`, run by `dv/sys_tb/run.sh` |
| Synthesized netlist in the top-level harness | one test passes | `gc_smoke` and `gc_random` (seed 1) pass | `make gls` |
| Control outputs known after reset from unknown state | all | 15 of 15, in all 2,417 samples | `make gls` |
| Line and branch coverage of the collector's RTL | 90% each, every plan cover point reached | 100.0% lines, 99.9% branches, 5 unreachable points excluded with reasons, 9 of 9 cover points | `make coverage` |
| Mutants killed | 30 rows, at most two waived | 29 of 30 killed, 1 proved equivalent and waived (m60) | `make mutants` |
| Formal proofs at 8 superblocks, 8 in-flight entries, 2 active shards | table counts, erase rule, in-flight entries, freeze, progress | table counts, the erase rule, in-flight entries, the freeze, ERASE within 64 cycles of the fence acknowledge, FREE_FIFO_FULL drops and their log entries, the table taking each erase-control request within 23 waiting cycles, the head's bound to its count read (59 cycles with a nearly idle table, 227 under any load), and the mover's verdict on strays taken at their arrival, also for a completion while its COPY waits in the flash port, proved unbounded; 19 tasks | `make formal` |
| Worst setup slack, ideal clocks, ASAP7 slow corner, full size | 0 ps or more at 2,350 ps, 50 ps uncertainty | +4.1 ps, total negative slack 0, 97,205 cells (layout estimate: met with 26 ps to spare) | `make synth` (`synth-gc`) |
| Layouts with every net routed and no router DRC violation | every unit | 8 of 8 at full size (0 unrouted nets, 0 violations) | `make pnr` |
| Worst setup slack over the layouts, WC corner | 0 ps or more at 2,350 ps, 50 ps uncertainty | +61.0 ps (`bza_gc_erase`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, WC corner | 0 ps or more, 20 ps uncertainty | +10.8 ps (`bza_gc_select`), total negative slack 0 | `make pnr` |
| Worst setup slack over the layouts, BC corner | 0 ps or more at 2,350 ps, 50 ps uncertainty | +709.7 ps (`bza_gc_table`), total negative slack 0 | `make pnr` |
| Worst hold slack over the layouts, BC corner | 0 ps or more, 20 ps uncertainty | +4.6 ps (`bza_gc_erase`), total negative slack 0 | `make pnr` |
| Routed netlists proved equal to their RTL | every layout | 8 of 8 | `make pnr` |
| Protocol models | every configuration passes | 23 of 23 configurations of both blocks' models as expected, in 11 minutes (release 1.0) | `make model` |

The measurements use the DRAM model at 100 cycles of latency with 25% random
backpressure on AR and R. The synthesis figure moves by tens of picoseconds
from run to run, for the same reason as Bzura-AWC's.

## Bzura-RR

Bzura-RR is the NAND read-retry and soft-decoding path of the same controller.
When the flash channel's own decoder fails on a codeword, the channel hands
its address to Bzura-RR, which reads the codeword again at the retry table's
shifted read levels and decodes each read with a layered offset min-sum LDPC
decoder. When every hard retry fails, it reads the codeword 3, 5 or 7 times
around the best level, turns the reads into a 3-bit soft count per bit, maps
the counts to LLRs and decodes those. The corrected user bits leave on a data
stream and a result says how the codeword was recovered. Unlike the other two
blocks, host data pass through it. Its top is `rtl/bza_rr_top.v`, its file
lists are `rtl/bza_rr.f` and `rtl/bza_rr_syn.f`, and firmware sees it through
`sw/bza_rr_regs.h`. The code (16 x 144 circulants of 64, rate 8/9, 417
entries) is the constant table `rtl/include/bza_rr_code.vh`, written with
`dv/rr_model/rr_code_table.h` by `dv/code/gen_code.py`, which checks every
rule of the code that the specification states.

```
   requests                read commands         read data (+ fl_idle)
      |                         ^                        |
      v                         |                        v
 +-------------+  start  +-------------+  sets   +----------------------+
 | bza_rr_job  |-------->| bza_rr_seq  |<--------| bza_rr_sense         |
 |  16 jobs,   |<------->|  step walk, |         |  tags, lengths,      |
 |  parameter  | params  |  best step, |         |  strays, 4 one-port  |
 |  copies     |         |  soft sets, |         |  count banks         |
 +-------------+         |  end records|         +----------------------+
    ^      |             +-------------+                  | rows
    |      v                |  ^     | decode queue       v
 +-------------+  update    |  |     +------------>+----------------------+
 | bza_rr_hist |<-----------+  |                   | bza_rr_load          |
 |  256 steps  |               | verdicts          |  LLR mapping, one    |
 +-------------+               |                   |  beat a cycle        |
                          +----------------------------------------------+
                          | bza_rr_ldpc: 64 lanes, one circulant a cycle, |
                          | two posterior banks of even and odd columns,  |
                          | compressed messages, syndrome, stop rule      |
                          +----------------------------------------------+
                                        | decoded banks
                                        v
   bza_rr_csr: APB4, tables,   +----------------------+
   counters, error log, irq    | bza_rr_out           |---> data (64 beats)
                               |  two-codeword buffer,|---> results
                               |  corrected bits      |
                               +----------------------+
```

| Document | Contents |
|---|---|
| `doc/rr_interface.rst` | ports, job flow, decoder arithmetic and stop rule, errors, registers (the specification) |
| `doc/rr_microarchitecture.rst` | units, their interfaces, pipelines and memories |
| `doc/rr_design_review.rst` | review findings with their fixes and covering tests |
| `doc/rr_verification.rst` | testbench, reference model, behavioral models, cover points |

### Features

| Feature | State |
|---|---|
| 16 jobs with the parameter copy at the request, free set, round-robin command issue | built, tested |
| Retry walk: history step first, RETRY_STEPS and RETRY_MAX, best step by syndrome weight, soft sets of 3, 5 or 7 reads at shifted offsets, NO_SOFT and NO_HISTORY_UPDATE | built, tested |
| Read-level history of 256 entries, firmware read, write and clear | built, tested |
| Sense buffer: tag and length checks, strays before and after `fl_idle`, drains of overlong bursts, four one-port count banks with read-modify-write and a reserved loader slot | built, tested |
| Decoder loader: decode queue, hard and soft LLR mapping, one beat a cycle into a free bank | built, tested |
| Layered offset min-sum decoder: 64 lanes, one circulant a cycle, phase 2 overlapping the next layer's phase 1 with a stall on a pending column, compressed messages, two posterior banks, syndrome during the iteration, stop rule, iteration limits | built, tested, bit exact with the reference decoder |
| Output: two-codeword buffer, corrected-bit count, data before its result, backpressure | built, tested |
| APB4 registers, retry and LLR tables with the LLR rule, counters, error log, interrupt, C register header | built, tested |
| Top-level testbench with a bit-exact reference model, NAND cell, flash sequencer, consumer and firmware models | built, passing |

### Measured results

| Target | Required | Measured | Make target |
|---|---|---|---|
| Iteration over the whole code | 480 cycles | 417 cycles | `make test` (`rr_targets`) |
| Idle decoder cycles between two queued decodes | 64 cycles | 38 cycles, and 36 with soft bursts arriving | `make test` (`rr_targets`, `rr_target_intake`) |
| Intake of one burst | 1 beat a cycle | 1 beat a cycle, no stall | `make test` (`rr_targets`) |
| Intake under interleaving while the loader reads | 7 beats in any 16 cycles | 10 beats in the worst 16 cycles, 13.6 on average | `make test` (`rr_target_intake`) |
| Verdict of a hard read after its last beat, decoder idle, 3 iterations | 200 + 480 x 3 = 1,640 cycles | 1,373 cycles, and 1,374 with soft bursts streaming in | `make test` (`rr_targets`, `rr_target_intake`) |
| Last data beat and result after the verdict, outputs ready | 100 cycles | 70 cycles | `make test` (`rr_targets`) |
| Job end within the specification's job bound | 3,951, 13,071 and 27,103 cycles in three settings | 3,131, 11,049 and 23,751 cycles | `make test` (`rr_targets`) |
| Hard decoding, 1 read, 10 iterations, 0.4% raw bit error rate | at most 1 in 100 uncorrected over 2,000 codewords | 12 of 2,000 (0.6%) at a measured 0.401% | `make test-rr-long` (`rr_rate_hard`) |
| Soft decoding, 7 reads, 20 iterations, center read at 0.7% | at most 1 in 100 uncorrected over 2,000 codewords | 0 of 2,000 (0.0%) at a measured 0.700% | `make test-rr-long` (`rr_rate_soft`) |
| Every decode bit exact with the reference model, no miscorrection | all tests | 38 of 38 top-level runs pass (40 of 40 harness cover points) with every decode compared with the model (decoded bits, iterations, and the syndrome weight through the best step it selects), no data corruption; the decoder's unit test compares 8 cases decode by decode | `make test` |
| Worst setup slack, ideal clocks, ASAP7 slow corner, full size | 0 ps or more at 2,350 ps, 50 ps uncertainty | +61.6 ps, total negative slack 0, 126,381 cells (layout estimate: met with 31 ps to spare) | `make synth` (`synth-rr`) |
| Layouts with every net routed and no router DRC violation | every unit | 9 of 9 at full size (0 unrouted nets, 0 violations) | `make pnr` |
| Worst setup and hold slack over the layouts, WC corner | 0 ps or more at 2,350 ps, 50 ps and 20 ps uncertainty | setup +114.9 ps (`bza_rr_sense`), hold +16.5 ps (`bza_rr_ldpc_lane`) | `make pnr` |
| Worst setup and hold slack over the layouts, BC corner | 0 ps or more at 2,350 ps, 50 ps and 20 ps uncertainty | setup +759.4 ps (`bza_rr_sense`), hold +0.1 ps (`bza_rr_ldpc`) | `make pnr` |
| Routed netlists proved equal to their RTL | every layout | 9 of 9 | `make pnr` |
| Synthesized netlist in the top-level harness | one test passes | `rr_smoke` (seed 1) passes in the same 2,814 cycles as the RTL | `make gls` |
| Control outputs known after reset from unknown state | all | 8 of 8, in all 417 samples | `make gls` |
| Line and branch coverage of the block's RTL | 90% each, every plan cover point reached | 100.0% lines (1,260 of 1,260), 100.0% branches (1,747 of 1,747), 2 exclusions with reasons (12 points), 14 of 14 cover points | `make coverage` |
| Mutants killed | 30 rows, at most two waived | 30 of 30 killed (m83 to m112) | `make mutants` |
| Formal proofs at Z = 4, 4 jobs, 8 beats | the five properties of the verification plan | bank ownership, the decoder's read-after-write rule, reads answered once, buffer writes only into the named job's rows while its read is open, the loader reading only complete sets, one end record per job, and the links of the job bound for the command pick (16 (W + 1) + 3 cycles), the load (2 x 72 + 12 cycles), a drained read's end and a waiting end record proved unbounded; the decode length and the output latency not proved (see the known issues); 11 tasks | `make formal` |

The targets are measured with the flash model's read latency of 2,000 to
20,000 cycles (200 to 2,000 in the correction runs), random interleaving of
bursts, and 25% random backpressure on the data and result outputs. The
correction runs print the raw bit error rate that they actually ran at. The
synthesis figure moves by tens of picoseconds from run to run.

## Release notes

### Bzura-AWC 1.0.3

This release fixes faults that tests written from the specification found at
the ports. They are AWC-R9 to AWC-R15 in the design review, and the first two
could lose track of a PPA or release one that the L2P table never held.

* The applied pointer passed a record as soon as its releases had reached the
  release arbiter, whose output stage can still hold two of them. A
  checkpoint taken there could pass a record whose last releases a power cut
  then lost. The arbiter now counts the releases of each source in its output
  stage, and the apply engine's COMMIT and GC steps, the journal writer's
  RELEASE-record hold and replay's good stop end only once the port has taken
  them. A PROGRAM_FAIL completion still does not wait for the release port,
  because a finished RELEASE record keeps holding the pointer from registers
  of its own.
* After an AXI error response on a write's prefetch, the block set FATAL but
  still sequenced, completed and applied the write and released the failed
  beat's data as the overwritten PPA. From the cycle in which STATUS.FATAL is
  set, no record is now sequenced or made durable, and the journal writer, the
  apply engine and the L2P reader start no new AW or AR.
* After a fatal error and a power failure, `quiesce_done` could rise in a
  moment with nothing outstanding between two transactions that were still
  queued, and AXI writes followed it. It now waits until those three units
  report that they have stopped and nothing is outstanding.
* An error response on a replay ring read was lost when the walk dropped the
  beat and read it again. The walk now keeps every ring read error of the
  run, applies no further record and stops with reason 6, FATAL rises at
  once, and nothing is zeroed. Replay's L2P read errors are now also logged as
  AXI_READ_ERROR.
* The intake took up to three descriptors while the slot table was full, so a
  read of a clear range could wait thousands of cycles after its handshake. A
  valid write now claims its slot and shadow rows at its handshake, and
  `desc_ready` is low for a write while none are left unclaimed. Reads and
  invalid descriptors are still taken.
* The quiesce bound is now stated from the take edge, where it holds for
  every DEBOUNCE value, and the power-loss controller's checker asserts it
  there while the memory keeps the stated limits.

The specification also corrects sentences that the design contradicted and
gives the rules a testbench writer had to guess: the readies in the first
cycle after reset, the order of errors in the log, the counters' timing, the
abort bound, the holding register, replay's flags and errors, the rule that
reads the applied pointer as one value, GC tags, and a reset given to the
block alone, which must be asserted synchronously to `clk`. The ports,
registers and record formats are unchanged.

The timing constraints of all three blocks changed with this release. They
now time the release of `rst_n`, so that every register with an asynchronous
reset leaves reset on the same edge, require every output to hold for 50 ps
after the edge, which is what every input assumes of its driver, and carry
50 ps of setup and 20 ps of hold uncertainty. Every unit of the three blocks
was laid out again under them. The journal writer, the apply engine and the
decoder needed a larger buffer budget for their hold repair
(`syn/hold_buffers.tcl`), and the decoder also a hold margin.

For these releases the following were run on the final RTL: `make ci` from a
clean clone (lint, the unit and top-level tests of the three blocks with the
system test, elaboration, coverage, the 109 mutant rows and the 53 proof
tasks), `make synth`, `make gls` and `make pnr` for all 32 units with the
equivalence check of every routed netlist. The figures in the tables above
come from those runs.

### Bzura-GC 1.0.2

This release fixes GC-8 in the collector's design review. A COPY, LOAD_P2L or
ERASE that waited in the flash port's command stage with `fcmd_ready` low was
already taken as outstanding, so a completion with its tag that arrived in
that time was taken as the command's own, and a remap was sent for a copy
that the flash never took. The flash port now tells the mover of each COPY's
`fcmd` transfer and marks a LOAD_P2L or ERASE as sent only at its transfer,
and a completion before it is logged as UNKNOWN_FTAG and dropped. CNT_COPIES
counts each COPY at its `fcmd` transfer. The known issue of this case is
removed. The new tests are `gc_fcmd_copy`, `gc_fcmd_load` and
`gc_fcmd_erase`, and the mover's strays proof now stands in for the flash
port's command stage.

The specification also says that `axi_rready` and `pready` are low in the
first cycle after reset, which inputs are taken during the table's reset
sweep, when CNT_ERASES counts, that the allocator may seal the GC open
superblock while copies into it are in flight, when COPY_RETRY and
MAX_INFLIGHT writes apply, and that a reset of the collector alone must be
asserted synchronously to `clk`. The ports, registers and record formats are
unchanged.

### Bzura-RR 1.0.1

The RTL of this release is that of 1.0. The specification now gives the code
table of 417 entries, written by `dv/code/gen_code.py` together with the
constant include, and states that the next command can be formed while the
one before it waits on the port and that `rst_n` must be released, and for a
reset of the block alone asserted, synchronously to `clk`. Its units were
laid out again under the new constraints described in Bzura-AWC 1.0.3.

### Bzura-RR 1.0

This is the first release of Bzura-RR, version 1.0. It contains the block's
RTL (`rtl/bza_rr_*.v`, file lists `rtl/bza_rr.f` and `rtl/bza_rr_syn.f`), the
one-port RAM wrapper `rtl/bza_ram_1rw.v` with its synthesis view, the
generated code table with its generator `dv/code/gen_code.py`, the bound
checkers, the register header `sw/bza_rr_regs.h`, the specification,
microarchitecture, design review and verification plan in `doc/rr_*.rst`, the
reference model with its bit-exact decoder, the top-level testbench, the unit
tests of the decoder, the sense buffer with the loader, the job table with the
sequencer and history, and the registers, the proofs, the 30 mutant rows and
the layout settings that it shares with the other blocks. Every feature in
its table is built.

The plan's review found RR-1 to RR-5, which the plan already carried. A
second review of the specification's own decisions found RR-6 to RR-12, and
the block keeps the LLR rule (a SOFT_READS or LLR write that would give every
soft count the same sign is refused), forms no read command while a read
without its last beat drains, and states the rest in the specification. The
formal proofs found that end records of jobs that end without a decode could
wait without bound behind jobs that restart at once, and those records are now
sent round robin. The specification states that a register read takes its
value in the setup cycle of its access, which `rr_history_race` checks against
a job's history update.

For the release these were run on the final RTL: the block's lint,
elaboration, unit and top-level tests, coverage, formal tasks and mutants in
`make ci`, `make test-rr-long`, `make synth-rr`, `make pnr` for its nine
layouts and `make gls` for the block. The figures above come from those runs.
Its open points are in the known issues.

### Bzura-AWC 1.0.2

This release stops the host from holding `quiesce_done`. A host read waits
for the beat buffer of its read lock to drain before it reads the L2P table,
so a host that stopped taking completions kept that read lock, the apply of
an overlapping durable record and with it `quiesce_done` waiting for as long
as it stopped. After a taken power failure the L2P reader now ends every host
read that has not issued its table read. Such a read releases its lock
without reading and is never completed, as queued and stepped-aside reads
already were. A read whose table read was issued before the freeze completes
as before, with all of its beats and the mapping that it read under its
lock, whenever `cpl_ready` is high. The interface specification gives these
rules in its Completion output, Ordering and conflicts and Power loss
sections. The ports, registers and record formats are unchanged.

`power_cpl_stopped` and `power_cpl_return` cover the case with 64 full
slots, eight reads holding read locks over eight durable records that wait
to be applied, and `cpl_ready` low from before `power_fail_n` falls.
`quiesce_done` rose 813 cycles after the fall with `cpl_ready` still low, and
847 cycles after it with `cpl_ready` back after the freeze. The L2P reader's
unit test has a new case with the completion output stopped at the freeze,
and the read lock release proof no longer assumes that the host takes a
completion beat within 3 cycles. For this change the whole top-level list of
Bzura-AWC, the L2P reader's unit test, its two mutants (m34 and m39, both
killed), the read lock release proof and the lint of Bzura-AWC were run.

The Bzura-AWC reference model now takes a PPA back as a GC destination when
its last use ended in a release, as the specification allows once its
superblock has been erased. It reported every destination seen before as a
testbench error, which kept the collector's tests from reusing erased
superblocks for destinations. The block is unchanged by this, and the
power-cut tests of Bzura-AWC were run again with the changed model.

The GC port now stays closed until the journal has been started by CTRL.INIT
or by a finished replay, and while a replay runs or the block is fatal, so a
remap offered to a shard that is still replaying waits instead of being
journaled from the reset sequence number. The new `gc_journal_start` test
offers remaps before INIT, through a replay and as it ends.

A design review of these two changes found seven cases, AWC-R1 to AWC-R7 in
the design review. A host read now completes after a power failure only if
its table read had its AR handshake at or before the take edge, which the
specification defines from `power_fail_n` and DEBOUNCE, and its read lock
holds overlapping applies until its last table beat. A read whose AR was
still inside the block at the take reads the table and drops the data. The
GC port also waits while the ring lacks the summary reserve, and a power
failure with nothing to summarize writes no summary, so a second power
failure right after the replay of a full ring quiesces. CTRL.INIT and
CTRL.REPLAY_START are taken once per reset and never together, and a refused
write completes with PSLVERR. The intake now waits for the journal to start,
as the specification already said. The specification defines the journal
start once, states that a reset abandons unanswered GC requests, and says
that the quiesce apply of a GC record stays conditional. The new tests are
`power_read_take`, `power_reserve_again` and `csr_journal_start`, and
`power_reserve_full` now also offers a GC request after its replay.

The summary-offer proof no longer assumes that a replay leaves the ring
within its normal limit, and its new task found AWC-R8: in the cycle after a
replay that stopped in the summary reserve started the journal, the reserve
flag still showed the ring before the start, so the intake or the GC port
could take one request that a second power failure then had no room to
summarize, and `quiesce_done` never rose. The flag is now held low in the
start cycle. The new test `power_reserve_late` offers a GC request while the
second replay of a full ring runs and cuts power again after it.

The remap case was found by the new four-shard system test (`dv/sys_tb`),
which enabled the collector while the shards still replayed. Its case
`sys_cuts 1 +enable_in_replay=1` stays in the list and passes.

For this release the whole top-level list of Bzura-AWC, its test with the
collector, the system test, `make synth-awc` (+44.3 ps with ideal clocks,
230,614 cells, met with 41 ps by the layout estimate), `make gls` for the
block and `make ci` were run on the final RTL, and the six units whose RTL
changed (`bza_l2p_read`, `bza_commit_seq`, `bza_journal_wr`, `bza_axi_port`,
`bza_intake` and `bza_csr`) were laid out again (`make pnr` with `PNR_UNITS`
naming them, two at a time on three cores each, 14 minutes). Every net routed
with no router DRC violation, no slack is negative at either corner, and every
routed netlist was proved equal to its RTL. The other nine units' rows are
from the last full run.

### Bzura-GC 1.0.1

This release makes the collector's reset safer and cleans up its RTL. The
ports, the record formats and every register but the reset value of
CTRL.HOLD are unchanged.

* CTRL.HOLD now resets to 1. The release and seal inputs stay not ready after
  the reset sweep until firmware has mounted the table and cleared HOLD, so
  no release or seal can reach a superblock that is still ABSENT. Firmware
  that never wrote HOLD must now clear it, usually in the write that sets
  CTRL.ENABLE. The specification, `sw/bza_gc_regs.h` (`BZA_GC_CTRL_RESET`),
  the reference model and the firmware of both testbenches follow.
* The scanner picks the shard's L2P base in one cycle and adds the LPN in the
  next, so the LPN to L2P address path has a stage of its own. The scan still
  takes 9.08 cycles per entry against the target of 10.
* The erase-wait head no longer handles an ERASE completion after the freeze,
  which the flash port never passes on. The flash port's and the erase
  control's checkers now assert that rule, and the erase proof assumes it.
  Mutant m56, whose line this removed, left the mutant table, and m82 was
  drawn in its place. m82 stops the scanner's summary reads, and it is killed
  once the scanner's unit test fails a scan that stalls before its first reads
  instead of waiting for it without a bound.
* The freeze gating of a valid that was already shown is one module,
  `bza_gc_out_stage`, with its own checker, used by the flash port, the memory
  port and each of the mover's four remap request queues.
* The SDC that both blocks' layouts and syntheses use is now `syn/bza.sdc`.
* `dv/gc_tb/run_tests.sh` gives each line of the test list its own log, so
  two lines with the same test and seed no longer share one.
* The specification now gives the rules of a reset of the collector alone. A
  collector stopped with CTRL.ENABLE cleared that shows STATUS.IDLE has
  nothing outstanding. After the reset of a busy collector, firmware waits
  until the flash sequencer has finished or dropped every collector command
  from before the reset before it sets CTRL.ENABLE, writes CTRL.FORCE or
  starts a recount. The system test resets busy collectors with flash
  commands and remaps outstanding and checks every reused tag. A remap that
  a shard still holds from before the reset is listed in the known issues.
* The mover judges a flash completion or remap answer when it arrives, not
  when it leaves its two-entry queue. A completion is an entry's own only
  once its COPY has been taken by the flash port, and an answer only once its
  remap request has been taken by that shard. Before, a stray completion
  queued while its entry waited for a destination was taken for the COPY
  issued later, and the mover sent the remap of a copy that had not run. The
  mover proof has a task that allows strays, and `gc_strays` and the mover's
  unit test send them (design review GC-7).
* The specification now says that an error is also dropped, with OVERFLOW
  set, when its source's two-entry queue in front of the error log is full.
* The erase proof no longer rules out a push into a full free FIFO: the drop
  and its FREE_FIFO_FULL entry are proved. The table's wait for the erase
  control is proved at 23 cycles under any load (2 cycles, which the head's
  proof assumed, does not hold), and the head's bound is proved again from
  it. Six new top-level tests reach the held flash port, remap requests held
  through a power failure, error floods, a full bad-page FIFO and a recount
  behind a new victim.

These were run on the final RTL of this release: the collector's 86
top-level tests (86 passed, also under coverage), its test with a real
Bzura-AWC and the system test in `make ci`, the unit tests of the scanner,
mover, erase control and CSR block, the reference model's self-test, the
collector's lint and elaboration checks, its 17 formal tasks, the mutant
rows that moved or are new, the equivalence proof of m60, the collector's
part of `make coverage` (`dv/gc_tb/coverage.sh`: 100.0% of 1,506 lines,
1,157 of 1,158 branches, 9 of 9 plan cover points), `make synth-gc`, and the
layouts of the six collector units whose RTL changed, the mover's again
after its change for strays. The block synthesizes
to 96,718 cells with +49.7 ps of ideal-clock slack and an estimated 86 ps to
spare after layout, and the scanner's own layout now meets the slow corner
with +551.0 ps where it had +397.1 ps. Every one of the six layouts routed
clean with no negative slack, and each routed netlist was proved equivalent.
`make gls` for the collector was run again on the final RTL (`gc_smoke` and
`gc_random` pass, 15 of 15 control outputs known after reset from unknown
state), and the whole `make mutants` and the rest of `make ci` ran in the
release's CI run. `make model` was not repeated, because no protocol model
changed.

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
| Bzura-AWC: a write whose prefetch failed is kept from being sequenced by timing | after an AXI error on a prefetch, the commit sequencer stops at least 3 cycles before that write's slot could become ready to sequence. The top-level checker asserts in every test that no slot whose prefetch failed is sequenced, but no proof covers it |
| Bzura-AWC: `bza_shadow_map` does not route clean at its full 512 rows | best of three macro placements was 1,830 router DRC violations at the register-file pins; it is laid out at 256 rows, where it routes clean |
| Bzura-GC: synthesis margin after two attempts | the request was a layout estimate that meets 425 MHz with real margin, where 1.0 had 4 ps. The scanner's LPN to L2P address path has its own stage since 1.0.1. With the 50 ps of setup uncertainty that the constraints now carry, the estimate of release 1.0.2 is met with 26 ps to spare (`make synth-gc`, +4.1 ps with ideal clocks), on the 64-bit compare of a release sequence number with the running maximum in `bza_gc_erase_seq`. An earlier attempt built that compare as a tree: it left the worst paths, but the estimate stayed at 41 ps (without uncertainty) on a 32-bit counter increment of the CSR block and a table stage, and an attempt that compared one stage early came out 83.7 ps short with ideal clocks. Neither was kept. Every unit's own layout meets the slow corner with the uncertainty |
| Bzura-GC: limits of the test with a real Bzura-AWC | the four-shard system test (`dv/sys_tb`) injects no AXI errors and no LOAD_P2L failures, does not cut power during replay and resets no shard alone. The one-shard test (`dv/gc_awc_tb`) still keeps shards 1 to 3 idle and takes collector destinations only from superblocks never used before in its run |
| Bzura-GC: one branch and one checker cover property are not reached | `make coverage` reaches 1,161 of 1,162 branches and 80 of the 81 cover properties outside the plan. `c_deep_backlog` needs three single-event errors of the erase control or the CSR block within a few cycles while four other sources log back to back, and `gc_error_sources` lines up two. The settle timer's branch needs one count read of `bza_gc_erase_slot` to wait 64 cycles behind the erase control's other table requests. The longest wait seen is 12 cycles, and by count it stays under about 60, which is not proved |
| Bzura-RR: the job bound is not proved as one chain | the proofs at Z = 4 close the command pick, the load, a drained read's end, the answer of each read and the wait of an end record, but not the decode length (asserted at 480 cycles an iteration plus 64 in every test) or the output latency (measured at 70 cycles against 100). The end-record bound holds while verdicts never come two cycles in a row, which the decode length gives. Two attempts were made |
| Bzura-RR: thin synthesis margin | the full block meets 2,350 ps with 50 ps of setup uncertainty at +61.6 ps with ideal clocks, and the layout estimate of the whole block has 31 ps to spare, on the sense buffer's intake head to its write-back bits (`make synth-rr`). Every unit's own layout meets the slow corner |
| Bzura-RR: what the testbench does not check | a decode's verdict is not visible at the ports, so the order of two results is checked only where the ports bound both ends (a failed read, a job without reads, a decode's last beat and first data beat), and two successes whose data are both held have no checked order. HIST_DATA races with a job's update are tested on one entry (`rr_history_race`), not in the random tests. The decoder's forward and the count buffer's forward of the plan do not exist: a read of a pending column waits for its write, and a read-modify-write writes back in the cycle after its read, so the cover points are a stall and two read-modify-writes of one row back to back |
| Bzura-GC and Bzura-AWC: a reset of a busy collector while a shard holds a remap request | a shard still answers a remap accepted before the collector's reset, and no register shows such remaps. If the new collector has meanwhile given that GC tag to a copy of an LPN of the same shard, the old answer is taken for the new copy's, its entry is freed early, and a LANDED answer whose new remap is then DROPPED can leave the victim STUCK. `sys_cuts 21` in the long list (`make system-long`) reproduces it with APPLY_PAUSE held across the reset and fails. A collector stopped with CTRL.ENABLE cleared that shows STATUS.IDLE has nothing outstanding, and in the 38 resets of busy collectors in the two system lists every old answer came before the new collector's first copy. A fix needs Bzura-AWC to show its unanswered GC requests in a register |
