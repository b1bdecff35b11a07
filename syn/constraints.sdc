# Ilex-LPM timing: one clock at 400 MHz (ASAP7 units: ps), delays on every port.
set clk_period 2500
set io_delay [expr {$clk_period * 0.2}]

create_clock -name clk -period $clk_period [get_ports clk]
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay $io_delay -clock clk $non_clock_inputs
set_output_delay $io_delay -clock clk [all_outputs]
