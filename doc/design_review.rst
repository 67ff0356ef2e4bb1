Design review
=============

The architecture was reviewed before design work started, by reviewers who
had only the requirements and the plan. They worked concrete cases through
it and reported faults they could show. A second review of the plan later
added the cases R-1 to R-6, and the protocol models found R-7 and R-8. The
change that lets a held host read step aside was reviewed in the same way
before its RTL was written, which added R-9 to R-11. R-12 is the hold of
host reads that release 1.0.1 fixes. AWC-R1 to AWC-R7 come from the same
kind of review of the two changes of release 1.0.2, which end host reads at
the freeze and keep the GC port closed until the journal has started.
AWC-R8 was found by the summary-offer proof once it no longer assumed where
a replay leaves the ring. AWC-R9 to AWC-R15 were found by tests written from
the specification at the ports, and are fixed in release 1.0.3. Each
row gives the failing case, its
severity, the fix now in the design or the reason for none, and the test or
run that covers it. A test named here is a top-level test of ``dv/tb`` unless another folder is
given.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Two writes to one LPN. The younger's prefetch lock ended at its last
       AXI beat, before the old PPAs were stored, so an apply granted in
       between did not mark it stale and the old PPA was released twice.
     - data corruption
     - A prefetch lock is held until its last old-PPA row is written. That
       unlock is "prefetch complete", the event that the stale rule uses.
     - ``prefetch_vs_apply``, ``gc_vs_prefetch``; range-lock unit test
   * - DR-2
     - A dependency column cleared outside the compare pipeline was missed by
       the row being written in stage 2, so the younger write never became
       ready and two writes could wait on each other.
     - hang
     - Every out-of-pipeline slot event (sequenced, durable, freed) is applied
       to the stage-2 decision of the same cycle.
     - ``intake_at_sequence``; range-lock unit test
   * - DR-3
     - A read of a durable range queued behind many applies waited for all of
       them.
     - read latency
     - "Being applied" spans durability to the L2P write response, because
       the completion is posted at durability. The backlog limit of 16
       records bounds the wait. Prefetches wait only for held windows.
     - ``read_states``, ``read_states_dense``
   * - DR-4
     - Per-entry shadow storage needed more RAM port cycles than exist at the
       32-entry rate, and prefetch beats would stall RREADY.
     - target missed
     - Rows of four entries aligned to L2P beats, one slot-table word per
       slot, entry state in flops, and buffer space reserved before every AR.
     - ``target_32``; memory-port checker (RREADY always high)
   * - DR-5
     - A released PPA can still be the target of a NAND read translated
       before the release.
     - data corruption outside the block
     - No design change. The release port's contract forbids erasing the
       block while such reads are pending.
     - specification (Release output); not testable at the ports
   * - DR-6
     - With the ring filled to a 514-beat reserve and 64 full slots the
       summary did not fit, so it stalled or overwrote the head.
     - hang or data corruption
     - The reserve is computed from the localparams (517 beats at full size)
       and asserted in the commit sequencer.
     - ``ring_full``, ``power_reserve_full``; commit-sequencer checker
   * - DR-7
     - The summary copied journaled retire entries and aborting slots again
       and missed the destinations of accepted GC requests.
     - data corruption
     - Entries are marked journaled when their record is sequenced. The
       summary takes only unjournaled ones and the GC destinations.
     - ``power_reserve_full``, ``power_replay_records``,
       ``power_cut_campaign``; journal unit test (summary phases)
   * - DR-8
     - An abort released PPAs whose programs were still outstanding, and a
       reused tag could pass a new command's program.
     - data corruption
     - The ABORTING state keeps tags until every outstanding program has
       completed, and only then writes the rollback record.
     - ``fail_abort_outstanding``
   * - DR-9
     - Overlapping applies each waited for a DRAM round trip and a re-read,
       which missed the rate and the quiesce bound.
     - target missed
     - A forwarding history of the last eight applies supplies stale old
       PPAs. Quiesce applies plain writes.
     - ``target_same_range``, ``target_32``, ``power_quiesce_bound``,
       ``power_apply_pause``
   * - DR-10
     - A head taken from the durable tail skipped unapplied records, and a
       table copy taken during applies held a record after the head.
     - data corruption
     - The applied pointer advances in order at each write response, and
       APPLY_PAUSE holds applies at a record boundary.
     - ``checkpoint_pointer``, ``power_cut_campaign``
   * - DR-11
     - With 64 slots at one command per 64 cycles, a slot may live only 4,096
       cycles.
     - target at risk
     - The rate runs use program latencies of 200 to 2,000 cycles and report
       the backlog.
     - ``target_single``
   * - DR-12
     - A journal write error advanced the durable tail. A reset with AXI
       transactions outstanding left responses with reused IDs.
     - data corruption
     - An error response makes nothing durable and is fatal. The interconnect
       and flash back end are reset with the block.
     - ``axi_errors``, ``journal_write_error``; ``reset_traffic``,
       ``reset_mid_traffic``
   * - R-1
     - Replay from an old head releases a PPA a second time after the back
       end has already granted it again for live data.
     - data corruption
     - The release port carries the record's sequence number, and the
       consumer must not erase or re-grant a released PPA until the
       checkpointed head has passed that record.
     - ``power_ppa_reuse``; ``power_cut_campaign`` on odd seeds, where the
       flash model grants released PPAs again once the head has passed them
   * - R-2
     - A record torn at a cut is followed by a complete record of the same
       lap. After a later replay writes a shorter record and power fails
       again, the old record beyond it passes every check.
     - data corruption
     - Replay overwrites the ring from the stop point to the head with zero
       beats before it reports completion.
     - ``power_torn_r2``; replay unit test
   * - R-3
     - Full-table checkpoints cannot keep pace with the 256 KiB ring at the
       32-entry rate.
     - target missed
     - Checkpoints are incremental: firmware applies the records between the
       old head and the applied pointer to its copy and moves the head while
       applies continue. APPLY_PAUSE remains for full copies.
     - specification (Checkpoints); the campaign's firmware model takes
       incremental checkpoints (``power_cut_campaign``)
   * - R-4
     - A record after one that got a write error was acknowledged, and replay
       later stopped before it.
     - data corruption
     - The journal writer latches the first write error. No later record
       becomes durable, completes or is applied.
     - ``journal_write_error``
   * - R-5
     - A power failure while APPLY_PAUSE is set left the backlog unapplied, so
       quiesce_done never rose.
     - hang
     - A taken power failure overrides APPLY_PAUSE.
     - ``power_apply_pause``
   * - R-6
     - After a power failure with the ring at the reserve, intake reopened
       before the head moved, so the next summary had no room.
     - hang or data corruption
     - Intake stays closed until the head leaves room for the full summary
       reserve.
     - ``power_reserve_full``
   * - R-7
     - A GC source PPA released by an overwrite is granted again and mapped to
       the same LPN before the GC record applies, so the stale remap lands.
     - data corruption outside the block
     - No design change. The GC port's contract forbids granting a GC source
       PPA again until its request is answered.
     - specification (GC port); message-level protocol model
   * - R-8
     - An aborted slot is freed while its prefetch lock is held, and the late
       unlock marks the slot's next user as prefetched.
     - data corruption
     - The rollback of an aborted slot waits for its prefetch to complete.
     - message-level protocol model; ``abort_prefetch_held``
   * - R-9
     - Every read lock is held by reads whose data is still on its way. A
       fresh read of a clear range is denied for want of a lock, steps aside,
       and fills the retry buffer with reads that had no conflict.
     - read latency
     - The reader counts its held locks and asks for a host read only while
       a lock is free, so a deny means a range conflict.
     - L2P reader unit test (every lock held)
   * - R-10
     - A stepped-aside read of a range that the host keeps writing waits for
       as long as new overlapping writes become DURABLE, and it is asked
       again less often than a read at the head of a queue.
     - read latency
     - Retry entries are asked whenever no fresh read waits, in round robin.
       The wait itself is not bounded by the design, because it lasts only
       while the host's own writes to that range keep coming, and the
       specification states it.
     - specification (Ordering and conflicts); ``read_mix``; L2P reader unit
       test (retry granted in the cycle the range clears)
   * - R-11
     - A host lock request in flight at the power-fail freeze is granted
       after it. The specification said nothing enters the completion
       output after the freeze, yet that read completes.
     - specification gap
     - The specification now says that reads whose lock request was made
       before the freeze complete, and that queued and stepped-aside reads
       are never completed. A read lock is unlocked at the last data beat,
       so it never waits for ``cpl_ready`` and cannot hold the apply step.
     - L2P reader unit test (freeze with reads waiting)
   * - R-12
     - Writes that wait for PPAs fill the program tracker's two-entry job
       queue, or prefetches that wait for an overlapping apply fill the L2P
       reader's four-entry prefetch queue. The intake stops and holds the
       host reads behind it, which the specification does not allow. Under
       the collector with no free superblock, the held read waits for an
       erase that waits at the read fence for that read, and the drive hangs.
     - hang
     - The job queue and the prefetch queue hold one entry per slot, so a
       waiting write or prefetch never stops the intake.
     - ``read_behind_grant_wait``; ``gc_awc_read_starve`` in ``dv/gc_awc_tb``
   * - AWC-R1
     - A read holds a lock over a durable write and its 8-beat table read is
       in flight at the take. If its lock stopped holding at the freeze, the
       plain apply could reach the DRAM between the read's beats, and the
       read would return part of the write. The boundary between reads that
       complete and reads that are ended was also not defined at the ports,
       because an AR raised before the take can meet ARREADY after it.
     - data corruption
     - The take edge is defined from ``power_fail_n`` and DEBOUNCE. A read
       whose AR handshake is at or before it completes, and its lock holds
       overlapping applies until RLAST. Every other locked read is ended. The
       memory port reports the reader's AR handshakes, and a read whose AR
       was still inside the block at the take reads the table and discards
       the data.
     - ``power_read_take`` (handshake one cycle before, at and after the
       take); L2P reader unit test; read lock checker
   * - AWC-R2
     - After a replay of a nearly full ring, less than the summary reserve is
       free. The intake stays closed, but the GC port opened and could take a
       request whose record or summary beat a second power failure then had
       no room for, so ``quiesce_done`` never rose. With 1 beat free, even a
       summary with nothing in it did not fit.
     - hang
     - The GC port also waits for ``cs_reserve_ok``, like the intake. With
       both closed, a second power failure has nothing to summarize, and a
       summary with empty sections is no longer written, because even its 2
       beats may not fit before the head.
     - ``power_reserve_full`` (GC request held after the replay);
       ``power_reserve_again``; commit sequencer checker
   * - AWC-R3
     - A GC request is accepted and its record made durable, then the block
       is reset before the answer. Replay applies the record but sends no
       answer, so a client that waits for it never reuses the source.
     - specification gap
     - A reset abandons every accepted, unanswered GC request. The GC source
       must be reset with the block and rebuild, as the collector already
       does after a cut. Both specifications say so.
     - specification (Reset; collector specification, Power failure and
       reset)
   * - AWC-R4
     - Firmware writes INIT and REPLAY_START together, or INIT during a
       replay. The port opens, a GC record takes HEAD_SEQ at HEAD_OFF, and it
       overwrites the first record that the replay must walk.
     - data corruption
     - INIT and REPLAY_START are taken once per reset and never together.
       Any other such CTRL write completes with PSLVERR and changes nothing.
     - ``csr_journal_start``; CSR unit test; CSR checker
   * - AWC-R5
     - "Journal started" was defined twice, and a power failure during a
       replay got ``quiesce_done`` at the freeze by one rule and after the
       outstanding transactions by the other.
     - specification gap
     - The specification defines it once (Journal start). During a replay
       and after a fatal error, ``quiesce_done`` waits for the outstanding
       transactions.
     - ``power_replay_cuts``
   * - AWC-R6
     - A COMMIT and a later GC record of the same LPN are durable at the
       freeze. If the apply step wrote the GC record plainly, the table would
       map the GC destination although the remap should be dropped.
     - none in the design
     - The apply step already reads the entry of a GC record and lands it
       only on a match. The specification said "plain writes" for every
       record and now says this.
     - ``power_cut_campaign`` (GC remaps in flight at cuts)
   * - AWC-R7
     - The intake rule "closed until CTRL.INIT or a replay has run" was not
       in the RTL. A descriptor taken before the journal started would have
       been sequenced from the reset values.
     - data corruption
     - The intake and STATUS.INTAKE_OPEN wait for the same journal-open flag
       as the GC port.
     - ``csr_journal_start``; top-level checker
   * - AWC-R8
     - A replay stops in the summary reserve, with HEAD_OFF left where it
       was. In the cycle after the replay starts the journal, the reserve flag
       still shows the ring before the start, so the intake or the GC port
       takes one request. A power failure before firmware moves the head then
       needs a summary that does not fit, and ``quiesce_done`` never rises.
     - hang
     - The reserve flag is held low in the cycle in which the journal starts,
       so it first shows the ring after the start.
     - ``power_reserve_late`` (a GC request waiting through the replay);
       summary-offer proof, task ``replay``
   * - AWC-R9
     - A COMMIT with one or two mapped MUs, a GC record or a RELEASE record
       is finished while its last releases wait in the release arbiter's
       two-entry output stage with ``rel_ready`` low. The applied pointer
       passes the record, firmware checkpoints it, and after a cut the
       replay from that head never releases those PPAs.
     - data corruption
     - The arbiter counts, per source, the releases still in its output
       stage. The apply engine's COMMIT and GC steps, replay's good stop and
       the journal writer's RELEASE-record hold end only when their count is
       0. A finished RELEASE record whose releases still wait holds the
       pointer from registers of its own, so its completion does not wait.
     - ``ports_applied_pointer``, ``ports_applied_pointer_cut``; release
       arbiter, apply and journal checkers
   * - AWC-R10
     - The prefetch of a write gets an AXI error response. The block sets
       FATAL but still sequences, completes and applies the write, and
       releases the failed beat's data as the overwritten PPA.
     - data corruption
     - From STATUS.FATAL the commit sequencer offers no record, the journal
       writer makes none durable, and the journal writer, apply engine and
       L2P reader start no new AW or AR.
     - ``ports_prefetch_read_error``, ``ports_quiesce_read_error``;
       top-level checker
   * - AWC-R11
     - After a fatal journal write error, a power failure raises
       ``quiesce_done`` in a moment with nothing outstanding between two
       transactions that the journal writer and the apply engine still had
       queued. AXI writes follow ``quiesce_done``.
     - data corruption
     - The journal writer, apply engine and L2P reader each report when they
       have stopped issuing, and ``quiesce_done`` after a fatal error waits
       for all three and for nothing outstanding.
     - ``ports_quiesce_write_error``; top-level checker (no AXI request
       after ``quiesce_done``)
   * - AWC-R12
     - A replay ring read returns an error on a beat that the walk drops and
       reads again, for a RELEASE record's second pass or a stale slot. The
       error is lost, the walk ends normally and the ring is zeroed.
     - data corruption
     - The walk keeps every ring read error response of the run, used or
       not, and takes its fatal stop at once. The stop is reported once
       every ring read has returned, and nothing is zeroed.
     - ``replay_ring_error``; replay unit test ``ring_dropped_error``;
       replay checker
   * - AWC-R13
     - With 64 slots in use the intake still takes a write, and the read
       behind it waits thousands of cycles after its handshake for that
       write's slot.
     - bound missed
     - A valid write claims its slot and rows at its handshake, and
       ``desc_ready`` is low for a write while no slot or rows remain
       unclaimed.
     - ``ports_intake_full``, ``ports_intake_stream``; intake checker
   * - AWC-R14
     - An error response on replay's L2P read sets FATAL and stops the walk
       but is not logged as AXI_READ_ERROR.
     - specification gap
     - The CSR block logs replay's table read errors as AXI_READ_ERROR with
       host tag 0.
     - ``replay_l2p_error``; CSR checker
   * - AWC-R15
     - With DEBOUNCE 255 and a slow memory within the stated limits,
       ``quiesce_done`` comes 4,212 to 4,238 cycles after ``power_fail_n``
       falls, against a bound counted from the fall.
     - specification gap
     - The bound is counted from the take edge, where it holds for every
       DEBOUNCE value, and the checker asserts it there while the memory
       keeps the stated limits.
     - ``power_quiesce_take``; power-loss controller checker
