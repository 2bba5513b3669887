# Sign-off figures of a routed unit, one line each, for check_layout.py

set report [open $::env(REPORTS_DIR)/signoff.txt w]

# Slack at each corner
foreach corner $::env(CORNERS) {
  puts $report "setup_slack $corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $report "hold_slack $corner [format %.1f [worst_slack -min -corner $corner]]"
}
foreach clock [all_clocks] {
  puts $report "clock [get_name $clock] [get_property $clock period]"
}

# Clock crossings, timed only by their maximum delays, and the marker ports of
# the ADC domain, for check_layout.py
if {[llength [all_clocks]] > 1} {
  set crossings $::env(REPORTS_DIR)/crossings.txt
  close [open $crossings w]
  foreach corner $::env(CORNERS) {
    foreach {from to} {core_clk adc_clk adc_clk core_clk} {
      set handle [open $crossings a]
      puts $handle "crossing $corner $from $to"
      close $handle
      report_checks -corner $corner -from [get_clocks $from] -to [get_clocks $to] \
        -group_path_count 100000 -format end >> $crossings
    }
  }
  foreach name {i_cal_marker o_marker} {
    set port [get_ports -quiet $name]
    if {[llength $port] == 0} {
      continue
    }
    foreach corner $::env(CORNERS) {
      foreach delay {max min} {
        set handle [open $crossings a]
        puts $handle "port $name $corner $delay"
        close $handle
        report_checks -corner $corner -path_delay $delay -through $port >> $crossings
      }
    }
  }
}

# Nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "routed_nets $routed"
puts $report "unrouted_nets $unrouted"

# Size
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isCore] && ![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
  }
}
set die [$block getDieArea]
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "die_um [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]"
puts $report "cell_area_um2 [format %.1f [expr {[rsz::design_area] * 1e12}]]"
close $report
