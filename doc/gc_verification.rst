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
``gc_free_fifo_full``             a full free FIFO (five pushes dropped and
                                  logged as FREE_FIFO_FULL), then 4,096
                                  queued copies dropped at the head because
                                  their superblock is no longer FREE
``gc_head_stuck``                 an erase-wait entry whose count is no longer
                                  0 when HEAD_SEQ passes, made STUCK
``gc_frozen_erase``               a power failure with the fence
                                  (``+frozen_at=fence``) or the ERASE
                                  (``+frozen_at=erase``) outstanding
``gc_victim_taken_over``          firmware moves a victim out of VICTIM while
                                  it waits for the floors and while it settles
``gc_ctrl_strobes``               CTRL writes with and without byte 0
``gc_flash_port_held``            ``fcmd_ready`` held low behind two COPYs, so
                                  a LOAD_P2L, a COPY and an ERASE wait at the
                                  flash port at once
``gc_remap_held_freeze``          a request held on each of the four remap
                                  lanes through a power failure, each taken
                                  after the freeze and nothing after it
``gc_error_flood``                errors from every source faster than the
                                  log takes them, seals that log SEAL_STATE
                                  and COUNT_LIMIT at once, and OVERFLOW
                                  cleared while errors are lost
``gc_error_sources``              an error from each of the six log sources
                                  in one cycle: a failed ERASE and a refused
                                  table WRITE while the table, the flash
                                  port, the mover and a scan with failing L2P
                                  reads log back to back
``gc_bad_fifo_full``              a RETIRED release waiting at its lane head
                                  behind a full bad-page FIFO while another
                                  lane flows
``gc_recount_behind_victims``     a recount asked for during one victim,
                                  still waiting when the next victim starts
``gc_strays``                     PASS completions for entries whose COPYs
                                  the flash port has not taken, and LANDED
                                  answers for a request not yet taken and for
                                  an entry still copying, each logged with no
                                  remap
``gc_fcmd_copy``                  a PASS completion with the tag of the first
                                  COPY while it is held at the flash command
                                  port; UNKNOWN_FTAG logged, no remap before
                                  the COPY's own completion, and CNT_COPIES
                                  unchanged until its transfer
``gc_fcmd_load``                  the same for a LOAD_P2L, with no summary
                                  read before its own completion
``gc_fcmd_erase``                 the same for an ERASE, with the victim
                                  still ERASING and CNT_ERASES unchanged
``gc_awc_collect``                the collector with a real Bzura-AWC as shard
                                  0, through the collection of superblocks it
                                  wrote, on six seeds
``gc_rebuild``                    five cuts on each of nine seeds, each
                                  followed by replay, a collector reset and a
                                  table rebuilt by firmware (below), one seed
                                  with checkpoints far enough apart that both
                                  victims wait for an erase-wait entry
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
that a cut would leave. ``gc_rebuild`` restarts the drive after each cut.

Rebuild after a cut
-------------------

``gc_rebuild`` runs host traffic with collection on four shards and cuts
power at a random cycle once the mount or the last rebuild has led to a
passing erase. Half of the cuts are warned. ``power_fail_n`` falls, and the
cut comes 40 to 2,032 cycles later, after the collector has frozen. The shards then roll back every
record that was not durable at the failure with one ROLLED_BACK record. The
other cuts come without warning, and the PPAs of records that were not
durable are never released. At the cut the test keeps the shards' journals
and checkpoints and the flash contents, resets the collector, drops every
flash command, queued release and remap answer, and replays each shard from
its checkpointed head. Replay rewrites the L2P tables and queues the releases
of every record after the head on the lanes. Firmware then rebuilds the table
as the interface specification's section "Power failure and reset" gives it,
taking each superblock's state from the models as firmware would from its own
records. Its first access after reset checks that CTRL.HOLD is set, and it
writes the configuration and every FREE superblock in the allocator's order
before the other superblocks.

On a quiet mount the host and collection stay off after HOLD is cleared.
Firmware recounts every SEALED superblock, and each RECOUNT_RESULT must equal
the MUs that the replayed tables map into it. After the lanes have delivered
every replayed release, each entry must hold its state and the count that the
models hold, which for a SEALED superblock is its number of mapped MUs. On a
busy mount the host and collection start as HOLD is cleared, while the
replayed releases still arrive. The shards move no head until every replayed
release has been taken. A busy mount is sometimes cut again before its
replayed releases have all been delivered.

Throughout the run, no release or seal may be taken from the reset until HOLD
is cleared, each cut image must pass the campaign's checks, and a further
check of the same kind runs every 2,000 to 6,000 cycles. The reference model
is attached and predicts every table result, recount and error log entry. No
COUNT_LIMIT, RELEASE_STATE or STUCK entry is allowed. The end of the run
drains and compares every entry with the models.

Performance
-----------

``gc_targets`` and ``gc_targets_move`` measure the specification's targets
under its conditions and print each as a ``TARGET`` line. They fail when a
target is missed. The README lists the figures.

Cover points
------------

Each case that the plan must reach is a cover property in the collector's
bound checkers. ``make coverage`` counts their hits over the whole test list
and fails when any of them has none.

=============================  ====================  ================================
Cover property                 Checker               Case that must be reached
=============================  ====================  ================================
``c_rescan``                   ``bza_gc_erase_chk``  a victim rescanned
``c_stuck``                    ``bza_gc_erase_chk``  a victim made STUCK
``c_head_held``                ``bza_gc_erase_chk``  an erase-wait entry held by
                                                     HEAD_SEQ with every floor
                                                     written
``c_table_full``               ``bza_gc_move_chk``   a full in-flight table (256
                                                     entries)
``c_limit_reached``            ``bza_gc_move_chk``   the in-flight table full at a
                                                     MAX_INFLIGHT below 256
``c_queue_full``               ``bza_gc_erase_chk``  a full erase-wait queue
``c_back_to_back``             ``bza_gc_table_chk``  two updates of one entry chosen
                                                     in back-to-back cycles
``c_landed_before_release``    ``bza_gc_erase_chk``  a LANDED answer taken while the
                                                     victim's balance is at or above
                                                     0, so its GC_SOURCE release is
                                                     still to come
``c_landed_after_release``     ``bza_gc_erase_chk``  a LANDED answer taken while the
                                                     balance is below 0, so its
                                                     release came first
=============================  ====================  ================================

The checkers hold other cover properties as well. The coverage script lists
those that no test reached, but it does not require them. All of them are
reached but ``c_deep_backlog`` of ``bza_gc_csr_chk``, which needs ten errors
waiting for the log at once. ``gc_error_sources`` keeps four sources
reporting back to back, so their queues hold eight, and the erase control or
the CSR block must add three more within a few cycles, because the log takes
one each cycle. Their errors come from single events (an ERASE_FAIL, a STUCK,
a refused WRITE), and the test lines up only two of them, which gives nine.

Coverage
--------

``make coverage`` builds the collector with Verilator's line and user
coverage, never with the team simulator, and runs the whole test list of
``dv/gc_tb`` on it, cut campaign included (``dv/gc_tb/coverage.sh``). It sums
the RTL files of ``rtl/bza_gc.f`` without the checkers, and it fails when
lines or branches are below 90%, when a test fails, or when a cover point
above has no hit. ``gc_awc_collect`` runs in ``make test`` only, because its
harness builds Bzura-AWC too and is not part of the collector's coverage
build. ``bza_gc_top.v`` has no procedural code and therefore no points.

Points that no sequence at the top's ports can reach are listed with their
reasons in ``dv/gc_tb/coverage_exclusions.txt``. The script drops them before
it sums and prints how many it dropped. It fails when an excluded point was
reached or an entry matches no point. Five points are excluded: the default
arms of two state machines, an arm of the erase-wait head that the freeze
makes unreachable, a case of the RAM FIFO's output buffer, and the lane
enable of the free FIFO's RAM, which is tied high.

=============================  ==========  =====================================
Measure                        Required    Last run
=============================  ==========  =====================================
Lines of the collector's RTL   90%         100.0% (1,506 of 1,506)
Branches                       90%         99.9% (1,157 of 1,158)
Points excluded                            5, each with its reason
Cover points reached           9 of 9      9 of 9, fewest hits 7 (``c_stuck``)
Other cover properties                     77 of 78
Tests                          all pass    86 of 86
=============================  ==========  =====================================

The last run was on the final RTL of release 1.0.1, with three jobs
(``dv/gc_tb/coverage.sh``).

One branch is left, in the settle timer of ``bza_gc_erase_slot``. It is
the last read gap reached while the slot's previous count read still waits
for the table, so the read would have to wait 64 cycles. The read waits only
behind the erase control's other table users (the other slot, the erase-wait
head and the free output), one request at a time, and the table's round robin
serves each request within a few picks even when its error queue throttles
it. By that count the read returns within about 60 cycles, which is an
estimate and not a proof, so the branch is not excluded. It was not reached
under the throttled table of ``gc_error_flood`` either. The scanner's wait in
its LOAD step, the other branch left by release 1.0.1, is reached by
``gc_flash_port_held``.

You can see a cover point fail by running ``dv/gc_tb/coverage.sh`` with
``TEST_EXCLUDE='^gc_inflight$'``, which leaves out the only test that fills
all 256 entries.

Netlist
-------

``make gls`` runs the synthesized netlist of the collector in the testbench
through ``gc_smoke`` and ``gc_random`` (seed 1) without the bound checkers,
and it checks that every valid, ready and request output, ``irq``,
``pready`` and ``pslverr`` are known after a reset from unknown state
(``dv/gls/README.rst``).

Not covered
-----------

* ``gc_rebuild`` takes each superblock's state from the models, as firmware
  would from its own records, and has no injected copy, summary or AXI
  failures, so no STUCK superblock is rebuilt.
* The shard models answer remaps from their own L2P. Only ``gc_awc_collect``
  uses the real Bzura-AWC, with shards 1 to 3 idle, and it has no power cut,
  no collector reset and no injected AXI or flash failures.
* NAND reads of the host are not modelled in ``dv/gc_tb``, so the fence is
  checked only for its handshake and for one acknowledge before each ERASE.
  ``gc_awc_collect`` models the host's NAND reads of shard 0.
