# Power grid of a unit with blocks

# Build the platform grid
# Its macro grid joins the register files from M4 to M5.
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

# Join the M6 straps to each block
# A block's own grid ends in M5 pins and leaves M6 free, so the straps of
# this grid cross it and drop onto those pins.
set block_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && ![string match fake* [$master getName]]} {
    lappend block_masters [$master getName]
  }
}
define_pdn_grid -name {block_grid} -voltage_domains {CORE} -macro \
  -cells [lsort -unique $block_masters] -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid {block_grid} -layers {M5 M6}
