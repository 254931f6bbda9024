# Pyay-L2: one clock at 320 MHz (3.1 ns, ASAP7 time unit ps), delays on all ports.

set clk_period 3100
set io_delay [expr {$clk_period * 0.3}]

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Minimum delays 0: a neighbour's flop may change a port right after the edge, so every unit
# layout repairs hold on its input paths itself; a path between units is then hold-safe as long as
# the top-level tree gives the units' clock ports one edge (Synthesis and layout, Hold between units)
set inputs [all_inputs -no_clocks]
set_input_delay -max $io_delay -clock clk $inputs
set_input_delay -min 0 -clock clk $inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
