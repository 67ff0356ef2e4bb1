Bzura-GC interface specification
================================

Bzura-GC is the garbage collector of the SSD's flash translation layer. It
keeps a valid count for every superblock, picks the superblock with the fewest
valid MUs as the victim, moves each valid MU of the victim to a new PPA with a
flash copy and a conditional remap at the Bzura-AWC instance of the owning
shard, and erases the victim once nothing can map into it again, even after a
power cut and replay. Like Bzura-AWC it moves PPAs and LPNs only. Host data
never passes through it.

One instance serves the drive and talks to the four Bzura-AWC instances, one
per LBA shard. This document specifies everything that can be seen at the
collector's ports and registers. A testbench can be written from it alone.

Conventions
-----------

The collector has one clock, ``clk`` (425 MHz target), and one active-low
asynchronous reset, ``rst_n``, which must be deasserted synchronously to
``clk``. It shares the clock of the Bzura-AWC instances and has its own reset.

Every stream is a valid/ready interface with the rules of the Bzura-AWC
interface specification (Conventions): a transfer happens on a rising edge
where both valid and ready are high, a raised valid is held with a stable
payload until the transfer, and no ready depends on the same interface's
valid. Port groups with one lane per shard are packed, lane ``s`` in the
``s``-th slice (``rel_ppa[32*s+31:32*s]``).

Sizes used below are the specification's limits:

=====================================  ============
Limit                                  Value
=====================================  ============
Superblocks                            4,096
MU offsets per superblock (SB_PAGES)   32 to 2^20, a multiple of 32
Shards                                 4
Release FIFO per shard                 8 releases
Bad-page FIFO                          16 PPAs
In-flight entries (MAX_INFLIGHT)       1 to 256
Victims in progress                    2
Erase-wait queue                       4 superblocks
Free FIFO                              4,096 superblocks
AXI reads outstanding                  16
=====================================  ============

Addresses
---------

A PPA is ``{superblock, offset}``: bits 31:20 are the superblock and bits 19:0
the MU offset inside it. A global LPN ``L`` belongs to shard ``L[6:5]``, and
its shard-local LPN, which Bzura-AWC and its L2P table use, is
``{L[31:7], L[4:0]}``. The L2P entry of local LPN ``l`` of shard ``s`` is the
32-bit little-endian PPA at ``L2P_BASE[s] + 4 * l``. The value 0xFFFFFFFF means
unmapped.

Each sealed superblock has a summary in flash, written by the back end: one
32-bit global LPN for each MU offset from 0 to SB_PAGES - 1, and 0xFFFFFFFF
where the MU holds no host data. A LOAD_P2L command copies the summary of one
superblock into DRAM at P2L_BUF, entry ``o`` at ``P2L_BUF + 4 * o``. The flash
sequencer is given the same buffer address by firmware. P2L_BUF and every
L2P_BASE are 4 KiB aligned.

Ports
-----

Release inputs
~~~~~~~~~~~~~~

====================  =====  =====  ==========================================
Signal                Dir    Bits   Meaning
====================  =====  =====  ==========================================
``rel_valid``         in     4      a PPA is released, one bit per shard
``rel_ppa``           in     4x32   the PPA
``rel_reason``        in     4x3    0 OVERWRITTEN, 1 RETIRED, 2 ROLLED_BACK,
                                    3 GC_SOURCE, 4 GC_DROPPED
``rel_seq``           in     4x64   sequence number of the releasing record
``rel_ready``         out    4      taken
====================  =====  =====  ==========================================

Each lane connects to the release output of one Bzura-AWC instance. A release
of any reason subtracts one from the count of the PPA's superblock. A RETIRED
release also puts the PPA on the bad-page output. Each lane has a FIFO of 8
releases in front of the update pipeline. ``rel_ready`` is low while that FIFO
is full, while CTRL.HOLD is set, before STATUS.INIT_DONE and in reset. A
RETIRED release waits at the head of its FIFO while the bad-page FIFO is full,
so a full bad-page output holds back the lanes only through their own FIFOs.
Releases already in a FIFO are still applied while CTRL.HOLD is set.

Seal input
~~~~~~~~~~

====================  =====  =====  ==========================================
``seal_valid``        in     1      a superblock is sealed
``seal_sb``           in     12     the superblock
``seal_count``        in     21     number of PPAs the allocator granted from
                                    it
``seal_ready``        out    1      taken
====================  =====  =====  ==========================================

A seal adds ``seal_count`` to the superblock's count and turns it from OPEN to
SEALED. ``seal_ready`` is low while CTRL.HOLD is set, before STATUS.INIT_DONE
and in reset.

Free output
~~~~~~~~~~~

====================  =====  =====  ==========================================
``free_valid``        out    1      a superblock is free to open
``free_sb``           out    12     the superblock
``free_ready``        in     1      taken by the allocator
====================  =====  =====  ==========================================

The free output presents the free FIFO in order. Before it offers a
superblock, the collector turns its entry from FREE to OPEN. A superblock
whose entry is no longer FREE when it reaches the head of the FIFO (firmware
changed it) is dropped from the FIFO without being offered.

GC PPA grant
~~~~~~~~~~~~

====================  =====  =====  ==========================================
``grant_valid``       in     1      a destination PPA is available
``grant_ppa``         in     32     a PPA from the allocator's GC open
                                    superblock
``grant_ready``       out    1      taken
====================  =====  =====  ==========================================

The collector takes one PPA for every COPY it issues, including reissues after
a program failure. From then on the PPA is the collector's until it is mapped
by a LANDED remap, released by Bzura-AWC (GC_DROPPED), or released inside the
collector (see Relocation).

Bad-page output
~~~~~~~~~~~~~~~

====================  =====  =====  ==========================================
``bad_valid``         out    1      a PPA is retired
``bad_ppa``           out    32     the PPA
``bad_ready``         in     1      taken by firmware's bad-block table
====================  =====  =====  ==========================================

Every RETIRED release and every destination of a COPY that failed to program
appears here once, through a FIFO of 16 PPAs. PPAs of one lane and those of
failed copies each keep their own order. The order between them is free.

Flash command and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  =====  =====  ==========================================
``fcmd_valid``        out    1      command valid
``fcmd_op``           out    2      0 LOAD_P2L, 1 COPY, 2 ERASE
``fcmd_tag``          out    9      tag
``fcmd_src``          out    32     COPY: source PPA; LOAD_P2L and ERASE:
                                    ``{superblock, 20'b0}``
``fcmd_dst``          out    32     COPY: destination PPA; otherwise 0
``fcmd_ready``        in     1      taken
``fcpl_valid``        in     1      completion valid
``fcpl_tag``          in     9      tag of the command
``fcpl_status``       in     2      0 PASS, 1 READ_FAIL, 2 PROGRAM_FAIL,
                                    3 ERASE_FAIL
``fcpl_ready``        out    1      taken
====================  =====  =====  ==========================================

Completions may come in any order. A COPY has tag ``{0, entry}``, where
``entry`` is its in-flight entry, a LOAD_P2L has tag 0x100 and an ERASE 0x101.
At most one LOAD_P2L and one ERASE are outstanding at a time, and a COPY tag
is used again only after its completion. A command is outstanding from the
cycle after its ``fcmd`` transfer until its completion is taken. A completion
whose tag is not outstanding, including the tag of a command that has not yet
been transferred or that is transferred in the same cycle, is logged
(UNKNOWN_FTAG) and dropped. ``fcpl_ready`` can be low while the mover is busy. A COPY completion
with status ERASE_FAIL is handled as PROGRAM_FAIL, and a LOAD_P2L or ERASE
completion with any status other than PASS is a failure of that command.

Remap ports
~~~~~~~~~~~

========================  =====  =====  ======================================
``remap_req_valid``       out    4      conditional remap request, one bit
                                        per shard
``remap_req_tag``         out    4x8    GC tag (the in-flight entry)
``remap_req_lpn``         out    4x32   shard-local LPN to move
``remap_req_src_ppa``     out    4x32   PPA the LPN is expected to map to
``remap_req_dst_ppa``     out    4x32   programmed destination PPA
``remap_req_ready``       in     4      taken
``remap_rsp_valid``       in     4      answer valid
``remap_rsp_tag``         in     4x8    GC tag
``remap_rsp_result``      in     4x2    0 LANDED, 1 DROPPED, 2 ERROR
``remap_rsp_ready``       out    4      taken
========================  =====  =====  ======================================

Lane ``s`` connects to the GC port of the Bzura-AWC instance of shard ``s``.
Requests to one shard may be issued and answered in any order. Every answer
is taken. An answer whose tag does not name an in-flight entry waiting for an
answer from that shard is logged (UNKNOWN_RTAG) and dropped.

Read fence
~~~~~~~~~~

====================  =====  =====  ==========================================
``fence_req``         out    1      fence requested
``fence_ack``         in     1      every NAND read translated before
                                    ``fence_req`` rose has finished
====================  =====  =====  ==========================================

The fence is a valid/ready pair. ``fence_req`` rises before each erase and is
held until a cycle in which ``fence_ack`` is high, and it falls in the next
cycle. ``fence_ack`` is ignored while ``fence_req`` is low.

AXI4 read master
~~~~~~~~~~~~~~~~

The collector reads the summary buffer and the four L2P tables through one
AXI4 master with 128-bit data and 40-bit addresses. It has the read channels
only (``axi_arid`` to ``axi_arprot``, ``axi_rid``, ``axi_rdata``,
``axi_rresp``, ``axi_rlast`` and their valids and readies), with 4-bit IDs.

=======================  ===================================================
Property                 Value
=======================  ===================================================
Burst type and size      INCR, 16 bytes a beat
AxCACHE, AxPROT, AxLOCK  0011, 000, 0
Summary reads            8 beats (128 bytes, 32 entries), IDs 0 to 3
L2P reads                1 beat, IDs 4 to 15
ID reuse                 only after the last beat of the read returned
Outstanding              at most 16 reads, 4 summary and 12 L2P
``axi_rready``           high from the second cycle after reset
=======================  ===================================================

Read data of different IDs may interleave. An error response on a summary
read ends that scan as failed. An error response on an L2P read skips that
MU. Both are logged as AXI_READ. The interconnect and the DRAM controller
must be reset with the collector, as for Bzura-AWC.

APB4 slave
~~~~~~~~~~

``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``,
``pstrb[3:0]``, ``pprot[2:0]`` in, and ``pready``, ``prdata[31:0]``,
``pslverr`` out. Transfers complete with no wait state. ``pready`` is low in
reset and in the first cycle after it. ``pprot`` is ignored.

Power and interrupt
~~~~~~~~~~~~~~~~~~~

==================  =====  =====  ================================================
``power_fail_n``    in     1      board comparator, asynchronous, low = failing
``irq``             out    1      level interrupt, OR of enabled IRQ_STATUS bits
==================  =====  =====  ================================================

Superblock states and counts
----------------------------

Every superblock has a table entry of a state and a signed 22-bit count.

========  =====  ===========================================================
State     Code   Meaning
========  =====  ===========================================================
ABSENT    0      after reset, and for superblocks firmware never declares
FREE      1      erased, waiting in the free FIFO
OPEN      2      offered to the allocator, which grants PPAs from it
SEALED    3      full, a candidate victim
VICTIM    4      claimed by the collector and being relocated
ERASING   5      relocated with a count of 0, waiting for the erase rule
STUCK     6      could not be emptied, left to firmware
BAD       7      failed to erase
========  =====  ===========================================================

The count is the number of PPAs granted from the superblock minus the number
released from it. A release of any reason, a RETIRE of a failed copy's
destination and a destination released inside the collector each subtract
one. A seal adds the granted number. An OPEN superblock therefore has a count
of 0 or below, and a SEALED one between 0 and its granted number. Because
Bzura-AWC releases every allocated PPA exactly once, a count of 0 means that
no LPN maps into the superblock and none can come to.

The collector makes these transitions itself:

=====================  ====================================================
Transition             Cause
=====================  ====================================================
FREE to OPEN           the superblock reaches the head of the free FIFO
OPEN to SEALED         seal input
SEALED to VICTIM       the selector claims it
VICTIM to ERASING      its relocation finished with a count of 0
ERASING to FREE        a passing erase (count set to 0, pushed to the free
                       FIFO)
ERASING to BAD         a failing erase
VICTIM to STUCK        rescan limit reached, or finished with a count below 0
ERASING to STUCK       count not 0 when the erase is about to start
=====================  ====================================================

These events are logged and the update is still made:

* a release into a FREE, ABSENT or BAD superblock (RELEASE_STATE);
* a seal into a superblock that is not OPEN (SEAL_STATE). The count is added
  and the state is left unchanged;
* any update after which an OPEN entry has a count above 0, or a SEALED,
  VICTIM or ERASING entry a count below 0 (COUNT_LIMIT).

Every superblock that becomes FREE, by a passing erase or by a firmware table
change, is pushed into the free FIFO. A change to FREE of an entry that is
already FREE or OPEN is refused and logged (FREE_REFUSED), so no superblock is
queued twice by the collector. If firmware moves a queued superblock out of
FREE and back, it can be queued again. A push into a full free FIFO is dropped
and logged (FREE_FIFO_FULL). STATUS.FREE_COUNT counts the FREE entries.

Every change goes through one update pipeline that takes one update per
cycle. Updates of one entry in back-to-back cycles are all applied. Updates
from different sources (the four release lanes, the seal input, firmware and
the collector's own units) are applied in an order that is free, and their
effect on the count is the same in every order.

After reset the table is swept to ABSENT with a count of 0, which takes about
1,030 cycles. STATUS.INIT_DONE rises at the end of the sweep. The release,
seal and grant inputs are not ready and no table access starts before it.
Flash completions and remap answers are taken during the sweep, logged and
dropped, so answers from before the reset drain. CTRL.HOLD is set by the
reset, so the release and seal inputs stay not ready after the sweep until
firmware has mounted the table and cleared HOLD. Firmware mounts the table by
declaring every superblock with table operations, then writes HEAD_SEQ and all
four FLOOR registers, and clears HOLD (usually in the same write that sets
CTRL.ENABLE).

Collection
----------

Selection
~~~~~~~~~

Collection runs while CTRL.ENABLE is set and STATUS.FREE_COUNT is below GC_LOW,
until FREE_COUNT reaches GC_HIGH. Writing 1 to CTRL.FORCE runs one selection
pass and one claim whatever the free count and ENABLE. A forced pass claims its
victim, which is then relocated and erased, even if ENABLE is cleared after the
FORCE write. A FORCE written before STATUS.INIT_DONE is set runs its pass once
it is set.

A selection pass reads every entry once in index order and keeps the SEALED
entry with the lowest count, the lowest index on a tie. Counts of SEALED
superblocks only fall, so the result's count when the pass ends is at most the
count that every superblock that stayed SEALED through the pass had when the
pass began. A superblock sealed during a pass can be missed until the next
pass. A forced pass makes one claim attempt, and a refused claim starts a new
pass only while collection runs. No pass or claim starts once a power failure
is taken. A result whose count is above VICTIM_MAX_VALID is not used. The result
is claimed (SEALED to VICTIM) in the update pipeline, which checks that it is
still SEALED; if it is not, a new pass starts. The next pass runs while the
current victim is being relocated, and its claimed result waits until the
collector can take another victim.

Relocation
~~~~~~~~~~

The collector works on at most two victims at a time: one being scanned and
one whose scan has ended and whose last copies are finishing.

For a victim it issues LOAD_P2L and waits for the completion, then reads the
summary in bursts of 32 entries with up to four bursts outstanding. Each entry
that holds an LPN becomes an L2P read at its shard's table, with up to twelve
outstanding. When the L2P entry equals the MU's PPA, the MU is valid and is
relocated. Otherwise it is skipped: the MU was overwritten, or its new
mapping is durable but not yet applied (the rescan covers the second case).
Entries at offsets from SB_PAGES on are not read. SB_PAGES is sampled when a
scan starts, and P2L_BUF and L2P_BASE must not change while STATUS.SCANNING is
set.

An error response on a summary read stops the scan from issuing further
reads. Reads already issued return, valid MUs found by them are still
relocated, and the scan then ends as failed, which counts like a victim whose
count did not settle (rescan or STUCK). An error response on an L2P read skips
that MU and does not fail the scan.

A valid MU takes a free in-flight entry (its index is the GC tag and the low
bits of the flash tag) and a destination PPA from the grant input, and a COPY
is issued. The outcome of each copy is:

=====================  ======================================================
Outcome                Action
=====================  ======================================================
COPY PASS              remap request to the shard (tag, local LPN, source,
                       destination)
LANDED                 entry freed. Bzura-AWC maps the destination and
                       releases the source (GC_SOURCE)
DROPPED                entry freed. Bzura-AWC releases the destination
                       (GC_DROPPED)
ERROR                  entry freed. Nothing was released, so the collector
                       subtracts one from the destination's superblock and
                       logs REMAP_ERROR (detail: source PPA)
COPY PROGRAM_FAIL      the destination is retired: one subtracted from its
                       superblock and the PPA on the bad-page output. The
                       copy is issued again with a new destination, up to
                       COPY_RETRY times. After the last failure the source
                       is logged (COPY_RETRY) and the entry freed, and
                       nothing more is released
COPY READ_FAIL         the source is logged (COPY_READ_FAIL), one is
                       subtracted from the unused destination's superblock
                       and the entry is freed
=====================  ======================================================

Every destination therefore leaves exactly once. After a copy failure the
source stays valid, so its victim cannot reach a count of 0 and ends STUCK
after its rescans. MAX_INFLIGHT limits the entries in use. Entries of both
victims can be in flight, and the order of COPY commands, remap requests and
their completions is free.

Erase rule
~~~~~~~~~~

A victim is finished when its scan has ended, none of its in-flight entries
is left, and every LANDED answer is matched by a GC_SOURCE release into it.
The collector keeps that balance (LANDED answers minus GC_SOURCE releases) per
victim because Bzura-AWC does not order an answer against its release, and the
finish waits while it is above 0. A balance below 0 does not hold the finish,
because a GC_SOURCE release of a remap from before a collector reset, or one
sent again by replay, can reach a later victim of the same superblock. Safety
rests on the count. At the finish the collector reads the victim's count:

* below 0: the victim becomes STUCK, STUCK is logged and IRQ bit 2 is set;
* above 0: it waits up to SETTLE cycles for trailing releases, checking the
  count at least every 64 cycles and at the end. If the count reaches 0 it
  goes on as below. If it is still above 0 at the end, the victim is scanned
  again, up to RESCAN_LIMIT times, and after that it becomes STUCK;
* 0: once all four FLOOR registers have been written since reset
  (STATUS.FLOORS_OK), it becomes ERASING and takes an erase-wait entry. Until
  then it waits at the finish. It also waits there while the erase-wait queue
  is full. When both victims wait for a free entry, either can take it, so
  the order in which those two are erased is free.

The erase-wait entry records, for each shard, the highest ``rel_seq`` taken on
that shard's release lane up to and including the cycle in which the entry
is taken. An entry taken before the floors would record a maximum that
misses the releases to be replayed, so no entry is taken before them. The running maximum of each shard starts
from the shard's FLOOR register, which firmware writes after every reset of
the collector (that shard's next sequence number minus one), because releases
made before the reset can still be replayed. A floor write raises the
maximum to the floor if it is lower. Entries wait in order, and the oldest is
erased only when all of these hold:

1. all four FLOOR registers have been written since reset;
2. for every shard, HEAD_SEQ of that shard, which firmware writes after each
   checkpoint, is above the recorded maximum, so replay after a cut cannot map
   or release a PPA of the superblock again;
3. its count, read again, is 0 (otherwise it becomes STUCK and is logged);
4. the read fence has been acknowledged after the conditions above held, so
   no NAND read translated before its release is still pending.

A victim or an erase-wait entry whose superblock firmware has meanwhile moved
to another state (a table change refused by its expected state) is dropped
without a log entry. Then ERASE is issued, within 64 cycles of the fence acknowledge while the
flash command stream accepts. A passing erase makes the superblock FREE with a
count of 0 and pushes it into the free FIFO. A failing one makes it BAD, logs
ERASE_FAIL and sets IRQ bit 3. One erase is outstanding at a time.

No in-flight entry can name an ERASING superblock, because the finish waits
for the victim's entries, and the destinations of copies come from the GC open
superblock, which is never a victim while it is open. The allocator may seal
it once its last PPA is granted, while copies into it are still in flight. As
a victim it can then need a rescan for the MUs whose remaps had not yet
landed, and with RESCAN_LIMIT 0 it becomes STUCK.

Recount
~~~~~~~

Firmware can ask for a recount of one superblock with RECOUNT. It runs the
scan in count-only mode: LOAD_P2L, the summary reads and the L2P reads, and it
counts the valid MUs without moving them. It starts only while the collector
has no victim in progress, and it waits for that otherwise. The result is in
RECOUNT_RESULT. The recount changes no table entry.

Power failure and reset
-----------------------

``power_fail_n`` passes a two-flop synchronizer and a debounce. A low run is
taken on its DEBOUNCE-th cycle, and a shorter run is counted as a glitch
(CNT_GLITCHES). The take falls DEBOUNCE + 1 cycles after the pin falls,
counting the synchronizer, and no glitch is counted after it. Once a power
failure is taken, STATUS.FROZEN and IRQ bit 4 are
set until reset, and no new AXI read, flash command, remap request, fence
request or free offer starts from the fourth cycle after the take. A valid
already raised stays until its transfer. Outstanding AXI reads, flash
completions and remap answers are still taken and dropped. An ERASE
completion taken after the take changes no table entry and leaves its
erase-wait entry in place, so STATUS.ERASE_WAIT still counts it and
STATUS.IDLE stays low until reset. The release and
seal inputs and the table keep working, so firmware can still read counts.

The collector keeps no persistent state. Its table is lost at the cut, and
firmware rebuilds it at mount with table writes under CTRL.HOLD and recounts.
Bzura-AWC's journal carries every remap. A count that firmware writes must
include every release still to come into the superblock, and replay sends
again the releases of every record after the checkpointed head. A count taken
from the L2P table after replay, as a recount gives it, is therefore one low
for each such release still to arrive, and firmware must add them.

A reset of the collector alone, while the shards run, must be asserted as well
as released synchronously to ``clk``. The remap request ports change their
payload when the queue's read pointer resets, so an asynchronous assertion can
hand a shard a remap that mixes two entries. Such a reset drops its in-flight
entries, its victims and its free FIFO. Answers and completions that arrive
afterwards for unknown tags are logged and dropped. The destinations of those
copies stay counted in their superblock until firmware recounts it, and a
victim in progress stays VICTIM in firmware's rebuilt table unless firmware
declares it otherwise. After the reset firmware must write all four FLOOR
registers before any victim can take an erase-wait entry. Releases and seals
wait in the shards until firmware has rebuilt the table and cleared CTRL.HOLD,
which the reset sets. A release that firmware lets in while an entry is still
ABSENT is logged (RELEASE_STATE) and counted there, and a later table write
overwrites that count.

A collector that has stopped, as the Registers section defines it, has no flash
command and no remap request outstanding, so a reset then leaves nothing
behind. A reset of a busy collector, for example to recover from a fault, can
leave both, with the rules below.

The flash sequencer can still hold collector commands from before the reset.
The reset collector issues no flash command until firmware sets CTRL.ENABLE,
writes CTRL.FORCE or writes RECOUNT, and from then on it can reuse the tags of
those commands at once. Firmware must therefore wait until the sequencer has
finished or dropped every collector command that it took before the reset
before it does any of the three. A completion that the sequencer delivers in
the meantime is logged (UNKNOWN_FTAG) and dropped, and such completions can
fill the error log. If firmware starts the collector earlier, an old
completion is taken for the new command with the same tag. An old COPY
completion then sends the remap of a destination that is still being
programmed, an old LOAD_P2L completion starts a scan before the new summary is
in the buffer, and an old ERASE completion frees a superblock that has not
been erased. The new collector can also erase the victim of an old COPY while
that COPY still reads its source.

A shard can also still hold a remap request from before the reset, and no
register shows such requests. Its answer is logged (UNKNOWN_RTAG) and dropped
only while no new entry with the same GC tag waits for an answer from that
shard. Otherwise the old answer is taken for the new copy, whose entry is
then freed before its own remap is answered, and that later answer is logged
and dropped. The destination of the new copy may then be counted in its
victim wrongly, which can leave the victim STUCK. Firmware that resets a busy
collector while a shard holds back its answers (APPLY_PAUSE, a long ring
stall) should reset the shards with it.

Every destination dropped by a reset or a cut while its copy waited for its
remap stays counted in the GC open superblock. The allocator must therefore
keep a reserve of at least MAX_INFLIGHT destinations for each reset or cut it
has to survive before firmware recounts, or a later victim can wait for a
destination forever.

After a cut, firmware rebuilds the table in this order. It waits for
STATUS.INIT_DONE, with CTRL.HOLD still set from the reset. It then writes every
superblock with the table's WRITE operation, as the table below gives it,
writes HEAD_SEQ and all four FLOOR registers, and clears HOLD. The counts come
from the replayed L2P tables and the releases that replay will still send,
never from the collector.

=========================================  ===============================================
Superblock at the cut                      State and count written
=========================================  ===============================================
FREE                                       FREE, 0
OPEN                                       OPEN, PPAs mapped or with a release still to
                                           come, minus the PPAs granted so far (the seal
                                           adds those)
SEALED, VICTIM, ERASING or STUCK           SEALED, PPAs mapped or with a release still to
                                           come
ERASE outstanding, or its completion       SEALED, 0, so that it is collected and erased
dropped after a power failure was taken    again
BAD                                        BAD, 0
=========================================  ===============================================

A copy destination with no durable remap record at the cut is neither mapped
nor released, so it is left out of the counts. Replay sends no remap answer. A
reset of a Bzura-AWC shard likewise abandons every remap request it has
accepted and not answered, so the collector must be reset with the shards and
its table rebuilt as after a cut.
The collector takes no release or seal while HOLD is set, so releases that
replay sends before HOLD is cleared wait in the shards.

Firmware must write a HEAD_SEQ only for a head whose records have released
every PPA to the collector. A release lost at a cut after its record passed
the head is never sent again, and its superblock then stays one high and ends
STUCK.

Interactions
------------

These are the outcomes where requests meet on one superblock, PPA or LPN.

* A LANDED answer and its GC_SOURCE release may arrive in either order. The
  victim finishes only when both have arrived.
* A host overwrite of an LPN while its copy is in flight makes the remap
  DROPPED. A host overwrite that Bzura-AWC has journaled but not yet applied
  when the scan reads the L2P entry makes the scan see the old PPA, and the
  remap is then DROPPED too. In both cases the source's release arrives as
  OVERWRITTEN.
* A release into a victim or ERASING superblock is counted like any other. A
  count below 0 at the finish or before the erase makes the superblock STUCK.
* The fence is requested only after the HEAD_SEQ condition holds, so a fence
  acknowledge always follows the last release that the erase depends on.
* A firmware table change and a release of the same superblock are both
  applied, in either order. A firmware write of an absolute count is taken
  only while CTRL.HOLD is set, because it would otherwise race with releases
  and seals. The collector's own units still change entries under HOLD, so
  firmware should stop the collector, as the Registers section describes,
  before an absolute write.
* A superblock that firmware moves out of FREE while it waits in the free FIFO
  is dropped at the head of the FIFO.
* A recount and a victim never run at once. A recount that is asked for
  while a victim is in progress waits.

Registers
---------

The registers are 32 bits wide. Unmapped addresses, reads of write-only
registers and writes to read-only registers complete with PSLVERR, and such a
read returns 0. PSTRB selects the bytes written, and a byte whose strobe is
low keeps its value (a pulse or command field in such a byte reads as 0). A
refusal is judged on the value the register would hold after the byte merge. A
64-bit register is read as LO then HI. Reading LO returns the committed low
half and captures the high half in a holding register of that pair, which the
HI read returns. Writing LO stages the low half, and writing HI commits both
halves at once, so the collector never sees half of a new value.

===========  ===================  ======  =================================================
Offset       Name                 Access  Fields (reset value)
===========  ===================  ======  =================================================
0x000        ID                   RO      0xB2A7_6C01
0x004        CTRL                 RW      [0] ENABLE (0), [2] HOLD (1); pulses that read 0:
                                          [1] FORCE, [8] CLEAR_COUNTERS
0x008        STATUS               RO      [0] INIT_DONE, [1] COLLECTING, [2] SELECTING,
                                          [3] SCANNING, [4] IDLE, [5] FLOORS_OK, [6] FROZEN,
                                          [10:8] ERASE_WAIT, [28:16] FREE_COUNT
0x00C        GC_LOW               RW      [12:0] (16)
0x010        GC_HIGH              RW      [12:0] (32)
0x014        VICTIM_MAX_VALID     RW      [20:0] (0x100000)
0x018        SB_PAGES             RW      [20:0] (1,024); a value that is 0, above 2^20
                                          or not a multiple of 32 is refused with PSLVERR
0x01C        MAX_INFLIGHT         RW      [8:0] (256); 0 or above 256 is refused
0x020        COPY_RETRY           RW      [3:0] (3)
0x024        RESCAN_LIMIT         RW      [3:0] (3)
0x028        SETTLE               RW      [15:0] (1,024)
0x02C        DEBOUNCE             RW      [7:0] (32); 0 is refused
0x030        P2L_BUF_LO           RW      [31:12] address bits 31:12 (0); [11:0] read 0
0x034        P2L_BUF_HI           RW      [7:0] address bits 39:32 (0)
0x040+8s     L2P_BASE_LO[s]       RW      [31:12] of shard s (0); [11:0] read 0
0x044+8s     L2P_BASE_HI[s]       RW      [7:0] address bits 39:32 (0)
0x060+8s     HEAD_SEQ_LO[s]       RW      checkpointed head of shard s, bits 31:0 (0)
0x064+8s     HEAD_SEQ_HI[s]       RW      bits 63:32 (0)
0x080+8s     FLOOR_LO[s]          RW      floor of shard s, bits 31:0 (0)
0x084+8s     FLOOR_HI[s]          RW      bits 63:32 (0); the write marks the floor written
0x0A0+8s     REL_SEQ_MAX_LO[s]    RO      running maximum of shard s, bits 31:0
0x0A4+8s     REL_SEQ_MAX_HI[s]    RO      bits 63:32
0x0C0        IRQ_STATUS           W1C     [0] ERRLOG, [1] ERRLOG_OVERFLOW, [2] STUCK,
                                          [3] ERASE_FAIL, [4] POWER_FAIL, [5] TABLE_DONE,
                                          [6] RECOUNT_DONE
0x0C4        IRQ_ENABLE           RW      same bits (0)
0x0C8        ERRLOG_STATUS        RO      [4:0] entries held, [8] OVERFLOW
0x0CC        ERRLOG_HEAD0         RO      oldest entry: [4:0] code; 0 when empty
0x0D0        ERRLOG_HEAD1         RO      oldest entry: detail
0x0D4        ERRLOG_POP           WO      [0] pop the oldest entry, [1] clear OVERFLOW
0x0E0        TBL_ARG              RW      [21:0] signed change or absolute count (0)
0x0E4        TBL_CMD              WO      [11:0] superblock, [14:12] state, [17:16] op:
                                          0 READ, 1 SET, 2 WRITE, 3 ADD
0x0E8        TBL_RESULT           RO      [21:0] count, [24:22] state, [30] REFUSED,
                                          [31] BUSY
0x0EC        RECOUNT              WO      [11:0] superblock
0x0F0        RECOUNT_RESULT       RO      [20:0] valid MUs, [30] FAILED, [31] BUSY
0x0F4        OUTSTANDING          RO      [4:0] AXI reads, [24:16] in-flight entries
0x100        CNT_RELEASES         RO      releases taken on all lanes
0x104        CNT_SEALS            RO      seals taken
0x108        CNT_PASSES           RO      selection passes ended
0x10C        CNT_VICTIMS          RO      victims claimed
0x110        CNT_VALID_MUS        RO      valid MUs found by scans and recounts
0x114        CNT_COPIES           RO      COPY commands, at their ``fcmd`` transfer
0x118        CNT_LANDED           RO      LANDED answers
0x11C        CNT_DROPPED          RO      DROPPED answers
0x120        CNT_REMAP_ERRORS     RO      ERROR answers
0x124        CNT_PROGRAM_FAILS    RO      COPY completions that failed to program
0x128        CNT_READ_FAILS       RO      COPY completions that failed to read
0x12C        CNT_RESCANS          RO      rescans
0x130        CNT_STUCK            RO      superblocks made STUCK
0x134        CNT_ERASES           RO      ERASE commands, as the flash port takes them
0x138        CNT_ERASE_FAILS      RO      erases that failed
0x13C        CNT_FREED            RO      superblocks taken from the free output
0x140        CNT_GLITCHES         RO      power_fail_n lows shorter than DEBOUNCE
===========  ===================  ======  =================================================

The counters are 32 bits, wrap, and clear on CTRL.CLEAR_COUNTERS. They read 0
in the cycle after the clear and count the events from that cycle on.
CNT_COPIES counts each COPY, reissues included, at its ``fcmd`` transfer.
CNT_ERASES counts an ERASE when the erase control hands it to the flash port,
which is before its ``fcmd`` transfer while ``fcmd_ready`` is low. An event in
the same cycle as a write of 1 to its IRQ_STATUS bit leaves the bit set. A
write of HEAD_SEQ_HI or FLOOR_HI takes effect in the following cycle, and
STATUS.FLOORS_OK shows the last floor written within 4 cycles. A COPY_RETRY
write applies to every failed COPY whose completion is transferred in the
write's access cycle or later, and a failure taken earlier and still queued in
the collector may be judged with either value. A MAX_INFLIGHT write applies to
the entries taken from the cycle after its access cycle. Entries in use are
kept when MAX_INFLIGHT is lowered below their number, and no entry is taken
until fewer are in use. IRQ_STATUS bits are set by their event and cleared by
writing 1. ``irq`` is high while any bit is set in both IRQ_STATUS and
IRQ_ENABLE.

STATUS.IDLE is high while no victim is in progress, no scan or recount runs and
the erase-wait queue is empty. It does not show a selection pass (SELECTING), a
forced pass that has not yet started, or a claimed victim that waits to start.
Such a victim can wait with IDLE high for one cycle, and unless a power failure
has been taken it starts on the next edge, which clears IDLE. The collector has
stopped once CTRL.ENABLE is clear, STATUS.INIT_DONE is set, and two STATUS
reads in a row, both made after the last write of CTRL, show IDLE set and
SELECTING clear. A stopped collector starts no pass, victim, flash command or
remap request until firmware sets ENABLE, writes FORCE or writes RECOUNT.

Table access
~~~~~~~~~~~~

Firmware reads and changes entries through TBL_ARG, TBL_CMD and TBL_RESULT.
Writing TBL_CMD starts one operation, which goes through the update pipeline
like any other update. TBL_RESULT.BUSY is high until it ends, within 64
cycles, and then TBL_RESULT holds the state and count after the operation and
IRQ bit 5 is set. TBL_RESULT reads 0x8000_0000 while BUSY. A write of TBL_CMD
while BUSY is refused with PSLVERR.

======  ======  ================================================================
Op      Name    Effect
======  ======  ================================================================
0       READ    none
1       SET     state := TBL_CMD.state, count := count + TBL_ARG
2       WRITE   state := TBL_CMD.state, count := TBL_ARG; only while CTRL.HOLD
                is set, otherwise refused and logged (WRITE_REFUSED)
3       ADD     count := count + TBL_ARG
======  ======  ================================================================

A refused operation (a WRITE without HOLD, or a SET or WRITE to FREE of an
entry that is FREE or OPEN) changes nothing and sets TBL_RESULT.REFUSED, with
the entry's state and count in TBL_RESULT. Because SET and ADD add a change
inside the pipeline, a release between firmware's read and its change is
never lost.

RECOUNT starts a recount, RECOUNT_RESULT.BUSY is high until it ends, and IRQ
bit 6 is set at the end. FAILED is set when the summary could not be loaded or
read. A write of RECOUNT while BUSY is refused with PSLVERR.

Error log
~~~~~~~~~

The error log is a FIFO of 16 entries. Software reads the oldest entry in
ERRLOG_HEAD0 and ERRLOG_HEAD1 and removes it with ERRLOG_POP. Each new entry
sets IRQ bit 0. When the log is full a new entry is dropped, and
ERRLOG_STATUS.OVERFLOW and IRQ bit 1 are set. Each of the six sources (the
table, the scanner, the mover, the erase control, the flash port and
WRITE_REFUSED) reaches the log through a queue of two entries, and an error
whose source queue is full in the cycle it is reported is dropped in the
same way, even while the log has room. An entry is visible in
ERRLOG_STATUS at most 16 cycles after its cause. Errors of one cycle may be
logged in any order.

====  ===================  ==================================================
Code  Name                 Detail
====  ===================  ==================================================
1     COUNT_LIMIT          superblock
2     RELEASE_STATE        released PPA
3     SEAL_STATE           superblock
4     FREE_REFUSED         superblock
5     WRITE_REFUSED        superblock
6     FREE_FIFO_FULL       superblock
7     UNKNOWN_FTAG         flash tag
8     UNKNOWN_RTAG         ``{shard, GC tag}`` in bits 9:8 and 7:0
9     REMAP_ERROR          source PPA
10    COPY_READ_FAIL       source PPA
11    COPY_RETRY           source PPA
12    P2L_FAIL             superblock
13    AXI_READ             summary: address bits 31:0; L2P read: global LPN
14    STUCK                superblock
15    ERASE_FAIL           superblock
====  ===================  ==================================================

Performance
-----------

These targets hold with the DRAM at 100 cycles of latency and 25% random
backpressure on AR and R, copies that take 2,000 cycles, and remap answers
within 200 cycles:

* the release lanes together take one release per cycle when no selection
  pass runs, and at least one every two cycles during a pass;
* a selection pass over 4,096 superblocks ends within 2,100 cycles while
  releases arrive at one every two cycles;
* the scanner reads entries whose MU is no longer valid at one every 10
  cycles or better, and valid MUs are relocated at one every 16 cycles or
  better;
* ERASE is issued within 64 cycles after the fence acknowledge, while the
  flash command stream accepts.
