# RAM macro columns

# Stack the RAM macros in columns from the left edge of the core
# Every register file has over 200 M4 pins on its left edge, and the one-port
# 256x256 macro over 500 at the same pitch. The macro placer packed them in
# pairs and columns with under 10 um between them, closer than its halo, and
# the router could not carry the pins off. Here each column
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

# List the RAM macros by name
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set master_name [$master getName]
  if {[$master isBlock] && ([string match fakeregfile_* $master_name]
      || [string match fakeram7_* $master_name])} {
    lappend macros [$inst getName]
  }
}
set macros [lsort $macros]

# Face the columns to the logic between them where the unit asks
# The pins of every column but the last run over the columns to its right on
# M6, and with the decoder's 53 register files the router left over 6,000
# violations there. MACRO_COLUMNS_FACING splits the columns in two. The left
# half stands from the left edge mirrored, with its pins to the right, and
# the right half from the right edge with its pins to the left, so the pins
# of a column cross at most half of the others.
if {[info exists ::env(MACRO_COLUMNS_FACING)] && $::env(MACRO_COLUMNS_FACING)} {
  set core_right [ord::dbu_to_microns [$core xMax]]

  # Group the macros into columns
  set columns {}
  set column {}
  set y [expr {$core_bottom + $spacing}]
  foreach name $macros {
    set height [ord::dbu_to_microns [[[$block findInst $name] getMaster] getHeight]]
    if {$y + $height + $spacing > $core_top} {
      lappend columns $column
      set column {}
      set y [expr {$core_bottom + $spacing}]
    }
    lappend column $name
    set y [expr {$y + $height + $spacing}]
  }
  if {[llength $column] > 0} {
    lappend columns $column
  }
  set left_count [expr {([llength $columns] + 1) / 2}]

  # Place each column on its side
  set left_x [expr {$core_left + $spacing}]
  set right_x [expr {$core_right - $spacing}]
  set index 0
  foreach column $columns {
    set width 0.0
    foreach name $column {
      set macro_width [ord::dbu_to_microns [[[$block findInst $name] getMaster] getWidth]]
      set width [expr {max($width, $macro_width)}]
    }
    set y [expr {$core_bottom + $spacing}]
    foreach name $column {
      set master [[$block findInst $name] getMaster]
      set macro_width [ord::dbu_to_microns [$master getWidth]]
      if {$index < $left_count} {

        # Snap the mirrored pin edge, now on the macro's right, between tracks
        set phase [expr {fmod($pin_phase + 0.024 - $macro_width, $track_pitch)}]
        if {$phase < 0} {
          set phase [expr {$phase + $track_pitch}]
        }
        set x [expr {$left_x + $width - $macro_width}]
        set x_placed [expr {ceil(($x - $phase) / $track_pitch) * $track_pitch + $phase}]
        place_macro -macro_name $name -location [list $x_placed $y] -orientation MY
      } else {
        set x [expr {$right_x - $width}]
        set x_placed [expr {floor(($x - $pin_phase) / $track_pitch) * $track_pitch + $pin_phase}]
        place_macro -macro_name $name -location [list $x_placed $y] -orientation R0
      }
      set y [expr {$y + [ord::dbu_to_microns [$master getHeight]] + $spacing}]
    }
    if {$index < $left_count} {
      set left_x [expr {$left_x + $width + $channel}]
    } else {
      set right_x [expr {$right_x - $width - $channel}]
    }
    incr index
  }
  puts "Placed [llength $macros] RAM macros in [llength $columns] columns facing the middle"
  return
}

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
puts "Placed [llength $macros] RAM macros in columns"
