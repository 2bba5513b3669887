# Timing of a single unit, for unit runs of synthesis and the equivalence check

set core_period 3000
create_clock -name core_clk -period $core_period [get_ports i_clk]

# Neighbouring units are taken to use 40% of the period on each side
set inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max [expr {0.4 * $core_period}] $inputs
set_input_delay -clock core_clk -min 50 $inputs
set_output_delay -clock core_clk -max [expr {0.4 * $core_period}] [all_outputs]
set_output_delay -clock core_clk -min -50 [all_outputs]
