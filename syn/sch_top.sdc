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

# Port timing reference. Before the clock tree, port delays count from the ideal clock edge. Once the tree is
# built they count from the clock's arrival at one register of the unit, at each corner, because the
# neighbour's flops sit on the same tree and see about the same delay. Counted from the clock port, an input
# would lose the whole tree delay at hold and an output would lose it at setup. The layout sets
# sch_clock_tree and reads this file again just before the tree is built.
set clock_tree [expr {[info exists ::sch_clock_tree] && $::sch_clock_tree}]
set reference {}
if {$clock_tree} {
  set clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
}

# Data inputs and outputs
set data_inputs [delete_from_list [all_inputs] [get_ports [list $clock_port $reset_port]]]
set_input_delay -max $input_max -clock clk {*}$reference $data_inputs
set_input_delay -min $input_min -clock clk {*}$reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# The reset is asynchronous and its deassertion is synchronized inside the slice, so a unit's reset port is
# driven by a flop on clk and takes the same port budget as data.
set_input_delay -max $input_max -clock clk {*}$reference [get_ports $reset_port]
set_input_delay -min $input_min -clock clk {*}$reference [get_ports $reset_port]

# Paths from the reset port are cut until the clock tree step, because before that the reset net is one
# unbuffered net of thousands of loads, which says nothing about the recovery and removal times that it will
# reach. Placement buffers it, and from the clock tree on its paths are timed.
if {$clock_tree} {
  unset_path_exceptions -from [get_ports $reset_port]
} else {
  set_false_path -from [get_ports $reset_port]
}
