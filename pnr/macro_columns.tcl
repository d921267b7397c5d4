# Macro columns of a unit
#
# The register files have every pin on their left edge, so we stand them in
# pairs of columns back to back (R0 beside MY) and each pin edge faces a channel
# of standard cells. The tiles of one slice of bits, over every word row and
# every bank, sit together, because they share their write data and their read
# data meets in one mux. The macro placer then finds every macro fixed and
# leaves them where they are.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set site [[lindex [$block getRows] 0] getSite]
set site_width [expr {double([$site getWidth]) / $dbu}]
set row_height [expr {double([$site getHeight]) / $dbu}]
set gap 1.0

# Macros by master, each in order of its bit slice, then its bank and word row
set masters {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    set name [$inst getName]
    regsub -all {g_(row|bank)\\?\[[0-9]+\\?\]\.} $name {} slice
    dict lappend masters [$master getName] [list $slice $name]
  }
}

# Columns as {width height names}, largest master first
set columns {}
set masters_by_area {}
foreach name [dict keys $masters] {
  set master [[ord::get_db] findMaster $name]
  lappend masters_by_area [list $name [expr {double([$master getWidth]) * [$master getHeight]}]]
}
foreach entry [lsort -real -decreasing -index 1 $masters_by_area] {
  set name [lindex $entry 0]
  set master [[ord::get_db] findMaster $name]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set pitch_y [expr {ceil(($height + $gap) / $row_height) * $row_height}]
  set per_column [expr {int(($core_height - $height) / $pitch_y) + 1}]
  set insts {}
  foreach pair [lsort -dictionary -index 0 [lsort -dictionary -index 1 [dict get $masters $name]]] {
    lappend insts [lindex $pair 1]
  }
  for {set first 0} {$first < [llength $insts]} {incr first $per_column} {
    lappend columns [list $width $height [lrange $insts $first [expr {$first + $per_column - 1}]]]
  }
}

# Pairs of columns, each centered in its share of the core width, on the site grid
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
  set x [expr {$core_lx + round(($x - $core_lx) / $site_width) * $site_width}]
  foreach column [list $left $right] orientation {R0 MY} {
    if {$column eq ""} {
      continue
    }
    lassign $column width height names
    set pitch_y [expr {ceil(($height + $gap) / $row_height) * $row_height}]
    set y $core_ly
    foreach inst_name $names {
      place_macro -macro_name $inst_name -location [list $x $y] -orientation $orientation
      set y [expr {$y + $pitch_y}]
    }
    set x [expr {$x + $width}]
  }
}
puts "ly_layout: [llength $columns] macro columns in $pairs pairs, [format %.1f $pitch] um apart"
