# CLOCK
set clock_period 12.8
create_clock -name clk -period $clock_period [get_ports i_clk]

# The setup margin covers jitter and what the router loses against the
# estimate of synthesis.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# PORT BUDGET
# Every port meets a register on the same clock outside the unit when a unit is
# laid out alone. The far side takes 30% of the period (3.84 ns) on each
# maximum delay, so 70% is left inside.
#
# For hold, a unit keeps each output unchanged for 0.1 ns after the edge at its
# clock pin and assumes that an input may change right at the edge. On a path
# from one unit into another the two sides then agree, with 0.1 ns, plus the
# hold uncertainty that each side adds, left for skew between the clock pins
# of the units. The block's own ports need less (inputs change no earlier than
# 5% of the period, 0.64 ns, after the edge, and outputs are held 0.1 ns), so
# the units' budget covers them too.
set io_max [expr {0.30 * $clock_period}]
set in_min 0.0
set out_min -0.1

# The resets come from the chip's reset synchronizers, placed beside the
# block, so they get 10% of the period and the rest goes to their fan-out.
# No unit drives them, so they keep the block's own hold budget, 5% of the
# period.
set reset_max [expr {0.10 * $clock_period}]
set reset_min 0.64

set clock_port [get_ports i_clk]
# A unit has i_rst_n and may lack i_presetn.
set reset_ports [get_ports -quiet {i_rst_n i_presetn}]
set data_inputs [delete_from_list [all_inputs] [concat $clock_port $reset_ports]]

# INPUTS
# A unit may have no input beside its clock and resets.
if {[llength $data_inputs] > 0} {
  set_input_delay -max $io_max -clock clk $data_inputs
  set_input_delay -min $in_min -clock clk $data_inputs
}
set_input_delay -max $reset_max -clock clk $reset_ports
set_input_delay -min $reset_min -clock clk $reset_ports

# OUTPUTS
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

# PATHS THROUGH A UNIT
# A path from an input straight to an output is held by the registers at its
# two ends, whose own checks above already give it the budget, and the unit's
# logic only adds delay. Its hold check is cut, because otherwise the hold
# repair of every unit it crosses adds delay to the whole path, and the
# deepest paths between units then miss setup.
if {[llength $data_inputs] > 0} {
  set_false_path -hold -from $data_inputs -to [all_outputs]
}

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [delete_from_list [all_inputs] $clock_port]
set_load 0.01 [all_outputs]

# ASYNCHRONOUS INPUTS
# Signal detect comes from the burst-mode receiver with no timing relation to
# i_clk. It reaches only the first stage of the synchronizer in the burst
# receiver, so the path is cut. The stages of the synchronizer stay timed.
# The port is i_pma_rx_sd at the top and i_pma_sd at the burst receiver.
set signal_detect [get_ports -quiet {i_pma_rx_sd i_pma_sd}]
if {[llength $signal_detect] > 0} {
  set_false_path -from $signal_detect
}
