# RAM tile placement

# The fakeregfile tiles have every pin on their left edge, on M4. They are placed as a grid of
# columns in the middle of the core, each column with a routing channel on its pin side, and
# fixed there so that the macro placer leaves them. syn/config.mk sets the channel width per unit.
set channel $::env(KW_MACRO_CHANNEL)
set gap 2.0
set max_rows 4

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

# Collect the tiles by name
set tiles {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    dict set tiles [$inst getName] $inst
  }
}
set names [lsort -dictionary [dict keys $tiles]]
set count [llength $names]
puts "macros: placing $count RAM tiles"

# Size the grid
set master [[dict get $tiles [lindex $names 0]] getMaster]
set width [expr {double([$master getWidth]) / $microns}]
set height [expr {double([$master getHeight]) / $microns}]
set rows [expr {min($count, $max_rows)}]
set columns [expr {($count + $rows - 1) / $rows}]
set grid_width [expr {$columns * ($channel + $width)}]
set grid_height [expr {$rows * $height + ($rows - 1) * $gap}]

# Center it in the core, on the site grid
set core [$block getCoreArea]
set site [[lindex [$block getRows] 0] getSite]
set site_width [expr {double([$site getWidth]) / $microns}]
set row_height [expr {double([$site getHeight]) / $microns}]
set core_x [expr {double([$core xMin]) / $microns}]
set core_y [expr {double([$core yMin]) / $microns}]
set core_width [expr {double([$core dx]) / $microns}]
set core_height [expr {double([$core dy]) / $microns}]
if {$grid_width > $core_width || $grid_height > $core_height} {
  error "macros: a grid of $columns by $rows tiles does not fit the core"
}
set left [expr {$core_x + ($core_width - $grid_width) / 2}]
set bottom [expr {$core_y + ($core_height - $grid_height) / 2}]

# Fill the columns in name order, so that the rows of one RAM sit together
set index 0
foreach name $names {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set x [expr {$left + $column * ($channel + $width) + $channel}]
  set y [expr {$bottom + $row * ($height + $gap)}]
  set x [expr {round($x / $site_width) * $site_width}]
  set y [expr {round($y / $row_height) * $row_height}]
  set inst [dict get $tiles $name]
  $inst setOrient R0
  $inst setOrigin [expr {round($x * $microns)}] [expr {round($y * $microns)}]
  $inst setPlacementStatus FIRM
  puts [format "macros: %s at (%.3f, %.3f)" $name $x $y]
  incr index
}
