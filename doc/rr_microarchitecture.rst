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
