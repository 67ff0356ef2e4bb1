# Equivalence of mutant m16

# Start both designs from the all-zero state. The span register, the flag that
# guards its one reader and that reader are left unmatched, so they are proved
# together as state rather than cut apart.
[gold]
read_verilog -Igold/include gold/bza_commit_seq.v gold/bza_cs_gc.v gold/bza_fifo.v gold/bza_ram_1r1w.v
prep -flatten -top bza_commit_seq
setundef -zero -init

[gate]
read_verilog -Igate/include gate/bza_commit_seq.v gate/bza_cs_gc.v gate/bza_fifo.v gate/bza_ram_1r1w.v
prep -flatten -top bza_commit_seq
setundef -zero -init

[match bza_commit_seq]
gold-nomatch rec_span_q
gate-nomatch rec_span_q
gold-nomatch rec_has_slot_q
gate-nomatch rec_has_slot_q
gold-nomatch go_slot
gate-nomatch go_slot

[strategy pdr]
use sby
engine abc pdr
