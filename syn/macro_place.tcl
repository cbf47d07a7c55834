# The SRAM macros of a unit are placed in columns, with the pins of every macro (on its
# left edge in R0) facing a channel of standard cells. With MACRO_PAIRS = 1 a column is
# two macros wide, back to back, and the right one is mirrored (MY). With 0 a column is
# one macro wide and every macro stays in R0. The macros of one column are stacked
# without a gap, as many as the core height takes, and the columns are centred in that
# height. The channels share the width the macros leave.
#
# Macros of one size fill their own columns, the tallest size first and each size in
# the order of the instance names, so the macros of one bank share a column.

set block [ord::get_db_block]
set units [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set site_width [expr {round(0.054 * $units)}]
set row_height [expr {round(0.270 * $units)}]
set margin [expr {4 * $units}]
set core_width [expr {[$core xMax] - [$core xMin]}]
set core_height [expr {[$core yMax] - [$core yMin]}]

# MACRO SIZES
set sizes {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend sizes [$master getName] [list [$inst getName] $inst]
  }
}
set groups {}
dict for {name members} $sizes {
  set master [[ord::get_db] findMaster $name]
  lappend groups [list [$master getHeight] [$master getWidth] $name \
    [lsort -dictionary -index 0 $members]]
}
set groups [lsort -integer -decreasing -index 0 $groups]

# COLUMNS
set across [expr {$::env(MACRO_PAIRS) ? 2 : 1}]
set columns {}
set macro_width 0
foreach group $groups {
  lassign $group height width name members
  set rows [expr {($core_height - 2 * $margin) / $height}]
  if {$rows < 1} {
    error "macro_place: $name is taller than the core"
  }
  for {set first 0} {$first < [llength $members]} {incr first [expr {$across * $rows}]} {
    set column [lrange $members $first [expr {$first + $across * $rows - 1}]]
    lappend columns [list $height $width $column]
    incr macro_width [expr {$across * $width}]
  }
}
set channel [expr {($core_width - $macro_width) / ([llength $columns] + 1)}]
if {$channel < $margin} {
  error "macro_place: [llength $columns] columns leave channels under 4 um"
}

# PLACEMENT
set x [expr {[$core xMin] + $channel}]
foreach column $columns {
  lassign $column height width members
  set count [llength $members]
  set rows [expr {($count + $across - 1) / $across}]
  set bottom [expr {[$core yMin] + ($core_height - $rows * $height) / 2}]
  set bottom [expr {$bottom - $bottom % $row_height}]
  set left [expr {$x - $x % $site_width}]
  for {set index 0} {$index < $count} {incr index} {
    set inst [lindex $members $index 1]
    set side [expr {$index % $across}]
    $inst setOrient [expr {$side ? "MY" : "R0"}]
    $inst setLocation [expr {$left + $side * $width}] \
      [expr {$bottom + ($index / $across) * $height}]
    $inst setPlacementStatus FIRM
  }
  set x [expr {$x + $across * $width + $channel}]
}
puts "macro_place: [llength $columns] columns, $across macros wide, channels of\
  [format %.2f [expr {double($channel) / $units}]] um"
