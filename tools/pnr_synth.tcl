if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn pnr_synth.tcl UNIT FILE_LIST SDC OUT_DIR THREADS \[NAME=VALUE ..\]"
  exit 1
}
lassign $argv top file_list sdc out_dir threads
set parameters [lrange $argv 5 end]

# file list
set sources {}
set includes {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
    foreach dir [split [string trimright $dirs +] +] {
      lappend includes $dir
    }
  } elseif {[string match "-*" $line] || [string match "+*" $line]} {
    error "$file_list: option not handled here: $line"
  } else {
    lappend sources $line
  }
}
close $list_file

set_thread_count $threads

# slow corner
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

# unit
set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources

set_reset_inputs $::env(SYNTH_RESETS)
set_design_rules -same_polarity

# Storage copies stay apart as in the full build. The make include names only
# the modules that the unit holds, because an unknown name is an error.
foreach module $::env(SYNTH_KEEP) {
  set_keep_hierarchy $module
}

read_sdc $sdc
synthesize -stages $out_dir/stages

report_checks -path_count 5 > $out_dir/paths.rpt
report_cell_usage > $out_dir/cells.rpt
report_self_check > $out_dir/self_check.rpt

set summary [open $out_dir/summary.txt w]
puts $summary "cells [llength [get_cells -hierarchical *]]"
puts $summary "flops [llength [all_registers -cells]]"
puts $summary [format "wns_ps %.1f" [worst_slack -max]]
close $summary

write_netlist -flat $out_dir/$top.v
