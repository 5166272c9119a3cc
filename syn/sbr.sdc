# 480 MHz core clock, times in ps
set clk_period 2083
set clk_port [get_ports -quiet clk]
if {[llength $clk_port] > 0} {
  create_clock -name clk -period $clk_period $clk_port
} else {
  # a block without registers is timed against the same clock, from port to port
  create_clock -name clk -period $clk_period
}

# port budgets: 30% of the period for the neighbour at max
set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]

# Hold across a boundary: every output holds 5% of the period after the edge (a negative minimum
# output delay), and every input relies on exactly that much from its driver.
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -min [expr {-0.05 * $clk_period}] [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
