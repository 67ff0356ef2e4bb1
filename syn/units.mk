# Layout units

# Lay out each child of both tops alone, and the history of bza_apply
# The largest of each block go first, so that the two layouts that run at
# once end close together. A unit waits for its blocks.
AWC_PNR_UNITS = \
	bza_ap_history \
	bza_shadow_map \
	bza_apply \
	bza_range_lock \
	bza_prog_tracker \
	bza_journal_wr \
	bza_replay \
	bza_l2p_read \
	bza_csr \
	bza_commit_seq \
	bza_axi_port \
	bza_intake \
	bza_cpl_arb \
	bza_rel_arb \
	bza_pwr_ctl

# Keep every unit of the collector at full size
# The largest, bza_gc_move, synthesizes to about 38,800 cells.
GC_PNR_UNITS = \
	bza_gc_move \
	bza_gc_scan \
	bza_gc_erase \
	bza_gc_csr \
	bza_gc_table \
	bza_gc_axi_rd \
	bza_gc_select \
	bza_gc_flash

# Keep the read-recovery units at full size
# The largest, bza_rr_sense, synthesizes to about 21,500 cells around its 16
# one-port macros.
RR_PNR_UNITS = \
	bza_rr_ldpc_lane \
	bza_rr_ldpc \
	bza_rr_sense \
	bza_rr_csr \
	bza_rr_job \
	bza_rr_load \
	bza_rr_seq \
	bza_rr_out \
	bza_rr_hist

PNR_UNITS = $(AWC_PNR_UNITS) $(GC_PNR_UNITS) $(RR_PNR_UNITS)

# Synthesize each unit from its own block's list
$(foreach unit,$(AWC_PNR_UNITS),$(eval $(unit)_SYN_LIST = $(SYN_LIST)))
$(foreach unit,$(GC_PNR_UNITS),$(eval $(unit)_SYN_LIST = $(GC_SYN_LIST)))
$(foreach unit,$(RR_PNR_UNITS),$(eval $(unit)_SYN_LIST = $(RR_SYN_LIST)))

# Reduce the units past the 40,000-cell limit of one layout
# The shipped build keeps the full sizes of the top.
bza_range_lock_PARAMS = SLOTS=32

# Halve the shadow rows
# At 512 rows the 28 register files leave the router with about 1,800 DRC
# violations at their M4 pins in each of three macro placements tried. At 256
# rows the unit has 12 of them and routes clean.
bza_shadow_map_PARAMS = ROWS=256

# Place the forwarding history in bza_apply as a block
# bza_apply has no size parameter and synthesizes to about 66,000 cells, half
# of them in its history. The history is laid out first, as a unit of its
# own, and bza_apply takes its abstract, timing models and GDS.
bza_apply_BLOCKS = bza_ap_history

# Place the decoder's lanes in it as blocks
# bza_rr_ldpc has no size parameter and synthesizes to about 57,000 cells,
# 42,000 of them in its 64 check-node lanes of about 650 each. The lane is
# laid out first, as a unit of its own, and bza_rr_ldpc takes its abstract,
# timing models and GDS for all 64.
bza_rr_ldpc_BLOCKS = bza_rr_ldpc_lane
