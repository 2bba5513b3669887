# gatesyn script for one build of the chip, driven by synth.mk

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "synth.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

set out [setting SYNTH_OUT]
set reports $out/reports
file mkdir $reports
set_thread_count [setting SYNTH_THREADS]

# Libraries, standard cells first since the first file sets the units
read_liberty -dont_use [setting SYNTH_DONT_USE] {*}[setting SYNTH_LIBS]

# Sources from the build's file list
set sources {}
set list_file [open [setting SYNTH_FLIST]]
foreach line [split [read $list_file] "\n"] {
  set line [string trim [regsub {//.*$} $line {}]]
  if {$line eq ""} {
    continue
  }
  if {[llength $line] != 1 || [string index $line 0] in {- +}} {
    puts stderr "synth.tcl: cannot read this line of the file list: $line"
    exit 2
  }
  lappend sources $line
}
close $list_file

set defines {}
if {[info exists ::env(SYNTH_DEFINES)]} {
  foreach define $::env(SYNTH_DEFINES) {
    lappend defines -define $define
  }
}
read_rtl -top [setting SYNTH_TOP] {*}$defines {*}$sources

# Registers keep their polarity for the equivalence check
set_design_rules -same_polarity -no_loops
set_reset_inputs {*}[setting SYNTH_RESETS]

read_sdc [setting SYNTH_SDC]

if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}
write_netlist $out/netlist.v

# Reports
report_results > $reports/results.txt
report_cell_usage > $reports/cells.txt
report_estimate -path_count 4 > $reports/estimate.txt
report_checks -path_count 20 > $reports/worst_paths.txt
report_checks -path_count 200 -format end > $reports/endpoints.txt

# Worst setup slack of each clock, from the paths it launches
proc read_slack {file} {
  set handle [open $file]
  set text [read $handle]
  close $handle
  if {[regexp {slack (-?[0-9.]+)} $text -> slack]} {
    return $slack
  }
  return ""
}

set failed 0
set summary [open $reports/summary.txt w]
foreach clock [get_clocks *] {
  set name [get_full_name $clock]
  set file $reports/paths_$name.txt
  report_checks -from [get_clocks $name] -path_count 5 > $file
  set slack [read_slack $file]
  if {$slack eq ""} {
    puts $summary "clock $name worst_slack none"
    puts stderr "synth.tcl: no timed path is launched by $name"
    set failed 1
  } else {
    puts $summary "clock $name worst_slack $slack"
    if {$slack < 0} {
      puts stderr "synth.tcl: $name misses setup by [expr {-$slack}] ps"
      set failed 1
    }
  }
}

# One full path for each failing register, its worst bit
set handle [open $reports/endpoints.txt]
set endpoints [split [read $handle] "\n"]
close $handle
set failing $reports/failing_paths.txt
close [open $failing w]
set seen {}
set listed 0
set negative 0
foreach line $endpoints {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> pin slack]} {
    continue
  }
  incr listed
  if {$slack >= 0} {
    continue
  }
  incr negative
  set register [regsub {(\[[0-9]+\])?(\$[^/]*)?/[^/]+$} $pin {}]
  if {![dict exists $seen $register]} {
    dict set seen $register 1
    report_checks -to [get_pins $pin] >> $failing
  }
}

# Only the worst 200 endpoints are listed, so a full list may hide more
if {$negative == $listed && $listed > 0} {
  set negative "$negative+"
}
puts $summary "failing_endpoints $negative"

set handle [open $reports/results.txt]
set results [read $handle]
close $handle
foreach key {cells registers area {total negative slack}} {
  if {![regexp -line "^$key (-?\[0-9.\]+)" $results -> value]} {
    puts stderr "synth.tcl: report_results gave no $key"
    set failed 1
    set value none
  }
  puts $summary "[string map {{ } _} $key] $value"
}
close $summary

exit $failed
