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

# sources
set read_options [list -top $top]
foreach dir $includes {
  lappend read_options -include $dir
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources
