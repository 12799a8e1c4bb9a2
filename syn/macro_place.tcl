# Macro rows, every pin edge facing open core

# Every RAM macro of the PDK has its signal pins on M4 along its left edge,
# 24 nm deep. Facing two such edges across one channel, or one edge against
# the back of another macro, left too few tracks, so each macro stays in R0
# with a channel of its own on the left.
set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
set channel [expr {round($::env(BDG_MACRO_CHANNEL) * $dbu)}]
set row_gap [expr {round($::env(BDG_MACRO_ROW_GAP) * $dbu)}]

# Origins on a 0.432 um by 2.16 um grid from the die corner. That puts every
# pin on an M4 track and the macro edges in step with the sites and rows.
set step_x [expr {round(0.432 * $dbu)}]
set step_y [expr {round(2.16 * $dbu)}]
proc snap_up {value step} {
  expr {(($value + $step - 1) / $step) * $step}
}
proc snap_down {value step} {
  expr {($value / $step) * $step}
}

# Tallest macros first, then the tiles of one array column by column, so
# that the tiles which share data bits sit side by side
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    set key [regsub {g_row(\\?\[\d+\\?\])\.g_col(\\?\[\d+\\?\])} [$inst getName] {g_col\2.g_row\1}]
    lappend macros [list [$master getHeight] $key $inst]
  }
}
set macros [lsort -index 1 -dictionary $macros]
set macros [lsort -integer -decreasing -index 0 $macros]

set core [$block getCoreArea]
set core_left [$core xMin]
set core_right [$core xMax]
set low [$core yMin]
set high [$core yMax]

# Shelves fill from the bottom and the top in turn, so the cells that serve
# them sit in the middle of the core.
set shelves {}
set shelf {}
set shelf_x $core_left
foreach entry $macros {
  set width [[[lindex $entry 2] getMaster] getWidth]
  set x [snap_up [expr {$shelf_x + $channel}] $step_x]
  if {[llength $shelf] > 0 && $x + $width > $core_right} {
    lappend shelves $shelf
    set shelf {}
    set x [snap_up [expr {$core_left + $channel}] $step_x]
  }
  if {$x + $width > $core_right} {
    error "macro [[lindex $entry 2] getName] with its channel is wider than the core"
  }
  lappend shelf [list $x [lindex $entry 2]]
  set shelf_x [expr {$x + $width}]
}
if {[llength $shelf] > 0} {
  lappend shelves $shelf
}

# Rows are spread evenly over the core height, so the space between them,
# where wires can cross on M2 and M4, is as wide as it can be. The first row
# goes to the bottom, the second to the top, and so on towards the middle.
set heights {}
foreach shelf $shelves {
  set height 0
  foreach slot $shelf {
    set height [expr {max($height, [[[lindex $slot 1] getMaster] getHeight])}]
  }
  lappend heights $height
}
set count [llength $shelves]
set spare [expr {$high - $low - [tcl::mathop::+ {*}$heights]}]
set gap [expr {$spare / ($count + 1)}]
if {$gap < $row_gap} {
  error "[llength $macros] macros do not fit the core in $count rows"
}
set order {}
for {set index 0} {$index < $count} {incr index} {
  if {$index % 2 == 0} {
    lappend order [expr {$index / 2}]
  } else {
    lappend order [expr {$count - 1 - $index / 2}]
  }
}
set y_of_position {}
set y $low
for {set position 0} {$position < $count} {incr position} {
  set shelf_index [lsearch -exact $order $position]
  set y [expr {$y + $gap}]
  lappend y_of_position [snap_down $y $step_y]
  set y [expr {$y + [lindex $heights $shelf_index]}]
}
foreach shelf $shelves position $order {
  foreach slot $shelf {
    set inst [lindex $slot 1]
    $inst setOrient R0
    $inst setLocation [lindex $slot 0] [lindex $y_of_position $position]
    $inst setPlacementStatus LOCKED
  }
}
puts "Placed [llength $macros] macros in [llength $shelves] rows"

# Pin edges reached on M4 alone
# With an M5 track over each pin column the router stacked vias up from all
# 210 pins into that one column, and on M4 it used the slit between the
# register file's pins and its obstruction, where the supply straps end
# 24 nm past the pins. Both are closed off here, so every pin is entered
# from its channel.
set tech [$block getTech]
set layer_m4 [$tech findLayer M4]
set layer_m5 [$tech findLayer M5]
set strap_start [expr {round(0.048 * $dbu)}]
set pin_column [expr {round(0.1 * $dbu)}]
foreach entry $macros {
  set box [[lindex $entry 2] getBBox]
  set left [$box xMin]
  odb::dbObstruction_create $block $layer_m4 [expr {$left + $strap_start}] [$box yMin] \
    [expr {$left + $pin_column}] [$box yMax]
  odb::dbObstruction_create $block $layer_m5 $left [$box yMin] \
    [expr {$left + $pin_column}] [$box yMax]
}
