Bzura-GC verification plan
==========================

The collector is verified at three levels. The hardest units (the valid-count
table, the selector, the scanner, the mover, the erase control and the CSR
block) have self-checking Verilator testbenches under ``dv/unit/gc_*``, each
with its own model of the unit. The whole collector runs in the C++ harness
under ``dv/gc_tb`` against behavioral models of its neighbours and the
transaction-level reference model in ``dv/gc_model``. One more harness,
``dv/gc_awc_tb``, runs the collector with a real Bzura-AWC instance as shard
0. The reference model and the top-level tests were written from the
interface specification without reading the RTL.

Every top-level test starts from a random initial state with the collector's
bound checkers compiled in (``rtl/checkers/bza_gc_*_chk.sv``), and a cycle
watchdog fails a test that stops making progress. You run them with
``make test``, which also runs Bzura-AWC's tests.

Models
------

=====================  ======================================================
Model                  Behaviour
=====================  ======================================================
DRAM                   AXI read slave over a sparse memory that holds the four
                       L2P tables and the summary buffer. 100 cycles of
                       latency, 25% random backpressure on AR and R, beats of
                       different IDs interleaved, injected error responses by
                       address range or chance. It checks the master's rules
                       (ID reuse, 16 outstanding, burst size and type, no 4 KiB
                       crossing, ``axi_rready``).
Flash sequencer        LOAD_P2L writes the allocator's summary into DRAM, COPY
                       takes 2,000 to 2,400 cycles and copies the LPN's data,
                       ERASE takes 3,000 cycles. Completions come out of order,
                       with injected read, program and erase failures.
Shards (four)          Each stands in for a Bzura-AWC instance at its release
                       output and GC port. Host writes journal COMMIT records
                       with sequence numbers and apply later, releasing old
                       PPAs with ``rel_seq``. Remaps are journaled and answered
                       after up to 200 cycles, LANDED only if the L2P entry
                       still holds the source, with the release and the answer
                       in either order. A checkpointed head moves at random and
                       is written to HEAD_SEQ. Replay after a cut applies every
                       record after the head again.
Allocator              Host open superblocks and one GC open superblock, the
                       summary of every superblock, seals when full, superblocks
                       taken from the free output.
Fence and firmware     The fence acknowledges after a random delay. Firmware
                       mounts the table, writes the floors, HEAD_SEQ and the
                       configuration, and reads and pops the error log.
=====================  ======================================================

Checks
------

Every top-level test checks these, from the models' own bookkeeping:

* at every ERASE, no LPN of any shard maps into the superblock in the L2P
  table, the checkpoint or a record that replay can still apply, no COPY names
  it, a fence was acknowledged before it, and all floors were written;
* every destination PPA leaves exactly once: mapped by a LANDED remap,
  released by the shard as GC_DROPPED, retired on the bad-page output, or
  released inside the collector;
* every relocated MU holds its LPN's latest data;
* at the end, every table entry's state and count equal the allocator's, the
  free and bad-page outputs came in order, and the error log holds exactly the
  entries the test caused;
* the valid/ready rules on every port, and that no new request starts from
  the fourth cycle after a power failure is taken.

The directed tests also attach the reference model, which predicts every
table change, claim, COPY, remap outcome, erase, free offer, error log entry,
counter and register value, and accepts every outcome the specification
leaves free. The reference model has a self-test of its own
(``dv/gc_model/selftest``), which drives it with scripted port events, plants
a fault in each case and checks that the model reports it. ``make test`` runs
it too.

Tests
-----

================================  ===========================================
Test                              Case
================================  ===========================================
``gc_smoke``                      mount, fill and one victim collected
``gc_random``                     host traffic on four shards with collection,
                                  backpressure on every output and injected
                                  failures
``gc_reset_alone``                reset of the collector alone under traffic,
                                  unknown tags afterwards, floors rewritten, an
                                  APB access in the first cycle after reset
``gc_power``                      a ``power_fail_n`` glitch shorter than
                                  DEBOUNCE and a taken failure under traffic
``gc_random_init``                random initial state
``gc_cut_campaign``               500 cut points on ten seeds (below)
``gc_free_fifo`` to ``gc_irq``    table access, refusals, registers, error log
                                  overflow and interrupts
``gc_select``, ``gc_hysteresis``  lowest count, lowest index on a tie,
                                  VICTIM_MAX_VALID, FORCE, GC_LOW and GC_HIGH
``gc_relocate_answers``           LANDED, DROPPED (host overwrite during the
                                  copy) and ERROR answers
``gc_answer_order``               LANDED before and after its GC_SOURCE
                                  release, with the release lane held back
``gc_copy_program_fail``,         copy failures, retries past COPY_RETRY, and
``gc_copy_read_fail``             the GC superblock collected afterwards
``gc_scan_errors``                LOAD_P2L failure, summary and L2P read errors
``gc_stuck``                      counts that never settle and counts below 0
``gc_erase_head``,                erase held by HEAD_SEQ on each shard in turn,
``gc_erase_floors``               by the floors, and issued after the fence
``gc_reset_quiet_shard``          a quiet shard across a collector reset, then
                                  a cut and replay
``gc_inflight``,                  a full in-flight table at MAX_INFLIGHT 256, 3
``gc_erase_wait_full``            and 1, and a full erase-wait queue
``gc_floor_before_entry``,        the protocol model's counterexamples
``gc_snapshot_at_zero``,
``gc_stale_answers``
``gc_model_traffic``,             random traffic and resets with the reference
``gc_model_reset``                model attached
``gc_targets``,                   the performance targets (below)
``gc_targets_move``
``gc_awc_collect``                the collector with a real Bzura-AWC as shard
                                  0, through the collection of superblocks it
                                  wrote, on six seeds
================================  ===========================================

Power-cut campaign
------------------

``gc_cut_campaign`` cuts power at 50 random cycles on each of ten fixed
seeds. At each cut it keeps only the shards' journals and checkpoints, replays
each shard from its checkpointed head, and checks that no LPN maps into a
superblock erased before the cut and that no moved MU is mapped twice. A
mismatch is printed as data corruption with its seed and cycle, and
``+cut_cycle`` reproduces a cut. Each run also resets the collector alone
once. The live run goes on after each cut, so the campaign checks the state
that a cut would leave, but it does not restart the collector or rebuild its
table after a cut.

Performance
-----------

``gc_targets`` and ``gc_targets_move`` measure the specification's targets
under its conditions and print each as a ``TARGET`` line. They fail when a
target is missed. The README lists the figures.

Not covered
-----------

* No test rebuilds the collector's table after a cut, so the rule that a
  rebuilt count must include the releases still to come is not checked.
* The shard models answer remaps from their own L2P. Only ``gc_awc_collect``
  uses the real Bzura-AWC, with shards 1 to 3 idle, and it has no power cut,
  no collector reset and no injected AXI or flash failures.
* NAND reads of the host are not modelled in ``dv/gc_tb``, so the fence is
  checked only for its handshake and for one acknowledge before each ERASE.
  ``gc_awc_collect`` models the host's NAND reads of shard 0.
