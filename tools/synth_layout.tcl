# gatesyn synthesis of one block for layout

lassign $argv out_dir file_list sdc_file top flop_limit
set parameters [lrange $argv 5 end]
file mkdir $out_dir

source [file join [file dirname [info script]] synth_inputs.tcl]

# Write the library, source and macro lists for the equivalence job
set handle [open $out_dir/libs.txt w]
puts $handle [join [concat $cell_libs $macro_libs] "\n"]
close $handle
set handle [open $out_dir/sources.txt w]
puts $handle [join $sources "\n"]
close $handle
set handle [open $out_dir/macros.txt w]
puts $handle [join $macros "\n"]
close $handle

# Read libraries, macros last, and the block at its layout size
read_liberty {*}$cell_libs {*}$macro_libs
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set parameter_args {}
foreach parameter $parameters {
  lappend parameter_args -parameter $parameter
}
read_rtl -top $top -ignore_assertions {*}$parameter_args {*}$sources
set_design_rules -same_polarity
read_sdc $sdc_file

# Build the netlist and keep its stages for the equivalence check
file delete -force $out_dir/stages
synthesize -stages $out_dir/stages
report_results
write_netlist -flat $out_dir/$top.v

# Report timing, cells and memories
report_checks -path_count 10 -digits 1 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
set report [open $out_dir/timing.txt w]
puts $report "worst setup slack, ideal clocks and unbuffered nets (ps): [worst_slack -max]"
puts $report "total negative setup slack, ideal clocks and unbuffered nets (ps): [total_negative_slack -max]"
close $report
stat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt

# Count flops, latches and macros in the netlist
set flops 0
set latches 0
set placed [dict create]
set handle [open $out_dir/$top.v]
while {[gets $handle line] >= 0} {
  if {![regexp {^\s*(\S+)\s+(\S+)\s*\(} $line -> cell instance]} {
    continue
  }
  if {[regexp {^(DHL|DLL)} $cell]} {
    incr latches
  }
  if {[regexp {^(DFF|SDF)} $cell]} {
    incr flops
  }
  if {[lsearch -exact $macros $cell] >= 0} {
    dict incr placed $cell
  }
}
close $handle
set handle [open $out_dir/flops.txt w]
puts $handle "$top flops: $flops (limit $flop_limit)"
puts $handle "latches: $latches"
foreach macro [lsort [dict keys $placed]] {
  puts $handle "macro $macro: [dict get $placed $macro]"
}
close $handle
puts "synth_layout: $top, $flops flops, $latches latches, macros $placed"

set result pass
if {$flops >= $flop_limit || $latches > 0} {
  set result fail
}
puts "synth_layout: $result"
if {$result ne "pass"} {
  exit 1
}
