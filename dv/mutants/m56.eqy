# Equivalence of mutant m56

# The mutant sends the head to H_STUCK instead of H_IDLE when an erase
# completes while the collector is frozen. It is equivalent under two rules of
# the collector, which the wrapper m56_wrap.v applies to the free inputs:
# cr_frozen stays high from its first high cycle until reset, and req_grant is
# high only while req_valid is. After the freeze the head shows no request, so
# no grant or response arrives to move it out of either state.
#
# Both designs start from the all-zero state and every internal name is
# hidden, so the proof covers all input sequences rather than matched cut
# points.
[gold]
read_verilog -Igold/include dv/mutants/m56_wrap.v gold/bza_gc_erase_head.v
prep -flatten -top bza_m56_wrap
setundef -zero -init
rename -hide w:* i:* %d o:* %d

[gate]
read_verilog -Igate/include dv/mutants/m56_wrap.v gate/bza_gc_erase_head.v
prep -flatten -top bza_m56_wrap
setundef -zero -init
rename -hide w:* i:* %d o:* %d

# Prove all outputs in one partition
[collect bza_m56_wrap]
group *

[strategy pdr]
use sby
engine abc pdr
