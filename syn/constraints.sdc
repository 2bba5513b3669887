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

set clock_groups [list -group core_clk]
foreach clock $adc_clocks {
  lappend clock_groups -group $clock
}
set_clock_groups -asynchronous {*}$clock_groups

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
