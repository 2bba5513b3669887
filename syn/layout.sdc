# Timing of one design unit in layout (times in ps, the PDK's unit)

set core_period 3000
set adc_period 25000

# Clocks. A unit of the sample input or the calibration DAC also has the ADC
# clock of its band. The two clocks are asynchronous, but they are not put in
# clock groups, which would outrank the bounds on the crossings below.
create_clock -name core_clk -period $core_period [get_ports i_clk]

set clocks [list core_clk]
set clock_ports [list i_clk]
foreach port [all_inputs] {
  if {[get_full_name $port] eq "i_adc_clk"} {
    create_clock -name adc_clk -period $adc_period $port
    lappend clocks adc_clk
    lappend clock_ports i_adc_clk
  }
}

# Ports of each domain. The ADC side of a unit is its ADC reset, valid,
# samples and calibration marker in, and its DAC words and marker out.
proc port_domain {name} {
  if {[regexp {^(i_adc_(rst_n|valid|i|q)|i_cal_marker|o_dac_(i|q)|o_marker)(\[[0-9]+\])?$} $name]} {
    return adc_clk
  }
  return core_clk
}

set inputs [dict create core_clk {} adc_clk {}]
set outputs [dict create core_clk {} adc_clk {}]
set resets {}
set port_names {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  lappend port_names $name
  if {$name in $clock_ports} {
    continue
  }
  dict lappend inputs [port_domain $name] $port
  if {[regexp {^i_(adc_)?rst_n(\[[0-9]+\])?$} $name]} {
    lappend resets $port
  }
}
foreach port [all_outputs] {
  lappend port_names [get_full_name $port]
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

# Clock crossings. Every path between the two clocks ends at the first flop of
# a synchronizer, at the FIFO word that the core side takes, or in the
# calibration generator, whose configuration crosses without synchronizers.
# Each gets a maximum delay without clock latency, and hold is not checked on
# them because the clocks have no phase relation. A bit into a synchronizer
# gets one period of its source clock, so the bits of a Gray pointer, and
# levels launched a source cycle apart, arrive in the order they left.
proc first_stages {synchronizers {width 1}} {
  set cells {}
  foreach synchronizer $synchronizers {
    for {set bit 0} {$bit < $width} {incr bit} {
      lappend cells {*}[get_cells "$synchronizer.stage_r\[$bit\]*"]
    }
  }
  return $cells
}

proc crossing {from to bound cells} {
  set_max_delay -ignore_clock_latency -from [get_clocks $from] -to $cells $bound
  set_false_path -hold -from [get_clocks $from] -to $cells
}

set pointer_width 4
if {"i_cal_marker" in $port_names} {
  crossing core_clk adc_clk $core_period [concat \
    [first_stages u_fifo.u_sync_rptr $pointer_width] \
    [first_stages {u_fifo.u_write_handshake.u_sync_ack u_fifo.u_write_handshake.u_sync_echo
                   u_fifo.u_write_handshake.u_sync_busy}]]
  crossing adc_clk core_clk $adc_period [concat \
    [first_stages u_fifo.u_sync_wptr $pointer_width] \
    [first_stages {u_fifo.u_read_handshake.u_sync_ack u_fifo.u_read_handshake.u_sync_echo
                   u_fifo.u_read_handshake.u_sync_busy u_adc_live_sync}]]

  # A word is read at least three core cycles after its write pointer reaches
  # the read side, so one core period leaves room to spare
  crossing adc_clk core_clk $core_period [get_cells a_word_r*]
}
if {"o_marker" in $port_names} {
  crossing core_clk adc_clk $core_period [first_stages u_enable_sync]
  crossing adc_clk core_clk $adc_period [first_stages {u_running_sync u_ready_sync}]

  # The configuration holds still from before the enable rises, and the
  # generator first reads it two ADC cycles after the enable reaches its
  # synchronizer
  crossing core_clk adc_clk [expr {2 * $adc_period}] [get_cells {state_r* o_dac_i* o_dac_q* o_marker* last_r*}]
}

# The resets reach thousands of registers with no buffers until placement
# repairs the net, so in layout they are left untimed up to clock tree
# synthesis, where a hook takes this exception off again. Synthesis times them.
if {[info exists ::env(LAYOUT_UNIT)] && [llength $resets] > 0} {
  set_false_path -from $resets
}
