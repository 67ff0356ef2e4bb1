# Equivalence of mutant m15

# Start both designs from the all-zero state and hide every internal name, so
# the proof covers all input sequences rather than matched cut points.
[gold]
read_verilog -Igold/include gold/bza_ap_complete.v
prep -top bza_ap_complete
setundef -zero -init
rename -hide w:* i:* %d o:* %d

[gate]
read_verilog -Igate/include gate/bza_ap_complete.v
prep -top bza_ap_complete
setundef -zero -init
rename -hide w:* i:* %d o:* %d

# Prove all outputs in one partition
[collect bza_ap_complete]
group *

[strategy pdr]
use sby
engine abc pdr
