# The instances of the most common macro in a grid, in the order of their names, with any other macros
# in columns to its left, the whole group at the middle of the core.

set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]

# The most common macro, the element, forms the grid. The automatic placer had left a RAM 1 um from
# another macro, and the power grid could not reach the rows in that gap, so the other macros are
# placed here too, with the same channels.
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

# OTHER MACROS
set others {}
set other_width 0
set other_height 0
dict for {master_name instances} $by_master {
  if {$master_name eq $element} continue
  set other [[ord::get_db] findMaster $master_name]
  foreach name [lsort -dictionary $instances] {
    lappend others $name
    set other_width [expr {max($other_width, [$other getWidth])}]
    set other_height [expr {max($other_height, [$other getHeight])}]
  }
}
set other_columns 0
set per_other_column 0
if {[llength $others] > 0} {
  set other_pitch_y [expr {int(ceil(double($other_height + $channel) / $row_height)) * $row_height}]
  set per_other_column [expr {max(1, ($span_y + $channel) / $other_pitch_y)}]
  set other_columns [expr {int(ceil(double([llength $others]) / $per_other_column))}]
}
set other_pitch_x [expr {int(ceil(double($other_width + $channel) / $stripe)) * $stripe}]
set group_x [expr {$other_columns * $other_pitch_x + $span_x}]
if {$group_x > [$core dx] || $span_y > [$core dy]} {
  error "macro_grid: a grid of $columns by $rows and $other_columns other columns does not fit the core"
}
set origin_x [expr {[$core xMin] + (([$core dx] - $group_x) / 2 / $stripe) * $stripe + $other_columns * $other_pitch_x}]
set origin_y [expr {[$core yMin] + (([$core dy] - $span_y) / 2 / $row_height) * $row_height}]

# PLACEMENT
proc place_firm {block name x y dbu} {
  place_macro -macro_name $name -location [list [expr {double($x) / $dbu}] [expr {double($y) / $dbu}]] -orientation R0
  [$block findInst $name] setPlacementStatus FIRM
}

set index 0
foreach name $names {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  place_firm $block $name [expr {$origin_x + $column * $pitch_x}] [expr {$origin_y + $row * $pitch_y}] $dbu
  incr index
}

set index 0
foreach name $others {
  set column [expr {$index / $per_other_column}]
  set row [expr {$index % $per_other_column}]
  set x [expr {$origin_x - ($column + 1) * $other_pitch_x}]
  place_firm $block $name $x [expr {$origin_y + $row * $other_pitch_y}] $dbu
  incr index
}
puts "macro_grid: $count macros in $columns columns of $rows, pitch [expr {double($pitch_x) / $dbu}] by\
  [expr {double($pitch_y) / $dbu}] um, [llength $others] other macros in $other_columns columns"
