# Macros of one size in two rows, along the bottom and the top of the core,
# with a channel of standard-cell rows left of each macro, where its pins are.
set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}
set count [llength $macros]
if {$count == 0} {
  error "macro_rows.tcl: no macros"
}

set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_width [expr {double([$core dx]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]
set master [[lindex $macros 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
foreach inst $macros {
  if {[[$inst getMaster] getName] ne [$master getName]} {
    error "macro_rows.tcl: macros of more than one size"
  }
}

set site_width 0.054
set row_height 0.27
set columns [expr {($count + 1) / 2}]
set pitch [expr {$core_width / $columns}]
set edge 5.0
if {$pitch - $width < 20.0 || 2 * ($height + $edge) + 20.0 > $core_height} {
  error "macro_rows.tcl: $count macros of $width x $height um do not fit the core"
}

# sorted by name, so that neighbouring slices sit side by side
set names {}
foreach inst $macros {
  lappend names [$inst getName]
}
set i 0
foreach name [lsort -dictionary $names] {
  set column [expr {$i % $columns}]
  set x [expr {$core_x + $pitch * ($column + 1) - $width - $edge}]
  if {$i < $columns} {
    set y [expr {$core_y + $edge}]
  } else {
    set y [expr {$core_y + $core_height - $height - $edge}]
  }
  set x [expr {round($x / $site_width) * $site_width}]
  set y [expr {round($y / $row_height) * $row_height}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr i
}
