# Pyay-L2: one clock at 320 MHz (3.1 ns, ASAP7 time unit ps), delays on all ports.

set clk_period 3100
set io_delay [expr {$clk_period * 0.3}]

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set inputs [all_inputs -no_clocks]
set_input_delay $io_delay -clock clk $inputs
set_output_delay $io_delay -clock clk [all_outputs]
