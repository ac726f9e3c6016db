# Timing constraints of the slice, also used for each unit synthesized on its own (times in ps)

set clock_period 2500
set clock_port clk
set reset_port rst_n

# Port budgets. A neighbour's flop and its wire take at most 30% of the period before our inputs, and the
# receiver needs 30% after our outputs. The minimum input delay is a flop's clock-to-output at the fast
# corner. The minimum output delay is negative by the receiving flop's hold time, so hold at an output
# holds even when no wire delay is credited.
set input_max [expr {0.30 * $clock_period}]
set input_min 50
set output_max [expr {0.30 * $clock_period}]
set output_min -20

create_clock -name clk -period $clock_period [get_ports $clock_port]

# Skew and jitter before the clock tree exists
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Data inputs and outputs
set data_inputs [delete_from_list [all_inputs] [get_ports [list $clock_port $reset_port]]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The reset is asynchronous and its deassertion is synchronized inside the slice, so a unit's reset port is
# driven by a flop on clk and takes the same port budget as data.
set_input_delay -max $input_max -clock clk [get_ports $reset_port]
set_input_delay -min $input_min -clock clk [get_ports $reset_port]

# Paths from the reset port are cut until the layout has buffered the reset net, because its one unbuffered
# net of thousands of loads says nothing about the recovery and removal times it will reach. The layout sets
# sch_reset_tree and reads this file again before the clock tree is built, which takes the cut back.
if {[info exists ::sch_reset_tree] && $::sch_reset_tree} {
  unset_path_exceptions -from [get_ports $reset_port]
} else {
  set_false_path -from [get_ports $reset_port]
}
