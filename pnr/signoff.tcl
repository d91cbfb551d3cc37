# Sign-off figures of a routed block

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Time the extracted wires of the final step
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "signoff: $spef is missing"
}
read_spef $spef

set report_file $::env(REPORTS_DIR)/signoff.rpt
set report [open $report_file w]

# Report slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set worst [worst_slack $side -corner $corner]
    set total [total_negative_slack $side -corner $corner]
    puts $report [format "%s %s worst_slack %.1f total_negative_slack %.1f" \
      $corner $check $worst $total]
  }
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Count signal nets that connect two or more pins and have no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"

# Count cells by kind, and the area they take in the core
set std_cells 0
set physical_cells 0
set macros 0
set std_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP}} {
    incr physical_cells
  } else {
    incr std_cells
    set std_area [expr {$std_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $report [format "core_area_um2 %.1f" $core_area]
puts $report [format "core_width_um %.2f" [expr {double([$core dx]) / $dbu}]]
puts $report [format "core_height_um %.2f" [expr {double([$core dy]) / $dbu}]]
puts $report "standard_cells $std_cells"
puts $report "physical_cells $physical_cells"
puts $report "macros $macros"
puts $report [format "standard_cell_area_um2 %.1f" $std_area]
puts $report [format "macro_area_um2 %.1f" $macro_area]
puts $report [format "utilization_percent %.1f" [expr {100.0 * ($std_area + $macro_area) / $core_area}]]
close $report

puts "signoff: figures written to $report_file"
