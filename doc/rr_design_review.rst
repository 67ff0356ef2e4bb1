Bzura-RR design review
======================

The plan was reviewed before any design work by a reviewer who had only the
requirements and the plan. The reviewer worked each finding through a
concrete case and recomputed the plan's budgets. With the fixes below, an
iteration over the code's 417 circulants takes about 420 to 430 cycles
against 480, the copy and load between two decodes take about 210 cycles,
which is less than the shortest decode, and the posterior never passes 60
(3 x 15 + 15), so its 8 bits never saturate in practice. The hard-decision
limit of a rate 8/9 code is about 1.47% raw bit error rate, well above the
0.4% target. At a failure rate of 1%, 1,000 codewords give only about 10
expected failures, so the correction targets are measured over at least
2,000 codewords each.

The specification then added decisions of its own (the stop rule, the
handling of bursts of the wrong length, the order of history writes, the
register rules and the job bound). A second reviewer, who had only the
requirements, the plan, its review and the specification, worked cases
through those decisions. Rows RR-6 to RR-12 are that review's findings.

===== ===================================================== ======== ===================================================== ==============================
Id    Failing case                                          Severity Fix                                                   Covered by
===== ===================================================== ======== ===================================================== ==============================
RR-1  Job B's soft bursts stream back to back. Every beat   high     The count buffer has four banks by beat index         ``rr_target_intake``,
      is a two-cycle read-modify-write, so both banks of a           modulo 4, and one cycle in eight of every bank is     ``rr_targets``
      two-bank buffer are busy all the time, and job A's             kept for the loader. A set counts as complete only
      hard read waits for the loader for 360 beats. Its              once its last write has retired. Intake keeps at
      verdict comes about 955 cycles after its last beat             least 7 beats in 16 cycles under any interleaving.
      against 680, and a queued decode idles.
RR-2  A hard decode succeeds at cycle t. The output copy    high     Each posterior bank keeps its even and odd columns    ``rr_targets``
      reads one 64-bit column of hard decisions per cycle,           in separate macro sets, so the copy and the loader
      so the 128 user columns take until t + 128, and the            move two columns (one beat) a cycle, and the channel
      corrected-bit count ends later still, against                  hard decisions are kept 128 bits wide. Beats leave
      t + 100.                                                       while the copy runs.
RR-3  Firmware writes an LLR entry after a job's set has    medium   A job copies its page type's LLR row, DELTA1 to       ``rr_register_writes``
      completed but before its load starts, which depends            DELTA3, HARD_MAG, OFFSET, the iteration limits,
      on output backpressure, so the model cannot tell               SOFT_READS, RETRY_MAX and RETRY_STEPS when its
      which table the decode used. A SOFT_READS or DELTA             request is taken. The retry offsets are read when a
      write between the commands of one soft set mixes two           command is formed and carried on the port.
      sweeps in one count.
RR-4  The block is reset with 60 reads outstanding. Their   low      Bursts that arrive before ``fl_idle`` is first seen   ``rr_reset_alone``
      bursts, up to 4,320 beats, arrive before                       after a reset are taken, dropped and counted
      ``fl_idle``, and each is logged as a stray, which              (CNT_RESET_BURSTS), never logged.
      floods the log and hides a real stray.
RR-5  A decode-gap target of 16 idle cycles cannot hold,    medium   The target is 64 idle cycles between queued decodes.  ``rr_targets``
      because the last layer's phase 2 (about 26 cycles)
      and the stop decision come between two codewords.
RR-6  SOFT_READS = 3 is written from reset. The reset LLR   high     The LLR rule: while SOFT_READS is not 0, entry 0 of   ``rr_registers``,
      row maps counts 0 to 3 to +12, +7, +4, +1, so every            every row must be positive and entry SOFT_READS       ``rr_limits``
      bit reads as 0, the first iteration has no                     negative. A write of SOFT_READS, LLR_LO or LLR_HI
      unsatisfied check and no flip, and the job ends                that would break it is refused with PSLVERR.
      SOFT_OK with all-zero data.
RR-7  RETRY_MAX 0, SOFT_ITER 1, L = 2,000. Beat-major       medium   The job bound adds 16 cycles a read and the soft set  ``rr_targets``
      interleaving of a 7-read set puts 7 beats on one               at the intake floor (165 cycles a read), and states
      bank row after row, so the set takes about 1,150               that the outputs are ready and what L is.
      cycles to come in, and the job ends about 3,460
      cycles after its request against a bound of 2,780.
RR-8  A 72-beat burst comes without ``rd_last``. Its tag    medium   While a read drains, the sequencer forms no new       ``rr_wrong_length``
      drains until ``fl_idle`` rises, but under steady               command, so the flash sequencer runs out of work and
      traffic the block always has a command at the flash,           raises ``fl_idle``.
      so ``fl_idle`` never rises and the job never ends.
RR-9  A 73-beat burst ends with status FAIL. LENGTH is      low      The FAIL rule covers bursts of at most 72 beats. A    ``rr_wrong_length``
      logged at beat 72, against the rule that a FAIL               72nd beat without ``rd_last`` is a LENGTH failure
      burst logs no LENGTH whatever its length.                      whatever the later beats carry.
RR-10 Read 0 of a soft set fails before read 6 is issued.   low      Every command of a set is issued, and the job ends    ``rr_soft_read_fail``
      Whether the rest of the set goes out is unstated, so           once every read of the set is answered.
      ``res_reads`` and CNT_READS cannot be checked.
RR-11 RETRY[p][best] is rewritten between two commands of   low      None in the design. The specification states that a   ``rr_register_writes``
      a soft set, so the set's centre moves part way                 rewrite moves the rest of the set and that firmware
      through it.                                                    rewrites a page type's table only while no job of
                                                                     that page type is in its soft phase.
RR-12 With RETRY_MAX 0 a usable history entry is not read,  low      None. Such a job reads nothing at the entry's step,   ``rr_limits``
      the soft set runs at step 0, and a success writes 0,           and the default level is what decoded, so clearing
      which clears the entry.                                        the entry records what the job found.
===== ===================================================== ======== ===================================================== ==============================

The second review also checked, and found sound, the claim that a decode
that stops with no unsatisfied check and no flipped bit has found a codeword:
a bit is written at most once per layer and its hard decision changes only
at a write, so every check was judged on the final word. A side effect is that
with HARD_ITER = 1 a decode succeeds only when the read had no error.
