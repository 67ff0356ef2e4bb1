Bzura-RR verification plan
==========================

Bzura-RR is verified at the top level in the C++ harness under ``dv/rr_tb``,
against behavioral models of its neighbours and the transaction-level
reference model in ``dv/rr_model``. The reference model and the tests were
written from the interface specification and the top's port list, without
reading the RTL. The units with their own testbenches (for example the LDPC
decoder in ``dv/unit/rr_ldpc``) compare against the same reference decoder.

Every top-level test starts from a random initial state
(``+verilator+rand+reset+2``) with the block's bound checkers compiled in
(``rtl/checkers/bza_rr_*_chk.sv`` and those of the shared modules, with
``--assert``). A cycle watchdog fails a test when no port moves for 400,000
cycles while a request, a queued request or a burst is open. You run the list
with::

    dv/rr_tb/run_tests.sh BUILD_DIR [TEST_FILTER]

which builds with ``$VERILATE`` (default ``verilator``; the team simulator
takes the same options), runs ``$JOBS`` tests at a time, and ends with
``N passed, N failed``. ``TEST_LIST=dv/tests/cases/rr_long.txt`` selects the
long correction runs, which stay out of CI. The model self-tests run with
``dv/rr_model/run_selftest.sh BUILD_DIR``.

Reference model
---------------

The reference decoder (``ldpc_ref``) follows the sections "Decoder
arithmetic" and "Stop rule" layer by layer, with no overlap, and returns the
decoded bits, success, iterations and syndrome weight. It also encodes by
back-substitution from the generated table: the information bits, then
``p0`` as the sum of every layer's information part, then ``p1`` to ``p15``
down the dual diagonal, and every parity equation of the result is checked.
Its self-test checks the table's structural rules, decodes clean codewords in
one iteration, compares noisy decodes with a second decoder that keeps every
check message uncompressed, and checks the syndrome of every success.

The job-flow model (``rr_ref_model``) takes the port events of each cycle in
this order: request, APB access, command, read beat, ``fl_idle``, data beat,
result. From them it predicts, for every job:

* the parameters copied when the request is taken, including the history
  entry, with a register write in the same cycle not seen;
* every command's read index and offsets. The offsets must be those of the
  predicted step (or the best step shifted by the soft read's DELTA, with
  saturation), taken from any value that the retry table entry held since the
  request;
* every decode: its kind, its channel LLRs from the bursts actually taken,
  and the reference decoder's bits, iterations and syndrome weight, from
  which it derives the verdict, the best step and the next read;
* the 64 data beats of a success, the result fields and the history update
  at the result. A firmware write or clear of the entry after the job's last
  beat and before its result may land on either side of the update, so the
  model then keeps both values until a read of HIST_DATA or a request's first
  command tells which;
* the order of results, from the cycles in which the ports bound each job's
  end (see "Order" below);
* the error log entries, the counters, STATUS, IRQ_STATUS and every register
  value, with PSLVERR for each access.

A job's index is not known until its first command, so the model binds the
command to the oldest waiting request of the same address and page type whose
first read matches. Two requests that no port event can tell apart are
swapped when their host tags show the other binding. Results are matched by
host tag, and their order is checked separately (see "Order" below). The
model accepts every outcome that the specification leaves free (see
"Readings" below).

Counters, STATUS, IRQ_STATUS and ERRLOG_STATUS are compared only at a quiet
point, when no job is in use and 12 cycles have passed since the last event.
Every test reaches such points through ``drain``, which waits for every
request to be answered, reads and pops the error log, and reads every
counter.

Models
------

=====================  ======================================================
Model                  Behaviour
=====================  ======================================================
NAND cells             A codeword's bits are written through the encoder. Each
                       cell has a threshold voltage drawn once, in offset
                       units, with Gaussian spread ``sigma``: a 1 bit at
                       ``shift - d`` and a 0 bit at ``shift + d``, where ``d``
                       is ``mean`` for half of the cells and ``outer`` (50) for
                       the others, as another page's bit would place them.
                       ``shift`` is set per die and block (address bits 47:24),
                       so that the right retry step matters. A read senses
                       page type ``p`` at offset ``p`` of ``cmd_offsets``, and
                       a cell reads 1 when its voltage is below that level. An
                       independent-error mode flips each bit of each read at
                       a fixed rate instead.
Flash sequencer        Takes commands with random backpressure and answers
                       each with one burst after 2,000 to 20,000 cycles
                       (200 to 2,000 in the faster tests). Bursts that are due
                       interleave beat by beat, with random gaps. It injects
                       failed reads (one FAIL beat, or several beats ending
                       in FAIL), short and long bursts, bursts that run past
                       72 beats and stop without ``rd_last``, and stray
                       bursts. A stray takes any tag with no read outstanding
                       and no read draining, on a job in use or a free one
                       (the older tests keep read index 7, which no job
                       uses). While a stray of a tag is owed, the model holds
                       ``cmd_ready`` low for a command of that tag, so that
                       the stray's beats are never taken as the new read's.
                       ``fl_idle`` is high when it holds no command and owes
                       no beat. After a reset of the block it still answers
                       every command taken before it.
Request source         Offers requests in order with random gaps, each with a
                       new host tag, and checks that every request gets
                       exactly one result.
Consumers              Random backpressure on ``dout_ready`` and
                       ``res_ready``, or both held low for a set time.
Firmware               An APB4 master that runs queued accesses with a setup
                       and an access phase, polls counters, pops the error
                       log and rewrites registers during traffic.
=====================  ======================================================

The outer states keep a read far from the right level from sensing a
constant word. Such a word is a codeword, and a decoder would report it
corrected with data that were never written. The narrow cells (mean 10, sigma
4) decode at the right step (0.3% raw errors) and fail one step away (1.7%).
The soft-target cells (mean 16, sigma 16 / 2.457) give 0.35% raw errors at the
center read with the outer states. The soft correction target is measured
without them (``outer`` equal to ``mean``), where the center read has the
specification's 0.7%.

Checks
------

Every test checks these, apart from the model:

* the valid/ready rules of the command, data and result outputs (a valid
  stays high with its payload stable until the transfer);
* no command is offered after the command port has been idle while a read
  drains (a 72nd beat without ``rd_last``), because no command may be formed
  then;
* every ready and valid output, ``pready`` included, is low in reset.
  ``pready`` is low in the first cycle after reset and high in every later
  one, ``rd_ready`` is high in that first cycle, and ``req_ready`` is high
  exactly while a job is free, CTRL.ENABLE is set and ``fl_idle`` has been
  seen;
* every request gets one result and no data beat or result belongs to a host
  tag that is not open;
* no data beat differs from the codeword that was written. A difference is
  printed as ``DATA CORRUPTION`` with the seed, the cycle, the host tag and
  the codeword's address;
* at the end, every job of the model has ended and every error log entry it
  expects was read.

Order
-----

The specification orders these streams, and the model checks each of them:

* the beats of one job's data leave in order, beat 0 first, and the 64
  beats of two jobs never interleave;
* a corrected job's result leaves after its last data beat;
* results leave in the order in which their jobs end. A failed read ends its
  job in the cycle of the beat (or the ``fl_idle``) that answers the last
  read of the job, and a job without reads ends when its request is taken.
  A decode ends after the last beat of its input and, for a success, before
  its first data beat is taken. When a result is taken while another job
  that surely ended earlier still holds its own, the test fails. Jobs on one
  codeword are left out, because the specification makes their order free;
* the commands of one job leave one hard read at a time, after the verdict
  of the read before, and a soft set in index order;
* error log entries of different cycles come in the order of their causes,
  and two jobs' history writes in the order of their results.

The specification leaves free the order of commands of different jobs, the
order of two jobs that end in the same cycle or read one codeword, the order
of one cycle's error log entries, and the order in which two jobs' data runs
leave relative to each other. It does not say that the decoder takes queued
jobs first come, first served, so a decode's end is bounded only by its
input and its data as above, and two successes whose data are both still
held have no order the test can check.

Tests
-----

=============================  ==============================================
Test                           Case
=============================  ==============================================
``rr_smoke``                   one codeword corrected by its first retry step
``rr_history``                 a walk to step 6, then a second recovery on the
                               same die and page type that succeeds at its
                               first read, a firmware-written entry,
                               HIST_CLEAR, and a request copied while a
                               success's result is held back
``rr_soft_order``              soft sets whose bursts arrive in order,
                               reversed, shuffled and all at once, interleaved
                               beat by beat
``rr_soft_read_fail``          a failed, short or long read in the middle, at
                               the start and at the end of a soft set
``rr_full_table``              40 requests through a full job table, and
                               STATUS while it is full
``rr_hold_outputs``            data and result outputs held low for 400,000
                               cycles with 24 jobs
``rr_iteration_limits``        decodes that end at 31 iterations, at one hard
                               and at two soft iterations
``rr_same_codeword``           two jobs reading one codeword at once, then
                               two more through the history
``rr_strays``                  strays before ``fl_idle`` after a reset, after
                               it (each logged within 8 cycles), and among
                               traffic on read index 7
``rr_strays_traffic``          strays among hard and soft traffic on every
                               read index, of jobs in use and of free jobs,
                               each index reached both ways, and long strays
                               sent as a soft set starts on an index that it
                               has yet to issue, so that the command waits
                               behind them
``rr_history_race``            a HIST_DATA write, a HIST_CLEAR and HIST_DATA
                               reads one cycle before, in and one cycle after
                               a job's history update (see below)
``rr_result_order``            three rounds of 12 jobs ending at random,
                               successes, failed reads and jobs without
                               reads, queued behind held outputs, so that
                               their results must leave in the order of
                               their ends
``rr_wrong_length``            short and long bursts and a failed read in the
                               hard and soft phases, a burst of more than 72
                               beats ending with FAIL, and bursts without
                               ``rd_last`` that only ``fl_idle`` ends while
                               other jobs keep reading
``rr_flags``                   NO_SOFT and NO_HISTORY_UPDATE
``rr_limits``                  RETRY_MAX 0 to 15, RETRY_STEPS 1 to 16,
                               SOFT_READS 0, 3, 5 and 7 with rows that keep the
                               LLR rule, a history step at or above
                               RETRY_STEPS, and RETRY_MAX 0 with a usable
                               history entry, which a soft success clears
``rr_register_writes``         every copied register and a retry table entry
                               rewritten between a job's request and its
                               decode, and the best step's retry entry
                               rewritten between the commands of a soft set
``rr_reset_alone``             a reset of the block with 24 or more reads
                               outstanding, an access in the first cycle after
                               it, CNT_RESET_BURSTS and an empty log, then
                               traffic
``rr_random_init``             traffic straight after reset from a random
                               initial state
``rr_registers``               reset values, refusals after the byte merge,
                               unmapped, read-only and write-only addresses,
                               CTRL.ENABLE, the interrupt, an error log
                               overflow, CLEAR_COUNTERS and HIST_CLEAR
``rr_random``                  random jobs on 64 dies and four page types with
                               backpressure everywhere, faults, strays,
                               repeated codewords and register writes; seeds
                               with 50% and 75% backpressure, with resets of
                               the block under traffic, at the
                               specification's read latency, and with strays
                               on every read index (``+any_index_strays=1``)
``rr_targets``,                the performance targets (below)
``rr_target_intake``
``rr_rate_hard``,              the correction rates, 200 codewords each in
``rr_rate_soft``               the test list and 2,000 in the long list
``rr_cov_ctrl_strobe``         CTRL written with the strobe of byte 0 or of
                               byte 1 alone
``rr_cov_bank_waits``          four rounds of 16 soft sets streamed without
                               gaps, each starting while the set before it
                               is loaded
=============================  ==============================================

History races
~~~~~~~~~~~~~

A job's history update is not visible at the ports, so ``rr_history_race``
finds its cycle first. Every run reads one codeword the same way: the entry
holds step 5, the read at step 5 fails and the read at step 1 succeeds, with
a fixed read latency and no backpressure, so the update lands at the same
distance from the last beat in every run. HIST_DATA is read back to back
after the last beat, in one run at even and in another at odd distances.
Eight requests of the same die and page type are then taken in consecutive
cycles around the first read that showed the update. The specification
times a copy exactly (an update in the cycle of the copy is not seen), so
the first request whose first read is at step 1 was taken in the cycle after
the update. The test then places a HIST_DATA write and a HIST_CLEAR one
cycle before the update and in its cycle, and a write one cycle after it,
and reads the entry once the result has left. The firmware's value must
stay unless the write came first. A read takes the entry in its setup
cycle, so the first read to show the update is the one whose access cycle is
two cycles after it, and the read one cycle earlier must show the old step.
A last run checks that the update landed
at the same distance again.

Unit testbenches
----------------

Four units also have a testbench of their own under ``dv/unit``, each run by
its ``run.sh`` with a build folder, in ``make test`` and as the tests of the
block's mutant rows:

==================  =====================================================
Folder              What it checks
==================  =====================================================
``rr_ldpc``         the decoder alone on hard, soft, failing and mixed
                    words, resets in mid-decode, stored words that flip a
                    bit with no unsatisfied check, and a shuffled code
                    that makes reads wait on pending columns. Every decode
                    is compared with ``ldpc_ref``
``rr_sense``        the sense buffer with the loader under random
                    interleaved hard reads and soft sets in every arrival
                    order, strays, wrong lengths, failures, drains and
                    resets, against a model of the counts of its own, and
                    the intake rates
``rr_seq``          the job table, sequencer and history with the flash,
                    set completion, verdicts and frees played around them,
                    against a model of the walk of its own
``rr_csr``          the registers against a register model of its own:
                    reset values, access and refusal rules, strobes, the
                    LLR rule, counters, the error log and the interrupt
==================  =====================================================

The models of ``rr_sense``, ``rr_seq`` and ``rr_csr`` were written from the
specification beside their units. Only the top-level model and the
reference decoder were written without reading the RTL.

Cover points
------------

The harness counts each case below when the port events reach it and prints
the counts as ``COVER`` lines. ``run_tests.sh`` sums them over the run, and a
run of the whole list fails when one has no hit.

==============================================  ====================================
Cover point                                     Case
==============================================  ====================================
``history_step_first``                          a job's first read at its history
                                                step
``history_copy_during_update``                  a request copied between a
                                                success's decode and its result
``retry_max_reached``,                          a hard phase ended by RETRY_MAX or
``retry_steps_used_up``                         by RETRY_STEPS
``soft_set_of_3``, ``_5``, ``_7``               a soft decode of each set size
``soft_burst_out_of_order``,                    soft bursts answered out of index
``soft_burst_last_first``                       order, the last read first
``soft_read_failed_with_others_outstanding``    a failed soft read while others of
                                                its set are owed
``hard_iteration_limit``,                       a decode failing at its limit
``soft_iteration_limit``
``all_jobs_in_use``                             16 jobs in use
``output_held_10000_cycles``                    an output held back 10,000 cycles
``two_jobs_one_codeword``                       two jobs on one address at once
``stray_before_fl_idle``,                       strays on each side of the first
``stray_after_fl_idle``                         ``fl_idle``
``stray_on_job_in_use``,                        a stray after it on a job in use,
``stray_on_free_job``                           and on a job surely free
``command_held_behind_stray``                   a command offered while a stray of
                                                its tag is owed
``failed_read``,                                each burst fault
``failed_read_of_several_beats``,
``short_burst``, ``long_burst``,
``drain_ended_by_fl_idle``
``job_without_reads``                           a job that ends without a read
``no_soft_flag``, ``soft_reads_zero``,          the flags and SOFT_READS = 0 at
``no_history_update``                           work
``copied_register_written_during_job``,         register writes while jobs run
``retry_table_written_during_job``
``reset_with_reads_outstanding``,               the reset cases
``access_in_first_cycle_after_reset``
``errlog_overflow``                             a 17th error log entry
``result_retry_ok`` to                          every result status
``result_read_fail``
``result_order_decided``                        a result taken while a job that
                                                surely ended later holds its own
``history_write_during_update``                 a firmware write or clear of an
                                                entry between a success's last
                                                beat and its result
==============================================  ====================================

The bound checkers hold a cover property for each case of the next table.
``make coverage`` sums their hits over the whole test list and the decoder's
stall case (see Coverage) and fails when one of them has none. The checkers
hold other cover properties as well. The coverage script lists those that no
test reached, but it does not require them.

=============================  =====================  ====================================
Cover property                 Checker                Case that must be reached
=============================  =====================  ====================================
``c_table_full``               ``bza_rr_job_chk``     all 16 jobs in use
``c_history_hit``              ``bza_rr_job_chk``     a job that will read its history
                                                      step first
``c_banks_busy_loader_waits``  ``bza_rr_sense_chk``   one wait of the loader for a row
                                                      during which all four count banks
                                                      were busy
``c_row_rmw_back_to_back``     ``bza_rr_sense_chk``   two read-modify-writes of one count
                                                      row in back-to-back bank cycles
``c_stray_before_fl_idle``     ``bza_rr_sense_chk``   a beat taken before ``fl_idle`` is
                                                      first seen after reset
``c_stray_after_fl_idle``      ``bza_rr_sense_chk``   a stray beat after it
``c_pending_stall``            ``bza_rr_ldpc_chk``    a phase-1 read that waits for the
                                                      phase-2 write of its column
``c_hard_iter_limit``          ``bza_rr_ldpc_chk``    a hard decode failing at HARD_ITER
``c_soft_iter_limit``          ``bza_rr_ldpc_chk``    a soft decode failing at SOFT_ITER
``c_banks_held_buffer_full``   ``bza_rr_out_chk``     both posterior banks held by the
                                                      output unit while its buffer holds
                                                      two codewords
``c_result_retry_ok`` to       ``bza_rr_out_chk``     a result of each status taken
``c_result_read_fail``
=============================  =====================  ====================================

Three of these differ from the plain reading of their case. The intake
writes one beat a cycle, so at most two count banks are busy in any cycle (a
read-modify-write's read and the write-back of the one before it). All four
banks can therefore be busy only over the length of one loader wait. The
count buffer has no forwarding path, because a read-modify-write writes its
row back in the cycle after its read, so a row is never read while its write
is pending. Its point is two read-modify-writes of one row back to back. The
decoder forwards nothing either. A phase-1 read of a pending column waits
until the write has landed, as the section "Hazards" of the LDPC decoder in
the Bzura-RR microarchitecture describes, and with the block's code no read
waits. ``c_pending_stall`` is therefore reached by the decoder's unit
testbench on a shuffled code.

Coverage
--------

``make coverage`` builds Bzura-RR with Verilator's line and user coverage,
never with the team simulator, and runs the whole test list of ``dv/rr_tb`` on
it (``dv/rr_tb/coverage.sh``). Beside the tests it builds the decoder's unit
testbench with the same coverage on the shuffled code of
``dv/code/gen_code.py --shuffle --seed 6`` and runs its stall case (60 mixed
decodes, seed 7). The script merges both, sums the RTL files of
``rtl/bza_rr.f`` without the checkers, and fails when lines or branches are
below 90%, when a test fails, or when a cover property above has no hit.
``bza_rr_top.v``, ``bza_rr_ldpc_mem.v`` and ``bza_rr_ldpc_lanes.v`` have no
procedural code and therefore no points.

Points that no sequence at the top's ports can reach are listed with their
reasons in ``dv/rr_tb/coverage_exclusions.txt``. The script drops them before
it sums, and it fails when an excluded point was reached or an entry matches
no point. Two are excluded: the lane enables of every RAM, which are tied
high, and the case of the RAM FIFO's output buffer that the collector
excludes as well.

=============================  ==========  =====================================
Measure                        Required    Last run
=============================  ==========  =====================================
Lines of Bzura-RR's RTL        90%         100.0% (1,250 of 1,250)
Branches                       90%         100.0% (1,739 of 1,739)
Points excluded                            12, by 2 entries with their reasons
Cover points reached           14 of 14    14 of 14, fewest hits 7
                                           (``c_banks_busy_loader_waits``)
Tests                          all pass    32 of 34 and the stall case
=============================  ==========  =====================================

In the last run, ``rr_random`` seeds 24 and 31 failed their own check that
every planned reset met reads outstanding. The run took 16 minutes with two
jobs on a loaded machine, 206 seconds of it for the build. From its test
times, eight jobs take about 7.5 minutes. The decoder's stall case builds and
runs in under two minutes beside the tests. The sequencer's arm for a
RETRY_STEPS of 0, which the register block refuses, is reached only while
the job on the walk port still holds its random initial state before its
first request, because the walk limits are formed from that job's fields in
every cycle. It is therefore not excluded.

Targets
-------

The targets are measured at the ports and printed as ``TARGET`` lines, and a
missed target fails its test. A decode's end is taken from CNT_DECODES, which
firmware polls every two cycles while a figure is measured, so the figures
are at most two cycles late. Reads take 2,000 cycles, the shortest latency of
the specification's range, because a longer one only spreads the bursts out.

==================================  ============================================
Target                              Measurement
==================================  ============================================
Iteration over the code             Two lone decodes that fail at 1 and at 31
                                    iterations (5% independent errors). The
                                    difference of their times from last beat
                                    to decode end, divided by 30.
Idle cycles between queued          Eight reads answered together, half of
decodes                             them successes, with 25% backpressure on
                                    both outputs. For each decode whose
                                    successor's input was complete, the time
                                    between their ends less the successor's
                                    iterations.
Intake of one burst                 Cycles with ``rd_valid`` high and
                                    ``rd_ready`` low during a lone burst
                                    offered without gaps.
Intake under interleaving (RR-1)    A soft set of seven bursts due in one
                                    cycle and offered without gaps, right after
                                    two hard reads, so that one hard verdict
                                    and one queued decode wait while the beats
                                    arrive, with 25% output backpressure. The
                                    fewest beats taken in any 16 cycles with a
                                    beat offered in each, and the mean. The
                                    same test measures the first hard read's
                                    verdict and the idle time before the
                                    queued decode.
Verdict latency (RR-2)              Last beat to decode end of corrected lone
                                    hard reads, against ``200 + 480 I``.
Output latency (RR-2)               Decode end to the later of the last data
                                    beat and the result, with ready outputs.
Job bound (RR-7)                    Request to result of a job alone, with
                                    ready outputs, first beats within
                                    ``L`` = 2,000 cycles and the soft set
                                    interleaved beat by beat, every decode
                                    failing at its limit (20% errors): RETRY_MAX
                                    0 with SOFT_ITER 1 and 20, and RETRY_MAX 2
                                    with HARD_ITER 10 and SOFT_ITER 20, against
                                    the specification's bound.
Hard correction                     RETRY_MAX 1, NO_SOFT, 0.4% independent
                                    errors, HARD_ITER 10, HARD_MAG 8, OFFSET 1,
                                    25% backpressure everywhere.
Soft correction                     RETRY_MAX 0, so that the soft set is read
                                    at step 0, on the soft-target cells with no
                                    shift and no outer states, seven reads and
                                    SOFT_ITER 20, 25% backpressure everywhere.
==================================  ============================================

The correction targets hold over 2,000 codewords each
(``dv/tests/cases/rr_long.txt``, ``make test-rr-long``). The 200-codeword
runs of the test list print the same figures but fail only above 5%, because
200 codewords cannot judge a 1% rate. The correction runs use reads of 200 to
2,000 cycles, which do not change a decode.

=====================================  =============  ===========================
Figure                                 Target         Last run
=====================================  =============  ===========================
Iteration over the code                480 cycles     417
Idle cycles between queued decodes     64             38
Intake of one burst                    1 beat/cycle   1 (no stall in 72 beats)
Intake under interleaving, fewest      7 in 16        10 in 16 (mean 13.6)
Hard verdict during the soft intake    1,640 (I = 3)  1,374
Verdict after the last beat            1,640 (I = 3)  1,373
Idle before the queued decode (RR-1)   64             36
Last data beat and result              100            70
Job end, RETRY_MAX 0, SOFT_ITER 1      3,951          3,131
Job end, RETRY_MAX 0, SOFT_ITER 20     13,071         11,049
Job end, RETRY_MAX 2, SOFT_ITER 20     27,103         23,751
Hard uncorrected, 2,000 codewords      1%             0.6% (12)
Soft uncorrected, 2,000 codewords      1%             0% (0)
=====================================  =============  ===========================

Readings
--------

Where the ports do not show when something happens, the model accepts each
outcome that the specification allows:

* a command may carry any value that its retry table entry held while the job
  was running, because the table is read when the command is formed;
* a request taken after a success's verdict and before its result may copy
  the old or the new history entry, because the verdict is not visible. The
  model keeps both and lets the job's first command decide, which it always
  can, since the two values give different first steps whenever they give
  different walks;
* the results of two jobs that end in the same cycle or read one codeword,
  and one cycle's error log entries, may come in any order;
* a HIST_DATA write or HIST_CLEAR between a success's last beat and its
  result may leave either the firmware's value or the job's step, until a
  read of HIST_DATA settles which;
* the UNCORRECTABLE entry of a job without reads is matched by its host tag
  only, because its job index is not visible.

Not covered
-----------

* The harness sees the decoder only through the ports. Each decode's bits
  are compared through the data beats of successes, its iterations through
  ``res_iterations`` and the end-of-test CNT_ITERATIONS, and its syndrome
  weight through the best step that it selects. The unit testbench of the
  decoder compares every decode directly.
* The random tests write HIST_DATA only when no job of that entry is
  running. The races with a job's update are tested in ``rr_history_race``
  alone, on one die and page type.
* A decode's verdict is not visible at the ports, so the order of two
  results is checked only where the ports bound both ends (see "Order").
