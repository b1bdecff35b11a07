# Ilex-LPM timing: one clock at 400 MHz (ASAP7 units: ps, fF), delays on every port.
# A unit's ports face flops and macros of the neighbouring units, clocked by the same ideal
# edge, so each port gets a late (setup) and an early (hold) delay of its own.
set clk_period 2500
set io_delay_max [expr {$clk_period * 0.2}]
# Early input: a driving flop's clock-to-Q at the fast corner (DFFHQNx1, light load).
set input_delay_min 35
# Early output: minus the largest hold time of a receiver in the block (the fakeram and
# fakeregfile macros' 50 ps; a flop's is under 20 ps).
set output_delay_min -50
# Each input driven by the flow's minimum buffer; each output loaded as the flow's ABC load.
set drive_cell BUFx2_ASAP7_75t_R
set output_load 3.898

create_clock -name clk -period $clk_period [get_ports clk]
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $io_delay_max -clock clk $non_clock_inputs
set_input_delay -min $input_delay_min -clock clk $non_clock_inputs
set_output_delay -max $io_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_driving_cell -lib_cell $drive_cell -pin Y $non_clock_inputs
set_load $output_load [all_outputs]
