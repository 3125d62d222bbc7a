proc env_or {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

# Source files of a file list, without comments.
proc list_files {flist} {
  set channel [open $flist r]
  set files {}
  foreach line [split [read $channel] "\n"] {
    regsub {(#|//).*$} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# SETTINGS
# The synth target of tools.mk passes every setting in SYN_* variables.
set top [env_or SYN_TOP cb_top]
set out [env_or SYN_OUT build/synth]
file mkdir $out

# LIBRARIES
foreach lib [env_or SYN_LIBS ""] {
  read_liberty $lib
}
set_dont_use [env_or SYN_DONT_USE ""]
set_thread_count [env_or SYN_THREADS 2]

# SOURCES
set rtl_args [list -top $top]
foreach define [env_or SYN_DEFINES ""] {
  lappend rtl_args -define $define
}
foreach param [env_or SYN_PARAMS ""] {
  lappend rtl_args -parameter $param
}
set sources {}
foreach flist [env_or SYN_FLISTS ""] {
  set sources [concat $sources [list_files $flist]]
}
read_rtl {*}$rtl_args -ignore_assertions {*}$sources
set_design_rules -same_polarity

read_sdc [env_or SYN_SDC syn/cb_top.sdc]
synthesize
write_netlist $out/$top.v

# REPORTS
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_checks -path_count 20 -format end > $out/worst_endpoints.txt

# One full path per unit, ending at a cell of that unit's instance.
set summary [open $out/units.txt w]
foreach pair [env_or SYN_UNITS ""] {
  lassign [split $pair =] unit pattern
  set cells [get_cells -quiet $pattern]
  if {[llength $cells] == 0} {
    puts $summary "$unit NO_CELLS $pattern"
    continue
  }
  report_checks -to $cells -path_count 1 > $out/path_$unit.txt
  report_checks -to $cells -path_count 5 -format end >> $out/path_$unit.txt
  puts $summary "$unit $pattern [llength $cells]"
}
close $summary
