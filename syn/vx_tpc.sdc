# clock, in picoseconds
set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk]

# Hold takes only the jitter, because the skew is propagated after the clock
# tree. A 50 ps hold uncertainty made every flip-flop that holds its own value
# fail hold at the fast corner.
set setup_uncertainty 50
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# ports of vx_tpc, as the interface specification gives them: the logic
# outside the block takes 700 ps of the cycle on each side and must hold
# for 50 ps after the edge
set block_delay_max 700
set block_delay_min 50

# Ports between units compose. The source unit may take unit_budget from
# its register to its port and the sink unit unit_budget from its port to
# its register, which leaves wire_allowance of the cycle to the route
# between them. The allowance is kept for the buffered route between units,
# which neither the unit layouts nor the layout estimate of synthesis count,
# and which is long where the engines lie far from the array.
set wire_allowance 400
set unit_budget [expr {($clock_period - $setup_uncertainty - $wire_allowance) / 2}]
set unit_delay_max [expr {$clock_period - $setup_uncertainty - $unit_budget}]
set unit_delay_min 50

# Port delays count from the clock at one register of the unit, because at
# the top level the neighbouring units hang on the same tree and see the
# clock when the unit's own registers do, at each corner. Timed from the
# ideal edge, the inputs of the soft array missed hold by up to 377 ps
# against its tree of about 500 ps at the slow corner, and hold repair ran
# out of buffers.
set reference [lindex [all_registers -edge_triggered -clock_pins] 0]

# A port whose name is a port of vx_tpc faces the outside of the block. The
# reset of a unit comes from the reset synchronizer, so it faces the outside
# only at the top level, where the synchronizer is the one register behind it.
set block_port_names {psel penable pwrite paddr* pwdata* prdata* pready pslverr irq
  s_llr_t* s_hint_t* m_dec_t* m_ret_t* s_enc_t* m_enc_t*}
set block_names {}
foreach name $block_port_names {
  foreach port [get_ports -quiet $name] {
    lappend block_names [get_name $port]
  }
}
set top_level [expr {[llength [get_ports -quiet s_llr_tvalid]] > 0
  && [llength [get_ports -quiet m_enc_tvalid]] > 0}]
if {$top_level} {
  lappend block_names rst_n
}

proc split_ports {ports block_names} {
  set block {}
  set unit {}
  foreach port $ports {
    if {[lsearch -exact $block_names [get_name $port]] >= 0} {
      lappend block $port
    } else {
      lappend unit $port
    }
  }
  return [list $block $unit]
}
lassign [split_ports [all_inputs -no_clocks] $block_names] block_inputs unit_inputs
lassign [split_ports [all_outputs] $block_names] block_outputs unit_outputs

# inputs
proc input_delays {ports delay_max delay_min reference} {
  if {[llength $ports] == 0} {
    return
  }
  set_input_delay -max $delay_max -clock clk -reference_pin $reference $ports
  set_input_delay -min $delay_min -clock clk -reference_pin $reference $ports
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $ports
}
input_delays $block_inputs $block_delay_max $block_delay_min $reference
input_delays $unit_inputs $unit_delay_max $unit_delay_min $reference

# outputs
proc output_delays {ports delay_max delay_min reference} {
  if {[llength $ports] == 0} {
    return
  }
  set_output_delay -max $delay_max -clock clk -reference_pin $reference $ports
  set_output_delay -min $delay_min -clock clk -reference_pin $reference $ports
  set_load 2.0 $ports
}
output_delays $block_outputs $block_delay_max [expr {-$block_delay_min}] $reference
output_delays $unit_outputs $unit_delay_max [expr {-$unit_delay_min}] $reference
