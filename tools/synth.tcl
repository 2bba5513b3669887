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

# Synthesis trades every picosecond past its aim for area, so the layout
# estimate keeps only what the aim leaves. Aiming at 98.5% of the period
# keeps about 45 ps of the core clock in the estimate for layout to use.
set_layout_estimate -figures {aim 0.985}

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
# Every endpoint within the margin of the clock, however many
set margin 150
set endpoint_cap 1000000
report_checks -path_count $endpoint_cap -slack_max $margin -format end > $reports/endpoints.txt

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

# Paths from one clock to another, which the constraints time by maximum
# delays alone, with the worst slack and the endpoint count of each pair
set crossings $reports/crossings.txt
close [open $crossings w]
foreach launch [get_clocks *] {
  foreach capture [get_clocks *] {
    set from [get_full_name $launch]
    set to [get_full_name $capture]
    if {$from eq $to} {
      continue
    }
    set file $reports/crossing_${from}_${to}.tmp
    report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count $endpoint_cap -format end > $file
    set handle [open $file]
    set text [read $handle]
    close $handle
    file delete $file
    set count 0
    set worst none
    foreach {match slack} [regexp -all -inline -line {^Endpoint \S+, slack (-?[0-9.]+)} $text] {
      incr count
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    set handle [open $crossings a]
    puts $handle "crossing $from $to"
    puts -nonewline $handle $text
    close $handle
    puts $summary "crossing $from $to worst_slack $worst endpoints $count"
  }
}

# Endpoints near the clock by unit. The unit is the instance path of the
# register with the generate indices taken out, so the lanes and bands of one
# unit come together.
set units {}
proc add_to_unit {register endpoint slack line} {
  global units unit_worst unit_count unit_pin unit_start unit_registers
  set path [regsub {\.[^.]*$} $register {}]
  if {$path eq $register} {
    set path (top)
  }
  set unit [regsub -all {\[[0-9]+\]} $path {[*]}]
  set from none
  regexp {, from (\S+)} $line -> from
  set name [regsub -all {\[[0-9]+\]} [string range $register [string length $path]+1 end] {}]
  if {[lsearch -exact $units $unit] < 0} {
    lappend units $unit
    set unit_count($unit) 0
    set unit_worst($unit) $slack
    set unit_pin($unit) $endpoint
    set unit_start($unit) $from
    set unit_registers($unit) {}
  }
  incr unit_count($unit)
  if {$slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
    set unit_pin($unit) $endpoint
    set unit_start($unit) $from
  }
  if {[lsearch -exact $unit_registers($unit) $name] < 0} {
    lappend unit_registers($unit) $name
  }
}

proc write_units {file margin} {
  global units unit_worst unit_count unit_pin unit_start unit_registers
  set rows {}
  foreach unit $units {
    lappend rows [list $unit $unit_worst($unit)]
  }
  set handle [open $file w]
  puts $handle "# Endpoints with less than $margin ps of setup slack, by unit, the worst unit first"
  puts $handle "# unit, worst slack (ps), endpoints, worst endpoint, its start, then the registers"
  foreach row [lsort -real -index 1 $rows] {
    set unit [lindex $row 0]
    puts $handle "$unit  worst $unit_worst($unit)  endpoints $unit_count($unit)  at $unit_pin($unit)  from $unit_start($unit)"
    puts $handle "    [join [lsort $unit_registers($unit)] { }]"
  }
  close $handle
}

# One full path for the worst bit of each register within the margin, and
# for each failing one
set handle [open $reports/endpoints.txt]
set endpoints [split [read $handle] "\n"]
close $handle
set failing $reports/failing_paths.txt
set near $reports/near_paths.txt
close [open $failing w]
close [open $near w]
set seen {}
set listed 0
set negative 0
foreach line $endpoints {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> pin slack]} {
    continue
  }
  incr listed
  set register [regsub {(\[[0-9]+\])?(\$[^/]*)?/[^/]+$} $pin {}]
  add_to_unit $register $pin $slack $line
  if {$slack < 0} {
    incr negative
  }
  if {![dict exists $seen $register]} {
    dict set seen $register 1
    report_checks -to [get_pins $pin] >> $near
    if {$slack < 0} {
      report_checks -to [get_pins $pin] >> $failing
    }
  }
}

# The list stops at the cap, so a full list may hide more
if {$listed >= $endpoint_cap} {
  set negative "$negative+"
}
puts $summary "failing_endpoints $negative"
puts $summary "endpoints_under_${margin}ps $listed"
write_units $reports/units.txt $margin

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
