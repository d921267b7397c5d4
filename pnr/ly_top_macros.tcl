# Macro columns of the small top
#
# Every RAM macro has all its pins on its left edge, so we stand the macros in
# columns of two, back to back (R0 beside MY), and each pin edge faces a channel
# of standard cells. Columns are spread evenly over the core. Macros go in name
# order, so the tiles of one RAM stay in one column or the next.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set gap 1.0

# Macros by master, largest first
set masters {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    dict lappend masters [$master getName] [$inst getName]
  }
}
set sizes {}
foreach name [dict keys $masters] {
  set master [[ord::get_db] findMaster $name]
  lappend sizes [list $name [expr {double([$master getWidth]) * [$master getHeight]}]]
}
set order {}
foreach size [lsort -real -decreasing -index 1 $sizes] {
  lappend order [lindex $size 0]
}

# Columns: {width height names}
set columns {}
foreach name $order {
  set master [[ord::get_db] findMaster $name]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set per_column [expr {int(($core_height + $gap) / ($height + $gap))}]
  set insts [lsort -dictionary [dict get $masters $name]]
  for {set first 0} {$first < [llength $insts]} {incr first $per_column} {
    lappend columns [list $width $height [lrange $insts $first [expr {$first + $per_column - 1}]]]
  }
}

# Pairs of columns, each centered in its share of the core width
set pairs [expr {([llength $columns] + 1) / 2}]
set pitch [expr {$core_width / $pairs}]
for {set pair 0} {$pair < $pairs} {incr pair} {
  set left [lindex $columns [expr {2 * $pair}]]
  set right [lindex $columns [expr {2 * $pair + 1}]]
  set pair_width [lindex $left 0]
  if {$right ne ""} {
    set pair_width [expr {$pair_width + [lindex $right 0]}]
  }
  set x [expr {$core_lx + ($pair + 0.5) * $pitch - $pair_width / 2.0}]
  foreach column [list $left $right] orientation {R0 MY} {
    if {$column eq ""} {
      continue
    }
    lassign $column width height names
    set y $core_ly
    foreach inst_name $names {
      place_macro -macro_name $inst_name -location [list $x $y] -orientation $orientation
      set y [expr {$y + $height + $gap}]
    }
    set x [expr {$x + $width}]
  }
}
puts "ly_layout: [llength $columns] macro columns in $pairs pairs, [format %.1f $pitch] um apart"
