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

Table requests
--------------

Four clients send requests to the table: the selector, the mover, the erase
control and the CSR block. Each has its own request port and its own response
port. A client keeps at most one request outstanding, so it waits for the
response before it raises valid again. The response arrives at least two
cycles after the request is taken, in a cycle where ``tb_*_rsp_valid`` is high
for one cycle.

=========  ==================================================================
Field      Meaning
=========  ==================================================================
``op``     READ, SET, WRITE, ADD or RETIRE (``bza_gc_defs.vh``)
``sb``     superblock index
``state``  new state for SET and WRITE
``expect`` one bit per state. SET and WRITE change the entry only if the bit
           of its current state is set, otherwise the response has ``ok`` low
           and the entry is unchanged
``arg``    SET and ADD: signed change of the count in bits 21:0. WRITE: new
           count in bits 21:0. RETIRE: the PPA to retire, whose superblock
           must be ``sb``
=========  ==================================================================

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

Update pipeline
---------------

The table holds 1,024 rows of four entries in a 1R1W RAM (``bza_ram_1r1w``)
with one cycle of read latency. An update is chosen in stage 0 and reads its
row, the row arrives in stage 1, and stage 2 computes and writes the new entry.
Rows written by the two updates ahead are forwarded into stage 1, so
back-to-back updates of one entry are never lost. Sources are taken round
robin: the four release FIFOs (8 entries each), the seal register and the four
client ports. Every reset sweeps all rows to ABSENT with a count of 0 before
``tb_init_done`` rises, and no input is ready until then.

Selection reads share the RAM read port. A row read asked for on
``se_rd_valid`` is granted in any cycle where no update is chosen, and the
pipeline leaves a cycle free when the selector was refused in the cycle before,
so a pass reads at least one row every other cycle. The row comes back two
cycles after the grant on ``tb_se_rd_data`` with the two updates ahead
forwarded.

Victim handoff
--------------

The selector claims a victim (SET VICTIM, expect SEALED) before it offers it on
``se_victim_*``. The erase control takes it when one of its two victim slots is
free and no victim is being scanned. A slot index goes with the victim through
the scanner (``er_sc_slot``, ``sc_mv_slot``) and the mover, and comes back on
``mv_alloc_*``, ``mv_free_*`` and ``mv_landed_*``, one event each per entry
taken, entry freed and LANDED answer. ``sc_done_*`` ends a scan, with ``ok``
low when the summary could not be loaded or read.

Memory port
-----------

The scanner chooses the AXI ID of each read by the slot it uses. Summary
bursts use slots 0 to 3, which are IDs 0 to 3, and filter reads use slots 0 to
11, which are IDs 4 to 15. A slot is reused only after the last beat of its
read has returned. The port forwards the requests through one register slice,
with summary bursts first when both wait, and returns each R beat to its
reader with the slot and an error flag. R beats are never held back, so
``axi_rready`` is high out of reset.

Flash port
----------

The port puts the tag on each command: ``{0, entry}`` for a COPY, 0x100 for
LOAD_P2L and 0x101 for ERASE. It keeps one bit each for an outstanding
LOAD_P2L and ERASE, and it routes completions by tag class. A completion with a
tag of neither class, or of a class with nothing outstanding, is logged as
UNKNOWN_FTAG and dropped. COPY completions go to the mover, which can hold
``fcpl_ready`` low.

Errors and events
-----------------

A unit reports an error with ``*_err_valid`` for one cycle, a code and 32 bits
of detail. The CSR block holds a small queue per source in front of the error
log, so a unit may report one error in every cycle. Counter events are
one-cycle pulses.
