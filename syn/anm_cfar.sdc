# Timing constraints of anm_cfar (ASAP7 units: ps)

set clock_period 3125
set clock_port clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
# Hold keeps a smaller margin than setup, as in the unit constraints
set_clock_uncertainty -setup 60 [get_clocks core_clk]
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# Port budgets: a fifth of the cycle on each side of the boundary at the
# late corner, and a small positive hold at the early corner
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clock_period * 0.2}] -clock core_clk $data_inputs
set_input_delay -min 20 -clock core_clk $data_inputs
set_output_delay -max [expr {$clock_period * 0.2}] -clock core_clk [all_outputs]
set_output_delay -min -20 -clock core_clk [all_outputs]

set_load 2.0 [all_outputs]
