# Timing of one design unit in layout (times in ps, the PDK's unit)

set core_period 3000
set adc_period 25000

# Clocks. A unit of the sample input or the calibration DAC also has the ADC
# clock of its band.
create_clock -name core_clk -period $core_period [get_ports i_clk]

set clocks [list core_clk]
set clock_ports [list i_clk]
foreach port [all_inputs] {
  if {[get_full_name $port] eq "i_adc_clk"} {
    create_clock -name adc_clk -period $adc_period $port
    set_clock_groups -asynchronous -group core_clk -group adc_clk
    lappend clocks adc_clk
    lappend clock_ports i_adc_clk
  }
}

# Ports of each domain. The ADC side of a unit is its ADC reset, valid and
# samples in and its DAC words out.
proc port_domain {name} {
  if {[regexp {^(i_adc_(rst_n|valid|i|q)|o_dac_(i|q))(\[[0-9]+\])?$} $name]} {
    return adc_clk
  }
  return core_clk
}

set inputs [dict create core_clk {} adc_clk {}]
set outputs [dict create core_clk {} adc_clk {}]
set resets {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name in $clock_ports} {
    continue
  }
  dict lappend inputs [port_domain $name] $port
  if {[regexp {^i_(adc_)?rst_n(\[[0-9]+\])?$} $name]} {
    lappend resets $port
  }
}
foreach port [all_outputs] {
  dict lappend outputs [port_domain [get_full_name $port]] $port
}

# Neighbouring units are taken to use 40% of the period on each side, and to
# hold their outputs for 50 ps (core) or 500 ps (ADC) after the edge.
foreach clock $clocks {
  if {$clock eq "core_clk"} {
    set period $core_period
    set hold_time 50
  } else {
    set period $adc_period
    set hold_time 500
  }
  set in [dict get $inputs $clock]
  set out [dict get $outputs $clock]
  if {[llength $in] > 0} {
    set_input_delay -clock $clock -max [expr {0.4 * $period}] $in
    set_input_delay -clock $clock -min $hold_time $in
  }
  if {[llength $out] > 0} {
    set_output_delay -clock $clock -max [expr {0.4 * $period}] $out
    set_output_delay -clock $clock -min [expr {-$hold_time}] $out
  }
}

# The resets reach thousands of registers with no buffers until placement
# repairs the net, so in layout they are left untimed up to clock tree
# synthesis, where a hook takes this exception off again. Synthesis times them.
if {[info exists ::env(LAYOUT_UNIT)] && [llength $resets] > 0} {
  set_false_path -from $resets
}
