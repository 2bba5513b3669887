# Hold repair with a larger buffer budget, for a unit that names one
#
# The flow's own repair stops at a fixed share of the cells in buffers. The
# event merge's inputs reach the write pins of eight macros through one gate,
# and each of those paths needs about 100 ps of delay against the 50 ps
# minimum input delay, which takes more buffers than that share.

if {[info exists ::env(LAYOUT_HOLD_BUFFER_PERCENT)] && $::env(LAYOUT_HOLD_BUFFER_PERCENT) ne ""} {
  estimate_parasitics -placement
  repair_timing -hold -hold_margin 0 -max_buffer_percent $::env(LAYOUT_HOLD_BUFFER_PERCENT) -verbose
  detailed_placement
  check_placement -verbose
}
