Bzura-AWC microarchitecture
===========================

The block is built from eight units, a memory port and two small output
arbiters, all on one clock ``clk`` with the active-low asynchronous reset
``rst_n``. Every unit is a module with the ``bza_`` prefix, and every signal
between units carries the prefix of the unit that drives it (``in_`` intake,
``rl_`` range lock, ``sm_`` shadow map, ``pt_`` program tracker, ``cs_`` commit
sequencer, ``jw_`` journal writer, ``ap_`` apply engine, ``rd_`` L2P reader,
``ax_`` memory port, ``ca_`` completion arbiter, ``ra_`` release arbiter,
``cr_`` CSR block, ``pw_`` power-loss controller, ``rp_`` replay engine).
Widths and codes come from ``rtl/include/bza_params.vh`` and
``rtl/include/bza_defs.vh``.

.. code-block:: text

   descriptor --> bza_intake --+--> bza_range_lock <------------------+
                    |          |       | ready vector                 |
                    | alloc    |       v                              |
                    +-----> bza_prog_tracker   bza_commit_seq --> bza_journal_wr --> AXI (journal)
                    |          |  programs        ^  records           | durable
                    +-----> bza_l2p_read          |                    v
                    |   (prefetch, host reads)    |               bza_apply --> AXI (L2P), releases
                    +-----> bza_shadow_map <------+--------------------+
                                   rows, new and old PPAs

Units
-----

=====================  ============================================================
Module                 Contents
=====================  ============================================================
``bza_intake``         descriptor checks, slot allocator, row allocation, alloc broadcast
``bza_range_lock``     slot table, dependency matrix, read locks, apply window, stale masks
``bza_shadow_map``     new-PPA and old-PPA arrays, entry states, slot row table, row free list
``bza_prog_tracker``   PPA grants, program issue, completion counting, reissue, retire queue
``bza_commit_seq``     record selection, sequence numbers, ring space, apply backlog
``bza_journal_wr``     record build, CRC-32C, journal bursts, durability, completions
``bza_crc32c``         two-stage CRC-32C over 128-bit beats
``bza_apply``          apply queue, L2P bursts, forwarding history, releases, applied pointer
``bza_l2p_read``       prefetch of old PPAs and host read translation
``bza_axi_port``       AR and AW arbitration, read ID pool, W ordering, B and R routing
``bza_cpl_arb``        completion port arbiter
``bza_rel_arb``        release port arbiter
``bza_csr``            APB4 registers, counters, error log, interrupt
``bza_pwr_ctl``        power_fail_n synchronizer and debounce, freeze
=====================  ============================================================

Shared wrappers are ``bza_ram_1r1w`` (synchronous read, one read and one write
port, per-lane write enables), ``bza_fifo`` (valid/ready FIFO with occupancy),
``bza_reg_slice`` (registered output stage) and ``bza_sync`` (two-flop
synchronizer).

Output stage
~~~~~~~~~~~~

The memory port's AR, AW and W channels and the outputs of the completion and
release arbiters each end in a ``bza_reg_slice`` of their own width. The slice
holds a main entry, which drives the output, and one skid entry, which takes
the word that arrives while the main entry waits. Its ready is a register. It
is low in reset, in the first cycle after reset and while the skid entry is
full, so the arbiter in front of it never sees the downstream ready
combinationally. A word taken is shown in the next cycle, and with the
downstream ready held high the slice takes and gives one word per cycle. The
data registers are not reset, because each output word is qualified by its
valid.

The release arbiter's slice also carries each release's source. A 2-bit count
per source goes up when the arbiter takes a release from that source and down
when the port takes one of its releases at ``rel_valid`` and ``rel_ready``.
The arbiter reports each count as a flag (``ra_ap_rel_held``,
``ra_jw_rel_held``, ``ra_rp_rel_held``), which is an OR of register bits. A
source counts a record's releases as gone only when its own release register
is empty and its flag is low, because a release still in the slice would be
lost at a power cut. Each source waits on its own flag alone, so a stream of
releases from one source never holds back another source's record.

Unit interfaces
---------------

All events named ``*_valid`` without a ``*_ready`` partner are single-cycle
pulses that the receiver must always accept. Where a ready exists, a transfer
happens in a cycle with both high, and the ready of a unit never depends
combinationally on the valid it qualifies unless stated.

Intake
~~~~~~

A write first takes a free slot from the intake's own 64-bit busy vector and
pops one row per touched group from the shadow map (``in_row_pop`` takes
``sm_row_head`` when ``sm_row_avail`` is high). When it has all rows, and
``pt_job_ready`` and ``rd_pf_ready`` are high, it raises ``in_rl_valid`` with the
slot, chunk and mask. The cycle of the handshake with ``rl_in_ready`` is the
allocation. In that cycle ``in_alloc_valid`` broadcasts the slot, first LPN,
count, mask, host tag and row list to the shadow map (slot row table), the
program tracker (job), the L2P reader (prefetch job) and the commit sequencer
(slot information). Row ``g`` of ``in_alloc_rows`` (bits ``9g+8:9g``) is the row
of group ``g`` of the chunk and is meaningful only for touched groups.
A slot returns to the busy vector on ``ap_slot_free_valid`` (applied) or
``jw_slot_free_valid`` (rolled back after an abort). A read goes to the L2P
reader on the ``in_rd_*`` stream. Invalid descriptors are answered on the
``in_cpl_*`` stream to the completion arbiter.

Descriptors pass through a two-entry queue into the command stage. A valid
write claims its slot and rows at its descriptor handshake, not at its
allocation, so the queue never holds a write that will have to wait for them.
The descriptor's checks and group count are worked out at the port, and its
invalid flag travels through the queue with it. Two counters hold the claims:

================  ==============================================================
Register          Contents
================  ==============================================================
``write_claims``  valid writes taken and not yet freed, that is the slots in use
                  plus the writes in the queue and the command stage
``rows_owed``     rows that the writes in the queue and the command stage have
                  still to pop
================  ==============================================================

Besides the conditions that close the descriptor port, ``desc_ready`` for a
valid write needs ``write_claims`` below 64 and ``sm_rows_free`` at least
``rows_owed`` plus 8. One more write of any size then still finds a slot and
its rows, so no write held in the intake waits for either, and neither does a
descriptor behind it. Reads and invalid descriptors are counted by neither
register and are taken while the claims are at 64, so ``desc_ready`` depends
on the offered opcode, count and LPN through the port's own checks. Rows return to the free list before their slot is freed, and 512
rows are 8 for each of the 64 slots, so in this configuration the rows never
close the intake while a slot is unclaimed. A held write can still wait for
room in the completion queue (see Commit sequencer and journal writer) while
the host holds ``cpl_ready`` low, and the descriptors behind it wait with it.

Range lock
~~~~~~~~~~

Three requesters share one round-robin arbiter into the two-stage compare
pipeline: the intake (allocation), the L2P reader (lock or unlock of a read
lock) and the apply engine (window request or unlock). The ready of each is
the arbiter grant in that cycle and may depend on its valid. Stage 1 compares
chunk numbers and registers the match vectors. Stage 2 intersects masks,
qualifies by slot state, decides, writes the tables at the end of the cycle,
and patches the one table entry that the previous stage-2 request wrote. A
lock request is answered two cycles after its handshake on ``rl_rd_rsp_*`` or
``rl_ap_rsp_*`` with grant or deny and the entry index. Unlocks get no answer.
A denied requester asks again. A denied window request is held as the waiting
apply, and it blocks every new overlapping read lock until a window request is
granted.

Out-of-pipeline events update the slot table directly and are applied to the
stage-2 decision of the same cycle: ``pt_rl_done`` (every program passed),
``pt_rl_abort`` (slot aborting), ``cs_rl_seq`` (sequenced, clears the slot's
dependency column), ``jw_rl_durable``, ``ap_slot_free`` and ``jw_slot_free``
(slot freed, clears its column). An unlock of a prefetch lock sets the slot's
prefetch-complete bit in stage 2.

The arbiter turns round robin from the last winner, in the order intake,
reader, apply after reset. A grant takes the lowest free entry. On a deny, and
when idle, the response's entry index and stale mask are 0, and a GC grant
returns a stale mask of 0. An event on the slot being allocated in the same
cycle takes effect after the allocation, and a free always wins. An unlock of
a prefetch lock sets prefetch complete for the slot stored in the lock entry.
A GC window grant marks overlapping prefetched slots stale in the same way as
a commit's, because a GC remap changes the entry that a later commit would
otherwise release. An aborted slot must not be freed while its prefetch lock
is held, or the late unlock would mark the slot's next user as prefetched.

``rl_ready_vec`` is a combinational function of range-lock flops alone: valid,
not sequenced, not aborting, programmed, prefetch complete and an empty
dependency row.

``rl_ap_rsp_stale`` is the granted slot's stale mask. A window grant for a
commit marks the slot APPLYING and ORs the overlapping MUs of its mask into the
stale mask of every other valid slot with the same chunk whose prefetch is
complete.

Shadow map
~~~~~~~~~~

The arrays have one row per index and four 32-bit lanes, lane ``k`` in bits
``32k+31:32k``. Every read port returns data on ``*_data_valid`` exactly one
cycle after its request is accepted, and the requester must take it. The
new-PPA read port is shared by the journal writer and the apply engine through
``sm_jw_new_rd_ready`` and ``sm_ap_new_rd_ready``. The old-PPA read port and the
two slot-row-table read ports (``sm_jw_rows``, ``sm_ap_rows``, valid the cycle
after ``*_rows_rd_valid``) have one user each and are always ready. The
tracker's new-PPA write also sets the entry state to programming, and
``pt_sm_cpl_*`` sets it to programmed or failed. ``sm_pt_lookup_state`` returns
the state of ``pt_sm_lookup_tag`` one cycle after ``pt_sm_lookup_valid``.
A new-PPA read returns 0xFFFFFFFF in every lane whose entry is free or
failed, because an unissued lane still holds a former owner's PPA and a failed
lane's PPA already sits in the retire queue. ``sm_jw_new_rd_state`` carries the
four lane states beside the journal writer's read data. Freeing a row clears
its four entry states and returns it to the free list two cycles after the
free pulse, and ``sm_rows_free`` follows with the same delay. Freeing a row
that is already free raises ``sm_err_dfree`` and is otherwise ignored (of two
in one cycle, only the first is reported). The free list is two FIFO banks,
one per freeing unit, so two frees in one cycle never collide. After reset
the free list hands out rows 0 to 511 from a counter before it uses the
FIFOs.

Program tracker
~~~~~~~~~~~~~~~

Jobs wait in a queue of 64 entries, one per slot, in the order of their
allocation. Every queued job holds a slot, so ``pt_job_ready`` is high
whenever the intake has a free slot, and a write that waits for its PPAs
never holds the intake or the reads behind it. The queue is kept in RAM
behind ``bza_fifo``, and a job reaches the head of an empty queue three
cycles after its allocation. The head job takes every grant until its last
MU, so the first programs of the commands take their PPAs in allocation
order, and only reissues come between them.

For each job the tracker issues one program per MU, in MU order, one per
cycle: it takes a grant PPA, writes it to lane ``offset mod 4`` of the group's
row and sends the program request with tag ``row * 4 + lane`` in the same
cycle. A completion is looked up by tag in the shadow map. A completion whose
entry is not programming is dropped and reported on ``pt_err_tag``. When the
last program of a slot has passed, ``pt_rl_done`` pulses. The row owner table
keeps the slot and group of every row (512 by 9 bits), because a reissue
needs the MU offset. ``prog_cpl_ready`` falls for every completion while the
retire queue or the reissue queue might be full, with room kept for the
completion already in the pipeline, so no path runs from
``prog_cpl_status`` to the ready. After the freeze the ready stays high and
completions are dropped. The retire queue and
abort ports (``pt_retire_*``, ``pt_rollback_vec``, ``cs_pt_*``, ``jw_pt_*``) carry
the failure path.

Commit sequencer and journal writer
-----------------------------------

The commit sequencer picks a slot from ``rl_ready_vec`` when the apply backlog
is below 16 and the ring has room, assigns the next sequence number and the
tail offset, pulses ``cs_rl_seq`` and passes a record descriptor to the journal
writer (``cs_jw_*``). ``cs_jw_aux`` is header bits 63:32, the first LPN of a
COMMIT. The backlog counts records sequenced and not yet applied; it falls on
``ap_applied_valid``. ``cr_init`` starts a fresh journal at ``cr_head_off`` and
``cr_head_seq``.

The journal writer builds each record (header, payload rows read from the
shadow map with lanes outside the command set to ``0xFFFFFFFF``, CRC beat),
writes it in bursts that never cross a 4 KiB boundary or the ring end, and
keeps several records in flight. On the OKAY response of a record's last
burst it pulses ``jw_rl_durable``, pushes a completion into its own 64-entry
completion queue and pushes the record into the apply queue (``jw_ap_*``,
always accepted because of the backlog limit). After the first error response
no later record becomes durable and ``jw_fatal`` is set.

Fatal state
~~~~~~~~~~~

Every fatal cause (an error response on any write, on a prefetch, on a read
of the apply engine or on a replay read) sets the CSR block's fatal register,
which leaves it as ``cr_fatal`` and is STATUS.FATAL. The register is set one
cycle after the unit's own flag (``jw_fatal``, ``ap_fatal``, ``rd_fatal``,
``rp_fatal``) or ``ax_wr_err``, and the units obey it as follows:

* The commit sequencer offers no new record and no summary.
* The journal writer takes no record, makes none durable, so it pushes no
  completion and nothing into the apply queue, and loads no AW. A burst
  whose AW the memory port has not taken stays inside.
* The apply engine starts no record and hands the memory port no AW or AR.
  An apply whose AW was taken still sends its W beats and completes at its
  write response.
* The L2P reader loads no AR. An AR already in its request register still
  leaves.

The journal writer and the apply engine also stop on their own flag in the
same cycle. A write whose prefetch read failed is therefore never sequenced,
because its prefetch completes at least three cycles after ``rd_fatal``
rises, and ``cr_fatal`` stops the sequencer one cycle after it. Each unit
reports that it has stopped and will issue nothing more:

==============  ==========================================================
Signal          High when
==============  ==========================================================
``jw_stopped``  fatal, and every burst whose AW was taken has sent its W
                beats
``ap_stopped``  fatal, and no re-read or GC read is open from its AR to its
                last beat
``rd_stopped``  fatal, and every AR the reader loaded has had its AXI
                handshake
==============  ==========================================================

Record types and the summary
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The commit sequencer chooses the next record in the order power-fail summary,
RELEASE, then COMMIT and GC by round robin. A RELEASE record carries the
retire-queue entries not yet journaled and at most one aborted slot whose
programs have all completed and whose prefetch is complete. Retire entries,
aborted slots and GC requests are marked journaled when their record is
sequenced (``cs_pt_retire_take``, ``cs_pt_rollback_take``). Once a RELEASE
record is durable, ``bza_jw_release`` releases its PPAs on ``jw_rel_*``, pops
the retire entries, frees an aborted slot's rows and slot and posts its
PROGRAM_FAIL completion. The queue head is the hold (``jw_rel_hold``) that
keeps the applied pointer at the record. When a job finishes while the
release arbiter still holds some of its releases in its output stage, its
sequence number and start offset move into the linger registers, which hold
the pointer until the arbiter's count for the journal writer is 0. The oldest
such record is kept, so the hold always names the oldest record with a
release not yet taken, and the slot free and the completion do not wait for
the port. At most four RELEASE records can wait for their
releases, and while they wait the journal writer starts no further record.
RELEASE records never enter the apply queue or the backlog.

``bza_cs_gc`` holds the four GC requests. A request with equal or unmapped
PPAs leaves on ``cs_gc_err_*`` to the apply engine, which answers ERROR. The
queue takes a request only while the journal is open, which the sequencer
records at CTRL.INIT or at ``rp_init_valid``, while the registered reserve
flag shows room for the summary reserve, and while ``rp_busy``, ``cr_fatal``
and ``pw_freeze`` are low. ``gc_req_ready`` is the AND of that and a
registered not-full flag, so it leaves the block after one gate level. The
same open flag leaves the sequencer as ``cs_journal_open``, which the intake
adds to its ``desc_ready`` gate next to ``cs_reserve_ok`` and the CSR block
to STATUS.INTAKE_OPEN.

After ``pw_freeze`` no normal record starts. Once ``jw_idle`` shows that every
sequenced record is durable or failed, at most one summary is sequenced. Its
length comes from a running count of the touched groups of unsequenced
slots, so no scan is needed, and the builder walks those slots one row a
cycle, reading their masks from the sequencer's slot table through
``jw_cs_info_rd_*``. A summary of only its header and CRC beat is not
sequenced. The sequencer sets ``cs_summary_skip`` instead, because after a
replay of a full ring even those 2 beats may not fit. ``jw_summary_done``
rises when the summary is durable, or at once if the journal was never opened
or the summary was skipped. ``cs_reserve_ok`` keeps the intake and the GC port
closed while the ring lacks room for a full summary.

The completion queue holds 64 entries. The intake starts a write only while
the slots in use plus ``jw_cpl_pending`` are below 64, so the queue cannot
overflow when the host stops taking completions.

Apply engine
~~~~~~~~~~~~

The apply queue holds 16 durable records in sequence order. The head record
asks the range lock for a window entry. Once granted, the engine reads the
slot's rows, its new-PPA and old-PPA rows, resolves stale MUs through the
forwarding history or a re-read, and writes one strobed L2P burst. Up to eight
applies are in flight. At each write response, in order, it releases the old
PPAs that were mapped (reason overwritten, with the record's sequence
number) and frees the rows. Once the port has taken the last release, it
pulses ``ap_slot_free``, unlocks the window and pulses ``ap_applied_valid``
with the applied pointer (offset and sequence number of the next record).
A GC record likewise waits for its one release to be taken before it
unlocks. ``cr_apply_pause`` stops new window requests at a record
boundary, and ``ap_paused`` reports that no apply is in flight while paused.

A GC record asks for a window with ``ap_rl_gc`` and a one-MU mask, reads the
entry's group, and writes the destination only if the entry holds the
source. A landed remap enters the forwarding history. After the write
response the source is released (GC_SOURCE), or after the read the
destination is released (GC_DROPPED), and the answer leaves on
``ap_gc_rsp_*`` in record order. Error answers from the commit sequencer are
merged into the same port between records. An error answer waits for
``cr_gc_logged``, which the CSR block pulses once per ``ap_err_gc``, the cycle
after the GC_ERROR entry is written to the log or dropped.

While ``pw_freeze`` is high the engine ignores APPLY_PAUSE, writes COMMIT
records without forwarding or re-reads, and posts no release or GC answer.
A GC record still reads its entry and decides. ``ap_idle`` reports an empty
queue with nothing in flight. An error response on a re-read, a GC read or an
L2P write sets ``ap_fatal``, and ``ap_err_axi`` logs AXI_READ_ERROR. A
failed read stops the issue path before the record's AW, so its data are
never written or released.

Replay engine
~~~~~~~~~~~~~

Replay does not use slots, the shadow map or the apply engine. Nothing else
runs while it walks, so it applies each good record itself with a
read-modify-write of the L2P table, one record at a time. ``bza_rp_fetch``
reads the ring ahead into a 64-beat buffer with up to four bursts outstanding
and space reserved before each AR. ``bza_rp_walk`` checks the header over two
cycles, runs the CRC, applies the record and emits its releases in MU order.
A RELEASE record's payload is read a second time once its CRC has passed, so
no 515-beat buffer is needed. Ring reads use request tags 0 to 3 and table
reads tag 8. Replay writes with AXI ID 2 through the memory port's third write
port and releases through the release arbiter's third source, both at the
lowest priority, because the other requesters are idle during replay.
The stop point becomes the applied pointer, so a replay that stops without a
fatal error or a power failure sets ``rp_done`` and pulses ``rp_init_valid``
only after the port has taken every release of the walk.

The walk stops with reason 6 after a table read or table write whose
response was an error, and as soon as it sees an error response on any ring
read. A ring beat can be dropped with its response, by the rewind of a
RELEASE record, by a slot marked stale, or because it was read ahead past the
stop, so the walk takes the error from the response, not from the beat. It
keeps every ring read error of the run in ``ring_fault``. The response reaches
the walk two cycles before its beat could leave the fetch buffer, so the walk
never uses a beat with an error.

A ring read error sets ``wk_stop_fatal`` and reason 6 in the next cycle, in
every walk state, and the engine follows with ``rp_fatal`` one cycle later.
FATAL therefore rises two cycles after the error response, even while the
walk finishes a table transaction or the fetch drains. The walk stops at the
record it is on as soon as no transaction of its own is open, in the same
states as for a power failure. In a table read it waits for the last beat and
stops without writing, and in a table write it waits for the response and
stops before the releases. It never reaches the next record, so no record is
applied once the error has been seen. The record at the stop point has at
most its table write and part of its releases done, and the next replay
applies it again.

After the walk stops, the engine holds the stop (``stop_held``) until every
ring read has returned, and only then reports it on ``rp_stop_valid``. An
error on a read still open at the stop makes the held stop fatal with reason
6, so the zeroing, which waits for the report, never starts. The first error
beat of a table read also pulses ``rp_err_axi``, which the CSR block logs as
AXI_READ_ERROR with host tag 0, beside the apply engine's ``ap_err_axi``. An
error response on a zeroing write sets ``rp_fatal`` and ends the zeroing, and
the reported reason stays.

L2P reader
~~~~~~~~~~

Prefetch jobs arrive with the allocation broadcast and host reads on
``in_rd_*``. Each asks the range lock for a read lock of its class, and after
the grant reads the touched groups of its chunk in one burst. The read lock
index is the request tag. A prefetch writes each beat to the old-PPA row of
its group and unlocks after the last row is written. A host read stores its
beats in a per-lock buffer and unlocks at its last data beat, before any of
its completion beats is posted. Finished host reads are queued in the order
of their last data beats, and each posts its completion beats in one
contiguous run through the completion arbiter. Because a lock can be granted
again while its buffer still holds beats, a host read holds its AR until the
buffer of its lock has drained.

Lock requests and unlocks leave through one request register. Unlocks go
first, at most one request of each class is outstanding, and host and
prefetch requests take turns when both wait. A denied prefetch stays at the
head of its queue and asks again.

Prefetch jobs wait in a queue of 64 entries, one per slot, in the order of
their allocation. Every queued job holds a slot, so ``rd_pf_ready`` is high
whenever the intake has a free slot. A prefetch that waits at the head for
the write response of an overlapping apply therefore never holds the intake
or the reads behind it. The queue is kept in RAM behind ``bza_fifo``, and a
job reaches the head of an empty queue three cycles after its allocation.

Host reads enter a two-entry queue. A host read whose lock is denied steps
aside into a retry buffer of ``BZA_READ_RETRY`` (4) entries, so the read
behind it can ask for its own lock. The next host request is taken from one
of two sources:

* the head of the queue, only while a retry entry is free to take it on a
  deny,
* a retry entry, picked round robin among the valid entries, starting after
  the entry last asked for.

When both sources have a read they take turns. A retry entry is asked again
after every deny, with no back-off, and is freed by its grant. While all four
entries are held the queue head is not asked for, so the queue fills and
``rd_in_ready`` stays low until a stepped-aside read is granted.

The reader counts the read locks it holds, from the grant to the handshake of
the unlock. A host read is asked for only while a lock is still free with the
prefetch request in flight counted, so a host deny means a range conflict and
a read of a clear range does not step aside because locks ran out. A deny can
also fall in the few cycles between a slot being freed and its window unlock
reaching stage 2, and the next retry covers that case.

=================  ==========================================================
Register           Contents
=================  ==========================================================
``retry_valid``    one bit per retry entry, set by a step-aside and cleared
                   by the grant
``retry_tag``      host tag of the stepped-aside read
``retry_range``    chunk, first group, beat count and MU mask of the read
``retry_next``     entry where the next round-robin pick starts
``host_entry``     retry entry asked for, or the free entry that a denied
                   read from the queue takes
``locks_held``     read locks held by the reader, 0 to 8
=================  ==========================================================

Once ``pw_freeze`` is high no lock request of either class is made, and no
host read loads its AR. A host lock whose AR is still pending at the freeze,
or that is granted after it, moves straight from ``ar_pend`` to
``unlock_pend``, so its read is ended without reading and without posting
anything. Otherwise such a lock would wait for its buffer to drain, and with
it the host's ``cpl_ready``.

A host AR loaded before the freeze may still sit in the reader's request
register or in the memory port's AR slice, and it can no longer be withdrawn.
The memory port reports each reader AR that completes its handshake on the
AXI port (``ax_rd_ar_sent`` with its read tag), and the reader keeps one
``ar_unsent`` bit per lock from the load to that report. In the first freeze
cycle every host lock with its bit still set is marked in ``read_drop``. Such
a read still takes its beats and unlocks at its last beat, but it pushes
nothing into the finished-read queue and logs no read error. A host read
whose AR handshake came at or before the take edge finishes, posts its beats
whenever the completion output takes them, and unlocks at its last data beat
as usual. The boundary is therefore the AR handshake seen at the port, which
the specification names, and not the internal load. Prefetches that hold a lock finish as
usual too, because they never wait for a buffer. A read denied after the
freeze stays in the retry buffer, and reads still queued or stepped aside are
not completed, because the host reissues them after replay. Reset empties the
queue and the retry buffer with the rest of the reader.

After the freeze every held lock is therefore in exactly one of these phases:
AR pending (prefetches only, and an ended host read for one cycle), AR in the
request register, reading (possibly dropped), unlock pending, or unlock in
the request register. None of them waits for the completion output.

Power-loss controller
~~~~~~~~~~~~~~~~~~~~~

``bza_pwr_ctl`` synchronizes ``power_fail_n`` through ``bza_sync`` and counts
the low cycles against DEBOUNCE. A shorter low pulses ``pw_cnt_glitch``. A
taken power failure sets ``pw_taken`` and ``pw_freeze`` until reset.
``quiesce_done`` then rises when the first of three endings holds:

* replay was running at the take, and ``rp_quiesced`` is high,
* replay was not running, the summary is durable (``jw_summary_done``), and
  ``ap_idle`` and ``jw_idle`` are high,
* replay was not running, ``jw_stopped``, ``ap_stopped`` and ``rd_stopped``
  are high, and no AXI transaction is outstanding.

The memory port counts a read as outstanding only from its AXI handshake, so
an AR that waits in its output slice is covered by the stopped states of the
reader and the apply engine, not by the count.

Memory port
~~~~~~~~~~~

Read requesters present ``*_ar_*`` with a 4-bit request tag and must already
hold buffer space for the whole burst, because ``axi_rready`` is always high.
The port takes a free AXI ID from the pool of 16, issues AR and routes every R
beat back to its requester with the tag. The journal writer writes with AXI ID
0 and the apply engine with AXI ID 1. AW is arbitrated between them, W follows
AW order, and each B is routed by ID. At most 16 writes are outstanding. A
write response with an error raises ``ax_wr_err``.
