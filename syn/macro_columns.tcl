# Macros in columns along the left and right core edges, pins towards the middle.

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

# MACROS BY SIDE
# Each bank word is two macros side by side in its RAM (g_col[0] and g_col[1]), and the data bits of
# the two halves never meet, so the low halves go to the left and the high halves to the right. The
# data cells of each half of the crossbar then stay on their own side.
set left {}
set right {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} continue
  set name [$inst getName]
  if {[string first {g_col[1]} [string map {\\ {}} $name]] >= 0} {
    lappend right $name
  } else {
    lappend left $name
  }
}
set left [lsort -dictionary $left]
set right [lsort -dictionary $right]
set count [expr {[llength $left] + [llength $right]}]
if {$count == 0} return

set master [[$block findInst [lindex [concat $left $right] 0]] getMaster]
set width [expr {[$master getWidth] / double($dbu)}]
set height [expr {[$master getHeight] / double($dbu)}]

# COLUMN GEOMETRY
# The pins are on one vertical edge of each macro, on M4 below the free M5 and up, so each column
# gets a channel on its pin side for the bank logic and the pin escapes. The outer columns keep a
# channel from the core edge too, so that the ports on the left and right edges can climb to M5.
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set channel 12.0
set pitch_y [expr {$height + 2 * $halo_y}]
set pitch_x [expr {$width + 2 * $halo_x + $channel}]
set per_column [expr {int(($core_uy - $core_ly) / $pitch_y)}]
set stack [expr {$per_column * $pitch_y}]
set base_y [expr {$core_ly + (($core_uy - $core_ly) - $stack) / 2.0 + $halo_y}]

# PLACEMENT
# Left columns are mirrored so that their pins face right, right columns keep theirs on the left.
# Column 0 is the outermost on each side.
foreach side {left right} {
  set index 0
  foreach name [set $side] {
    set column [expr {$index / $per_column}]
    set row [expr {$index % $per_column}]
    if {$side eq "left"} {
      set x [expr {$core_lx + $channel + $halo_x + $column * $pitch_x}]
      set orientation MY
    } else {
      set x [expr {$core_ux - $channel - $halo_x - $width - $column * $pitch_x}]
      set orientation R0
    }
    set y [expr {$base_y + $row * $pitch_y}]
    place_macro -macro_name $name -location [list $x $y] -orientation $orientation
    [$block findInst $name] setPlacementStatus FIRM
    incr index
  }
}
puts "macro_columns: [llength $left] macros on the left, [llength $right] on the right, up to $per_column a column"
