# gatesyn synthesis of one companion engine to ASAP7

lassign $argv out_dir file_list sdc_file top flop_limit

source [file join [file dirname [info script]] synth_inputs.tcl]

puts "synth: macros [lsort $macros]"

# Read libraries, macros last, and the design
read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
read_rtl -top $top -ignore_assertions {*}$sources
set_design_rules -same_polarity
read_sdc $sdc_file

# Build the netlist
synthesize
report_results
write_netlist $out_dir/$top.v
write_netlist -flat $out_dir/${top}_flat.v

# Report timing: the layout estimate counts buffers on wide nets, the ideal-clock report does not
report_checks -path_count 10 -digits 1 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
set handle [open $out_dir/estimate.txt]
set estimate_slack ""
foreach {match slack} [regexp -all -inline {slack (-?[0-9.]+)} [read $handle]] {
  if {$estimate_slack eq "" || $slack < $estimate_slack} {
    set estimate_slack $slack
  }
}
close $handle
set report [open $out_dir/timing.txt w]
puts $report "worst setup slack, layout estimate (ps): $estimate_slack"
puts $report "worst setup slack, ideal clocks and unbuffered nets (ps): [worst_slack -max]"
puts $report "total negative setup slack, ideal clocks and unbuffered nets (ps): [total_negative_slack -max]"
close $report
stat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt

# Count flops per unit in the flat netlist
set units [dict create]
set total 0
set latches 0
set handle [open $out_dir/${top}_flat.v]
while {[gets $handle line] >= 0} {
  if {![regexp {^\s*(\S+)\s+(\S+)\s*\(} $line -> cell instance]} {
    continue
  }
  if {[regexp {^(DHL|DLL)} $cell]} {
    incr latches
  }
  if {![regexp {^(DFF|SDF)} $cell]} {
    continue
  }
  incr total
  set unit top
  regexp {^\\?(u_[a-z_]+)} $instance -> unit
  dict incr units $unit
}
close $handle

set result pass
set report [open $out_dir/flops.txt w]
puts $report [format "%-24s %8s %8s" "where" "flops" "limit"]
foreach unit [lsort [dict keys $units]] {
  puts $report [format "%-24s %8d" $unit [dict get $units $unit]]
}
set mark [expr {$total < $flop_limit ? "" : "over"}]
if {$mark ne ""} { set result fail }
puts $report [format "%-24s %8d %8d %s" "whole engine" $total $flop_limit $mark]
puts $report [format "%-24s %8d" "latches" $latches]
close $report

set handle [open $out_dir/flops.txt]
puts [read $handle]
close $handle
set handle [open $out_dir/timing.txt]
puts [read $handle]
close $handle
if {$latches > 0} { set result fail }
if {$estimate_slack eq "" || $estimate_slack < 0} {
  puts "synth: the clock is missed by the layout estimate"
  set result fail
}
puts "synth: $result"
if {$result ne "pass"} {
  exit 1
}
