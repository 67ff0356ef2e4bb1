Bzura-GC design review
======================

The collector's plan was reviewed before any design work by a reviewer who had
only the requirements, the plan and the Bzura-AWC interface specification.
Each finding below was worked through a concrete case, and the plan was fixed
before the RTL was written. The review also recomputed the plan's budgets: a
selection pass of 1,024 row reads at one every other cycle takes about 2,050
cycles, twelve L2P reads of about 105 cycles give one every 8.8 cycles, 256
in-flight entries that live about 2,210 cycles give one moved MU every 8.6
cycles, and each 64-bit sequence compare fits one cycle.

The erase-safety protocol was then model-checked in Murphi against one shard
(``dv/protocol/bza_gc_erase.m``, see its README). Rows M-1 to M-5 are what
that model found beyond the review. Each counterexample is a directed test.
Row GC-6 was found later, with the four-shard system test.
Row GC-7 was found later by a bounded proof of the mover, and GC-8 by a test
written from the specification at the ports.

==== ==================================================== ======== ====================================================== ================================
Id   Failing case                                         Severity Fix                                                    Covered by
==== ==================================================== ======== ====================================================== ================================
GC-1 The collector is reset and loses its running         high     Firmware writes a floor per shard after every reset    ``gc_reset_quiet_shard``,
     ``rel_seq`` maximum. A quiet shard released a PPA             (next sequence number minus one), which seeds the      ``gc_erase_floors``,
     of superblock X in a record after its head, X is              maximum. No erase starts before all four are written.  ``gc_reset_alone``,
     erased, its PPA reused, and replay after a cut                Every shard is checked, with no exemption for a        ``gc_cut_campaign``
     releases it again, so live data is erased later.              shard that released nothing.
GC-2 A copy fails to program past COPY_RETRY. Its last    high     Every program failure retires its destination once.    ``gc_copy_program_fail``
     destination is retired and then released again,               The exhausted path only logs and frees the entry.
     so the GC superblock ends one low: a hang at -1 or            Only a read failure releases the destination. A
     an erase at 0 with a live MU.                                 finish below 0 makes the victim STUCK.
GC-3 Firmware declares superblocks FREE at mount, but     high     A FREE table change pushes the superblock into the     ``gc_free_fifo``
     only an erase fills the free FIFO, so the allocator           free FIFO, which holds every superblock. A FREE
     never gets one and host writes hang.                          change of a FREE or OPEN entry is refused and logged.
GC-4 A LANDED answer arrives before its GC_SOURCE         medium   The finish waits for a per-victim balance of LANDED    ``gc_answer_order``
     release, so the finish sees the count one high and            answers against GC_SOURCE releases, and a count above
     rescans every victim, ending STUCK.                           0 waits SETTLE cycles before a rescan.
GC-5 Firmware reads a count, a release decrements it,     medium   Table access sets a state and adds a change inside     ``gc_table_race``,
     and firmware writes the old value back, so the                the update pipeline. An absolute count is taken only   ``gc_table_write_hold``
     decrement is lost and the superblock never empties.           while CTRL.HOLD holds the release and seal inputs.
M-1  The erase-wait entry records the ``rel_seq``         high     The maximum is recorded when the entry is taken,       ``gc_snapshot_at_zero``
     maximum at the first finish. A release that makes             after the count has reached 0.
     the count 0 during SETTLE is newer than the head,
     and replay after a cut releases into the erased
     superblock.
M-2  A victim takes its erase-wait entry before the       high     No erase-wait entry is taken before all four floors    ``gc_floor_before_entry``
     floors are written after a reset. The entry records           are written. A finished victim waits for them.
     a maximum that misses the releases to be replayed,
     and the erase starts as soon as the floors arrive.
M-3  A GC_SOURCE release of a remap from before a         medium   The finish waits only while the balance is above 0.    ``gc_stale_answers``,
     collector reset, or one sent again by replay,                 Safety rests on the count.                             ``gc_answer_order``
     reaches a new victim of the same superblock. Its
     balance goes to -1 and it never finishes.
M-4  A reset or a cut drops copies that wait for their    low      None in the design. The specification requires the     ``gc_reset_alone``
     remap. Their destinations stay counted in the GC              allocator to keep a reserve of MAX_INFLIGHT
     open superblock, and a later victim can wait for a            destinations for each reset or cut before firmware
     destination forever.                                          recounts.                                              (the ledger counts the leaked
                                                                                                                          destinations)
M-5  A recount after replay gives the count from the L2P  low      None in the design. The specification states that a    no test rebuilds a table after a
     table, which is one low for every release that                rebuilt count must include the releases still to come.
     replay will send again, so the superblock later goes
     below 0.                                                                                                             cut (known issue)
GC-6 The collector is reset alone while the flash         high     A collector stopped with ENABLE cleared that shows     ``sys_cuts`` (tag checks at
     sequencer still holds its COPY, LOAD_P2L or ERASE.            IDLE has nothing outstanding. After the reset of a     every collector reset),
     The new collector reuses those tags at once, so an            busy one, firmware waits until the sequencer has       ``sys_cuts 11
     old COPY completion sends the remap of a destination          finished or dropped every old command before it sets   +old_cpl_delay=20000``
     still being programmed, and an old ERASE completion           ENABLE, FORCE or RECOUNT. A remap still in a shard
     frees a superblock that was not erased.                       meets a reused GC tag the same way, and no register
                                                                   shows it (known issue).
GC-7 A completion or remap answer with no command or      high     The mover judges each record as it enters its queue,   ``bza_gc_move strays`` proof,
     request behind it waits in the mover's two-entry              against one flag per entry that is set when the COPY   the strays run of the
     queue while its entry moves on. The mover judged              passes ``fcmd`` or the shard takes the remap request,  ``gc_move`` unit test,
     the tag only when the record left the queue, so a             and the verdict travels with the record.               ``gc_strays 194`` and ``195``
     PASS queued while its entry waited for its
     destination was taken as the COPY's completion, and
     a remap was sent for a destination that was never
     programmed.
GC-8 A COPY, LOAD_P2L or ERASE waits in the flash port's  high     The flash port tells the mover of each COPY's ``fcmd`` ``gc_fcmd_copy``,
     command stage with ``fcmd_ready`` low, and a                  transfer, and marks a LOAD_P2L or ERASE as sent only   ``gc_fcmd_load``,
     completion with its tag arrives. It was taken as              at its transfer. A completion before it is logged      ``gc_fcmd_erase``; flash
     the command's own, and a remap was sent for a copy            UNKNOWN_FTAG and dropped.                              port and mover checkers,
     that the flash never took.                                                                                           ``bza_gc_move strays`` proof
==== ==================================================== ======== ====================================================== ================================

Three more cases came out of the block's own tests and are fixed in the
specification:

* A rescan after a failed scan could start while LANDED answers of the victim
  still waited for their GC_SOURCE releases. The rescan now waits for the same
  balance as the finish (``gc_scan_errors``).
* Releases taken between the end of the reset sweep and firmware's HOLD write
  meet ABSENT entries. The specification first told firmware to write
  CTRL.HOLD before STATUS.INIT_DONE rises. Since release 1.0.1 the reset sets
  HOLD, so the inputs stay closed until firmware has mounted the table
  (``gc_reset_alone``, ``gc_registers``).
* A read fence acknowledge must follow the last release that an erase depends
  on, so the fence is requested only after the HEAD_SEQ condition holds
  (``gc_erase_head``).
