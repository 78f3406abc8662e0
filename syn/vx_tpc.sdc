# clock, in picoseconds
set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk]

# Hold takes only the jitter, because the skew is propagated after the clock
# tree. A 50 ps hold uncertainty made every flip-flop that holds its own value
# fail hold at the fast corner.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# The logic outside the block is given 700 ps of the cycle on each side and
# must hold for 50 ps after the edge.
set input_delay_max 700
set input_delay_min 50
set output_delay_max 700
set output_delay_min -50

# Port delays count from the clock at one register of the unit, because at
# the top level the neighbouring units hang on the same tree and see the
# clock when the unit's own registers do, at each corner. Timed from the
# ideal edge, the inputs of the soft array missed hold by up to 377 ps
# against its tree of about 500 ps at the slow corner, and hold repair ran
# out of buffers.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# outputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference [all_outputs]
set_load 2.0 [all_outputs]
