# Register-file columns

# Stack the register files in columns from the left edge of the core
# Every register file has over 200 M4 pins on its left edge. The macro placer
# packed them in pairs and columns with under 10 um between them, closer than
# its halo, and the router could not carry the pins off. Here each column
# faces a channel of its own. A block laid out apart is left to the macro
# placer.
set channel 14.0
set spacing 2.0

# Keep the pins off the M5 tracks
# The platform's M5 tracks lie every 0.048 um from 0.012 um. Where a track ran
# over a column's pin edge the router left over 1,000 violations at that
# column, so each column starts 0.020 um past a multiple of the pitch, where
# the nearest tracks clear the pins' middle by 0.020 and 0.028 um.
set track_pitch 0.048
set pin_phase 0.020

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_top [ord::dbu_to_microns [$core yMax]]

# List the register files by name
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && [string match fakeregfile_* [$master getName]]} {
    lappend macros [$inst getName]
  }
}
set macros [lsort $macros]

# Place them column by column
set x [expr {$core_left + $channel}]
set y [expr {$core_bottom + $spacing}]
set column_width 0.0
foreach name $macros {
  set master [[$block findInst $name] getMaster]
  set width [ord::dbu_to_microns [$master getWidth]]
  set height [ord::dbu_to_microns [$master getHeight]]
  if {$y + $height + $spacing > $core_top} {
    set x [expr {$x + $column_width + $channel}]
    set y [expr {$core_bottom + $spacing}]
    set column_width 0.0
  }
  set x_placed [expr {ceil(($x - $pin_phase) / $track_pitch) * $track_pitch + $pin_phase}]
  place_macro -macro_name $name -location [list $x_placed $y] -orientation R0
  set y [expr {$y + $height + $spacing}]
  set column_width [expr {max($column_width, $width)}]
}
puts "Placed [llength $macros] register files in columns"
