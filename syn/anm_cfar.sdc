# Timing constraints of anm_cfar and of each of its units (ASAP7 units: ps)

set clock_period 3125
set clock_port clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Hold keeps a smaller margin than setup. At 60 ps the fast corner wanted a
# hold buffer on nearly every short path, and repair ran out of buffers.
set setup_uncertainty 60
set hold_uncertainty 20
set_clock_uncertainty -setup $setup_uncertainty [get_clocks core_clk]
set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clk]

# Port budgets
# Every port meets a register of the same clock on the far side, in the SoC
# for the top and in a neighbouring unit for a unit laid out alone. The far
# side is taken to need a fifth of the cycle at the late corner and a small
# positive hold margin at the early corner. These budgets do not add up across
# a unit boundary, so a unit's own layout does not time the paths between
# units. Those are timed on the block assembled from the routed units
# (syn/top_timing.tcl), where the budgets apply at the block's ports alone.
set port_max [expr {$clock_period * 0.2}]
set input_min 20
set output_min -20

# Once the clock tree is built, the router counts these delays from the clock
# at one of our own registers, because the far end sits on the same balanced
# tree. Counted from the clock source instead, every input missed hold by the
# depth of the tree. Synthesis times with ideal clocks and has no database,
# so it takes the plain form.
set port_reference {}
if {[llength [info commands ord::get_db_block]] > 0} {
  set port_reference [list -reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]]
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock core_clk {*}$port_reference $data_inputs
set_input_delay -min $input_min -clock core_clk {*}$port_reference $data_inputs
set_output_delay -max $port_max -clock core_clk {*}$port_reference [all_outputs]
set_output_delay -min $output_min -clock core_clk {*}$port_reference [all_outputs]

set_load 2.0 [all_outputs]
