# Equivalence of mutant m60

# The mutant changes the lookup of a returned filter slot only for slots 12 to
# 15. The memory port forms the slot as the AXI ID minus 4 and raises
# ax_flt_rvalid only for IDs 4 to 15, so ax_flt_rslot is below 12 whenever
# ax_flt_rvalid is high. Prove the scanner behind the memory port, as the
# collector connects them, so the rule comes from the port's own logic.
#
# Registers stay matched by name, so only the lookup must be proved. The
# lookup result and the nets from the port's registered ID to the scanner are
# left unmatched, so the partition of the filter beat reaches back to that ID
# instead of cutting at a free slot number.
[gold]
read_verilog -Igold/include dv/unit/gc_scan/bza_gc_scan_bench.v gold/bza_gc_scan.v gold/bza_gc_axi_rd.v gold/bza_gc_out_stage.v gold/bza_fifo.v gold/bza_reg_slice.v gold/bza_ram_1r1w.v
prep -flatten -top bza_gc_scan_bench
setundef -zero -init

[gate]
read_verilog -Igate/include dv/unit/gc_scan/bza_gc_scan_bench.v gate/bza_gc_scan.v gate/bza_gc_axi_rd.v gate/bza_gc_out_stage.v gate/bza_fifo.v gate/bza_reg_slice.v gate/bza_ram_1r1w.v
prep -flatten -top bza_gc_scan_bench
setundef -zero -init

[match bza_gc_scan_bench]
gold-nomatch *ax_flt_rvalid
gate-nomatch *ax_flt_rvalid
gold-nomatch *ax_flt_rslot
gate-nomatch *ax_flt_rslot
gold-nomatch u_axi_rd.r_to_flt
gate-nomatch u_axi_rd.r_to_flt
gold-nomatch u_axi_rd.r_flt_slot
gate-nomatch u_axi_rd.r_flt_slot
gold-nomatch u_scan.flt_hit
gate-nomatch u_scan.flt_hit

[strategy pdr]
use sby
engine abc pdr
