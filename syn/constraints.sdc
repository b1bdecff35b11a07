# Ilex-LPM timing: one clock at 400 MHz (ASAP7 units: ps, fF), late and early delays on every
# port, a driving cell on the inputs and a load on the outputs.
set clk_period 2500
set io_delay_max [expr {$clk_period * 0.2}]
# Early input: a driving flop's clock-to-Q at the fast corner (DFFHQNx1, light load: 33.7 to
# 41 ps at 10 to 20 ps of clock slew; the table's least, at its least slew, is 32.2 ps).
set input_delay_min 35
# Early output: minus the largest hold time of a receiver in the block (the fakeram and
# fakeregfile macros' 50 ps at both corners; a flop's is under 40 ps at 80 ps of clock slew).
set output_delay_min -50
# Inputs driven by the flow's minimum buffer; outputs loaded as the flow's ABC load.
set drive_cell BUFx2_ASAP7_75t_R
set output_load 3.898

create_clock -name clk -period $clk_period [get_ports clk]
set non_clock_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

# A unit is laid out alone, but its ports face flops and macros of neighbouring units on the
# same clock tree. Port delays are therefore counted from the clock's arrival at one of the
# unit's own registers, at each corner: the neighbours' clock is taken as this unit's, and the
# skew between that register and each endpoint stays in the check. Counted from the ideal edge
# instead, the unit's whole insertion delay at the slow corner would be charged to every port
# path. Before the clock tree exists every flop's clock arrives at 0, so the two agree.
# The register is the first one the synthesized netlist lists (all_registers counts SRAM
# macros too, so it can be a macro's clock pin); a unit with none is timed from the ideal edge.
set ref_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
set ref_opt {}
if {[llength $ref_pin]} { set ref_opt [list -reference_pin $ref_pin] }

set_input_delay -max $io_delay_max -clock clk {*}$ref_opt $non_clock_inputs
set_input_delay -min $input_delay_min -clock clk {*}$ref_opt $non_clock_inputs
set_output_delay -max $io_delay_max -clock clk {*}$ref_opt [all_outputs]
set_output_delay -min $output_delay_min -clock clk {*}$ref_opt [all_outputs]
set_driving_cell -lib_cell $drive_cell -pin Y $non_clock_inputs
set_load $output_load [all_outputs]
