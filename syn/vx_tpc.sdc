# clock, in picoseconds
set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk]

# Hold takes only the jitter, because the skew is propagated after the clock
# tree. A 50 ps hold uncertainty made every flip-flop that holds its own value
# fail hold at the fast corner.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# The logic outside the block is given 700 ps of the cycle on each side and
# must hold for 50 ps after the edge. The minimum input delay adds 100 ps for
# the clock tree of the neighbouring units. At the top level they hang on the
# same tree as the unit, whose insertion delay is taken to be at least that,
# while a unit laid out alone times its ports from the ideal edge.
set input_delay_max 700
set input_delay_min 150
set output_delay_max 700
set output_delay_min -50

# inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# outputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
set_load 2.0 [all_outputs]
