# Layout units

# Lay out each child of the top alone, and the history of bza_apply
# The largest go first, so that the two layouts that run at once end close
# together. A unit waits for its blocks.
PNR_UNITS = \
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
