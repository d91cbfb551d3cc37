# Libraries, sources and macros for synthesis

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

# Read the sources named by the file list
proc list_sources {file_list} {
  set sources {}
  set handle [open $file_list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string match "-f *" $line]} {
      lappend sources {*}[list_sources [string trim [string range $line 3 end]]]
    } else {
      lappend sources $line
    }
  }
  close $handle
  return $sources
}
set sources [list_sources $file_list]

# Find the macros that the RAM wrappers may use
set macros {}
foreach source $sources {
  set handle [open $source]
  set text [read $handle]
  close $handle
  foreach {match name} [regexp -all -inline {\m(fake(?:ram7|regfile)_[0-9]+x[0-9]+)\M} $text] {
    if {[lsearch -exact $macros $name] < 0} {
      lappend macros $name
    }
  }
}
set macros [lsort $macros]
set macro_libs {}
foreach macro $macros {
  lappend macro_libs $lib_dir/$macro.lib
}
