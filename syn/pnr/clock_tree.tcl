# Before the clock tree: constraints of the clock-tree era (port delays from the clock's arrival at a
# register, reset paths timed). The flow clears SDC_FILE at this step, so the file is found from this script.
set ::sch_clock_tree 1
read_sdc [file join [file dirname [file normalize [info script]]] .. sch_top.sdc]
