# The instances of the most common macro in a grid at the middle of the core, in the order of their names.

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]

# The most common macro, the element, forms the grid. Other macros, such as RAMs, are left to the
# automatic placer, which runs after this script and keeps the grid where it is.
set by_master [dict create]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend by_master [$master getName] [$inst getName]
  }
}
if {[dict size $by_master] == 0} return
set element ""
set names {}
dict for {master_name instances} $by_master {
  if {[llength $instances] > [llength $names]} {
    set element $master_name
    set names $instances
  }
}
set count [llength $names]

# ORDER
# An array written as g_col[j].g_row[i] sorts column by column, so each column of the RTL becomes a
# column of the grid, with row 0 at the bottom.
set names [lsort -dictionary $names]
set master [[ord::get_db] findMaster $element]
set width [$master getWidth]
set height [$master getHeight]

# PITCH
# The channel between two macros holds the cells that drive their pins and both halos. Steps are
# whole rows and whole M5 stripe pitches of the parent grid (2.16 um), so that every channel gets
# the same rails and stripes.
set columns [expr {int(ceil(sqrt($count)))}]
set rows [expr {int(ceil(double($count) / $columns))}]
set row_height [[lindex [$block getRows] 0] getSite]
set row_height [$row_height getHeight]
set stripe [expr {round(2.16 * $dbu)}]
set channel [expr {round($::env(MACRO_GRID_CHANNEL) * $dbu)}]
set pitch_x [expr {int(ceil(double($width + $channel) / $stripe)) * $stripe}]
set pitch_y [expr {int(ceil(double($height + $channel) / $row_height)) * $row_height}]
set span_x [expr {($columns - 1) * $pitch_x + $width}]
set span_y [expr {($rows - 1) * $pitch_y + $height}]
if {$span_x > [$core dx] || $span_y > [$core dy]} {
  error "macro_grid: a grid of $columns by $rows does not fit the core"
}
set origin_x [expr {[$core xMin] + (([$core dx] - $span_x) / 2 / $stripe) * $stripe}]
set origin_y [expr {[$core yMin] + (([$core dy] - $span_y) / 2 / $row_height) * $row_height}]

# PLACEMENT
set index 0
foreach name $names {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set x [expr {double($origin_x + $column * $pitch_x) / $dbu}]
  set y [expr {double($origin_y + $row * $pitch_y) / $dbu}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  [$block findInst $name] setPlacementStatus FIRM
  incr index
}
puts "macro_grid: $count macros in $columns columns of $rows, pitch [expr {double($pitch_x) / $dbu}] by [expr {double($pitch_y) / $dbu}] um"
