Verification plan
=================

The block is verified at two levels. Each unit has a self-checking Verilator
testbench under ``dv/unit``, and the whole block runs in the C++ harness under
``dv/tb`` against the transaction-level reference model in ``dv/model``. The
model holds the L2P map, a PPA ledger and the journal, and it was written from
the interface specification. Behavioural models stand in for the DRAM (100
cycles of latency, 25% random backpressure on every channel, a persistent
journal region), the flash back end (program latency 200 to 2,000 cycles,
completions out of order, injected failures), the command source, GC and
firmware. Every test starts from a random initial state with the bound
checkers of ``rtl/checkers`` compiled in, and a cycle watchdog fails a test
that stops making progress.

The flash model can also grant released PPAs again, as the release port's
contract allows. A released PPA then waits until the checkpointed head has
passed the record that released it, and retired PPAs and the sources of GC
requests in flight are never granted again. The model and the power-cut
harness start a new life of the PPA in their ledgers at the new grant. The
DRAM model can hold back the data of chosen read bursts until the test lets
them go.

Every top-level test checks each completion, the L2P map in DRAM, the journal
ring (header fields, payload and an independent CRC-32C) and the PPA ledger
against the model. A test named below also checks its own scenario, and it
fails when its sweep does not reach the case it names. Those checks are the
test plan's cover points.

Cover points
------------

===============================  =====================================================
Test                             Cover point that must be reached, or the test fails
===============================  =====================================================
``reverse_order``                overlapping writes whose programs finish in reverse
                                 order
``read_states``                  a read accepted while the write is pending, ready,
                                 sequenced, durable, applying and freed
``read_step_aside``              reads of other ranges passing a read held by a
                                 durable write, within the specification's bound; a
                                 free read passing three held reads, and free reads
                                 waiting behind a full retry buffer
``read_mix``                     a read that waited on a durable write, was passed
                                 by a later read before that write was applied, and
                                 returned the write's new mapping
``read_behind_grant_wait``       twelve writes taken and waiting for PPAs with the
                                 grant stream stopped, and reads behind them of
                                 clear ranges and of the writes' own ranges, within
                                 the specification's bound and with the old
                                 mapping; the first programs then follow the order
                                 of acceptance
``intake_at_sequence``           an overlapping intake in the cycle the older write
                                 is sequenced
``prefetch_vs_apply``            a prefetch finishing while an overlapping apply waits
``ring_full``                    records waiting for ring space at the reserve
``axi_errors``                   two journal records in flight at a write error; a
                                 read error
``gc_vs_prefetch``               a GC remap before, during, at the last beat of and
                                 after a prefetch, and against a durable and an
                                 applying commit
``gc_journal_start``             GC requests offered from the first cycle after
                                 reset, waiting through the register writes until
                                 INIT, and again through a whole replay until
                                 REPLAY_DONE; each is taken only after that point
                                 and answered as the model expects
``csr_journal_start``            a write and a read waiting with INTAKE_EN set and no
                                 journal started; INIT with REPLAY_START, a second
                                 INIT and a REPLAY_START after INIT each refused
                                 with PSLVERR and changing no register
``fail_last_entry``              a failure on the last MU after all others passed
``fail_abort_outstanding``       an abort with programs outstanding
``abort_prefetch_held``          an abort whose programs have all ended while its
                                 prefetch data is held back in the DRAM, with a read
                                 of the range completing during the hold
``journal_write_error``          a later record in flight when the error returns
``ports_applied_pointer``        ``rel_ready`` held low with one, two and three
                                 OVERWRITTEN releases of a COMMIT, the release of a
                                 landed and of a dropped GC record, and the RETIRED
                                 release of a RELEASE record alone and before a
                                 COMMIT waiting at the port; APPLIED_SEQ never
                                 passes a record with a release not yet taken, also
                                 under random traffic
``ports_applied_pointer_cut``    the applied pointer written as the head while a
                                 release waits, then a cut, a restored table and a
                                 replay; every overwritten PPA released in one of
                                 the two lives
``ports_prefetch_read_error``    SLVERR on a write's prefetch with arbitrary data;
                                 the write is never sequenced, completed or applied
                                 and no PPA of the failed beat is released
``ports_quiesce_write_error``    40 rounds per seed of a journal write error
                                 followed by a power failure within 300 cycles; no
                                 AW, W or AR after ``quiesce_done`` and nothing
                                 outstanding when it rises
``ports_quiesce_read_error``     the same after a prefetch read error
``ports_intake_full``            64 slots in use with the first write held APPLYING,
                                 then a 65th write and a read of an untouched chunk;
                                 the write is refused and the read completes within
                                 300 cycles of its handshake
``ports_intake_stream``          writes streaming into 64 chunks with reads of
                                 untouched chunks; no write taken while 64 are
                                 claimed, and every read within 300 cycles
``replay_ring_error``            30 records from a 16-beat aligned head, with SLVERR
                                 on one beat of the first ring burst (beats 0, 5, 9,
                                 11, 14 and 15 over the seeds); stop reason 6,
                                 FATAL, one REPLAY_STOP entry and no AXI_READ_ERROR,
                                 no ring write, and no record from the failed beat
                                 on applied
``replay_l2p_error``             SLVERR on the first beat of replay's L2P read of an
                                 8-MU COMMIT; AXI_READ_ERROR with host tag 0 beside
                                 REPLAY_STOP reason 6, and nothing zeroed
``replay_zero_error``            SLVERR on a zeroing write after the walk stopped;
                                 FATAL with the walk's own stop reason and point
``power_mid_record``             a cut with a journal record half written
``power_torn_r2``                two records in flight at a hard cut
``power_replay_cuts``            power failing again at several points of replay
``power_glitch``                 a low one cycle shorter than DEBOUNCE and one
                                 exactly as long
``power_reserve_full``           a power failure with the ring at the reserve and
                                 64 full slots; after the replay a descriptor and a
                                 GC request wait until the head moves
``power_reserve_again``          a second power failure right after that replay,
                                 with 1 beat before the head; ``quiesce_done``
                                 within 4,096 cycles and no record written
``power_apply_pause``            a power failure with 16 overlapping durable records
                                 held by APPLY_PAUSE
``power_quiesce_take``           16 durable GC records moving one LPN held by
                                 APPLY_PAUSE and 64 ready writes of 32 MUs, at
                                 DEBOUNCE 255 and 32, with the slow legal memory of
                                 the bound and with the DRAM model; ``quiesce_done``
                                 within 4,096 cycles of the take edge, and with the
                                 DRAM model also of ``power_fail_n`` falling
``power_cpl_stopped``            64 full slots, eight host reads holding read locks
                                 without translating while ``cpl_ready`` is low,
                                 and eight durable records whose applies wait for
                                 those locks; ``quiesce_done`` within 4,096 cycles
                                 with ``cpl_ready`` still low, and no completion
                                 beat or table read for the waiting reads
``power_cpl_return``             the same, with ``cpl_ready`` back 100 cycles after
                                 the freeze; every read translated before the
                                 freeze completes in full with a mapping the model
                                 allows, the waiting reads never complete, and
                                 ``quiesce_done`` within 4,096 cycles
``power_read_take``              a host read over a durable write held by its read
                                 lock, with its AR handshake one cycle before, at
                                 or after the take edge (seed mod 3). The first two
                                 complete with a mapping the model allows and the
                                 write is applied after their last beat, the third
                                 sends nothing, and ``desc_ready`` falls right
                                 after the computed take edge
``power_ppa_reuse``              a PPA released by an overwrite, granted again once
                                 the head has passed that record and mapped to
                                 another LPN, then a warned and a hard cut before
                                 the next checkpoint
``power_cut_campaign``           2,000 cuts over 40 seeds: warned, hard and during
                                 replay. On odd seeds the flash model grants
                                 released PPAs again, and a reused PPA must be
                                 checked after a replay
``random_reach`` (unit)          16 range-lock races, each hit at least once
===============================  =====================================================

Line and branch coverage of ``rtl/`` is measured by ``make coverage`` under
Verilator over the whole top-level list except the power-cut campaign, and
the target fails below 90% of either. The bound checkers are not counted as
design code.

Other checks
------------

The protocol models in ``dv/protocol`` (``make model``) check the message
protocol and the range-lock pipeline in Murphi. The formal proofs in
``dv/formal`` (``make formal``) cover the range lock, the shadow-map free list
and the power-loss controller at small sizes, and the response bounds of the
memory port under stated memory bounds. The quiesce bound is proved from the
power-loss controller's end condition, and only some of the units that must
reach that condition are proved to do so in bounded time (Formal proofs,
section "What is proved and what is assumed"). ``make mutants`` applies the deliberate
one-line faults of ``dv/mutants/mutants.tsv`` to copies of the RTL and runs
the test named for each.

The synthesized netlist is checked by ``make gls``, outside CI. It runs the
top-level tests ``smoke`` and ``random_mix`` (seed 101) on the full-size
netlist with the platform's cell models and the register-file models of
``rtl/syn``, without the bound checkers, and a four-state run of the netlist
from unknown state checks that every valid, ready, ``quiesce_done``, ``irq``,
``pready`` and ``pslverr`` output is known from reset on.
