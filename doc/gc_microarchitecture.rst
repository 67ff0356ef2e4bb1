Bzura-GC microarchitecture
==========================

Bzura-GC is built from eight units around one update pipeline. The valid-count
table owns every change to a superblock's state and count, so the other units
ask it for changes instead of keeping copies. The selector reads the table in
passes and claims a victim. The victim and erase control runs each victim from
its claim to the free output, starting the scanner on it, counting its
in-flight copies and answers, and erasing it once the erase rule holds. The
scanner turns the victim's summary into a stream of valid MUs, and the mover
copies each one and asks the owning shard to remap it. The memory port and
the flash port share one AXI read master and one flash command stream among
their users. The CSR block holds the registers, the error log and the
power-fail debounce.

=====================  ======  ===========================================
Module                 Prefix  Contents
=====================  ======  ===========================================
``bza_gc_table``       ``tb``  count RAM, update pipeline, release FIFOs,
                               seal register, bad-page FIFO, free count
``bza_gc_select``      ``se``  selection pass and claim
``bza_gc_scan``        ``sc``  LOAD_P2L, summary reads, filter reads
``bza_gc_move``        ``mv``  in-flight table, grants, COPY, remaps
``bza_gc_erase``       ``er``  victim slots, erase-wait queue, fence,
                               ERASE, free FIFO
``bza_gc_axi_rd``      ``ax``  AR arbitration and R routing
``bza_gc_flash``       ``fl``  command arbitration and completion routing
``bza_gc_csr``         ``cr``  APB4 registers, counters, error log,
                               table access, power fail
=====================  ======  ===========================================

A signal is named after the unit that drives it, then the unit that reads it
when there is one (``mv_tb_valid`` runs from the mover to the table). Every
stream between units is valid/ready with the rules of the interface
specification. A ``*_valid`` without a ready is a one-cycle event that the
reader must take.

The AR channel, the flash command output and the four remap request outputs
each end in one instance of ``bza_gc_out_stage``. Before the freeze it passes
the valid of the register slice or queue behind it unchanged. After the
freeze it shows a valid only if that valid was already shown and not taken
in the cycle before, so a transfer that has started completes and no new one
starts.

Table requests
--------------

Four clients send requests to the table: the selector, the mover, the erase
control and the CSR block. Each has its own request port and its own response
port. A client keeps at most one request outstanding, so it waits for the
response before it raises valid again. The response arrives at least two
cycles after the request is taken, in a cycle where ``tb_*_rsp_valid`` is high
for one cycle.

==========  =================================================================
Field       Meaning
==========  =================================================================
``op``      READ, SET, WRITE, ADD or RETIRE (``bza_gc_defs.vh``)
``sb``      superblock index
``state``   new state for SET and WRITE
``expect``  one bit per state. SET and WRITE change the entry only if the bit
            of its current state is set, otherwise the response has ``ok`` low
            and the entry is unchanged
``arg``     SET and ADD: signed change of the count in bits 21:0. WRITE: new
            count in bits 21:0. RETIRE: the PPA to retire, whose superblock
            must be ``sb``
==========  =================================================================

READ returns the entry. SET changes the state and adds ``arg`` to the count.
WRITE sets both. ADD adds ``arg`` to the count. RETIRE subtracts one from the
count and puts the PPA into the bad-page FIFO, and it waits in the pipeline's
entry stage while that FIFO is full. A SET or WRITE whose new state is FREE is
refused (``ok`` low, error FREE_REFUSED) when the current state is FREE or
OPEN. The response gives ``ok``, the state before the request and the count
after it.

Every change that makes an entry FREE raises ``tb_free_push_valid`` with the
superblock for one cycle, and the erase control pushes it into the free FIFO.
``tb_free_count`` counts the FREE entries.

Victim handoff
--------------

The selector claims a victim (SET VICTIM, expect SEALED) before it offers it on
``se_victim_*``. The erase control takes it when one of its two victim slots is
free and no victim is being scanned. A slot index goes with the victim through
the scanner (``er_sc_slot``, ``sc_mv_slot``) and the mover, and comes back on
``mv_alloc_*``, ``mv_free_*`` and ``mv_landed_*``, one event each per entry
taken, entry freed and LANDED answer. ``sc_done_*`` ends a scan, with ``ok``
low when the summary could not be loaded or read.

Errors and events
-----------------

A unit reports an error with ``*_err_valid`` for one cycle, a code and 32 bits
of detail. The CSR block holds a small queue per source in front of the error
log, so a unit may report one error in every cycle. Counter events are
one-cycle pulses.

Valid-count table
-----------------

The table holds every superblock's state and signed count, four entries to a
row of ``bza_ram_1r1w`` (1,024 rows of 100 bits, one lane write enable per
entry). Lane ``k`` of row ``r`` is superblock ``4r + k``, with the state in
bits ``25k+24:25k+22`` and the count in bits ``25k+21:25k``. Every change to
an entry passes through one four-stage pipeline, which takes one update per
cycle.

==========  ===================================================================
Stage       Work
==========  ===================================================================
0           choose one source round robin, read its row, push a retired PPA
1           row data back, forward the two writes ahead, form the count change
2           compute the new entry and write its lane
3           answer the client, queue errors, free push, free count
==========  ===================================================================

Sources
~~~~~~~

You have nine update sources, taken round robin in this order: the four
release FIFOs (8 releases each, ``bza_fifo``), the seal register and the four
client ports (selector, mover, erase control, CSR). The pointer moves past
the source chosen, so a source that keeps its request is served within nine
updates. ``rel_ready`` is the FIFO's room, ``seal_ready`` is an empty seal
register, and both are low under ``cr_hold`` and before ``tb_init_done``. The
FIFOs keep draining under HOLD. A client's ready is high only in the cycle
its request is chosen.

A RETIRED release or a RETIRE request pushes its PPA into the bad-page FIFO
(16 PPAs) in the cycle it is chosen. It is not eligible while that FIFO is
full, so it waits at the head of its own FIFO or port while the other sources
go on. The bad-page output therefore keeps the choice order.

Row reads of the selector use the RAM read port in any cycle where no update
is chosen. A refused read blocks the choice in the next cycle, so a pass gets
a row at least every other cycle. The row comes back two cycles after the
grant.

Forwarding
~~~~~~~~~~

An update or a row read in stage 1 has missed two writes: the one stage 2
makes in the same cycle and the one stage 2 made in the cycle before, which
met the read at one clock edge. Both are compared by row and lane, and the
newer one replaces its lane of the RAM data. An update therefore sees every
update chosen before it, and a returned row equals the table after every
update chosen before the grant cycle and none after.

Update rules
~~~~~~~~~~~~

=============  ================================================================
Update         Effect
=============  ================================================================
Release        count - 1. RELEASE_STATE (detail PPA) if FREE, ABSENT or BAD
Seal           count + ``seal_count``, OPEN becomes SEALED. SEAL_STATE
               (detail superblock) if not OPEN, and the state is kept
READ           none, ``ok`` high
SET            if the expect bit of the state is set: state and count + arg
WRITE          if the expect bit of the state is set: state and count = arg
ADD            count + arg, ``ok`` high
RETIRE         count - 1, PPA to the bad-page FIFO, ``ok`` high
codes 5 to 7   none, ``ok`` low
=============  ================================================================

The expect mask is checked first. A SET or WRITE whose bit is clear is
answered with ``ok`` low and logs nothing. A SET or WRITE to FREE of an entry
that is FREE or OPEN, with its bit set, is refused with FREE_REFUSED. The
table does not check HOLD for WRITE. The CSR block refuses a firmware WRITE
without HOLD (WRITE_REFUSED) before it reaches the table.

After a release, a seal, an ADD, a RETIRE or an applied SET or WRITE, the
entry is checked against the count limits. COUNT_LIMIT is logged when it is
OPEN with a count above 0 or SEALED, VICTIM or ERASING with a count below 0.
The answer comes three cycles after the take, with ``ok``, the state before
the update and the count after it.

A change into FREE raises ``tb_free_push_valid`` for one cycle, and
``tb_free_count`` follows every change into or out of FREE one cycle later.

Errors
~~~~~~

An update can raise two errors (a seal into a SEALED entry that also goes
below 0). Stage 3 pushes one entry per update into an 8-entry error queue,
and the queue gives the state error first and COUNT_LIMIT in the next cycle.
The queue drains one error a cycle. Choosing stops while fewer than four
entries are free, because the updates in stages 0 to 3 can still push, so no
error is dropped.

Reset
~~~~~

Reset clears the control state, and then the sweep writes one row a cycle to
ABSENT with a count of 0 (1,024 cycles). ``tb_init_done`` rises after the last
row, and no input is ready before it. The free count restarts at 0.

Victim selector
---------------

The selector runs a pass over the table while ``se_collecting`` is high, or
once after ``cr_force``, and claims the SEALED entry with the lowest count.
``se_collecting`` rises when ``tb_free_count`` is below ``cr_gc_low`` with
``cr_enable`` set, and falls when it reaches ``cr_gc_high`` or ENABLE is
cleared. No pass or claim starts before ``tb_init_done`` or while
``cr_frozen`` is set.

A pass asks for rows 0 to 1,023 in order on ``se_rd_*``. The returned rows go
through three stages, each with one 22-bit signed compare: lanes in pairs,
then the two pair winners, then the best of the pass. A lane that is not
SEALED never wins, and a later lane or row wins only on a strictly lower
count, so a tie keeps the lowest index. With the table granting every other
cycle, a pass ends in about 2,050 cycles.

============  ================================================================
State         Action
============  ================================================================
IDLE          start a pass when collecting or a force is pending
PASS          read every row, then claim, start again or go idle
CLAIM         SET VICTIM, expect SEALED, arg 0 on ``se_tb_*``
WAIT          wait for the answer. A refusal starts a new pass
OFFER         hold ``se_victim_*`` until ``er_victim_ready``
============  ================================================================

At the pass end the result is claimed if it is SEALED with a count at or
below ``cr_victim_max`` and the pass is allowed to claim (collecting, or
forced). Otherwise a new pass starts at once while collecting. A forced pass
makes exactly one claim attempt, and it is not repeated after a refusal
unless collection runs. Once the victim is taken, the next pass starts in the
next cycle while collecting, so the next victim waits in OFFER. ``se_busy`` is
high in PASS, CLAIM and WAIT. ``se_evt_pass`` pulses at each pass end and
``se_evt_claim`` after each claim answered with ``ok``.

Summary scanner
---------------

The scanner (``bza_gc_scan``) turns the summary of one superblock into a
stream of valid MUs. It runs one scan at a time, for a victim of the erase
control or for a firmware recount, and it keeps no state between scans other
than its queues, which are empty when a scan ends.

=========  ====================================================================
State      Action
=========  ====================================================================
IDLE       ``sc_er_ready`` is high unless frozen. ``sc_recount_ready`` is high
           as well when ``er_idle`` is high and no start is offered, so a start
           always wins over a recount
LOAD       ``sc_fl_valid`` is raised with the superblock until the flash port
           takes the LOAD_P2L
WAIT       the completion is awaited. PASS moves to READ, any other status
           logs P2L_FAIL and moves to DONE with ``ok`` low
READ       summary bursts and filter reads run as described below
DONE       ``sc_done_valid`` or ``sc_recount_done`` is high for this one cycle,
           then the scanner returns to IDLE
=========  ====================================================================

The start latches the superblock, the victim slot, the mode and the number of
bursts (SB_PAGES / 32). P2L_BUF and the L2P bases are read live, so you must
not change them while ``sc_busy`` is high. ``sc_busy`` is high in every state
but IDLE.

Summary reads
~~~~~~~~~~~~~

Burst ``b`` is read from ``P2L_BUF + 128 * b`` with slot ``s``, the lowest
free of four. The slot keeps the burst number and a beat counter, and it is
freed by the beat with ``ax_sum_rlast``. A burst is issued only while the beat
queue has room for all eight of its beats on top of the beats already queued
and the beats still due from bursts in flight, because R beats are never held
back. The reservation counter (``beat_used``, 0 to 32) rises by eight at issue
and falls by one for each beat that leaves the queue or is dropped.

The beat queue is a pair of 32-entry flop FIFOs in step, 128 bits of entries
and 18 bits of burst and beat number. The data FIFO holds exactly 4,096 bits,
the largest size kept in flops.

Entry pick and filter reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~

========  ====================================================================
Stage     Work
========  ====================================================================
pick      the lowest entry of the head beat that is not 0xFFFFFFFF and not yet
          taken goes to the entry register. The head is popped with its last
          live entry, and a beat with no live entry is popped in one cycle
s1        the entry register splits the LPN into shard and local LPN and
          picks the shard's L2P base
s2        the address register adds ``4 * local`` to the base and allocates
          the lowest free filter slot. The read goes to the request register
          only while the mover queue has a free reservation
s3        ``sc_flt_valid`` with the 16-byte aligned address, held until taken
========  ====================================================================

A filter slot holds the local LPN, the shard and the MU offset until its beat
returns. The returned beat is looked up by slot, the lane ``local[1:0]`` is
selected, and the result register (``_r1``) compares the lane with
``{superblock, offset}``. A match is a valid MU. In a scan it is pushed into
the mover queue (12 entries), and in a recount it is counted. A beat with an
error logs AXI_READ with the global LPN and is skipped.

The reservation counter ``mv_used`` (0 to 12) rises with every filter read
issued and falls when a result is not pushed or when the mover takes an entry.
Every issued read therefore has a place waiting for its result, and the 12
filter slots never wait on the mover except through this counter.

End and errors
~~~~~~~~~~~~~~

A scan ends when every burst has been issued, both reservation counters are 0
and the entry and address registers are empty. Nothing is then left in a queue, a slot or a
register, and every valid MU has been taken by the mover.

A summary beat with an error logs AXI_READ once for its burst, with the burst
address bits 31:0, and aborts the scan. After the abort no summary or filter
read is issued, the beat queue and the entry and address registers are
emptied, and reads in flight finish. Filter results that return after the
abort are still handled, so a valid MU found then still goes to the mover.
The scan then ends with ``ok`` low. An error on a filter read does not change ``ok``.

Summary errors pass one extra register, so both kinds of AXI_READ reach
``sc_err_valid`` two cycles after their beat. Because the memory port returns
one beat per cycle, two errors never meet in one cycle. P2L_FAIL is only
possible while no read is in flight.

Freeze
~~~~~~

While ``cr_frozen`` is high no scan starts and no LOAD_P2L, summary or filter
request is raised. A request already raised stays until taken. Completions and
beats are taken and dropped, and the scan never reaches DONE, so only a reset
ends it. Valid MUs already in the mover queue stay offered.

Throughput
~~~~~~~~~~

With the DRAM at 100 cycles and 25% backpressure on AR and R, a filter read
occupies its slot for about 108 cycles, so twelve slots give one entry every
9.0 cycles (target 10). Summary reads are far from the limit. Valid MUs are
found at one every 9.1 cycles when the mover is always ready.

Memory port
-----------

The memory port (``bza_gc_axi_rd``) joins the scanner's summary and filter
requests into one AR channel and returns each R beat to its reader. It has no
queue of its own beyond one ``bza_reg_slice`` on AR and one register on R.

A summary request is taken whenever the slice can take a word and the
collector is not frozen. A filter request is taken under the same condition
and only while no summary request is offered. The slice word carries the ID
(the summary slot, or 4 plus the filter slot), the address and the kind, from
which ``axi_arlen`` is 7 or 0. The other AR fields are constant.

=============  ============
Field          Value
=============  ============
``arsize``     4 (16 bytes)
``arburst``    INCR
``arcache``    0011
``arprot``     000
``arlock``     0
=============  ============

``axi_rready`` rises in the first cycle after reset and stays high. A beat is
registered and then delivered to the summary reader (IDs 0 to 3, with
``ax_sum_rlast``) or the filter reader (IDs 4 to 15, slot = ID - 4), with
``rerr`` set for any response but OKAY. The port keeps one bit per ID from its
AR handshake to its RLAST. A beat for an ID with no read open is taken and
dropped, and ``ax_outstanding`` counts the open IDs (0 to 16).

After ``cr_frozen`` rises no request is taken, so at most the two words in the
slice still appear on AR. Beats keep being taken and are dropped at the R
register. They still close their IDs, so ``ax_outstanding`` falls to 0 once
the DRAM has answered every read.

Flash port
----------

The flash port (``bza_gc_flash``) takes commands from the scanner, the mover
and the erase control round robin into one register slice, so a new command
is never started once the freeze is set. It puts the tag on each command: ``{0, entry}`` for a COPY, 0x100 for
LOAD_P2L and 0x101 for ERASE. The slice holds up to two commands, so a
command taken from its issuer can wait there while ``fcmd_ready`` is low.
A command is outstanding only from its ``fcmd`` transfer, and the port
routes completions by tag class.

For LOAD_P2L and ERASE the port keeps two bits each. The busy bit is set when
the command enters the slice and holds its issuer back until the completion.
The sent bit is set at the ``fcmd`` transfer, and only a completion taken
while it is set belongs to the command. A completion with a tag of neither
class, or of a single command that has not passed ``fcmd``, is logged as
UNKNOWN_FTAG and dropped.

COPY completions go to the mover, which can hold ``fcpl_ready`` low. The port
raises ``fl_mv_sent_valid`` with the tag's low eight bits on
``fl_mv_sent_tag`` in the cycle of each COPY transfer. The pulse comes from
``fcmd_ready`` through one gate, and the mover uses it only to set an entry
flag, so the path from the input to the flops is short. ``mv_evt_copy``
repeats the pulse, so CNT_COPIES counts each COPY at its transfer.

Mover
-----

The mover (``bza_gc_move``) holds one in-flight entry for every valid MU it
is relocating. The entry index is the GC tag on the remap ports and the low
bits of the flash tag. Control fields sit in flops, so that the event stages
can check a tag in the cycle it arrives, and the three addresses sit in a
1R1W RAM with one write lane each.

===================  =========  ==============================================
Field                Storage    Written
===================  =========  ==============================================
state                flops      allocation, grant, completion, answer
shard, victim slot   flops      allocation
failure count        flops      allocation (cleared), each retried failure
two arrival flags    flops      COPY sent or remap request taken, known
                                record arrived
source PPA           RAM lane   allocation
local LPN            RAM lane   allocation
destination PPA      RAM lane   each grant
===================  =========  ==============================================

An entry is FREE, WAIT_DEST (allocated or retried, waiting for a grant),
COPYING (COPY issued) or REMAPPING (remap request queued or sent).
``mv_in_use`` counts the entries that are not FREE.

Allocation
~~~~~~~~~~

After reset a sweep of INFLIGHT cycles writes every index into the free list,
and ``mv_sc_ready`` stays low until it ends. An MU is then taken while
``mv_in_use`` is below ``cr_max_inflight``, the free list is not empty and the
collector is not frozen. It is also held back for one cycle when a grant is
taken, because both write the entry RAM, and when a retried entry is queued,
because both push the destination queue. The new entry is pushed into the
destination queue and ``mv_alloc_valid`` is raised with the MU's victim slot.

COPY issue
~~~~~~~~~~

The copy stage pops the destination queue and reads the entry's source from
the RAM in a cycle where the event stages leave the read port free. It then
offers ``grant_ready``, and the grant taken is written into the entry, which
becomes COPYING. The COPY waits in an output register until the flash port
takes it, and it can then wait in the port's slice until ``fcmd``. The stage
issues one COPY every two cycles at best. ``mv_evt_copy`` is raised by the
port's ``fl_mv_sent_valid`` for each COPY transfer, reissues included, so a
COPY that a freeze holds in the slice is never counted.

Completions and answers
~~~~~~~~~~~~~~~~~~~~~~~

Flash completions and the answers of each shard enter queues of two, whose
readies come from their own fill. A record's tag is judged in the cycle the
record enters its queue, and the verdict is stored with it. A completion is
known only if the flash port has reported the entry's COPY transfer on
``fl_mv_sent_valid`` in an earlier cycle and no known completion has arrived
since, and an answer only if the entry's own shard has taken its remap
request and no known answer has arrived since. One flag per entry for each
kind is set at that handshake and cleared when the known record arrives. A
completion for a COPY that still waits in the flash port's slice is therefore
a stray. A stray that waits in a queue while its entry moves on
therefore stays unknown. Stage 0 takes one record per cycle, round robin over
the five queues. It acts on a record only if it arrived known. The entry of
such a record still waits for it, which the mover proof shows, so the entry
state is not read on this path, which feeds the entry RAM's read address. A
completion also takes its entry's shard into the queue as it arrives, so the
room check of the shard's request queue needs no lookup by tag at the pop. A
known record that needs a remap request
or a table request is taken only if the queue it will push has room after the
push already in stage 1. A record whose tag is in stage 1 waits one cycle, so
that it sees that entry's new state. Stage 0 also reads the entry's addresses,
which stage 1 uses to build the request and the error detail.

=======================  ===================================================
Record in stage 1        Action
=======================  ===================================================
unknown tag              UNKNOWN_FTAG or UNKNOWN_RTAG logged
PASS                     remap request queued on the shard's lane
READ_FAIL                ADD -1 queued, COPY_READ_FAIL logged, entry freed
PROGRAM_FAIL,            RETIRE queued; entry requeued for a grant while
ERASE_FAIL               its failures are below ``cr_copy_retry``,
                         otherwise COPY_RETRY logged and entry freed
LANDED                   entry freed, ``mv_landed_valid`` raised
DROPPED                  entry freed
ERROR or result 3        ADD -1 queued, REMAP_ERROR logged, entry freed
=======================  ===================================================

Every free pushes the index back into the free list and raises
``mv_free_valid`` with the entry's victim slot.

Queues
~~~~~~

==============================  =====  =====================================
Queue                           Depth  Holds back
==============================  =====  =====================================
free list                       256    nothing, it holds every entry
destination queue               256    nothing, it holds every entry
completion queue                2      ``mv_fl_cpl_ready``
answer queue, per shard         2      ``remap_rsp_ready``
remap request queue, per shard  4      stage 0 for a PASS of that shard
table request queue             4      stage 0 for a record that frees a
                                       destination into the table
==============================  =====  =====================================

The table queue sends one request at a time and waits for
``tb_mv_rsp_valid`` before it offers the next. The table's answers carry
nothing the mover needs.

Freeze
~~~~~~

While ``cr_frozen`` is high the mover takes no MU and no grant, starts no
COPY and shows no new remap request. A COPY or remap request that was already
shown stays until it is taken. Stage 0 still takes completions and answers,
so the queues drain, and drops them without acting or logging.

Verification
~~~~~~~~~~~~

The checker ``bza_gc_move_chk`` keeps a shadow of every entry, follows each
destination from its grant until it leaves, and checks the table requests
against its own queue of expected requests. It judges every completion and
answer on arrival from the port handshakes and checks the verdict that
stage 1 acts on. It also keeps each COPY between the flash port's take and
its transfer, checks that every ``fl_mv_sent_valid`` names one of them and
that a completion for one of them is judged a stray. The unit test in
``dv/unit/gc_move`` keeps its own model of the entries and of the flash
port's slice of two, and drives every port with gaps, backpressure, delays in
the slice, injected copy failures, unknown tags, freezes and resets under
traffic. Its strays run sends a PASS completion for entry 0 at each cycle
from three before to three after its grant. The COPY is taken at once, held
six cycles at the mover, or taken at once and held six cycles in the slice.
It also sends a LANDED answer at each cycle from three before to six after
the entry's completion while its remap request is held.

==========================  ==========  ===========  =========================
Run                         INFLIGHT    Seeds        Result
==========================  ==========  ===========  =========================
Move rate, 40,000 cycles    256         1            8.43 cycles per moved MU
                                                     (target 16)
Random traffic,             256         1, 2, 3      passed
200,000 cycles each
Random traffic,             8           4, 5, 6      passed
200,000 cycles each
Strays, 31 cases            256, 8      1            passed
==========================  ==========  ===========  =========================

The rate run uses copies of 2,000 cycles and answers within 200 cycles, and
it is limited by the table size (256 entries over about 2,150 cycles each).

Victim and erase control
------------------------

``bza_gc_erase`` runs each victim from its claim to the free output. It holds
two victim slots, the running ``rel_seq`` maxima, the erase-wait queue with
its head, the free FIFO and the arbiter of its own table port. It is split
into these modules:

=========================  =================================================
Module                     Contents
=========================  =================================================
``bza_gc_erase``           victim take, scanner start, entry takes, erase-wait
                           queue, table port arbiter, errors and events
``bza_gc_erase_seq``       release lane registers, running maxima, floor
                           flags
``bza_gc_erase_slot``      one victim slot (two instances)
``bza_gc_erase_head``      head of the erase-wait queue, fence and ERASE
``bza_gc_erase_free``      free FIFO, SET OPEN and the free offer
=========================  =================================================

Victim slots
~~~~~~~~~~~~

A victim is taken on ``se_victim_*`` when a slot is free, no slot waits for
the scanner or scans, and the collector is not frozen. It goes into the
lower free slot. The slot then steps through these phases:

==========  ================================================================
Phase       Action
==========  ================================================================
START       waits until no other slot scans, then raises ``er_sc_valid``
SCAN        waits for ``sc_done_*`` of its slot
DRAIN       waits for no copy in flight and a balance at or below 0
FINISH      reads the count
SETTLE      reads the count again every 64 cycles and once the settle time
            has run out
FLOORS      waits for ``er_floors_ok``
ERASING     SET ERASING, expecting VICTIM
PUSH        waits for room in the erase-wait queue, then frees the slot
STUCK       SET STUCK, expecting VICTIM, then frees the slot
==========  ================================================================

The in-flight count is ``mv_alloc`` minus ``mv_free`` of the slot. The balance
is ``mv_landed`` of the slot minus the GC_SOURCE releases whose superblock is
the slot's. The four release lanes are registered before their superblocks
are compared, so a release reaches the balance one cycle after it was taken.
That only delays a finish. A balance below 0 finishes, as the interface
specification requires.

A count read below 0 leads to STUCK. A count of 0 leads to FLOORS. A count
above 0 leads to SETTLE, whose timer starts at 0 in the cycle after the
answer. When a read issued with the timer at ``cr_settle`` still returns a
count above 0, the slot rescans (back to START, ``er_evt_rescan``) while its
rescans are below ``cr_rescan_limit``, and goes to STUCK otherwise. A scan
that ends with ``sc_done_ok`` low waits in DRAIN for its copies and then
takes the same rescan or STUCK decision without a count read.

Note that the mover must raise ``mv_alloc`` for every MU the scanner handed
over before ``sc_done_valid``, and ``mv_landed`` no later than ``mv_free`` of
the same entry. The checker reports an allocation outside the SCAN phase.

Running maxima and entry snapshots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bza_gc_erase_seq`` registers each lane's take, sequence number and
superblock, and each floor write, in its first stage. The second stage
raises the 64-bit maximum of each shard with three compares side by side
(held maximum, release, floor), so no two compares are chained. A floor
write also sets that shard's flag, and ``er_floors_ok`` is the AND of the
four flags. The maxima are two cycles behind the release lanes.

A slot in PUSH takes an entry in cycle T when the queue count, including the
entries still in the take pipeline, is below 4. The entry is written into the
queue (``bza_fifo``, 4 entries of superblock and four maxima) in cycle T + 2,
with the maxima of that cycle. These hold every release taken up to and
including cycle T, and none taken later, so the snapshot is exactly the one
the interface specification defines. ``er_wait_count`` counts the queue and
the take pipeline.

Erase-wait head
~~~~~~~~~~~~~~~

The four HEAD_SEQ compares against the head entry are registered, and the
result is cleared in the cycle after a pop, so it always belongs to the
entry at the head. The head then runs these steps:

#. With the compares passed, the floors written and the collector not
   frozen, it reads the count.
#. A count other than 0, or a state other than ERASING, leads to SET STUCK
   expecting ERASING and a pop.
#. Otherwise it raises ``fence_req`` and holds it until ``fence_ack``.
   ``fence_req`` falls in the next cycle, and ``er_fl_valid`` rises in that
   same cycle, well inside the 64-cycle bound.
#. A passing completion leads to WRITE FREE with a count of 0, expecting
   ERASING, and any other status to SET BAD expecting ERASING. The table
   pushes a superblock that became FREE back on ``tb_free_push_*``. The entry
   is popped on the answer.

Free output
~~~~~~~~~~~

Every ``tb_free_push_*`` goes into a FIFO of SBS superblocks, which becomes
a RAM above 4,096 bits. A push into a full FIFO is dropped and logged as
FREE_FIFO_FULL. The head is popped into a register, opened with SET OPEN
expecting FREE, and offered on ``free_valid`` when the answer is ok.
``er_evt_free`` pulses when the allocator takes it. A refused open drops the
superblock without an offer.

Table port
~~~~~~~~~~

The two slots, the queue head and the free output share ``er_tb_*``
through a round-robin arbiter. The port is closed from the choice until the
answer, so one request is outstanding. ``er_tb_arg`` is always 0.

Errors and events
~~~~~~~~~~~~~~~~~

STUCK is logged, and ``er_evt_stuck`` raised, when a SET STUCK is answered
ok. ERASE_FAIL is logged when the failing completion arrives. ERASE_FAIL goes
out first, then STUCK, each from a one-entry register, then FREE_FIFO_FULL
from a queue of four. The detail of each is the superblock. All events are
registered. Two slots can decide a rescan in one cycle, so rescan events
are counted out one per cycle.

Freeze and reset
~~~~~~~~~~~~~~~~

While ``cr_frozen`` is high no victim is taken and no scan start, fence
request, ERASE or free offer rises. A valid already raised is held until its
transfer. Table requests go on. An ERASE completion that arrives while
frozen is taken and dropped by the flash port, so the table does not change
and the entry stays in the erase-wait queue until reset.
A free offer whose SET OPEN was answered stays pending, and the free FIFO is
not popped.

A reset clears the slots, the maxima and floor flags, the erase-wait queue
and the free FIFO. ``er_victim_ready`` stays low in the first cycle after
reset.

Decisions
~~~~~~~~~

These rules are not fixed by the interface specification:

* A count read that returns a state other than VICTIM frees the slot with no
  further request. Firmware has taken the superblock over.
* A SET ERASING or SET STUCK answered with ``ok`` low frees the slot, and the
  head pops its entry, with no log. STUCK is logged only for a superblock
  that became STUCK.
* When both slots wait for the scanner or for an entry, slot 0 goes first.

Unit test
~~~~~~~~~

``dv/unit/gc_erase/run.sh`` builds the unit with its checker at SBS = 16 and
at SBS = 4,096 and runs it on fixed seeds. The harness keeps its own model of
superblocks, MUs, shards, sequence numbers and the table, and judges every
request, ERASE, error and event against it. It replays the counterexamples
of the collector erase model that concern the unit (``gc_no_head_check``,
``gc_entry_before_floor``, ``gc_snapshot_at_finish``, ``gc_balance_exact``,
``gc_no_floor``) as directed cases, and then runs random segments that end
in a reset in mid-traffic, a freeze, or a drain.

CSR block
---------

``bza_gc_csr`` is the APB4 slave of the collector. It holds the configuration
that every other unit reads on ``cr_*``, and it owns the interrupt, the event
counters, the error log, firmware's table access and recount, and the
power-fail input. Four submodules carry the parts that have state of their
own.

=========================  ===================================================
Module                     Contents
=========================  ===================================================
``bza_gc_csr``             APB decode, registers, 64-bit pairs, STATUS, IRQ
``bza_gc_csr_table``       table request and TBL_RESULT, recount request and
                           RECOUNT_RESULT
``bza_gc_csr_errlog``      source queues, the pick of the oldest error, the
                           16-entry log and OVERFLOW
``bza_gc_csr_counters``    17 counters of 32 bits and their clear
``bza_gc_csr_power``       ``power_fail_n`` synchronizer and debounce
=========================  ===================================================

APB transfers
~~~~~~~~~~~~~

The block decodes a transfer in its setup phase. Read data, PSLVERR and the
decision to accept a write are registered there and shown in the access
phase, so the zero-wait read path starts from flops. A read therefore returns
the value of the setup cycle. An accepted write takes effect at the end of the
access phase, and every register merges only the bytes that PSTRB enables.
The value checks of SB_PAGES, MAX_INFLIGHT and DEBOUNCE look at the register
as it would be after that merge, and a refused write changes nothing.

``pready`` is low in reset and in the first cycle after it, which no access
phase can fall into. A setup phase in that first cycle is served normally.

TBL_CMD and RECOUNT act on every accepted write, and a byte whose strobe is
low reads as 0 in the command.

64-bit pairs
~~~~~~~~~~~~

Each HEAD_SEQ and FLOOR pair has a committed value, a staged LO half and a
read hold. Writing LO merges into the staged half only. Writing HI merges into
the committed HI half and copies the staged half into the committed LO half,
so ``cr_head_seq`` and ``cr_floor`` change in one step, in the cycle after the
HI write. ``cr_floor_write[s]`` is high for exactly that cycle, while the new
floor is already on ``cr_floor``.

Reading LO returns the committed LO half and copies the committed HI half into
the pair's hold, which the HI read returns. REL_SEQ_MAX pairs work the same
way on ``er_rel_seq_max``. The address registers (P2L_BUF, L2P_BASE) are
plain registers with no staging, because firmware sets them before it enables
collection.

Table access and recount
~~~~~~~~~~~~~~~~~~~~~~~~

A write of TBL_CMD raises ``cr_tb_valid`` in the next cycle with the
operation, the superblock, the state, ``cr_tb_expect`` = 0xFF and TBL_ARG
sign-extended from bit 21. The request stays until ``tb_cr_ready``.
TBL_RESULT reads 0x8000_0000 until the response and then holds:

==============  ==============================================================
Field           Value
==============  ==============================================================
BUSY            0
REFUSED         1 when ``tb_cr_rsp_ok`` is low or the command was a refused
                WRITE
state           the commanded state after an accepted SET or WRITE, otherwise
                ``tb_cr_rsp_state``
count           ``tb_cr_rsp_count``
==============  ==============================================================

A WRITE while CTRL.HOLD is 0 is sent to the table as a READ, so TBL_RESULT
shows the entry that it left unchanged, and the block logs WRITE_REFUSED with
the superblock in the cycle of the write. Every response sets IRQ bit 5,
refused or not.

RECOUNT works the same way on ``cr_recount_valid`` and ``sc_recount_ready``.
RECOUNT_RESULT reads 0x8000_0000 until ``sc_recount_done`` and then holds
FAILED (``!sc_recount_ok``) and the count, and IRQ bit 6 is set.

Error log
~~~~~~~~~

The six sources are the table, the scanner, the mover, the erase control, the
flash port and the block's own WRITE_REFUSED, in that order. Each has a queue
of two entries, and every entry carries the cycle it was reported in. In each
cycle the log takes the oldest queued entry, the lowest source first among
entries of one cycle, so the log keeps the order of causes across sources.

An error is lost when its source queue is full in the cycle it is reported,
or when it reaches a full log. Both set OVERFLOW and IRQ bit 1, and a loss in
the same cycle as a clear of OVERFLOW wins. An entry that reaches the log sets
IRQ bit 0.

The queue depth sets the visibility bound. When an error is queued, at most
11 entries are ahead of it (one in its own queue and two in each other queue),
and one entry moves each cycle. An error is therefore counted in
ERRLOG_STATUS at most 13 cycles after its cause, within the specification's
16. The bound checker asserts 16 for every error. The unit testbench measured
12 cycles at worst.

Power fail
~~~~~~~~~~

``power_fail_n`` passes ``bza_sync`` (reset value 1), so a low run starts in
the synchronized signal two cycles after the pin falls. The run is taken on
its DEBOUNCE-th cycle, and ``cr_frozen`` rises in the next cycle, DEBOUNCE + 2
cycles after the fall. The units gate their valids a cycle after
``cr_frozen``, which is the second cycle after the take. A run that ends
before its take is counted as a glitch in CNT_GLITCHES, and nothing is
counted once the failure is taken. ``cr_frozen``, STATUS.FROZEN and IRQ bit 4
stay until reset.

Counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~

Each counter adds its event in the cycle of the event, CNT_RELEASES adding
0 to 4 for the four bits of ``tb_evt_release``. CTRL.CLEAR_COUNTERS is
registered to keep the APB decode off the adders. The counters read 0 in the
cycle after the write and count again from the events of that cycle.

IRQ_STATUS bits are set by their events and cleared by writing 1 with the
byte strobe of bits 7:0. An event in the cycle of the clear wins. ``irq`` is
the OR of IRQ_STATUS and IRQ_ENABLE taken straight from their flops, so it
follows a change in the next cycle.

Verification
~~~~~~~~~~~~

``dv/unit/gc_csr/run.sh`` builds the block with its checker and runs four
seeds of directed checks followed by 400,000 cycles of random traffic. The
harness has its own model of every register, the error log queues, the
counters, the debounce and the table and scanner handshakes. It compares
every output in every cycle, including each APB response. A stub table and a
stub scanner answer after random delays with random backpressure. The random
phase resets the block in mid-traffic, at times inside a transfer, and
starts an access in the first cycle after each reset.

The counters are not run to their 32-bit wrap, which would take 2^30 cycles
or more.
