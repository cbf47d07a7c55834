# The SRAM macros of a unit are placed in back-to-back pairs that form columns, with the
# pins of every macro (on its left edge in R0) facing a channel of standard cells. The
# macros of one column are stacked without a gap, as many as the core height takes, and
# the columns are centred in that height. The channels share the width the macros leave.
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
set columns {}
set macro_width 0
foreach group $groups {
  lassign $group height width name members
  set rows [expr {($core_height - 2 * $margin) / $height}]
  if {$rows < 1} {
    error "macro_place: $name is taller than the core"
  }
  for {set first 0} {$first < [llength $members]} {incr first [expr {2 * $rows}]} {
    set column [lrange $members $first [expr {$first + 2 * $rows - 1}]]
    lappend columns [list $height $width $column]
    incr macro_width [expr {2 * $width}]
  }
}
set channel [expr {($core_width - $macro_width) / ([llength $columns] + 1)}]
if {$channel < $margin} {
  error "macro_place: [llength $columns] pair columns leave channels under 4 um"
}

# PLACEMENT
# The left macro of a pair keeps its pins on the left and the right one is mirrored.
set x [expr {[$core xMin] + $channel}]
foreach column $columns {
  lassign $column height width members
  set count [llength $members]
  set rows [expr {($count + 1) / 2}]
  set bottom [expr {[$core yMin] + ($core_height - $rows * $height) / 2}]
  set bottom [expr {$bottom - $bottom % $row_height}]
  set left [expr {$x - $x % $site_width}]
  for {set index 0} {$index < $count} {incr index} {
    set inst [lindex $members $index 1]
    set side [expr {$index % 2}]
    $inst setOrient [expr {$side ? "MY" : "R0"}]
    $inst setLocation [expr {$left + $side * $width}] [expr {$bottom + ($index / 2) * $height}]
    $inst setPlacementStatus FIRM
  }
  set x [expr {$x + 2 * $width + $channel}]
}
puts "macro_place: [llength $columns] pair columns, channels of\
  [format %.2f [expr {double($channel) / $units}]] um"
