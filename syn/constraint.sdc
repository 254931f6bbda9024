# Pyay-L2: one clock at 320 MHz (3.1 ns, ASAP7 time unit ps), delays on all ports.

set clk_period 3100
set io_delay [expr {$clk_period * 0.3}]
# The neighbour's real minimum at a port: a flop on the same clock tree and no logic; 44 ps is
# the fastest clock-to-Q at BC in these layouts (DFFHQx4), taken down to 40
set neighbour_clk_to_q 40

create_clock -name clk -period $clk_period [get_ports clk_i]
# The 30% port budgets count from the ideal edge (a virtual clock), as before hold was checked
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty 50 [get_clocks {clk clk_ports}]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay -clock clk_ports $inputs
set_output_delay -max $io_delay -clock clk_ports [all_outputs]
# Hold: an input changes 40 ps after the clock at one of the unit's own flops, as a neighbour's
# flop on the same tree would (Synthesis and layout, Hold between units); the receiving unit
# checks it, so outputs have a minimum of 0
set clock_pins [all_registers -edge_triggered -clock_pins]
set reference [expr {[llength $clock_pins] ? [list -reference_pin [lindex $clock_pins 0]] : {}}]
set_input_delay -min $neighbour_clk_to_q -clock clk -add_delay {*}$reference $inputs
set_output_delay -min 0 -clock clk -add_delay [all_outputs]
