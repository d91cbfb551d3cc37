# Slice macro columns

# The SRAM macros have every pin on one edge. They stand in columns, two
# columns facing each other across a channel of cells, and the backs of
# neighbouring pairs touch. The register files are left to the macro placer.
set column_count 8
set channel_width 40.0
set halo 2.0
set site_width 0.054
set row_height 0.270

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_height [expr {double([$core dy]) / $dbu}]

# Collect the SRAM macros in name order, so neighbours in the array stay close
set srams {}
foreach inst [$block getInsts] {
  if {[string match "fakeram7_*" [[$inst getMaster] getName]]} {
    lappend srams [$inst getName]
  }
}
set srams [lsort -dictionary $srams]
if {[llength $srams] == 0} {
  error "macro_place: no SRAM macros found"
}

set master [[$block findInst [lindex $srams 0]] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]
set row_count [expr {int(($core_height + 2 * $halo) / ($height + 2 * $halo))}]
if {$row_count * $column_count < [llength $srams]} {
  error "macro_place: [llength $srams] macros do not fit in $column_count columns of $row_count"
}

# Snap a position to the placement grid
proc snap {value pitch} {
  return [expr {round($value / $pitch) * $pitch}]
}

# Place the macros column by column, even columns turned to face the channel on their right
set index 0
set x [expr {$core_x + $halo}]
for {set column 0} {$column < $column_count} {incr column} {
  set orientation [expr {$column % 2 == 0 ? "MY" : "R0"}]
  for {set row 0} {$row < $row_count && $index < [llength $srams]} {incr row} {
    set name [lindex $srams $index]
    set y [expr {$core_y + $halo + $row * ($height + 2 * $halo)}]
    place_macro -macro_name $name -orientation $orientation -exact \
      -location [list [snap $x $site_width] [snap $y $row_height]]
    [$block findInst $name] setPlacementStatus LOCKED
    incr index
  }
  if {$column % 2 == 0} {
    set x [expr {$x + $width + $channel_width}]
  } else {
    set x [expr {$x + $width + 2 * $halo}]
  }
}
puts "macro_place: $index SRAM macros in $column_count columns of up to $row_count"
