# RAM tile placement

# The fakeregfile tiles have every pin on their left edge, on M4. They are placed as a grid of
# columns in the middle of the core, each column with a routing channel on its pin side, and
# fixed there so that the macro placer leaves them. syn/config.mk sets the channel width per unit.
set channel $::env(KW_MACRO_CHANNEL)
set gap 2.0
set max_rows 4

proc kw_gcd {a b} {
  while {$b != 0} {
    lassign [list $b [expr {$a % $b}]] a b
  }
  return $a
}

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
# Snap a coordinate in database units to a step from an origin and to a track pitch
proc kw_snap {value origin step pitch} {
  set value [expr {$origin + int(ceil(double($value - $origin) / $step)) * $step}]
  while {$value % $pitch != 0} {
    incr value $step
  }
  return $value
}

# Snap every tile origin to the placement sites and rows and to the tracks of the pin layers
# Every tile pin lies on M4, 48 nm apart from a 12 nm offset in the tile, so a pin is on an M4
# track (and its access point on an M5 track) only when the tile origin is a multiple of 48 nm in
# both axes. Tiles rounded to the rows alone put all of their pins off the tracks, and detailed
# routing of kw_state found no path for the nets next to one column of them. The column and row
# pitches are rounded up to whole multiples of the combined steps, so every tile keeps the snap.
set pitch [expr {round(0.048 * $microns)}]
set site_step [expr {round($site_width * $microns)}]
set row_step [expr {round($row_height * $microns)}]
set x_step [expr {$site_step * $pitch / [kw_gcd $site_step $pitch]}]
set y_step [expr {$row_step * $pitch / [kw_gcd $row_step $pitch]}]
set column_pitch [expr {int(ceil(($channel + $width) * $microns / $x_step)) * $x_step}]
set row_pitch [expr {int(ceil(($height + $gap) * $microns / $y_step)) * $y_step}]
set grid_width [expr {double($columns * $column_pitch) / $microns}]
set grid_height [expr {double(($rows - 1) * $row_pitch) / $microns + $height}]
if {$grid_width > $core_width || $grid_height > $core_height} {
  error "macros: a grid of $columns by $rows tiles does not fit the core"
}
set left [expr {round(($core_x + ($core_width - $grid_width) / 2 + $channel) * $microns)}]
set bottom [expr {round(($core_y + ($core_height - $grid_height) / 2) * $microns)}]
set left [kw_snap $left [$core xMin] $site_step $pitch]
set bottom [kw_snap $bottom [$core yMin] $row_step $pitch]

# Fill the columns in name order, so that the rows of one RAM sit together
set index 0
foreach name $names {
  set column [expr {$index / $rows}]
  set row [expr {$index % $rows}]
  set x [expr {$left + $column * $column_pitch}]
  set y [expr {$bottom + $row * $row_pitch}]
  set inst [dict get $tiles $name]
  $inst setOrient R0
  $inst setOrigin $x $y
  $inst setPlacementStatus FIRM
  puts [format "macros: %s at (%.3f, %.3f)" $name [expr {double($x) / $microns}] \
    [expr {double($y) / $microns}]]
  incr index
}
