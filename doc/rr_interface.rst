Bzura-RR interface specification
================================

Bzura-RR is the read-retry and soft-decoding path of the SSD controller. The
flash channel's own hard-decision decoder handles every normal read. When it
fails on a codeword, the channel hands the codeword's address to Bzura-RR,
which reads the codeword again at shifted read levels, decodes each read with
a layered offset min-sum LDPC decoder and, when every hard retry has failed,
takes several reads around the best read level and decodes their soft
information. The corrected user bits leave on the data stream, and a result
says how the codeword was recovered or that it could not be. Host data pass
through this block, unlike Bzura-AWC and Bzura-GC.

Conventions
-----------

The block has one clock, ``clk`` (425 MHz target), and one active-low
asynchronous reset, ``rst_n``. Every stream is a valid/ready interface: a
transfer happens on a rising edge where both are high, a valid once raised
stays high with its payload stable until the transfer, and a ready may change
at any time. Widths below are the specification's limits:

=====================================  ============
Limit                                  Value
=====================================  ============
Jobs                                   16
Codeword                               9,216 bits (8,192 user bits, 1,024 parity bits)
Beats of a codeword                    72 of 128 bits (64 of user bits)
Retry steps per page type              16 (step 0 is the default read level)
Page types                             4
Dies                                   64
History entries                        256 (one per die and page type)
Soft reads per set                     3, 5 or 7
Decoder iterations                     1 to 31
Error log                              16 entries
=====================================  ============

A codeword bit ``j`` (0 to 9,215) is bit ``j mod 128`` of beat ``j / 128``.
The user bits are bits 0 to 8,191, so beats 0 to 63 carry user bits and beats
64 to 71 parity bits. On every data port a bit is 1 when the cell was sensed
as 1.

The code
--------

The code is a quasi-cyclic LDPC code of rate 8/9 with lifting size Z = 64. Its
base matrix has 16 rows (layers) and 144 columns. Column ``c`` holds codeword
bits ``64c`` to ``64c + 63``, so column ``c`` is bit ``64 (c mod 2)`` onward
of beat ``c / 2``. Columns 0 to 127 are the information columns, each with 3
nonzero entries. Columns 128 to 143 are the parity columns ``p0`` to ``p15``.
``p0`` has entries in layers 0, 7 and 15, with the same nonzero shift in
layers 0 and 15 and shift 0 in layer 7. Each ``pk`` (k = 1 to 15) has shift-0
entries in layers ``k - 1`` and ``k``. The base matrix has 417 nonzero
entries, no 4-cycle and at most 32 entries in a layer. Two adjacent layers,
including layer 15 followed by layer 0, share only a parity column.

An entry is a pair (column ``c``, shift ``s``). Check ``i`` (0 to 63) of a
layer is connected, through its entry (``c``, ``s``), to bit ``(i + s) mod
64`` of column ``c``. A word is a codeword when every check's connected bits
have even parity.

The entries of each layer are listed in a fixed order, which is also the
decoder's processing order and the index ``e`` used below. The table below
gives every entry as column:shift. It and the constant include
``rtl/include/bza_rr_code.vh`` are written by ``dv/code/gen_code.py`` from a
fixed seed. The script checks every rule above and lists, for each layer, the
parity column it shares with the next layer first and the one it shares with
the previous layer last.

.. include:: rr_code_table.rst

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

====================  =====  =====  ==========================================
Signal                Dir    Bits   Meaning
====================  =====  =====  ==========================================
``clk``               in     1      clock
``rst_n``             in     1      asynchronous reset, active low
====================  =====  =====  ==========================================

``rst_n`` must be released synchronously to ``clk``. A reset of the block
alone, while its neighbours run, must also be asserted synchronously to
``clk``, because an asynchronous assertion can change an output's valid and
payload inside the receiver's sampling window.

Request input
~~~~~~~~~~~~~

====================  =====  =====  ==========================================
Signal                Dir    Bits   Meaning
====================  =====  =====  ==========================================
``req_valid``         in     1
``req_ready``         out    1
``req_host_tag``      in     16     opaque, returned with the data and result
``req_addr``          in     48     NAND address of the codeword, opaque
``req_die``           in     6      die index
``req_page``          in     2      page type
``req_flags``         in     2      [0] NO_SOFT, [1] NO_HISTORY_UPDATE
====================  =====  =====  ==========================================

A request takes a free job. ``req_ready`` is high while a job is free,
CTRL.ENABLE is set and ``fl_idle`` has been seen high since the last reset.

Read command output
~~~~~~~~~~~~~~~~~~~

====================  =====  =====  ==========================================
Signal                Dir    Bits   Meaning
====================  =====  =====  ==========================================
``cmd_valid``         out    1
``cmd_ready``         in     1
``cmd_tag``           out    7      [6:3] job, [2:0] read index
``cmd_addr``          out    48     the request's NAND address
``cmd_page``          out    2      the request's page type
``cmd_offsets``       out    32     four signed read-level offsets, offset
                                    ``k`` in bits ``8k + 7`` to ``8k``
====================  =====  =====  ==========================================

Every command asks for one read of the codeword at the given offsets and is
answered by exactly one burst on the read data input. Commands of different
jobs leave in any order.

Read data input
~~~~~~~~~~~~~~~

====================  =====  =====  ==========================================
Signal                Dir    Bits   Meaning
====================  =====  =====  ==========================================
``rd_valid``          in     1
``rd_ready``          out    1
``rd_tag``            in     7      the command's tag
``rd_data``           in     128    sensed bits of one beat
``rd_last``           in     1      last beat of the burst
``rd_status``         in     1      on the last beat: 0 PASS, 1 FAIL
``fl_idle``           in     1      level: the flash sequencer holds no command
                                    of this block and owes it no data
====================  =====  =====  ==========================================

A good burst is 72 beats in codeword order with ``rd_last`` on the 72nd and
``rd_status`` PASS. A failed read is normally one beat with ``rd_last`` and
``rd_status`` FAIL. Bursts of different tags may interleave beat by beat, and
the beats of one burst arrive in order. ``rd_status`` is read only on a beat
with ``rd_last``. The data of a beat with status FAIL are ignored.

Data output
~~~~~~~~~~~

====================  =====  =====  ==========================================
Signal                Dir    Bits   Meaning
====================  =====  =====  ==========================================
``dout_valid``        out    1
``dout_ready``        in     1
``dout_host_tag``     out    16     the request's host tag
``dout_data``         out    128    decoded user bits of one beat
``dout_last``         out    1      on beat 63
====================  =====  =====  ==========================================

A corrected job sends its 64 beats of user bits, beat 0 first, and then its
result. The beats of two jobs never interleave.

Result output
~~~~~~~~~~~~~

====================  =====  =====  ==========================================
Signal                Dir    Bits   Meaning
====================  =====  =====  ==========================================
``res_valid``         out    1
``res_ready``         in     1
``res_host_tag``      out    16     the request's host tag
``res_status``        out    2      0 RETRY_OK, 1 SOFT_OK, 2 UNCORRECTABLE,
                                    3 READ_FAIL
``res_reads``         out    5      read commands issued for the job
``res_step``          out    4      final step (see Job flow)
``res_iterations``    out    5      iterations of the job's last decode, 0 if
                                    none
``res_corrected``     out    14     corrected user bits, 0 unless the status
                                    is RETRY_OK or SOFT_OK
====================  =====  =====  ==========================================

Every request gets exactly one result. Results leave in the order in which
their jobs end, and a corrected job's result leaves after its last data beat.
The order of two jobs that end in the same cycle is free. A job is free again
in the cycle after its result is taken.

APB4 slave and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~

====================  =====  =====  ==========================================
Signal                Dir    Bits   Meaning
====================  =====  =====  ==========================================
``psel``              in     1
``penable``           in     1
``pwrite``            in     1
``paddr``             in     12     byte address, bits 1:0 ignored
``pwdata``            in     32
``pstrb``             in     4
``pprot``             in     3      ignored
``prdata``            out    32
``pready``            out    1
``pslverr``           out    1
``irq``               out    1      level
====================  =====  =====  ==========================================

Job flow
--------

Parameters copied at the request
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a request is taken, its job copies the history entry of its die and page
type and these registers as they stand in that cycle: the page type's
LLR table row and DELTA1 to DELTA3, HARD_MAG, OFFSET, HARD_ITER, SOFT_ITER,
SOFT_READS, RETRY_MAX and RETRY_STEPS. A later register write applies to later
requests only, so one soft set never mixes two settings. The retry table is
not copied. A command carries the offsets that the table held when the
command was formed, at least one cycle before it is offered, and a command
that waits on the port keeps them. The next command can be formed while the
one before it waits on the port. A table write therefore reaches the
commands formed after it. Because the commands of a soft set read the best
step's offsets one at a time, a rewrite of that step during the set moves the
rest of the set, so you should rewrite a page type's table only while no job
of that page type is in its soft phase. A request taken in the same cycle as a register
write copies the old value, and a history update in the same cycle as the copy
is not seen by the copy.

Hard phase
~~~~~~~~~~

The history entry is a step number, and 0 means no entry. The entry is used
when it is not 0 and is below the job's RETRY_STEPS. The job's steps are then,
in order, the history step followed by steps 1 to RETRY_STEPS - 1 without it.
Without a usable entry they are steps 1 to RETRY_STEPS - 1. Step 0, the
default read level, is never read because the channel has tried it. The job
reads at most RETRY_MAX of these steps, one at a time, so RETRY_MAX = 0 or
RETRY_STEPS = 1 gives no hard read.

Each hard read is a command with read index 0 and the four offsets of
the step in the page type's retry table. When its burst is in, the job is
queued for the decoder, which decodes it with hard LLRs and the job's
HARD_ITER. The next read is issued only after the verdict of the last.

* A success ends the job with status RETRY_OK and the step as the final step.
  Unless the request had NO_HISTORY_UPDATE, the history entry of its die and
  page type is set to the step.
* A failure gives the decode's syndrome weight (see Stop rule). The job's best
  step is the step whose decode had the lowest syndrome weight so far, the
  earliest on a tie. Before any decode the best step is 0.

Soft phase
~~~~~~~~~~

When the hard reads are used up without a success, the job ends with status
UNCORRECTABLE if the request had NO_SOFT or its SOFT_READS is 0. Otherwise it
issues a soft set of SOFT_READS reads at the best step's offsets, with read
indexes 0 to SOFT_READS - 1, in index order. Read ``r`` shifts all four
offsets of the best step by the same amount: 0, +DELTA1, -DELTA1, +DELTA2,
-DELTA2, +DELTA3, -DELTA3 for ``r`` = 0 to 6, using the job's DELTA values,
which are unsigned (0 to 127). A shifted offset is saturated to -128 and 127.
A job without a hard read reads its soft set at step 0's offsets. All commands of a set may be
outstanding at once.

For every bit the soft count is the number of the set's reads that sensed 1
(0 to SOFT_READS), whatever the order in which the bursts arrive. When every
burst is in, the job is queued for the decoder, which maps each count through
the job's LLR row and decodes with SOFT_ITER. A success ends the job with
status SOFT_OK and the best step as the final step, and sets the history entry
to the best step unless the request had NO_HISTORY_UPDATE. A failure ends it
with status UNCORRECTABLE and no data.

End of a job
~~~~~~~~~~~~

=============  ============================  ===================================
Status         Final step                    Data beats
=============  ============================  ===================================
RETRY_OK       the step that decoded         64
SOFT_OK        the best step                 64
UNCORRECTABLE  the best step                 none
READ_FAIL      the best step                 none
=============  ============================  ===================================

A read ends its job with READ_FAIL when its burst ends with status FAIL or has
the wrong length (see Errors). A failed read does not stop its soft set:
every command of the set is still issued, the job ends only once every read of
the set has been answered, and the set is not decoded. A job
with no hard read and no soft set ends at once with UNCORRECTABLE, 0 reads and
step 0. ``res_iterations`` is the iterations of the job's last decode of any
kind, and 0 when it had none.

History
~~~~~~~

The history table holds a 4-bit step for each of the 256 pairs of die and
page type, entry ``4 die + page``. A job writes it one cycle after its
successful verdict, before its result leaves, and the writes of two jobs come
in the order of their results. Two jobs of one die and page type that both
succeed therefore leave the step of the job whose result leaves later. A soft
success whose best step is 0 (a job with no hard read) writes 0, which
clears the entry: such a job did not read at the entry's step, and the
default level is what decoded. Firmware reads
and writes entries through HIST_ADDR and HIST_DATA and clears the whole table
with CTRL.HIST_CLEAR. A firmware write or clear in the same cycle as a job's
update of the same entry wins over the update.

Two jobs may read the same codeword at once. They run independently, each
with its own reads and decodes, and the order of their results is free.

Decoder arithmetic
------------------

Channel LLRs
~~~~~~~~~~~~

Every decoder value is a two's complement integer. A positive LLR favours bit
0. The channel LLR ``L[j]`` of bit ``j`` is 5 bits, -15 to +15:

* hard read: ``+HARD_MAG`` for a sensed 0 and ``-HARD_MAG`` for a sensed 1;
* soft set: entry ``n`` of the job's LLR row, where ``n`` is the bit's soft
  count. Entries above SOFT_READS are never used.

The channel hard decision of bit ``j`` is 1 when ``L[j] < 0`` and 0
otherwise. It is kept for the corrected-bit count.

Messages and posteriors
~~~~~~~~~~~~~~~~~~~~~~~

``sat(x)`` limits ``x`` to -127 and +127, and ``hd(x)`` is 1 when ``x < 0``.
The posterior ``Q[j]`` is 8 bits and starts at ``L[j]``. For every layer ``l``
and check ``i`` the decoder keeps the compressed state ``m1``, ``m2`` (0 to
15), ``idx`` (0 to 31) and ``sp`` (0 or 1), and for every entry ``e`` of the
layer a sign ``sg[e]``. All are 0 before the first iteration. The check
message of entry ``e`` is

``msg(e) = sgn * max(mag - OFFSET, 0)``, with ``mag = m2`` if ``e = idx``,
otherwise ``m1``, and ``sgn = -1`` if ``sp XOR sg[e]`` is 1, otherwise +1.

Layer update
~~~~~~~~~~~~

An iteration processes layers 0 to 15 in order. Layer ``l`` is processed for
each check ``i`` as follows, where entry ``e`` is (``c_e``, ``s_e``) and
``q_e = Q[64 c_e + ((i + s_e) mod 64)]``:

1. For every entry in order: ``T_e = sat(q_e - msg_old(e))``, using the state
   left by the previous iteration, ``a_e = min(|T_e|, 15)`` and
   ``b_e = hd(T_e)``. The check's parity bit is the XOR of ``hd(q_e)`` over
   the entries.
2. The new state: ``m1`` is the smallest ``a_e``, ``idx`` the lowest ``e``
   with ``a_e = m1``, ``m2`` the smallest ``a_e`` over ``e != idx`` (so
   ``m2 = m1`` when the minimum occurs twice), ``sp`` the XOR of all ``b_e``,
   and ``sg[e] = b_e``.
3. For every entry: ``Q = sat(T_e + msg_new(e))`` is written to the same bit.
   The write flips the bit when ``hd`` of the new value differs from
   ``hd(q_e)``.

The decoder overlaps layers in time, but its result is exactly that of
processing the layers one after another as written here.

Stop rule
~~~~~~~~~

The syndrome weight of an iteration is the number of checks, over all 16
layers, whose parity bit was 1 in step 1 of that iteration. After iteration
``k``:

* if the syndrome weight is 0 and no write of iteration ``k`` flipped a bit,
  the decode succeeds. The hard decisions did not change during the
  iteration, so every check was judged on the final word, which is a
  codeword;
* otherwise, if ``k`` equals the decode's iteration limit, the decode fails
  with that iteration's syndrome weight (which can be 0 when bits flipped);
* otherwise the next iteration starts.

The decoded bit ``j`` is ``hd(Q[j])`` after the last iteration. The
corrected-bit count of a success is the number of user bits whose decoded
value differs from the channel hard decision. The result reports the last
decode's iterations ``k``.

Errors
------

====================================  ==========================================
Case                                  Behavior
====================================  ==========================================
Beat whose tag has no read            taken and dropped. Counted in
outstanding (stray)                   CNT_STRAY_BEATS, and a stray beat with
                                      ``rd_last`` is logged (STRAY)
Stray before ``fl_idle`` is first     taken and dropped, and a beat with
seen after reset                      ``rd_last`` counts in CNT_RESET_BURSTS.
                                      Nothing is logged
Last beat with status FAIL, at or     the read fails and the job ends READ_FAIL,
before the 72nd beat                  whatever the burst's length. No LENGTH
                                      entry is logged
``rd_last`` with PASS before the      the read fails (LENGTH logged with the
72nd beat                             beats received), job ends READ_FAIL
72nd beat without ``rd_last``         the read fails (LENGTH logged, 72
                                      beats), whatever the status of later
                                      beats. Later beats of the tag are taken
                                      and dropped without a log or count until
                                      a beat with ``rd_last`` or until
                                      ``fl_idle`` is high, and only then is the
                                      read answered. While a read drains, no
                                      new command is formed, so that the
                                      flash sequencer runs out of work and
                                      raises ``fl_idle``
Decode fails and no read is left      job ends UNCORRECTABLE, logged
====================================  ==========================================

A job whose read failed still waits for every other read of its set to be
answered, so no burst of a finished job can reach a new job that reuses its
tags.

Registers
---------

The registers are 32 bits wide. Unmapped addresses, reads of write-only
registers and writes to read-only registers complete with PSLVERR, and such a
read returns 0. PSTRB selects the bytes written, and a byte whose strobe is
low keeps its value (a pulse field in such a byte reads as 0). A refusal is
judged on the value the register would hold after the byte merge, and a
refused write changes nothing. ``pready`` is low in the first cycle after
reset and high otherwise, so every access takes two cycles. A read takes its
value in the setup cycle of its access (``psel`` high, ``penable`` low), and a
write takes effect at the end of its access cycle. A change in a read's access
cycle is seen by the next read.

===========  ===================  ======  =================================================
Offset       Name                 Access  Fields (reset value)
===========  ===================  ======  =================================================
0x000        ID                   RO      0xB2A7_7201
0x004        CTRL                 RW      [0] ENABLE (1); pulses that read 0:
                                          [8] CLEAR_COUNTERS, [9] HIST_CLEAR
0x008        STATUS               RO      [0] FL_SEEN, [1] IDLE, [20:16] JOBS_IN_USE
0x00C        RETRY_STEPS          RW      [4:0] (16); 0 or above 16 is refused
0x010        RETRY_MAX            RW      [3:0] (15)
0x014        SOFT_READS           RW      [2:0] (7); a value other than 0, 3, 5 or 7
                                          is refused, and so is a value that
                                          breaks the LLR rule below
0x018        HARD_MAG             RW      [3:0] (8); 0 is refused
0x01C        OFFSET               RW      [1:0] (1)
0x020        ITER                 RW      [4:0] HARD_ITER (10), [12:8] SOFT_ITER (20);
                                          0 in either field is refused
0x024        HIST_ADDR            RW      [7:0] entry ``4 die + page`` (0)
0x028        HIST_DATA            RW      [3:0] step of entry HIST_ADDR; a write sets it
0x030        IRQ_STATUS           W1C     [0] ERRLOG, [1] ERRLOG_OVERFLOW,
                                          [2] UNCORRECTABLE, [3] READ_FAIL
0x034        IRQ_ENABLE           RW      same bits (0)
0x038        ERRLOG_STATUS        RO      [4:0] entries held, [8] OVERFLOW
0x03C        ERRLOG_HEAD0         RO      oldest entry: [4:0] code; 0 when empty
0x040        ERRLOG_HEAD1         RO      oldest entry: detail
0x044        ERRLOG_POP           WO      [0] pop the oldest entry, [1] clear OVERFLOW
0x080+4p     DELTA[p]             RW      page type p: [6:0] DELTA1 (4), [14:8] DELTA2
                                          (8), [22:16] DELTA3 (12)
0x0A0+8p     LLR_LO[p]            RW      page type p: LLR of count n in bits
                                          ``8n + 4`` to ``8n``, n = 0 to 3
0x0A4+8p     LLR_HI[p]            RW      the same for counts 4 to 7, n - 4 in place
                                          of n; in either register a write that
                                          would leave an LLR of -16, or break the
                                          LLR rule below, is refused
0x100        CNT_REQUESTS         RO      requests taken
0x104        CNT_READS            RO      read commands issued
0x108        CNT_RETRY_OK         RO      results RETRY_OK
0x10C        CNT_SOFT_OK          RO      results SOFT_OK
0x110        CNT_UNCORRECTABLE    RO      results UNCORRECTABLE
0x114        CNT_READ_FAIL        RO      results READ_FAIL
0x118        CNT_DECODES          RO      decodes finished
0x11C        CNT_ITERATIONS       RO      iterations of every decode finished
0x120        CNT_CORRECTED        RO      corrected bits of every result
0x124        CNT_STRAY_BEATS      RO      stray beats after ``fl_idle`` was seen
0x128        CNT_RESET_BURSTS     RO      last beats dropped before ``fl_idle`` was seen
0x12C        CNT_HISTORY_HITS     RO      jobs whose first read used a history step
0x400+64p    RETRY[p][s]          RW      page type p, step s at ``+4s``: offset k in
+4s                                       bits ``8k + 7`` to ``8k`` (see below)
===========  ===================  ======  =================================================

The LLR rows reset to +12, +7, +4, +1, -1, -4, -7, -12 for counts 0 to 7,
which suits SOFT_READS = 7. For 3 or 5 reads you must write a row for that
range of counts first (for example +12, +4, -4, -12 for counts 0 to 3), and
then SOFT_READS. A row that gives every count the same sign would make the
decoder converge on an all-zero or all-one word and report it as corrected,
so the block keeps the LLR rule: while SOFT_READS is not 0, entry 0 of every
page type's row must be positive and entry SOFT_READS negative. A write of
SOFT_READS, LLR_LO or LLR_HI that would break the rule is refused.
Every offset of retry step ``s`` resets to 0 for step 0, ``-4 (s + 1) / 2``
for an odd step and ``+4 s / 2`` for an even step, so the steps walk -4, +4,
-8, +8 and so on to -32 at step 15.

The counters are 32 bits, wrap, and clear on CTRL.CLEAR_COUNTERS. They read 0
in the cycle after the clear. A counter includes an event at most 3 cycles
after it, and a clear drops the events of its own cycle and of up to 2 cycles
before it. The result counters and CNT_CORRECTED count when
a result is taken, CNT_DECODES and CNT_ITERATIONS when a decode ends, and
CNT_HISTORY_HITS when a request is taken whose job will use its history
step first (an entry that is not 0, below RETRY_STEPS, with RETRY_MAX at
least 1). STATUS.IDLE is high while no job is
in use. STATUS.FL_SEEN is set at the first clock edge after reset at which
``fl_idle`` is high. IRQ_STATUS bits are set by their event (bit 2 and bit 3
when such a result is taken) and cleared by writing 1, and an event in the
same cycle as the write of 1 leaves the bit set. ``irq`` is high while any bit
is set in both IRQ_STATUS and IRQ_ENABLE.

HIST_DATA reads the entry at HIST_ADDR as it stands in the read's setup
cycle, so a read right after a write of HIST_ADDR sees the new entry, and a
read whose access cycle is the cycle after a job's update of the entry still
sees the old step. A job's update of an entry is visible
to HIST_DATA no later than the cycle after the job's result is taken.
CTRL.HIST_CLEAR sets all 256 entries to 0 at the end of its access.

Error log
~~~~~~~~~

The error log is a FIFO of 16 entries. Software reads the oldest entry in
ERRLOG_HEAD0 and ERRLOG_HEAD1 and removes it with ERRLOG_POP. Each new entry
sets IRQ bit 0. When the log is full a new entry is dropped, and
ERRLOG_STATUS.OVERFLOW and IRQ bit 1 are set. An entry is visible in
ERRLOG_STATUS at most 8 cycles after its cause. Errors of one cycle may be
logged in any order. A new entry in the same cycle as the pop of a full log
is dropped, and an overflow in the same cycle as the write that clears
OVERFLOW leaves it set.

====  ===================  ==================================================
Code  Name                 Detail
====  ===================  ==================================================
1     STRAY                [6:0] tag
2     LENGTH               [6:0] tag, [14:8] beats received (1 to 72)
3     READ_FAIL            [3:0] job, [31:16] host tag; logged for every
                           READ_FAIL result when it is taken
4     UNCORRECTABLE        [3:0] job, [31:16] host tag; logged when the
                           result is taken
====  ===================  ==================================================

Reset
-----

A reset of the block alone drops every job, every outstanding read, the
output buffer and the error log, clears the history table and returns every
register to its reset value. While ``rst_n`` is low every ready and valid
output is low. After reset, ``req_ready`` stays low and no command is issued
until ``fl_idle`` has been seen high, so no data of a read issued before the
reset can be taken for a new job. ``rd_ready`` is high from the first cycle
after reset, and every beat that arrives before ``fl_idle`` is seen is taken
and dropped (see Errors). ``pready`` is low in the first cycle after reset, so
an access started in that cycle completes one cycle later.

Performance
-----------

These targets hold with the flash sequencer's read latency of 2,000 to
20,000 cycles, bursts interleaved at random, and 25% random backpressure on
the data and result outputs:

* the decoder finishes an iteration over the whole code within 480 cycles,
  and two queued decodes are separated by no more than 64 idle decoder
  cycles;
* the read data input takes one beat per cycle from a single burst, and at
  least 7 beats in every 16 cycles under any interleaving, while the loader
  reads;
* with the decoder idle, the verdict of a hard read that decodes in ``I``
  iterations is known within ``200 + 480 I`` cycles after its last beat, and a
  corrected job's last data beat and result leave within 100 cycles of the
  verdict when the outputs are ready;
* hard decoding (one read, 10 iterations, HARD_MAG 8, OFFSET 1) leaves at most
  1 codeword in 100 uncorrected at a raw bit error rate of 0.4% with
  independent errors;
* soft decoding (7 reads, 20 iterations) leaves at most 1 codeword in 100
  uncorrected on the Gaussian cell model of the verification plan at the
  noise level where the center read's raw bit error rate is 0.7%.

A job therefore ends within ``RETRY_MAX (L + 16 + 200 + 480 HARD_ITER) + L +
16 + 165 SOFT_READS + 200 + 480 SOFT_ITER + 100`` cycles of its request when
it has the decoder and the outputs to itself, the outputs are ready, and the
flash sends the first beat of every read within ``L`` cycles of its command
and the rest at one beat per cycle per burst. The term ``165 SOFT_READS``
is the soft set's 72 beats a read taken at the floor of 7 beats in 16 cycles.
With other jobs queued for the decoder, each decode ahead of it adds at most
``480 x 31 + 64`` cycles.
