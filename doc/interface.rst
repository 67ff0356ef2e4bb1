Bzura-AWC interface specification
=================================

Bzura-AWC is the atomic write controller of one LBA shard of an NVMe SSD's
flash translation layer. It turns each write descriptor into flash programs,
records the finished command in a persistent journal, and only then changes
the L2P table in DRAM, so a reader or a power cut sees all of a command's new
mappings or none of them. Host data never passes through the block. It moves
32-bit PPAs and 32-bit shard-local mapping-unit numbers (LPNs) only. One
mapping unit (MU) is 4 KiB.

This document specifies everything that can be seen at the block's ports and
registers. A testbench can be written from it alone.

Conventions
-----------

The block has one clock, ``clk`` (425 MHz target), and one active-low
asynchronous reset, ``rst_n``, which must be deasserted synchronously to
``clk``. ``power_fail_n`` is the only asynchronous input.

Every stream is a valid/ready interface. A transfer happens on a rising edge
of ``clk`` where both valid and ready are high. Once the block raises a valid,
it keeps it and the payload stable until the transfer. The block never makes a
ready depend on its own valids, and the environment may wait for the block's
valid before raising its ready.

Sizes used below are the specification's limits:

================================  =========
Limit                             Value
================================  =========
Slots (atomic writes in flight)   64
MUs per command                   1 to 32
Shadow entries                    2,048 (512 rows of 4)
Read locks                        8
Read retry buffer                 4 reads
Apply window entries              8
Apply backlog                     16 records
Retire queue                      8 PPAs
GC request queue                  4
Journal ring                      256 KiB, 16,384 beats of 16 bytes
AXI reads outstanding             16
AXI writes outstanding            16
================================  =========

Ranges and chunks
-----------------

The FTL interleaves its four shards at 128 KiB, so every command of this
instance lies inside one aligned chunk of 32 MUs. A command names its first
LPN and a count. Its chunk is ``lpn[31:5]`` and its mask has bit ``m`` set for
every MU offset ``m`` from ``lpn[4:0]`` to ``lpn[4:0] + count - 1``. Two commands
overlap when they have the same chunk and their masks intersect.

A group is the four MUs ``4g`` to ``4g+3`` of a chunk, which share one 128-bit
beat of the L2P table. A command touches the groups ``g0 = lpn[4:2]`` to
``g1 = (lpn[4:0] + count - 1) >> 2``.

Ports
-----

Descriptor input
~~~~~~~~~~~~~~~~

================  =====  =====  ==================================================
Signal            Dir    Bits   Meaning
================  =====  =====  ==================================================
``desc_valid``    in     1      descriptor valid
``desc_ready``    out    1      descriptor accepted
``desc_opcode``   in     1      0 write, 1 read
``desc_tag``      in     16     host tag, returned in the completion
``desc_lpn``      in     32     first LPN
``desc_count``    in     6      number of MUs
================  =====  =====  ==================================================

A descriptor whose count is 0 or above 32, or whose range crosses its chunk
(``lpn[4:0] + count > 32``), is refused. It takes no slot and gets one
completion with status INVALID. ``desc_ready`` is low until the journal has
started (see Journal start), while CTRL.INTAKE_EN is 0, while the ring lacks
room for the summary reserve, while the block is fatal, after a power failure
has been taken, and in reset. Descriptors are taken in order. Every valid
write descriptor claims a slot and its shadow rows at its handshake. While a
valid write is offered, ``desc_ready`` is also low while 64 valid writes have
been taken whose slots are not yet free, and while the free shadow rows
(ROWS_FREE) are fewer than the rows still owed to the writes taken plus 8, the
rows of a whole chunk. ``desc_ready`` therefore depends on the offered
descriptor. Reads and invalid descriptors are still taken while the slot table
is full, and no descriptor that has been taken waits behind a write that lacks
a slot or rows.

The host tag is opaque to the block. Tags of commands in flight need not be
unique.

Completion output
~~~~~~~~~~~~~~~~~

================  =====  =====  ==================================================
Signal            Dir    Bits   Meaning
================  =====  =====  ==================================================
``cpl_valid``     out    1      completion beat valid
``cpl_ready``     in     1      completion beat taken
``cpl_tag``       out    16     host tag
``cpl_opcode``    out    1      opcode of the command
``cpl_status``    out    3      0 OK, 1 INVALID, 2 READ_ERROR, 3 PROGRAM_FAIL
``cpl_ppas``      out    128    read: four PPAs, lane ``k`` in bits ``32k+31:32k``
``cpl_mask``      out    4      read: lanes inside the read's range
``cpl_last``      out    1      last beat of the completion
================  =====  =====  ==================================================

A write completion and an INVALID completion are one beat with ``cpl_last``
high, ``cpl_mask`` 0 and ``cpl_ppas`` 0. A write completes with OK once its
journal record is durable (the write response of the record's last burst has
returned OKAY). A write that is aborted after repeated program failures
completes with PROGRAM_FAIL.

A read completion has one beat for each group the read touches, in group
order, and the beats of one read are never interleaved with other
completions. Lane ``k`` of the beat for group ``g`` holds the L2P entry of MU
``4g+k`` and ``cpl_mask`` bit ``k`` tells whether that MU is inside the read's
range. Lanes outside the range carry whatever the L2P beat held. A beat's
status is READ_ERROR if the AXI read of that beat or of an earlier beat of the
same read returned an error response, so the last beat carries the status of
the whole read. The PPAs of a READ_ERROR beat are undefined.

Completions of different commands may come in any order, except that the
OK completions of two overlapping writes come in submission order. A
PROGRAM_FAIL completion may come at any time after the command's last
program completion, because an aborted write changes no mapping.

The host may hold ``cpl_ready`` low for as long as it likes. Before a power
failure is taken, that can hold reads whose read locks wait for the output,
and any apply that overlaps them. Once the power failure is taken, nothing in
the block waits for ``cpl_ready``, so the quiesce bound holds whatever the
host does. After the take the output carries only the completions already
queued at the take edge and the completions of host reads whose table read
had its AR handshake at or before that edge. They leave whenever
``cpl_ready`` is high, before or after ``quiesce_done``, and a read completion
that leaves then always carries all of its beats. The Power loss section
defines the take edge and the reads that are ended.

PPA grant
~~~~~~~~~

================  =====  =====  ==================================================
``grant_valid``   in     1      a free PPA is offered
``grant_ready``   out    1      the PPA is taken
``grant_ppa``     in     32     the PPA; 0xFFFFFFFF must never be granted
================  =====  =====  ==================================================

The block takes one PPA for every MU it programs, including reissues. A taken
PPA is from then on the block's, until it appears on the release port or is
mapped in the L2P table. The first programs of the commands take their PPAs
command by command, in the order the commands were accepted, so a younger
command never holds the grant stream against an older one. Reissues may come
between them.

Program request and completion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =====  =====  ============================================
``prog_req_valid``     out    1      program request valid
``prog_req_ready``     in     1      taken by the flash sequencer
``prog_req_ppa``       out    32     PPA to program
``prog_req_lpn``       out    32     LPN of the MU
``prog_req_htag``      out    16     host tag of the command
``prog_req_offset``    out    5      MU offset in the chunk (``lpn[4:0]``)
``prog_req_tag``       out    11     program tag
``prog_cpl_valid``     in     1      program completion valid
``prog_cpl_ready``     out    1      completion taken
``prog_cpl_tag``       in     11     program tag of the request
``prog_cpl_ppa``       in     32     PPA of the request
``prog_cpl_status``    in     1      0 pass, 1 fail
=====================  =====  =====  ============================================

Each MU of a write is programmed once, plus once per failed attempt. Requests
of one command are issued in MU order, at most one per cycle. The program tag
is unique among outstanding programs and is reused only after its completion.
Completions may come in any order. A completion whose tag is not outstanding
is logged (UNKNOWN_PROG_TAG) and dropped. The completion's PPA must be the
request's PPA.

A failed program retires its PPA (the PPA is released with reason RETIRED once
a RELEASE record naming it is durable), takes a new PPA and is reissued with
the same tag. Each failure is compared with RETRY_LIMIT as it stands in the
cycle after the completion's transfer. When a command's failures exceed
RETRY_LIMIT it is aborted. It takes no PPA after the first rising edge that
follows the aborting completion's transfer, waits for all its outstanding
programs, releases all its PPAs with reason ROLLED_BACK once its RELEASE
record is durable, and completes with PROGRAM_FAIL. Its L2P entries never
change. Its rollback waits until its prefetch of the old entries is complete,
so no late prefetch can touch a slot that has been reused. Requests that took
their PPA at or before that edge can still be issued, and their PPAs are
rolled back or retired with the others. They wait in the block's request queue
of 4 entries, so while ``prog_req_ready`` is high they are all issued by the
fifth rising edge after the aborting completion's transfer. While failed PPAs
wait in a full retire queue, ``prog_cpl_ready`` may stay low.

Release output
~~~~~~~~~~~~~~

================  =====  =====  ==================================================
``rel_valid``     out    1      a PPA is released
``rel_ready``     in     1      taken
``rel_ppa``       out    32     the PPA
``rel_reason``    out    3      0 OVERWRITTEN, 1 RETIRED, 2 ROLLED_BACK,
                                3 GC_SOURCE, 4 GC_DROPPED
``rel_seq``       out    64     sequence number of the journal record that
                                released it
================  =====  =====  ==================================================

An applied COMMIT record releases, in increasing MU order, the PPA that each
of its MUs mapped before, unless that entry was unmapped. The releases of one
record come in order, but releases of different records may interleave in
any order. ``rel_seq`` names the record. RELEASE records release their PPAs
once they are durable, while COMMIT and GC records release theirs when they
are applied, so a RELEASE record's releases can come before those of an
earlier COMMIT.

The consumer of this port must keep two rules. A released PPA is no longer
mapped, but a NAND read translated before the release may still target it,
so the PPA's block must not be erased or reprogrammed while such reads are
pending. A released PPA must also not be erased or granted again until the
checkpointed head (HEAD_SEQ) has passed ``rel_seq``. Replay starts from the
checkpointed head and releases every PPA of the records after it a second
time. Until the head passes the record, the block can therefore still hand the
PPA back to the allocator, and a PPA reused earlier would then be released
while it holds live data.

GC port
~~~~~~~

=====================  =====  =====  ============================================
``gc_req_valid``       in     1      conditional remap request
``gc_req_ready``       out    1      taken
``gc_req_tag``         in     8      GC tag
``gc_req_lpn``         in     32     LPN to move
``gc_req_src_ppa``     in     32     PPA the LPN is expected to map to
``gc_req_dst_ppa``     in     32     already programmed destination PPA
``gc_rsp_valid``       out    1      response valid
``gc_rsp_ready``       in     1      taken
``gc_rsp_tag``         out    8      GC tag
``gc_rsp_result``      out    2      0 LANDED, 1 DROPPED, 2 ERROR
=====================  =====  =====  ============================================

A GC request is journaled as a GC record and applied in sequence order with
the commits. It lands only if the L2P entry still holds the source PPA. It
then maps the destination and releases the source (GC_SOURCE). Otherwise it
is dropped and the destination is released (GC_DROPPED). A request with equal
source and destination, or with either PPA 0xFFFFFFFF, is answered ERROR and
logged without a journal record. GC tags are opaque to the block and need not
be unique, like host tags.

``gc_req_ready`` stays low until the journal has started (see Journal start),
because a record sequenced before that would carry the reset sequence number.
Like the intake, the port is also closed while a replay runs, while the ring
lacks room for the summary reserve, after a fatal error and after a power
failure has been taken. A request offered while the port is closed waits
there, and none is lost. A request accepted and not yet answered when the
block is reset is abandoned, as the Reset section states.

The remap decision compares PPAs, so the source PPA of an accepted GC request
must not be granted again until the request has been answered. Otherwise a
write that reuses the PPA for the same LPN would make a stale remap land.

Power and status
~~~~~~~~~~~~~~~~

==================  =====  =====  ================================================
``power_fail_n``    in     1      board comparator, asynchronous, low = failing
``quiesce_done``    out    1      quiesce finished, sticky until reset
``irq``             out    1      level interrupt, registered OR of enabled
                                  IRQ_STATUS bits (one cycle behind them)
==================  =====  =====  ================================================

APB4 slave
~~~~~~~~~~

``psel``, ``penable``, ``pwrite``, ``paddr[11:0]``, ``pwdata[31:0]``,
``pstrb[3:0]``, ``pprot[2:0]`` in, and ``pready``, ``prdata[31:0]``,
``pslverr`` out. Transfers complete with no wait state. ``pready`` is low in
reset and in the first cycle after it. ``pprot`` is ignored.

AXI4 master
~~~~~~~~~~~

One AXI4 master with 128-bit data and 40-bit addresses carries every access to
the L2P table and the journal. The signals are the usual AXI4 ones with the
``axi_`` prefix (``axi_awid`` to ``axi_awprot``, ``axi_wdata``, ``axi_wstrb``,
``axi_wlast``, ``axi_bid``, ``axi_bresp``, ``axi_arid`` to ``axi_arprot``,
``axi_rid``, ``axi_rdata``, ``axi_rresp``, ``axi_rlast`` and the valids and
readies). IDs are 4 bits. There are no region, QoS or user signals.

=======================  ===================================================
Property                 Value
=======================  ===================================================
Burst type and size      INCR, 16 bytes a beat
AxCACHE, AxPROT, AxLOCK  0011, 000, 0
Read IDs                 any of 16, reused only after RLAST
Write IDs                0 for journal writes, 1 for L2P writes, 2 for
                         replay writes
Outstanding              at most 16 reads and 16 writes
Bursts                   never cross a 4 KiB boundary
``axi_rready``           high from the second cycle after reset
``axi_bready``           high from the second cycle after reset
=======================  ===================================================

Responses on one write ID return in order, as AXI requires. Read data of
different IDs may interleave. An error response on any write (journal or L2P)
is fatal: the block logs AXI_WRITE_ERROR, sets STATUS.FATAL and IRQ bit 0,
closes the intake, and waits for reset. An error response on a read of a host
read gives that read a READ_ERROR completion. An error response on an L2P
read of a prefetch, of the apply engine or of replay is fatal in the same way
and is logged as AXI_READ_ERROR with host tag 0. Nothing derived from a failed
read is used.

STATUS.FATAL and IRQ bit 0 are set on the first rising edge after the transfer
of a failing write response, and on the third after the transfer of a failing
read beat of a prefetch or of the apply engine. A STATUS read whose setup phase
is the cycle right after the transfer of a failing write response therefore
still reads FATAL clear. After the edge that sets FATAL, no record is sequenced
or becomes durable and no unit starts an AW or AR, so a write whose prefetch
failed is never sequenced or completed. Requests started at or before that edge
can still be issued after it, at most two AWs and three ARs, because they wait
in the port's two-entry output stages and, for one AR, in the L2P reader. The W
beats of every issued AW follow. Transactions already issued finish,
completions already queued are posted, and an apply whose L2P write was issued
releases at its write response. A host read in the block when FATAL is set
completes if its table read's AR is issued, before or after that edge, and is
never completed otherwise. Replay's errors are given in the Replay section.

The AXI interconnect and the DRAM controller must be reset together with the
block, because responses to transactions issued before a reset cannot be
matched afterwards.

Memory layout
-------------

L2P table
~~~~~~~~~

The entry of LPN ``L`` is a 32-bit little-endian PPA at
``L2P_BASE + 4 * L``. The value 0xFFFFFFFF means unmapped. L2P_BASE is 4 KiB
aligned. Chunk ``c`` occupies the 128 bytes at ``L2P_BASE + 128 * c``, and every
L2P access of a command is one burst over its touched groups, so it never
crosses 4 KiB. A COMMIT writes with byte strobes covering only its own MUs.
The table must be initialized by firmware before intake is enabled.

Journal ring
~~~~~~~~~~~~

The journal is a ring of 16,384 beats of 16 bytes at JNL_BASE in the
persistent buffer. JNL_BASE is 4 KiB aligned. A ring offset is a beat index,
and beat ``o`` is at ``JNL_BASE + 16 * o``. Records are whole beats and follow
one another with no gap. A record that reaches the end of the ring continues
at offset 0. Journal bursts are at most 16 beats and never cross a 4 KiB
boundary.

Every record carries a 64-bit sequence number. Records are written in
sequence order, and the sequence numbers of the records in the ring increase
by one from the head to the tail. A record becomes durable when the write
response of its last burst returns OKAY and every earlier record is durable.
After the first error response no later record becomes durable.

Record format
~~~~~~~~~~~~~

The first beat is the header.

=========  ===========  ===================================================
Bits       Field        Meaning
=========  ===========  ===================================================
7:0        magic        0xA7
9:8        type         1 COMMIT, 2 GC, 3 RELEASE
11:10      flags        bit 10 set on the power-fail summary
23:12      length       beats in the record, header and CRC beat included
29:24      count        COMMIT: number of MUs, 1 to 32; otherwise 0
31:30      reserved     0
63:32      aux          COMMIT: first LPN; GC: LPN; RELEASE: section counts
127:64     sequence     sequence number of the record
=========  ===========  ===================================================

In a RELEASE header the aux word holds the number of payload beats of each
section: retired in bits 35:32, rolled back in bits 47:36 and GC dropped in
bits 51:48. Bits 63:52 are 0. Every lane of a RELEASE payload that is not
0xFFFFFFFF names one PPA, released with the reason of its section. A
RELEASE record is never longer than the summary reserve (517 beats), and
replay treats a longer one as a length error.

The payload follows the header.

=========  ======================  ===========================================
Type       Length                  Payload
=========  ======================  ===========================================
COMMIT     2 + groups touched      one beat per touched group, in group order;
                                   lane ``k`` is the new PPA of MU ``4g+k``,
                                   0xFFFFFFFF for MUs outside the command
GC         3                       [31:0] source PPA, [63:32] destination PPA,
                                   [71:64] GC tag, other bits 0
RELEASE    2 + payload beats       sections retired, rolled back and GC
                                   dropped, in that order, each in whole
                                   beats of four lanes, unused lanes
                                   0xFFFFFFFF
=========  ======================  ===========================================

The last beat holds in bits 31:0 the CRC-32C of every earlier beat of the
record, and 0 in bits 127:32. The CRC is the Castagnoli CRC (reflected
polynomial 0x82F63B78, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF) over
the record's bytes in address order. Byte 0 of a beat is bits 7:0.

Ring space
~~~~~~~~~~

The head is the checkpointed head in HEAD_OFF and HEAD_SEQ. The used part of
the ring is ``(TAIL_OFF - HEAD_OFF) mod 16384`` beats. A record of ``L`` beats
may start only if ``used + L + 517 < 16384``. The 517 beats are the summary
reserve, the largest power-fail summary: ``2 + 8 * 64`` beats of rolled-back
rows plus 2 beats for the retire queue and 1 for the GC queue. Only the
power-fail summary may use the reserve, and it too never reaches the head.
While no record can start for lack of space, the sequencer waits, counts the
stall in CNT_RING_STALLS and raises IRQ bit 5. Firmware frees space by moving
the head.

Journal start
-------------

The journal is started once after each reset, either by CTRL.INIT for a fresh
journal or by a replay that finishes without a fatal error (see Replay). In
this document the journal has started once either of these has happened
since reset. Until then the intake and the GC port stay closed, and a power
failure writes nothing to the ring. ``desc_ready`` and ``gc_req_ready`` can
rise 2 cycles after the access phase of the INIT write, or in the cycle after
STATUS.REPLAY_DONE is set.

CTRL.INIT sets the tail, the next sequence number and the applied pointer to
HEAD_OFF and HEAD_SEQ, DURABLE_OFF to HEAD_OFF and DURABLE_SEQ to HEAD_SEQ
minus one, without reading the ring. The registers show the new values at most
4 cycles after the write. The ring must then hold no valid record whose
sequence number is HEAD_SEQ or higher, because a later replay cannot tell such
a record of an earlier journal from one of its own and would apply it. A ring
cleared to zero meets this, and so does a HEAD_SEQ above the sequence number of
every record written to the ring since it was last cleared.

CTRL.INIT and CTRL.REPLAY_START are accepted only while neither has been
accepted since reset. A CTRL write that sets both, or that sets either once
one of them has been accepted, completes with PSLVERR and changes nothing,
including INTAKE_EN and APPLY_PAUSE. The bits are judged only in a write
whose PSTRB[1] is set. After a replay that ends with a fatal error, only a
reset starts the journal.

Command lifecycle
-----------------

A write takes a slot and one shadow row for every group it touches, programs
every MU, and is then sequenced: it gets the next sequence number and its
COMMIT record is written. When the record is durable the completion is
posted, and the record is applied to the L2P table in sequence order.

==============  ==========================================================
State           Entered when
==============  ==========================================================
PENDING         the descriptor is accepted
ABORTING        failures exceeded RETRY_LIMIT
READY           every program passed, the old entries are prefetched, and
                no older overlapping write is still unsequenced
SEQUENCED       its sequence number is assigned and its record started
DURABLE         its record is durable; the completion is posted
APPLYING        its L2P write is in flight
free            its L2P write response returned
==============  ==========================================================

At most 16 records are sequenced and not yet applied (the apply backlog). At
most 8 applies are in flight.

Ordering and conflicts
----------------------

A host read whose range has a DURABLE or APPLYING overlapping write, or an
overlapping apply waiting for its turn, steps aside into the read retry buffer.
It is retried there until its range is clear, and the reads behind it go ahead.
Host reads share the 8 read locks with the prefetches of writes, and each
write's prefetch holds one from its grant until the last beat of its table read
has arrived. A read is asked for only while a lock is free, so while every lock
is held the reads wait in order and none steps aside.

==================================================  =================================================
Requests that meet                                  Outcome
==================================================  =================================================
Two overlapping writes                              sequenced, completed and applied in submission
                                                    order, whatever order their programs finish in
Two non-overlapping writes                          the order of sequence numbers is free
Read against an overlapping write that is not       the read is not held by it and sees the old
durable when the read's translation starts          mapping
Read against a DURABLE or APPLYING overlapping      the read steps aside until the L2P write has
write                                               returned, and it then sees the new mapping
Read accepted while an overlapping write is         either mapping. A read whose translation starts
not yet durable                                     after the write became durable steps aside and
                                                    sees the new mapping
Read against several overlapping writes             the read sees the L2P state after a prefix of
                                                    the durable COMMIT records in sequence order,
                                                    which contains every write completed before the
                                                    read was accepted
Two host reads                                      their completions come in any order, whether
                                                    the reads overlap or not
Read behind a stepped-aside read                    not held by it, unless the retry buffer is full
Later read overlapping a stepped-aside read         not held by it. The later read steps aside only
                                                    if its own range still has a DURABLE or
                                                    APPLYING overlapping write, and it may complete
                                                    before the earlier read
Read arriving while the retry buffer is full        the read and every read behind it wait in order
                                                    until one stepped-aside read is granted its
                                                    read lock
Stepped-aside read against overlapping writes       the read waits for as long as they keep coming,
that keep becoming DURABLE or APPLYING              and its wait has no bound
Read whose table read had its AR handshake at or    completes in full when the host takes its beats.
before the take edge                                Its read lock holds every overlapping apply
                                                    until the read's last table beat (RLAST) has
                                                    arrived, so the read sees all or none of each
                                                    command's new PPAs
Any other read holding a read lock at the take      ended and never completed. Its table read may
                                                    still appear on the AXI port after the take
                                                    edge, and its data are then discarded
Read against a GC remap that is durable but not     either the source or the destination PPA; both
yet applied                                         hold the same data, and the source is released
                                                    only after the remap is applied
Prefetch of a write against an apply of an          the prefetch waits for the apply's write
overlapping record                                  response and then reads the new entries
Apply against a prefetch in flight                  the apply waits until the prefetched entries
                                                    are stored; the later write then releases the
                                                    entries that the apply wrote, not the old ones
Apply of a waiting record against new reads         new overlapping reads step aside until it has
                                                    been applied
Two overlapping applies                             one at a time, in sequence order
GC against a PENDING or SEQUENCED commit            the order of their records decides; a commit
                                                    applied after a landed GC releases the GC
                                                    destination
GC against a DURABLE or APPLYING commit             the GC record is later, so it is dropped if the
                                                    commit changed the entry
Two GC remaps of one LPN                            applied in sequence order; the second lands
                                                    only if its source is still mapped
Out-of-order program completions                    counted per command; order has no effect
Full journal ring                                   records wait for space; descriptors keep being
                                                    taken until slots run out
Full slot table or shadow rows                      the intake holds ``desc_ready`` low for a write
==================================================  =================================================

While one read is stepped aside on a DURABLE or APPLYING range, a read of a
range that no DURABLE or APPLYING write overlaps must complete within 300
cycles of its descriptor handshake, counted to its last completion beat. The
bound holds with 100 cycles of DRAM latency and 25% random AXI backpressure,
provided that at the read's handshake no host read taken earlier is still to
complete, except the stepped-aside one, and the prefetch of every write taken
earlier has received the last beat of its table read. A read taken while such
prefetches still wait for their reads queues behind them for a lock and can
take longer.

A released PPA of one record is never released again by a later record of
the same run, and every PPA taken from the grant port is, at every moment,
either being programmed, held by a command in flight, mapped in the L2P table,
or released, exactly once.

Checkpoints
-----------

Firmware keeps a copy of the L2P table and a checkpointed head (HEAD_OFF,
HEAD_SEQ) such that the copy holds exactly the effect of every record before
the head. The applied pointer (APPLIED_OFF, APPLIED_SEQ) names the next record
to apply. It advances in order, past a record once the record's L2P write
response, if it has one, has returned and its last release has been taken on
the release port. RELEASE records are not applied to the table, but the
pointer likewise stops at one until all its PPAs have been taken on the
release port, so a checkpoint never passes a record whose releases would be
lost at a power cut. A finished RELEASE record is passed when a later record
is applied, or once no record is in flight, none waits to be applied and no
release is pending, when the pointer moves to the durable tail. A checkpoint
taken while the pointer waits at a finished RELEASE record is still correct,
because replay only releases that record's PPAs again, as the Release output
section allows.

The usual checkpoint is incremental. Firmware reads the journal records from
the old head up to the applied pointer, applies each COMMIT and landed GC
record to its copy in sequence order, and then writes the applied pointer as
the new head. Applies continue meanwhile, so APPLIED_OFF and APPLIED_SEQ can
move between two reads, and a head whose offset and sequence number disagree
makes the next replay stop at once with reason 4. To read the pointer as one
value, read APPLIED_OFF, APPLIED_SEQ_LO, APPLIED_SEQ_HI and APPLIED_OFF again,
and repeat until both offsets agree. This works because the pointer never
moves back and cannot pass a whole lap of the ring between two reads. A full
copy of the table can be taken instead by setting CTRL.APPLY_PAUSE, which
stops new L2P applies at a record boundary (STATUS.APPLY_PAUSED is set once
none is in flight), copying the table, writing the applied pointer as the head
and clearing the bit. While the bit is set, commits stop once the backlog is
full and overlapping reads wait.

Replay from a head taken either way applies each record once. Applying a
record twice leaves the same L2P table.

Power loss
----------

``power_fail_n`` passes a two-flop synchronizer and must stay low for DEBOUNCE
cycles (default 32) before the power failure is taken. A shorter low is
counted in CNT_GLITCHES and ignored. The power failure is taken at the take
edge, the rising edge of ``clk`` DEBOUNCE + 1 cycles after the first edge that
samples ``power_fail_n`` low, and ``desc_ready`` is low from that edge on. A
taken power failure is sticky until reset, and the block quiesces in these
steps:

#. Freeze. The intake closes, and no new read lock, GC request, program or
   normal record starts. From here on nothing new enters the completion,
   release or GC response outputs, except the beats of host reads whose L2P
   table read had its AR handshake at or before the take edge. Those reads
   complete as usual. Every other host read that holds a read lock is ended,
   and so is a read whose lock request was made before the freeze and granted
   after it. An ended read releases its lock and is never completed. Its
   table read may still appear on the AXI port after the take edge, and its
   data are then discarded. Queued and stepped-aside reads are never
   completed either. Program completions are still accepted. One handed
   over at the take edge or later is dropped, and every earlier one is
   handled as usual.
#. Drain. Every record already sequenced is written and waits for its write
   responses, so no sequence number is skipped.
#. Apply. The durable records not yet applied are written to the L2P table
   in sequence order, one overlapping record at a time, without releases. A
   COMMIT record is a plain write of its new PPAs. A GC record still reads
   its entry and lands only if the entry holds its source PPA, as in normal
   operation. An apply that overlaps a read completing after the take waits
   for that read's last table beat. A taken power failure overrides
   APPLY_PAUSE.
#. Summary. In parallel with the apply step, one RELEASE record with the
   summary flag is written. Its retired section holds the retired PPAs not
   yet in a sequenced record, its rolled-back section holds one beat for each
   touched group of every write that holds a slot and is not sequenced (lanes
   outside the write, and lanes whose PPA was not yet granted or whose program
   failed, are 0xFFFFFFFF), and its GC-dropped section holds the destination
   PPA of every accepted GC request not yet sequenced. A write still waiting in
   the intake at the take edge holds no slot or PPA and gets no beat. There
   are at most three such writes: two in the intake's descriptor queue and
   one in its command stage. The summary may use the ring's reserve. When
   all three sections would be empty, no summary is written and no sequence
   number is used, because a second power failure right after a replay of a
   full ring may find less than 2 beats free.
#. Done. When the summary is durable, or none was needed, and the apply step
   has finished, ``quiesce_done`` rises.

The whole sequence ends within 4,096 cycles of the take edge, provided the
memory takes every AW, W and AR transfer at the latest on the second rising
edge after its valid rises, returns the response of every write within 110
cycles of the write's last data beat and the last data beat of every read
within 110 cycles of its address, whatever ``cpl_ready`` does.

With DEBOUNCE 255, 16 chained GC records in the backlog and 64 ready 32-MU
writes, a memory at those limits (every transfer on the second edge, answers
after 108 cycles) ended the sequence 3,960 to 3,962 cycles after the take edge
(4,216 to 4,218 after ``power_fail_n`` fell), and 3,944 to 3,965 with DEBOUNCE
32. The DRAM model at 100 cycles with 25% backpressure ended it within 3,828
cycles of the fall with DEBOUNCE 255 and 3,600 with DEBOUNCE 32 (test
``power_quiesce_take`` of ``make test``).

While a replay runs, ``quiesce_done`` rises once every outstanding
transaction has finished, because no record can become durable. After a
fatal AXI error, ``quiesce_done`` rises only when the units have stopped and
nothing is outstanding, and no AXI request follows it. Otherwise, if the
journal has not started, ``quiesce_done`` rises 2 cycles after the take edge
and nothing is written. Firmware must discard any unfinished table copy after
a power failure and keep its previous checkpoint and head.

A power loss without a taken power failure (a hard cut, or hold-up energy that
ends before ``quiesce_done``) may tear the record being written. Replay then
stops at the torn record, so every command stays all-or-nothing, but the PPAs
of commands that were not yet durable are named in no record and are not
released. The FTL must recover those from its own scan of open blocks.

Replay
------

After reset, firmware restores the L2P table of its checkpoint, writes the
base addresses, HEAD_OFF and HEAD_SEQ, and sets CTRL.REPLAY_START. The block
walks the ring from the head, with several bursts outstanding, and checks each record's magic, type, length,
sequence number and CRC. It stops at the first record that fails a check,
which is the normal end of the journal. It applies every good record, one at
a time, before it moves on. A COMMIT reads the touched L2P groups, writes the
new PPAs with strobes and then releases every old PPA of its MUs that was
mapped and differs from the new one (OVERWRITTEN). A GC record lands or is
dropped as in normal operation. A RELEASE record releases each of its PPAs
with the reason of its section. The replay reports the stop point in
REPLAY_STOP_OFF and REPLAY_STOP_SEQ and the reason in STATUS.REPLAY_STOP.

====  ======================================================
Code  Stop reason
====  ======================================================
1     magic is not 0xA7
2     type is not COMMIT, GC or RELEASE
3     length does not match the header, or the record would
      pass the head
4     sequence number is not the expected one
5     CRC mismatch, or bits 127:32 of the CRC beat are not 0
6     AXI error response on a replay read or write (also
      fatal)
7     power failure taken during replay
====  ======================================================

A walk that comes back to the head after a full lap stops there with reason 3
and zeroes nothing. A walk that stops at the head record itself zeroes the
whole ring. After a fatal error nothing is zeroed, REPLAY_DONE is set once
every transaction has finished, and the pointers are not moved. An error
response on any replay read, whether or not its beat is used, sets FATAL
and stops the walk with reason 6. The walk applies no further
record. Its stop point names the record it was on when the response arrived,
which can lie before the record that holds the failed beat, and that record
may already have its L2P write and part of its releases done. The stop is
reported once every ring read has returned. An error on a ring read is logged
only as REPLAY_STOP with reason 6, and an error on replay's L2P read also as
AXI_READ_ERROR with host tag 0. An error response on a zeroing write sets
FATAL and keeps the walk's stop reason, so firmware checks STATUS.FATAL after
a replay. CTRL.APPLY_PAUSE does not hold replay's applies. After a good stop,
REPLAY_DONE and the move of the pointers to the stop point wait until the
release port has taken every release of the walk.

Once the walk has stopped, the tail and next sequence number are the stop
point, and the durable and applied pointers name it as well. A power failure
taken during replay stops the walk, lets every outstanding AXI transaction
finish, writes nothing more to the journal and raises ``quiesce_done``. A
replay stopped this way (reason 7) sets neither STATUS.REPLAY_DONE nor IRQ
bit 4. The stop point then still names the record being applied, so the next
replay applies it again and may repeat some of its releases. A power failure
during the zeroing keeps the walk's stop point and sets reason 7. Before it
reports completion it overwrites the ring from the stop point up to the head
with zero beats, so that no record of an earlier lap beyond a torn record
can be taken for a valid one by a later replay. The intake and the GC port
stay closed until the head leaves room for the full summary reserve.

Reset
-----

While ``rst_n`` is low every valid and ready output is low, ``pready`` is low,
and no port accepts a transfer. Reset clears every slot, lock, queue, counter
and register to its reset value. The state after reset does not depend on the
traffic that was in flight. The first transfer offered in the first cycle
after ``rst_n`` rises is handled normally, but the intake and the GC port stay
closed until the journal has started, and the intake also until CTRL.INTAKE_EN
is set. A descriptor or GC request offered in the meantime waits at its port.

A reset given to the block alone, while its neighbours run, must also be
asserted synchronously to ``clk``. An asynchronous assertion can change an
output's valid and payload inside the receiver's sampling window, for example
a program request whose payload swings to another entry of its queue.

A reset abandons every GC request that was accepted and not yet answered, and
no ``gc_rsp`` ever comes for it. A durable GC record of such a request is
still applied by replay, which reports the outcome only as a GC_SOURCE or
GC_DROPPED release. The GC source must therefore be reset with the block, as
the AXI interconnect is, and must recover the destinations of unanswered
requests by its own rebuild, as it does after a power cut.

Registers
---------

The registers are 32 bits wide on the APB4 port. Unmapped addresses, reads of
write-only registers and writes to read-only registers complete with PSLVERR,
and such a read returns 0. PSTRB selects the bytes written. A 64-bit value is
read as LO then HI. For the read-only pairs, reading LO captures HI in a
holding register, which the HI read returns, so the pair is consistent.
HEAD_SEQ_HI reads the register itself.

===========  ==================  ======  ======================================================
Offset       Name                Access  Fields (reset value)
===========  ==================  ======  ======================================================
0x000        ID                  RO      0xB2A70001
0x004        CTRL                RW      [0] INTAKE_EN (0), [1] APPLY_PAUSE (0); pulses that
                                         read 0: [8] INIT, [9] REPLAY_START, [10] CLEAR_COUNTERS
0x008        STATUS              RO      [0] INTAKE_OPEN, [1] APPLY_PAUSED, [2] PF_TAKEN,
                                         [3] QUIESCE_DONE, [4] FATAL, [5] REPLAY_BUSY,
                                         [6] REPLAY_DONE, [11:8] REPLAY_STOP reason,
                                         [22:16] SLOTS_USED, [28:24] BACKLOG
0x00C        RETRY_LIMIT         RW      [3:0] (3)
0x010        DEBOUNCE            RW      [7:0] (32); writing 0 is refused with PSLVERR
0x014        L2P_BASE_LO         RW      [31:12] address bits 31:12 (0); [11:0] read 0
0x018        L2P_BASE_HI         RW      [7:0] address bits 39:32 (0)
0x01C        JNL_BASE_LO         RW      [31:12] address bits 31:12 (0); [11:0] read 0
0x020        JNL_BASE_HI         RW      [7:0] address bits 39:32 (0)
0x024        HEAD_OFF            RW      [13:0] checkpointed head offset (0)
0x028        HEAD_SEQ_LO         RW      sequence number at the head, bits 31:0 (0)
0x02C        HEAD_SEQ_HI         RW      bits 63:32 (0)
0x030        TAIL_OFF            RO      [13:0] offset of the next record
0x034        NEXT_SEQ_LO         RO      next sequence number to assign
0x038        NEXT_SEQ_HI         RO
0x03C        DURABLE_OFF         RO      [13:0] offset just past the last durable record
0x040        DURABLE_SEQ_LO      RO      sequence number of the last durable record
0x044        DURABLE_SEQ_HI      RO
0x048        APPLIED_OFF         RO      [13:0] offset of the next record to apply
0x04C        APPLIED_SEQ_LO      RO      sequence number of the next record to apply
0x050        APPLIED_SEQ_HI      RO
0x054        REPLAY_STOP_OFF     RO      [13:0]
0x058        REPLAY_STOP_SEQ_LO  RO
0x05C        REPLAY_STOP_SEQ_HI  RO
0x060        IRQ_STATUS          W1C     [0] FATAL, [1] ERRLOG, [2] ERRLOG_OVERFLOW,
                                         [3] QUIESCE_DONE, [4] REPLAY_DONE, [5] RING_STALL
0x064        IRQ_ENABLE          RW      same bits (0)
0x068        ERRLOG_STATUS       RO      [4:0] entries held, [8] OVERFLOW
0x06C        ERRLOG_HEAD0        RO      oldest entry: [7:0] code, [15:8] slot (0xFF, no error
                                         source gives a slot yet),
                                         [31:16] host tag; 0 when empty
0x070        ERRLOG_HEAD1        RO      oldest entry: detail
0x074        ERRLOG_POP          WO      [0] pop the oldest entry, [1] clear OVERFLOW
0x078        OUTSTANDING         RO      [4:0] AXI reads, [12:8] AXI writes outstanding
0x07C        ROWS_FREE           RO      [9:0] free shadow rows (512)
0x080        CNT_WRITES          RO      write descriptors that took a slot
0x084        CNT_READS           RO      read descriptors that left the intake
0x088        CNT_INVALID         RO      descriptors refused as invalid
0x08C        CNT_COMMITS         RO      COMMIT records made durable
0x090        CNT_GC_LANDED       RO      GC records applied that landed
0x094        CNT_GC_DROPPED      RO      GC records applied that were dropped
0x098        CNT_PROG_FAILS      RO      failed program completions
0x09C        CNT_RETIRED         RO      PPAs retired
0x0A0        CNT_ABORTS          RO      commands aborted
0x0A4        CNT_ROLLED_BACK     RO      PPAs released as rolled back
0x0A8        CNT_STALE_FWD       RO      stale MUs resolved from the forwarding history
0x0AC        CNT_STALE_REREAD    RO      stale re-read bursts
0x0B0        CNT_RING_STALLS     RO      times the sequencer started waiting for ring space
0x0B4        CNT_GLITCHES        RO      power_fail_n lows shorter than DEBOUNCE
0x0B8        CNT_REPLAYED        RO      records applied by replay
===========  ==================  ======  ======================================================

STATUS.INTAKE_OPEN is INTAKE_EN and not FATAL and not PF_TAKEN, while the
journal has started and the ring has room for the full summary reserve. A
CTRL write that starts the journal a second time is refused, as the Journal
start section states. The read-only pointer registers reset to 0, except
DURABLE_SEQ, which resets to all ones (no record durable). FATAL is set by
every fatal AXI error and stays until reset. IRQ_STATUS bits are set by their
event and cleared by writing 1. An event in the same cycle as a write of 1 to
its IRQ_STATUS bit leaves the bit set. ``irq`` is registered. It rises on the
rising edge after a bit is set in both IRQ_STATUS and IRQ_ENABLE, and falls on
the rising edge after no bit is.

The counters are 32 bits, wrap, and clear on CTRL.CLEAR_COUNTERS. A clear
drops every count made at or before the rising edge that ends the write's
access phase and keeps every later one. Each counter counts its event at the
rising edge given below, so, for example, a program failure handed over at
the clear's edge or one cycle before it is counted after the clear. Records
that replay applies, and their releases, are counted only in CNT_REPLAYED.

==================================  ==============================================
Counter                             Counted at the rising edge
==================================  ==============================================
CNT_WRITES                          after the write takes its slot
CNT_READS                           after the read leaves the intake
CNT_INVALID                         after the descriptor's turn at the intake
CNT_COMMITS                         second after the write response that makes
                                    the record durable
CNT_GC_LANDED, CNT_GC_DROPPED       first at which the answer is offered on
                                    ``gc_rsp``. A record applied after the take
                                    edge is counted with no answer
CNT_PROG_FAILS, CNT_RETIRED,        second after the transfer of the failed
CNT_ABORTS                          completion
CNT_ROLLED_BACK                     after the release enters the port's output
                                    stage, which is at or before its first offer
                                    on ``rel_valid``
CNT_GLITCHES                        third after the first edge that samples
                                    ``power_fail_n`` high again
CNT_STALE_FWD, CNT_STALE_REREAD,    within the block, with no port event
CNT_RING_STALLS, CNT_REPLAYED
==================================  ==============================================

Error log
~~~~~~~~~

The error log is a FIFO of 16 entries. Software reads the oldest entry in
ERRLOG_HEAD0 and ERRLOG_HEAD1 and removes it with ERRLOG_POP. Each new entry
sets IRQ bit 1. When the log is full a new entry is dropped, and
ERRLOG_STATUS.OVERFLOW and IRQ bit 2 are set. An entry is visible in
ERRLOG_STATUS at most 16 cycles after its cause. For REPLAY_STOP the cause is
the report of the stop, after every ring read has returned. For AXI_READ_ERROR
of a host read it is the last beat (RLAST) of the read's table read, and a
read is logged once however many of its beats fail. For INVALID_DESC the cause
is the descriptor's turn at the intake, after the descriptors ahead of it have
left, and for GC_ERROR it is the request's turn at the head of the GC request
queue, after every earlier GC request has been sequenced. Errors that reach the
log in one cycle are logged in increasing code order, and errors whose causes
lie less than 16 cycles apart may be logged in either order. The ERROR answer
of a malformed GC request is posted only once its GC_ERROR entry is in the log
(or was dropped because the log was full).

====  ===================  ==========================================
Code  Name                 Tag and detail
====  ===================  ==========================================
1     INVALID_DESC         host tag of the descriptor
2     UNKNOWN_PROG_TAG     detail: program tag
3     ROW_DOUBLE_FREE      detail: row index
4     AXI_WRITE_ERROR      detail: AXI ID
5     AXI_READ_ERROR       host tag of the read
6     REPLAY_STOP          detail: reason in [3:0], offset in [29:16]
7     GC_ERROR             detail: GC tag
====  ===================  ==========================================
