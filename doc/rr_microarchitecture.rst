Bzura-RR microarchitecture
==========================

Bzura-RR is built from eight units under ``bza_rr_top``. A request takes a
job in ``bza_rr_job``, which copies its parameters. ``bza_rr_seq`` walks the
job's retry steps and issues its read commands. ``bza_rr_sense`` takes the
bursts into a count buffer and reports each complete read set. The set is
queued in ``bza_rr_load``, which maps the counts to LLRs and fills a free
posterior bank of ``bza_rr_ldpc``. The decoder's verdict goes back to the
sequencer, which either ends the job or issues its next read, and a
successful bank is copied out by ``bza_rr_out``, which sends the data beats
and the result. ``bza_rr_hist`` holds the history table and ``bza_rr_csr``
the registers.

Unit interfaces
---------------

Every signal between units is named after the unit that drives it (``job_``,
``seq_``, ``hist_``, ``sns_``, ``ld_``, ``dec_``, ``out_``, ``csr_``). Pulses
are high for one cycle and there is at most one of each kind per cycle.

==========================  ===================================================
Interface                   Rule
==========================  ===================================================
``job_start``               pulse in the cycle after a request is taken, when
                            the job's copied parameters are readable
parameter reads             ``seq_walk_job``, ``seq_issue_job``,
                            ``ld_param_job`` and ``out_tag_job`` select a job,
                            and ``job_walk_*``, ``job_issue_*``, ``job_ld_*``
                            and ``job_out_host_tag`` return its copied
                            parameters in the same cycle
``seq_tbl``                 combinational read of the retry table: the four
                            offsets of page ``seq_tbl_page``, step
                            ``seq_tbl_step``
``seq_issue``               pulse in the cycle a command is taken on the
                            command port, with its tag. ``seq_issue_first``
                            marks the first command of a read set and
                            ``seq_issue_set_reads`` gives the set's size (1 for
                            a hard read). Read data of the tag may arrive from
                            the next cycle on
``sns_set``                 pulse when every read of a set has been answered
                            and the set's last buffer write has retired.
                            ``sns_set_fail`` is set when any read of the set
                            failed
``sns_draining``            level, high while a read drains after its 72nd beat
                            came without ``rd_last``. The sequencer forms no
                            new command while it is high, so the flash runs
                            out of work and raises ``fl_idle``
``seq_dq``                  pulse that queues a job for decoding. A job is
                            queued at most once at a time, so the queue of 16
                            never overflows
``ld_row``                  valid/ready request for one buffer row of a job,
                            answered in request order by
                            ``sns_row_data_valid`` with 128 counts of 3 bits
                            (count ``k`` in bits ``3k + 2`` to ``3k``)
``ld_claim``                pulse that takes a bank whose ``dec_bank_free`` bit
                            is set for the loader
``ld_wr``                   pulse that writes beat ``ld_wr_beat`` of the
                            loader's bank: columns ``2b`` and ``2b + 1``, with
                            the initial posterior of bit ``128b + k`` in bits
                            ``8k + 7`` to ``8k`` of ``ld_wr_llr`` and its
                            channel hard decision in bit ``k`` of
                            ``ld_wr_hard`` (kept for beats 0 to 63)
``ld_start``                valid/ready handshake that hands the loaded bank to
                            the decoder with the job, the decode's kind, OFFSET
                            and iteration limit
``dec_verdict``             pulse at the end of a decode. A success hands the
                            bank to the output unit, a failure frees it
``out_rd``                  pulse that reads beat ``out_rd_beat`` (0 to 63) of
                            the output unit's bank. ``dec_rd_valid`` follows
                            two cycles later with the 128 decoded bits and the
                            128 channel hard decisions of that beat
``out_release``             pulse that frees the output unit's bank after its
                            last read
``seq_end``                 pulse with a job's end record. Records of RETRY_OK
                            and SOFT_OK come in the same order as the
                            successful verdicts
``out_free``                pulse in the cycle a job's result is taken
==========================  ===================================================

Posterior bank ownership
~~~~~~~~~~~~~~~~~~~~~~~~

Each of the two banks has one owner at a time, kept in ``bza_rr_ldpc``:

==============  ============================  ==========================
From            Event                         To
==============  ============================  ==========================
FREE            ``ld_claim``                  LOAD
LOAD            ``ld_start`` taken            DEC
DEC             ``dec_verdict`` success       OUT
DEC             ``dec_verdict`` failure       FREE
OUT             ``out_release``               FREE
==============  ============================  ==========================

Only the owner's port reaches a bank's memories.

Job table
---------

``bza_rr_job`` holds the 16 jobs. Every field is a flop, because a job's copy
is only about 170 bits and four units read it at once. A job's fields are
written in the cycle its request is taken and are not touched again until the
job is taken by a new request.

==================  =====  ====================================================
Field               Bits   Source
==================  =====  ====================================================
host tag            16     ``req_host_tag``
address             48     ``req_addr``
history index       8      ``{req_die, req_page}``, so its low bits are the
                           page type
flags               2      ``req_flags``
history step        4      ``hist_lookup_step``
SOFT_READS          3      ``csr_soft_reads``
RETRY_MAX           4      ``csr_retry_max``
RETRY_STEPS         5      ``csr_retry_steps``
deltas              21     the page type's row of ``csr_deltas``
LLR row             40     the page type's row of ``csr_llr``
HARD_MAG, OFFSET    6      ``csr_hard_mag``, ``csr_offset``
iteration limits    10     ``csr_hard_iter``, ``csr_soft_iter``
==================  =====  ====================================================

``req_ready`` is high while the free set is not empty, ``csr_enable`` is set
and ``fl_seen`` is high. A request takes the lowest free job. The history
entry is looked up combinationally through ``job_hist_index`` in the same
cycle, so an update at that clock edge is not seen. ``job_start`` follows in
the next cycle, and ``job_ev_request`` and ``job_ev_hist_hit`` are pulsed with
it, because the lookup leaves too little of the take cycle for the counter
increment. A history hit is counted when the entry is not 0, is below
RETRY_STEPS and RETRY_MAX is at least 1.

The four read ports are plain 16-to-1 multiplexers of the field flops, with no
register, so a unit gets its job's fields in the cycle it selects the job.
``out_free`` sets the job's free bit at the end of its cycle, so the job can be
taken again from the next cycle. ``job_in_use_count`` counts up at a take and
down at a free.

Retry sequencer
---------------

``bza_rr_seq`` runs the step walk of every job and issues the read commands.
It reads a job's walk parameters only once, through ``seq_walk_job`` in the
``job_start`` cycle, and keeps the limits that it derives from them beside
its own state:

==================  =====  ====================================================
Register            Bits   Meaning
==================  =====  ====================================================
state               3      IDLE, ISSUE, READ, DECODE or END
soft                1      the job is in its soft phase
position            4      hard reads issued so far
soft index          3      soft reads of the set issued so far
current step        4      step of the last hard read
best step           4      0 before any decode
best weight         11     syndrome weight of the best step, all ones at start
iterations          5      of the last decode, 0 before any
end status          2      status of a waiting end record
hard reads          4      min(RETRY_MAX, RETRY_STEPS - 1)
history step        4      the copied entry when it is not 0 and below
                           RETRY_STEPS, otherwise 0
soft reads          3      SOFT_READS, or 0 with NO_SOFT
history update      1      clear with NO_HISTORY_UPDATE
history index       8      entry to update on a success
==================  =====  ====================================================

Job states
~~~~~~~~~~

=======  ==================================  ==================================
State    Leaves on                           To
=======  ==================================  ==================================
IDLE     ``job_start``                       ISSUE, or END when the job has no
                                             hard and no soft read
ISSUE    pick of its command (hard read, or  READ
         last read of the soft set)
READ     ``sns_set`` without failure         DECODE, with ``seq_dq`` in the
                                             next cycle
READ     ``sns_set`` with failure            END (READ_FAIL)
DECODE   ``dec_verdict`` that ends the job   IDLE, with ``seq_end`` in the
                                             next cycle
DECODE   failed hard verdict with reads      ISSUE
         left
END      its end record sent                 IDLE
=======  ==================================  ==================================

A job with no hard read starts in its soft phase with best step 0. After a
failed hard verdict the job issues its next hard read while its position is
below its hard reads. Otherwise it starts its soft set when it has soft reads,
or ends as UNCORRECTABLE.

The walk
~~~~~~~~

The step of a hard read is computed from the position ``k`` and the history
step ``h`` with one compare and one increment, so no table of tried steps is
kept:

================================  ==========
Case                              Step
================================  ==========
``h`` = 0                         ``k + 1``
``h`` != 0 and ``k`` = 0          ``h``
``h`` != 0 and ``k < h``          ``k``
``h`` != 0 and ``k >= h``         ``k + 1``
================================  ==========

A failed hard verdict makes the current step the best one when its syndrome
weight is strictly lower than the best weight, so the earliest step wins a tie.
The soft set reads the best step with read index ``r`` = 0 to SOFT_READS - 1,
and every offset of read ``r`` is shifted by 0, +DELTA1, -DELTA1, +DELTA2,
-DELTA2, +DELTA3 or -DELTA3 of the job's deltas. The deltas are unsigned, and
the shifted offset saturates to -128 and 127.

Command pipeline
~~~~~~~~~~~~~~~~

=======  =====================================================================
Stage    Work
=======  =====================================================================
pick     round robin over the jobs in ISSUE, starting after the job picked
         last, only while ``fl_seen`` is high. The job's state, position or
         soft index is updated at once
issue    ``seq_issue_job`` reads the job's address, page type and deltas,
         ``seq_tbl`` reads the retry table, and the soft shift is added. The
         command enters the slice
slice    ``bza_reg_slice``, so every ``cmd_*`` output comes from a flop
=======  =====================================================================

The issue stage holds its command while the slice is full, and the pick waits
for it. ``seq_issue`` is the handshake on the command port itself, with the
tag, the soft flag, the first-of-set flag and the set size carried through the
slice. Because the table is read in the cycle a command enters the slice, a
command that waits in the slice while ``cmd_ready`` is low carries the offsets
of that cycle, not of the handshake.

Events and end records
~~~~~~~~~~~~~~~~~~~~~~

``seq_dq`` follows a good ``sns_set`` by one cycle, and ``seq_hist`` and
``seq_end`` follow a verdict by one cycle. A set or verdict for a job that is
not in READ or DECODE is ignored. An end at a verdict is sent at once, so the
records of RETRY_OK and SOFT_OK leave in verdict order. A read failure, or a
job with nothing to read, waits in END and is sent in a cycle without a
verdict end, lowest job first. The record carries:

=========  =================================================================
Field      Value
=========  =================================================================
reads      hard reads plus soft reads issued
step       the current step for RETRY_OK, otherwise the best step (after
           the update by the ending verdict)
iter       iterations of the last decode, 0 if the job had none
=========  =================================================================

History table
-------------

``bza_rr_hist`` holds the 256 entries of 4 bits in flops, all cleared at reset.
``hist_lookup_step`` and ``hist_cpu_rdata`` are combinational reads of
``job_hist_index`` and ``csr_hist_index``. Writes take effect at the end of
their cycle. When several meet on one entry, a clear wins over a firmware
write, and a firmware write wins over a job's update, so the entry keeps the
firmware value.

Sense buffer
------------

``bza_rr_sense`` takes the read data, keeps the state of every read and set,
and holds the count buffer. Each bit of a row is a 3-bit count, so a row of
128 bits is 384 bits wide. The buffer is split into four banks by beat index
modulo 4, and each bank is a ``bza_ram_1rw`` of 512 rows addressed by ``{job,
row / 4}``:

==================  ============  ==============================================
Store               Size          Contents
==================  ============  ==============================================
count banks         4 x 512 x     the rows of every job. In synthesis each bank
                    384 bits      is four ``fakeram7_256x256`` macros, 16 in all
intake queue        2 beats       ``bza_fifo`` of the beat, its tag, last,
                                  status and whether ``fl_idle`` had been seen
tag state           128 x 9 bits  outstanding, draining, beats received
released tags       128 bits      drained reads that ``fl_idle`` has ended
set state           16 x 80 bits  reads expected and answered, failed, soft,
                                  and the 72 written flags of the current set
==================  ============  ==============================================

Intake
~~~~~~

``seq_issue`` marks its tag outstanding with no beats received. The first
command of a set also resets the job's set state, which clears its written
flags. ``rd_ready`` is the queue's ready, so it is high from the first cycle
after reset and falls only when the queue is full. The head of the queue is
classified in one cycle from the state of its tag:

=====================================  =========================================
Head beat                              Action
=====================================  =========================================
taken before ``fl_idle`` was seen      dropped, ``sns_ev_reset_burst`` when it
                                       has ``rd_last``
tag not outstanding                    dropped, ``sns_ev_stray_beat``, and a
                                       STRAY log when it has ``rd_last``
tag draining                           dropped. ``rd_last`` answers the read
``rd_last`` with status FAIL           read failed and answered, no log
``rd_last`` before the 72nd beat       read failed and answered, LENGTH log
72nd beat without ``rd_last``          read failed, tag draining, LENGTH log
                                       with 72 beats
any other beat                         written to row ``beats`` of the job.
                                       The 72nd answers the read
=====================================  =========================================

A beat to be written waits at the head until its bank grants the intake port,
so ``rd_ready`` falls only when the queue fills behind it. A hard read, and
the first beat of a soft set to reach a row, write the row in one cycle with
each count set to the sensed bit, and set the row's written flag. A later beat
of the set to reach the row reads it, and the bank writes the sum back from
its RAM output in the next cycle.

An answered read counts towards its set. When the last read of a set is
answered, ``sns_set`` follows two cycles later with the job and whether any
read of the set failed. By then the set's last write-back has landed.

Draining
~~~~~~~~

A drained read is released by the first cycle in which ``fl_idle`` is high.
The beats taken up to that cycle can still wait in the queue behind a stalled
write, so a fence counts them when the registered ``fl_idle`` is seen and
releases the draining tags in the cycle the last of them leaves. A released
tag counts as not outstanding from then on, so a later beat of it is a stray,
and strays that keep arriving cannot delay the release. Released reads are
answered one per cycle, lowest tag first, in cycles without another answer.

Banks
~~~~~

A three-bit slot counter runs from reset. Bank ``k`` keeps slot ``2k`` for the
loader, so a loader reading rows in order meets each bank in its own slot. In
every cycle each bank does at most one of these, in this order:

==================  ====================================================
Operation           When
==================  ====================================================
write-back          in the cycle after a read-modify-write read
loader read         in the kept slot, or in the cycle after it when a
                    write-back took the slot, or when the intake does not
                    want the bank
intake              otherwise
==================  ====================================================

Because the write-back always follows its read in the next cycle and nothing
else uses the bank in between, a read never meets a row that is still being
written, and no forwarding path is needed. The loader waits at most nine
cycles for a bank, and the intake keeps at least 7 beats in 16 cycles when
every beat is a read-modify-write of one bank.

``sns_row_ready`` is the loader's grant for the bank of ``ld_row_index`` and
does not depend on ``ld_row_valid``. The row is read in the grant cycle,
registered, and returned two cycles after the request as
``sns_row_data_valid``, so rows come back in request order.

Decoder loader
--------------

``bza_rr_load`` holds the decode queue, a ``bza_fifo`` of 16 entries of job
and kind, and loads one job at a time:

=======  =============================================================
State    Work
=======  =============================================================
IDLE     claim the lower free bank when the queue has a job, pop it
PARAM    read the job's LLR row, HARD_MAG, OFFSET and its iteration
         limit (SOFT_ITER for a soft decode, HARD_ITER otherwise)
LOAD     request rows 0 to 71 and map each returned row. Move on when
         beat 71 is written
START    hold ``ld_start`` until the decoder takes it
=======  =============================================================

Each returned count is mapped to its 5-bit LLR in one stage: entry ``n`` of
the LLR row for a soft decode, and +HARD_MAG for a count of 0 or -HARD_MAG for
a count of 1 for a hard one. The LLR is sign-extended to 8 bits and its sign
is the channel hard decision. ``ld_wr`` writes the beat in the cycle after the
row arrives, so rows and beats are in order with no gap while the banks are
free. A load takes 72 beats plus about 6 cycles when the sense buffer is idle,
and at worst about 150 cycles when the intake keeps every bank busy. The
loader fills the free bank while the decoder works on the other, so the next
start is ready well before a decode of at least one iteration ends.

Both units carry bound checkers (``bza_rr_sense_chk``, ``bza_rr_load_chk``).
They check the handshakes, the queue pushes, that a tag is issued at most once
and a set reported once, the loader's kept slot, that a bank does one thing
per cycle, that every read-modify-write reads the newest value of its row,
that a set is reported with no write of its job pending, and that the loader
reads only a job whose set is complete.

You can run the testbench of the two units with ``dv/unit/rr_sense/run.sh``.
It plays the sequencer, the flash with interleaved, failed, short and long
bursts, strays and ``fl_idle``, the job table's parameters and the decoder's
banks. It checks every row and every loaded beat against counts formed from
the reads, and every set report, log and counter, with resets under traffic.
It also measures the intake rates:

=====================================  ====================  ========
Case                                   Measured              Target
=====================================  ====================  ========
single burst, hard read                1 beat per cycle      1
single burst, soft set of 7            1 beat per cycle      1
soft sets aimed at one bank, loader    at least 7 beats in   7 in 16
reading                                every 16 cycles
soft sets interleaved at random,       at least 7 beats in   7 in 16
loader reading                         every 16 cycles
=====================================  ====================  ========

LDPC decoder
------------

The decoder (``bza_rr_ldpc``) is a layered offset min-sum decoder with 64
lanes, one for each check of a layer. It processes one circulant per cycle in
the order of the code table, so an iteration over the 417 entries takes 417
cycles plus stalls. Each entry passes through two phases. Phase 1 reads the
column's posterior values, rotates them into check order, subtracts the old
check message, keeps the result and updates the lane's running minima. Phase 2
adds the new message to the kept value, rotates the column back and writes it.
Phase 2 of a layer runs while phase 1 of the next layer reads, so the two
phases share the cycle and an iteration costs one pass over the table.

=========================  ==============================================
Module                     Contents
=========================  ==============================================
``bza_rr_ldpc``            bank owners, memory port selection, output
                           read path
``bza_rr_ldpc_sched``      entry counters of both phases, pending columns,
                           buffer pointers, state prefetch and write-back,
                           syndrome count, stop rule and verdict
``bza_rr_ldpc_core``       message memories, both rotators, two lane
                           groups
``bza_rr_ldpc_lanes``      32 lanes, without memories, so that a group can
                           be laid out as a block
``bza_rr_ldpc_lane``       one check: message arithmetic, running minima,
                           state slots
``bza_rr_ldpc_rot``        64-lane rotator in two register stages
``bza_rr_ldpc_mem``        the two posterior banks and their channel hard
                           decisions
=========================  ==============================================

Memories
~~~~~~~~

Every memory is a ``bza_ram_1r1w`` with read data one cycle after the read.

========================  ===========  ===========  =========================
Memory                    Words        Bits         Contents
========================  ===========  ===========  =========================
posterior, per bank and   128 (72      512          one column of 64 values
column parity             used)                     of 8 bits
channel hard decisions,   64           128          one user beat
per bank
entry signs               512 (417     64           ``sg[e]`` of every lane
                          used)
layer state               64           224          ``m1``, ``m2``, ``idx``,
                                                    ``sp`` of 16 lanes, four
                                                    words a layer
phase-1 values            64           576          ``T`` of 64 lanes and the
                                                    hard decision of the value
                                                    read
========================  ===========  ===========  =========================

The posterior banks take 32 register-file macros of 128 x 64, the signs 4,
and the state, value buffer and hard decisions 4, 9 and 4 macros of 64 x 64.
The layer state is kept as four narrow words because it is read and written
once a layer, and a 16-word memory of 896 bits would need 14 macros. The value
buffer of 64 entries holds two layers and the start of a third. Each lane also keeps two slots of old state (for the layer in phase
1 and the one prefetched behind it) and four slots of new state (the layers
between their phase 1 and the end of their phase 2).

Pipeline
~~~~~~~~

===========  ======================================================
Stage        Phase 1
===========  ======================================================
P0           issue: posterior and sign reads, column marked pending
P1           column selected, rotator low bits
P2           rotator high bits, old message from state and sign
P3           ``T = sat(q - msg)``, magnitude and sign
P4           value and sign written, minima and parity updated,
             and the last entry of a layer pushes the new state
===========  ======================================================

===========  ======================================================
Stage        Phase 2
===========  ======================================================
Q0           issue: value buffer read, once the layer's state is pushed
Q1           new message from the pushed state and the sign of ``T``
Q2           ``sat(T + msg)`` and its bit flip
Q3, Q4       inverse rotator
Q5           column written, pending mark cleared
===========  ======================================================

In the first iteration every old message is 0, so neither the state nor the
signs are read before they are written. The layer's old state is prefetched
from the state memory while the previous layer is in phase 1. The new state is
written back over four cycles after its push, and is read again one iteration
later.

Hazards
~~~~~~~

A phase-1 read of a column that an earlier read has marked pending waits until
the phase-2 write has landed, and is issued in the next cycle. Nothing is
forwarded. A column written by phase 2 of layer ``l`` lands 10 cycles after
the last phase-1 read of ``l`` at the earliest. The code generator places the
column shared with the next layer first and the one shared with the previous
layer last, and orders the rest so that a column read early by layer ``l +
2`` is written early by layer ``l``. With the block's code no read waits. A
code whose layers keep their middle in random order stalls a few reads an
iteration, and the unit test runs such a code to exercise the wait.

Phase 1 also waits at the first entry of a layer when three layers are open
or when the layer's old state has not yet been prefetched, and at any entry
when the value buffer is full. None of these holds it back with the block's
code.

Stop rule
~~~~~~~~~

Each layer's parity bits are counted two stages after its last phase-1 entry,
and the sum over the 16 layers is the iteration's syndrome weight. Every
phase-2 value is compared with the hard decision of the value read, and any
difference marks the iteration as having flipped a bit. The decision is made
when the iteration's last entry reaches Q3. The decode stops when the syndrome
weight is 0 and no bit flipped, or when the iteration limit is reached.

Neither phase waits for the decision. Phase 1 reads into the next iteration,
and phase 2 of the next iteration can hold entries in Q1 and Q2 when the
decision is made. A stop kills those entries before they write and drops the
phase-1 work, which writes only the decoder's own memories. A wait at Q0
instead would cost two cycles an iteration, and phase 2 would fall further
behind phase 1 with every iteration until reads stalled on it. The verdict is
raised three cycles after the decision, once the last column has landed, and
the output unit may read a successful bank from the next cycle on.

Bank ports
~~~~~~~~~~

Each of the four posterior memories has its write port driven by the loader
when its bank is owned by LOAD and by phase 2 when it is owned by DEC, and its
read port by phase 1 under DEC and by the output reads under OUT. A request
for a bank with another owner reaches no memory. An output read takes the
hard decisions (sign bits) of both column memories and the channel hard
decisions, which ``dec_rd_valid`` delivers two cycles later.

``dec_start_ready`` is high while no decode runs, and low in the first cycle
after reset, so the next decode waits in the loader. It is taken in the cycle
of the verdict at the earliest.

Results
~~~~~~~

You can run the unit testbench with ``dv/unit/rr_ldpc/run.sh``. It plays the
loader and the output unit around the decoder, encodes random words with the
generated code, adds hard errors or seven-read soft counts, and compares every
verdict (success, iterations, syndrome weight), every decoded user bit and
every channel hard decision with the reference decoder. Decodes follow each
other through both banks, with random gaps in the loading and the reading, and
one case resets the decoder in the middle of decodes. Random words almost
never end an iteration with no unsatisfied check but a flipped bit, so one
case replays stored words that do (``dv/tests/cases/rr_ldpc_flips.txt``) and
checks that the reference decoder still fails them. A second build takes a
code whose layers keep their middle in random order, so that reads wait on
pending writes (about 18 cycles an iteration), and checks the same results.

================================  ==========  ==========
Measure, block's code             Result      Target
================================  ==========  ==========
cycles an iteration               417 to 418  480
idle cycles between queued        37          64
decodes
reads waiting on a pending        0
column
================================  ==========  ==========

The idle cycles are counted from the last phase-1 read of a decode's final
iteration to the first read of the next decode. They cover the last layer's
phase 2, the stop decision and the drain of the pipeline.

Synthesis of the decoder alone at the slow corner, with the block's
constraints, gives 56,974 cells, 11,963 registers and 53 register-file macros
(36 of 128 x 64, 17 of 64 x 64). The worst setup slack is 692 ps with an ideal
clock and 317 ps by the layout estimate. The latest path runs from the P4 valid
flop to the new-state slots of the 64 lanes, because that enable fans out to
every slot flop. One lane group alone gives 19,938 cells and 4,512 registers,
with 497 ps of slack with an ideal clock and 226 ps by the layout estimate.

Output unit
-----------

``bza_rr_out`` copies every successful bank into its output buffer, counts the
corrected bits on the way, and sends the data and result streams. It holds
these queues:

==================  =========  ====================================================
Queue               Entries    Contents
==================  =========  ====================================================
copy queue          2          bank and job of each successful verdict
codeword queue      4          job and host tag of each codeword being copied or sent
output buffer       128 beats  decoded user bits, two codewords, one RAM
count queue         4          corrected-bit count of each codeword (14 bits)
result queue        16         end records with the host tag (36 bits)
==================  =========  ====================================================

The output buffer is a ``bza_fifo`` of 128 words of 128 bits, so its storage is
one ``bza_ram_1r1w`` of that size (two ``fakeregfile_128x64`` macros). The
other queues are flops.

Copy
~~~~

A copy starts when the copy queue has an entry, no copy is issuing, there is
room in the codeword and count queues, and no end record arrives in that
cycle. The start pops the copy queue and pushes the job with its host tag,
looked up on ``out_tag_job``, into the codeword queue. The lookup port serves
an arriving end record first, which delays a start by at most one cycle per
record.

The copy then issues ``out_rd`` for beats 0 to 63, one per cycle, as long as
the buffer's fill plus the reads still in flight (at most three) is below 128.
The data of a read arrive two cycles later on ``dec_rd_*`` and pass through
four stages:

=======  ===========================================================
Stage    Work
=======  ===========================================================
1        register the decoded bits and their XOR with the channel
         hard decisions, push the decoded bits into the buffer
2        count the ones of the XOR in eight groups of 16 bits
3        add the eight group counts (0 to 128)
4        add the beat to the codeword's count. After beat 63 the total
         goes into the count queue and the sum restarts at 0
=======  ===========================================================

``out_release`` is pulsed when the data of beat 63 arrive, two cycles after
the last read, so no read of the bank is still in flight when the loader can
claim it. The buffer push can never be refused, because every read was issued
only with room for its data.

Streams
~~~~~~~

The data stream is the head of the buffer. ``dout_host_tag`` comes from the
head of the codeword queue, and ``dout_last`` from a beat counter of the
stream, which pops the codeword queue when beat 63 is taken. Beats leave in
the order they were copied, one codeword after the other, and a codeword's
first beat can leave five cycles after its first read, long before the copy
ends.

The result stream is the head of the result queue. An end record of
UNCORRECTABLE or READ_FAIL leaves at once with ``res_corrected`` = 0. A record
of RETRY_OK or SOFT_OK waits until the count queue has an entry and a
codeword's last beat has been taken, and then leaves with the count at the
head of the count queue. This pairing relies on the rule that successful end
records come in the order of their verdicts, which is also the copy order.
When a result is taken, ``out_free``, ``out_ev_result_valid`` with the status
and count, and for a failed job the log entry (READ_FAIL or UNCORRECTABLE,
job and host tag) are all pulsed in that cycle.

With both outputs ready and the copy queue empty, a success at cycle ``t``
gives:

======================================  ==========
Event                                   Cycle
======================================  ==========
copy start                              t + 1
reads of beats 0 to 63                  t + 2 to t + 65
first data beat can leave               t + 7
last data beat leaves                   t + 70
count of the codeword in the queue      t + 72
result leaves                           t + 72
======================================  ==========

An end record that arrives in the start cycle adds one cycle. The result
leaves later if its end record comes after ``t + 71``.

Sizes
~~~~~

The result queue never overflows, because a job has at most one end record and
there are 16 jobs. The copy queue holds at most the two banks that the unit
can own. A copy reserves its count entry at its start, so four entries are
enough however long the results wait.

CSR block
---------

``bza_rr_csr`` is the APB4 slave of the block. It holds the configuration that
the job table copies, the retry tables, the counters, the error log and the
interrupt, and it reaches the history table through the ``csr_hist_*`` port.

=========================  ===================================================
Module                     Contents
=========================  ===================================================
``bza_rr_csr``             APB decode, CTRL, STATUS, configuration, history
                           access, IRQ
``bza_rr_csr_tables``      retry table (4 x 16 x 32 bits), DELTA and LLR rows
``bza_rr_csr_errlog``      the 16-entry log in two halves, OVERFLOW
``bza_rr_csr_counters``    12 counters of 32 bits and their clear
=========================  ===================================================

APB transfers
~~~~~~~~~~~~~

The block decodes a transfer in every cycle in which it is selected but does
not complete, which is normally the setup phase. Read data, PSLVERR and the
decision to accept a write are registered there and shown in the next cycle,
so a read returns the value of the setup cycle. An accepted write takes effect
at the end of the access phase. Every register merges only the bytes that
PSTRB enables, and the value checks of RETRY_STEPS, SOFT_READS, HARD_MAG, ITER
and the LLR rows look at the register as it would be after the merge. The LLR
rule is checked in ``bza_rr_csr_tables``, on the merged row against the
current SOFT_READS for an LLR write, and on all four rows against the merged
value for a SOFT_READS write.
``pready`` is low in reset and in the first cycle after it. An access phase in
that cycle is decoded there and completes in the next one.

Configuration outputs
~~~~~~~~~~~~~~~~~~~~~

The plain registers drive their ``csr_*`` outputs directly. The DELTA and LLR
rows of all four page types leave on two flat buses, which the job table
copies at a request:

=================  =======  =====================================================
Bus                Bits     Layout
=================  =======  =====================================================
``csr_deltas``     84       page ``p`` at ``[21p +: 21]`` as {DELTA3, DELTA2,
                            DELTA1}, 7 bits each
``csr_llr``        160      page ``p`` at ``[40p +: 40]``, the LLR of count ``n``
                            at ``[5n +: 5]`` of that row, two's complement
=================  =======  =====================================================

``csr_tbl_offsets`` is a combinational read of the retry table at
``seq_tbl_page`` and ``seq_tbl_step``, with offset ``k`` in bits ``8k + 7`` to
``8k``.

History access
~~~~~~~~~~~~~~

``csr_hist_index`` is HIST_ADDR. ``csr_hist_write`` (with PSTRB[0] set) and
``csr_hist_clear`` are pulses in the access cycle of the register write, so
the table changes at the end of that cycle. Because read data are registered
in the setup phase, ``hist_cpu_rdata`` must be a combinational read of
``csr_hist_index``. A HIST_DATA read set up right after a HIST_ADDR or
HIST_DATA write then returns the new entry.

Counters
~~~~~~~~

Each counter adds a step of up to 14 bits per cycle (iterations and corrected
bits). The events and the clear are registered before the adders, so an event
reaches its counter at the end of the cycle after its pulse, and a read set up
two cycles after the pulse is the first to see it. The counters read 0 in the cycle after the CTRL write
and count again from the events of that cycle. Events in the write's own cycle
are not counted.

Error log
~~~~~~~~~

The sense buffer and the output unit can each report one error per cycle.
The log is built from two 8-entry ``bza_fifo`` halves that take alternate
entries, so it accepts two entries and gives one up in the same cycle. When
both sources report, the sense buffer's entry goes first. Fullness is judged
before a pop of that cycle, so an entry that meets a pop of a full log is
dropped. A loss sets OVERFLOW and IRQ bit 1 even when ERRLOG_POP clears
OVERFLOW in the same cycle. An accepted entry is counted in ERRLOG_STATUS and
sets IRQ bit 0 at the end of its cause cycle, well inside the 8 cycles that
the specification allows.

Interrupt
~~~~~~~~~

IRQ_STATUS bits are set by their events (log push, log loss, and a result of
UNCORRECTABLE or READ_FAIL taken) and cleared by a write of 1 with its byte
strobe. A set in the same cycle as the clear wins. ``irq`` is the OR of
IRQ_STATUS and IRQ_ENABLE, with no register in between.

You can run the block's own testbench with ``dv/unit/rr_csr/run.sh``. It
compares every output in every cycle with a register model written from the
specification, on four seeds.

Sizes and timing
----------------

The whole block synthesizes at the ASAP7 slow corner to about 127,000 cells,
with 16 ``fakeram7_256x256`` (the count buffer), 38 ``fakeregfile_128x64``
(32 for the posterior banks, 4 for the entry signs and 2 for the output
buffer) and 17 ``fakeregfile_64x64`` (the decoder's state, value and
channel-decision memories), and meets 2,350 ps with ideal clocks. Three paths
were retimed on the way there, each without a change at any port: the
sequencer registers the picked job's page for the retry-table read instead of
taking it through the job table's read mux, the sense buffer finds the lowest
drained tag in two levels (lowest read of each job, then lowest job), and it
counts an answer for both of its candidates before the late choice between
them. The latest path left runs from the sense buffer's intake queue head to
the write-back bits of a bank.

The decoder is larger than one layout takes, so it is laid out around its
check-node lane, which has no parameters and is placed 64 times as a block.
The register-file columns stand on both sides of the logic and face it,
because columns on one side left the router thousands of violations on M6
above them.

The read ports of the job table and the history table are combinational from
their select inputs to their outputs, so the selecting unit drives the select
from a flop.
