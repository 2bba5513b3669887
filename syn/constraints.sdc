# Jinsha-GNSS timing constraints (times in ps, the PDK's unit)

set core_period 3000
set adc_period 25000

# Clocks
create_clock -name core_clk -period $core_period [get_ports i_clk]

set adc_clocks {}
foreach port [get_ports {i_adc_clk[*]}] {
  set band [regsub {.*\[([0-9]+)\]$} [get_full_name $port] {\1}]
  create_clock -name adc_clk$band -period $adc_period $port
  lappend adc_clocks adc_clk$band
}

# The ADC clocks of the two bands are unrelated, and no path joins them. The
# core clock is in no group, because a group would outrank the bounds on the
# crossings below.
if {[llength $adc_clocks] > 1} {
  set clock_groups {}
  foreach clock $adc_clocks {
    lappend clock_groups -group $clock
  }
  set_clock_groups -asynchronous {*}$clock_groups
}

# Core ports: the AXI ports, the register slave and the core reset. External
# logic is assumed to use 40% of the period at most and to hold for 50 ps.
set core_inputs [list [get_ports i_rst_n] [get_ports i_axil_*] [get_ports i_axi_*]]
set core_outputs [list [get_ports o_axil_*] [get_ports o_axi_*] [get_ports o_irq]]

set_input_delay -clock core_clk -max [expr {0.4 * $core_period}] $core_inputs
set_input_delay -clock core_clk -min 50 $core_inputs
set_output_delay -clock core_clk -max [expr {0.4 * $core_period}] $core_outputs
set_output_delay -clock core_clk -min -50 $core_outputs

# ADC ports of each band against that band's own clock. Synthesis flattens the
# per-band port arrays, so band b owns bits adc_bits x b and up of i_adc_i.
set adc_bits 4
set dac_bits 10
foreach clock $adc_clocks {
  set band [string range $clock 7 end]
  set inputs [list [get_ports "i_adc_rst_n\[$band\]"] [get_ports "i_adc_valid\[$band\]"]]
  set outputs {}
  for {set bit [expr {$adc_bits * $band}]} {$bit < $adc_bits * ($band + 1)} {incr bit} {
    lappend inputs [get_ports "i_adc_i\[$bit\]"] [get_ports "i_adc_q\[$bit\]"]
  }
  for {set bit [expr {$dac_bits * $band}]} {$bit < $dac_bits * ($band + 1)} {incr bit} {
    lappend outputs [get_ports "o_dac_i\[$bit\]"] [get_ports "o_dac_q\[$bit\]"]
  }
  set_input_delay -clock $clock -max [expr {0.4 * $adc_period}] $inputs
  set_input_delay -clock $clock -min 500 $inputs
  set_output_delay -clock $clock -max [expr {0.4 * $adc_period}] $outputs
  set_output_delay -clock $clock -min -500 $outputs
}

# Clock crossings. Every path between the core clock and the ADC clock of a
# band ends at the first flop of a synchronizer in the sample input or the
# calibration generator, at the FIFO word that the core side takes, or in the
# generator, whose configuration crosses without synchronizers. Each gets a
# maximum delay without clock latency, and hold is not checked on them
# because the clocks have no phase relation. A bit into a synchronizer gets
# one period of its source clock, so the bits of a Gray pointer, and levels
# launched a source cycle apart, arrive in the order they left.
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
foreach clock $adc_clocks {
  set band [string range $clock 7 end]
  set input "g_band\[$band\].u_sample_in"
  set fifo "$input.u_fifo"
  set generator "g_band\[$band\].u_cal_gen"

  crossing core_clk $clock $core_period [concat \
    [first_stages $fifo.u_sync_rptr $pointer_width] \
    [first_stages [list $fifo.u_write_handshake.u_sync_ack $fifo.u_write_handshake.u_sync_echo \
                        $fifo.u_write_handshake.u_sync_busy $generator.u_enable_sync]]]
  crossing $clock core_clk $adc_period [concat \
    [first_stages $fifo.u_sync_wptr $pointer_width] \
    [first_stages [list $fifo.u_read_handshake.u_sync_ack $fifo.u_read_handshake.u_sync_echo \
                        $fifo.u_read_handshake.u_sync_busy $input.u_adc_live_sync \
                        $generator.u_running_sync $generator.u_ready_sync]]]

  # A word is read at least three core cycles after its write pointer reaches
  # the read side, so one core period leaves room to spare
  crossing $clock core_clk $core_period [get_cells $input.a_word_r*]

  # The configuration holds still from before the enable rises, and the
  # generator first reads it two ADC cycles after the enable reaches its
  # synchronizer
  crossing core_clk $clock [expr {2 * $adc_period}] [get_cells [list $generator.state_r* \
    $generator.o_dac_i* $generator.o_dac_q* $generator.o_marker* $generator.last_r*]]
}
