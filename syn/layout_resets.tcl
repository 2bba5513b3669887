# Time the resets from here on, now that placement has buffered their nets

set resets {}
foreach port [all_inputs] {
  if {[regexp {^i_(adc_)?rst_n(\[[0-9]+\])?$} [get_full_name $port]]} {
    lappend resets $port
  }
}
if {[llength $resets] > 0} {
  unset_path_exceptions -from $resets
}
